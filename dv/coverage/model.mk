include $(MODEL)_classes.mk

# Files in which every function is an initial process
DEFINITIONS := /^[A-Za-z].*[)] [{]$$/ {defs[FILENAME]++; if (/___eval_initial__/) initial[FILENAME]++} \
  END {for (file in defs) if (defs[file] == initial[file]) print file}
COLD := $(sort $(basename $(shell awk '$(DEFINITIONS)' $(addsuffix .cpp,$(VM_CLASSES_FAST)) < /dev/null)))

model:
	@$(MAKE) --no-print-directory -f $(MODEL).mk VM_CLASSES_FAST="$(filter-out $(COLD),$(VM_CLASSES_FAST))" \
	  VM_CLASSES_SLOW="$(VM_CLASSES_SLOW) $(COLD)"
