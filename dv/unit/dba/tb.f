+incdir+rtl
rtl/elw_pkg.sv
rtl/elw_ram_1r1w.sv
rtl/elw_ram_1rw.sv
rtl/elw_fifo_sync.sv
rtl/elw_dba_accum.sv
rtl/elw_dba_ahead.sv
rtl/elw_dba_ctrl.sv
rtl/elw_dba_grant.sv
rtl/elw_dba_pass.sv
rtl/elw_dba_scan.sv
rtl/elw_dba_sweep.sv
rtl/elw_dba.sv
dv/unit/dba/tb_dba_pkg.sv
dv/unit/dba/tb_dba_env.sv
dv/unit/dba/tb_dba.sv
