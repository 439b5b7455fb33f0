[tasks]
records2

[options]
mode bmc
depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang -D VT_RX_STREAMS=2 -G RECORDS=2 --top an_seq_check vt_pkg.sv vt_an_pkg.sv vt_ram_1p.sv vt_ram_1r1w.sv vt_an_forward.sv vt_an_state.sv vt_an_snap.sv vt_an_window.sv vt_an_head.sv vt_an_pipe.sv vt_seq_an_pkg.sv vt_seq_an_update.sv vt_seq_an.sv an_seq_check.sv
prep -top an_seq_check

[files]
../../rtl/common/vt_pkg.sv
../../rtl/vt_an_common/vt_an_pkg.sv
../../rtl/common/vt_ram_1p.sv
../../rtl/common/vt_ram_1r1w.sv
../../rtl/vt_an_common/vt_an_forward.sv
../../rtl/vt_an_common/vt_an_state.sv
../../rtl/vt_an_common/vt_an_snap.sv
../../rtl/vt_an_common/vt_an_window.sv
../../rtl/vt_an_common/vt_an_head.sv
../../rtl/vt_an_common/vt_an_pipe.sv
../../rtl/vt_seq_an/vt_seq_an_pkg.sv
../../rtl/vt_seq_an/vt_seq_an_update.sv
../../rtl/vt_seq_an/vt_seq_an.sv
an_seq_check.sv
