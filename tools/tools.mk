# Commands of the simulator, the synthesis tool and the equivalence checker.

# Threads of each simulator run. Make runs JOBS of them side by side, so each
# simulates on one thread and builds its compiled code on one more, or on two
# where cores are spare. The default thread count takes more CPU for the same run.
SIM_BUILD_THREADS = $(shell [ $(NPROC) -ge $$((2 * $(JOBS))) ] && echo 2 || echo 1)
SIM := poppy sim --threads 1 --build-threads $(SIM_BUILD_THREADS)
SIM_TOP := --top
SIM_SEED := --seed
SIM_CACHE = --cache $(BUILD)/sim_cache
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# DPI code links against zlib for the CRC checks.
ZLIB_LIB := $(basename $(shell gcc -print-file-name=libz.so))
SIM_DPI_LIBS := -sv_lib $(ZLIB_LIB)

# Elaboration with the chip rules: no latch, loop, undriven or multiply driven net.
ELAB_CHECK = gatesyn lint --top $(TOP) --rules chip --portable --no-latches --clock i_clk --reset i_rst_n -f $(RTL_F)
# The same with the RAM wrappers mapped to the macros, whose stand-in models are trusted.
ELAB_CHECK_MACROS = $(ELAB_CHECK) -D VT_ASAP7_MACROS --ours $(MACRO_MODELS)

SIM_VERSION = poppy --version
ELAB_VERSION = gatesyn --version

# A run-time error report of the simulator: its first line, then the line of
# its time and scope. Compile errors and the testbench's own text have neither.
SIM_ERROR_FIRST := ^(ERROR|FATAL):[[:space:]]
SIM_ERROR_NEXT := ^[[:space:]]+Time:[[:space:]]+[0-9]+
export SIM_ERROR_FIRST SIM_ERROR_NEXT
