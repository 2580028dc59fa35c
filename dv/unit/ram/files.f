-f rtl/kgw_common.f
-f rtl/kgw_macros_sim.f
dv/unit/ram/ram_1r1w_check.sv
dv/unit/ram/ram_sp_check.sv
dv/unit/ram/tb_ram.sv
