[tasks]
depths

[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D VT_CAP_HIST_W=3 --top cap_rec_check vt_pkg.sv vt_cap_pkg.sv vt_ram_1p.sv vt_fifo.sv vt_cap_queue.sv vt_cap_rec.sv cap_rec_check.sv
prep -top cap_rec_check

[files]
../../rtl/common/vt_pkg.sv
../../rtl/vt_cap/vt_cap_pkg.sv
../../rtl/common/vt_ram_1p.sv
../../rtl/common/vt_fifo.sv
../../rtl/vt_cap/vt_cap_queue.sv
../../rtl/vt_cap/vt_cap_rec.sv
cap_rec_check.sv
