rtl/common/vt_fifo.sv
dv/unit/fifo/tb_fifo.sv
