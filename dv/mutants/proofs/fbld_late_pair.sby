[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top fbld_late_pair_check vt_pkg.sv vt_fbld_pkg.sv vt_fbld_hdr.sv vt_fbld_hdr_mutant.sv fbld_late_pair_check.sv
prep -top fbld_late_pair_check
memory_map
opt_clean
zinit -all
flatten
setundef -undriven -anyseq

[files]
src/vt_pkg.sv
src/vt_fbld_pkg.sv
src/vt_fbld_hdr.sv
src/vt_fbld_hdr_mutant.sv
src/fbld_late_pair_check.sv
