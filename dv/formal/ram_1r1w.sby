[tasks]
macros
macros_early

[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
macros: read_slang -D VT_ASAP7_MACROS --top ram_1r1w_check ram_macros.sv vt_ram_macro.sv vt_ram_1p.sv vt_ram_1r1w.sv ram_1r1w_check.sv
macros_early: read_slang -D VT_ASAP7_MACROS -G EARLY_ADDR=1 --top ram_1r1w_check ram_macros.sv vt_ram_macro.sv vt_ram_1p.sv vt_ram_1r1w.sv ram_1r1w_check.sv
prep -top ram_1r1w_check

[files]
ram_macros.sv
../../rtl/common/vt_ram_macro.sv
../../rtl/common/vt_ram_1p.sv
../../rtl/common/vt_ram_1r1w.sv
ram_1r1w_check.sv
