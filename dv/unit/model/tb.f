rtl/elw_pkg.sv
dv/tb/elw_model_pkg.sv
dv/unit/model/tb_model.sv
