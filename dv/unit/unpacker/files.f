-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_buf_if.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_fabric_sink_if.sv
rtl/if/kgw_fabric_src_if.sv
rtl/if/kgw_stat_if.sv
rtl/if/kgw_table_if.sv
rtl/if/kgw_time_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/unpacker/unpacker.f
-f rtl/unpacker/unpacker_chk.f
+incdir+dv/unit/unpacker
dv/unit/unpacker/tb_unpacker.sv
