-f rtl/kgw_common.f
-f rtl/kgw_macros_sim.f
+incdir+dv/unit/common
dv/unit/common/common_ram_sp_agent.sv
dv/unit/common/common_ram_1r1w_agent.sv
dv/unit/common/tb.sv
dv/unit/common/crc_reference.cpp
