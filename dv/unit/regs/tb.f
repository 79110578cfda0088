+incdir+rtl
rtl/elw_pkg.sv
rtl/elw_regs_pkg.sv
rtl/elw_regs_axi.sv
rtl/elw_regs_bus.sv
rtl/elw_regs_tables.sv
rtl/elw_regs_decode.sv
rtl/elw_regs_config.sv
rtl/elw_regs_seq.sv
rtl/elw_regs.sv
dv/unit/regs/tb_regs_axil_if.sv
dv/unit/regs/tb_regs_owner.sv
dv/unit/regs/tb_regs_ranging_queue.sv
dv/unit/regs/tb_regs.sv
