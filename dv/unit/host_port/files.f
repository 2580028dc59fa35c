-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_stat_if.sv
rtl/if/kgw_time_if.sv
rtl/if/kgw_fabric_src_if.sv
rtl/if/kgw_fabric_sink_if.sv
rtl/if/kgw_buf_if.sv
-f rtl/host_port/host_port.f
-f rtl/host_port/host_port_chk.f
+incdir+dv/unit/host_port
dv/unit/host_port/tb_host_port.sv
