[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --keep-hierarchy -D SYNTHESIS --top fbld_beat_hold_check vt_pkg.sv vt_ram_macro.sv vt_ram_1p.sv vt_fbld_pkg.sv vt_fbld_beat.sv fbld_beat_hold_check.sv
hierarchy -top fbld_beat_hold_check
cutpoint vt_ram_1p*
hierarchy -top fbld_beat_hold_check
prep -top fbld_beat_hold_check
flatten
setundef -undriven -anyseq

[files]
src/vt_pkg.sv
src/vt_ram_macro.sv
src/vt_ram_1p.sv
src/vt_fbld_pkg.sv
src/vt_fbld_beat.sv
src/fbld_beat_hold_check.sv
