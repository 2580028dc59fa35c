-f rtl/common/common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_fabric_src_if.sv
rtl/if/kgw_fabric_sink_if.sv
-f rtl/cell_fabric/cell_fabric.f
