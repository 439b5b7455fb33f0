[tasks]
order
fill

[options]
order: mode bmc
order: depth 10
fill: mode prove
fill: depth 12

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D CHECK_ORDER --top tx_enc_fifo_check vt_pkg.sv vt_crc32_pkg.sv vt_tx_enc_pkg.sv vt_ram_1p.sv vt_ram_1r1w.sv vt_fifo.sv vt_tx_enc_desc.sv vt_tx_enc_fifo.sv tx_enc_fifo_check.sv
fill: read_slang --top tx_enc_fifo_check vt_pkg.sv vt_crc32_pkg.sv vt_tx_enc_pkg.sv vt_ram_1p.sv vt_ram_1r1w.sv vt_fifo.sv vt_tx_enc_desc.sv vt_tx_enc_fifo.sv tx_enc_fifo_check.sv
prep -top tx_enc_fifo_check

[files]
../../rtl/common/vt_pkg.sv
../../rtl/common/vt_crc32_pkg.sv
../../rtl/vt_tx_enc/vt_tx_enc_pkg.sv
../../rtl/common/vt_ram_1p.sv
../../rtl/common/vt_ram_1r1w.sv
../../rtl/common/vt_fifo.sv
../../rtl/vt_tx_enc/vt_tx_enc_desc.sv
../../rtl/vt_tx_enc/vt_tx_enc_fifo.sv
tx_enc_fifo_check.sv
