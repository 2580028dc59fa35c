-f rtl/common/common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_buf_if.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_cycle_if.sv
rtl/if/kgw_fabric_sink_if.sv
rtl/if/kgw_fabric_src_if.sv
rtl/if/kgw_frer_gen_if.sv
rtl/if/kgw_stat_if.sv
rtl/if/kgw_table_if.sv
rtl/if/kgw_time_if.sv
-f rtl/packer/packer.f
