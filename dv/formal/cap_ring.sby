[tasks]
banks

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top cap_ring_check vt_pkg.sv vt_cap_pkg.sv vt_ram_1p.sv vt_cap_ring.sv cap_ring_check.sv
prep -top cap_ring_check

[files]
../../rtl/common/vt_pkg.sv
../../rtl/vt_cap/vt_cap_pkg.sv
../../rtl/common/vt_ram_1p.sv
../../rtl/vt_cap/vt_cap_ring.sv
cap_ring_check.sv
