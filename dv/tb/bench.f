--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/tests
dv/tb/elw_model_pkg.sv
dv/tb/elw_tb_pkg.sv
dv/tb/elw_tb_axil_host.sv
dv/tb/elw_tb_axis_check.sv
dv/tb/elw_tb_downstream.sv
dv/tb/elw_tb_upstream.sv
dv/tb/elw_tb_phy.sv
dv/tb/elw_tb_du.sv
dv/tb/elw_tb_time.sv
dv/tb/tb_top.sv
