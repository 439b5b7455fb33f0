[tasks]
gate

[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang --top tx_enc_launch_check vt_pkg.sv vt_crc32_pkg.sv vt_tx_enc_pkg.sv vt_tx_enc_launch.sv tx_enc_launch_check.sv
prep -top tx_enc_launch_check

[files]
../../rtl/common/vt_pkg.sv
../../rtl/common/vt_crc32_pkg.sv
../../rtl/vt_tx_enc/vt_tx_enc_pkg.sv
../../rtl/vt_tx_enc/vt_tx_enc_launch.sv
tx_enc_launch_check.sv
