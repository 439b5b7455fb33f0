rtl/common/vt_pkg.sv
rtl/vt_pstat/vt_pstat_counter.sv
rtl/vt_pstat/vt_pstat_hist.sv
rtl/vt_pstat/vt_pstat.sv
dv/unit/pstat/tb_pstat.sv
