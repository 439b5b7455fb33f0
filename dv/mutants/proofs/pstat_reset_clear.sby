[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top vt_pstat vt_pkg.sv vt_pstat_counter.sv vt_pstat_hist.sv vt_pstat_mutant.sv vt_pstat.sv
prep -top vt_pstat
flatten
setundef -undriven -anyseq

[files]
src/vt_pkg.sv
src/vt_pstat_counter.sv
src/vt_pstat_hist.sv
src/vt_pstat_mutant.sv
src/vt_pstat.sv
