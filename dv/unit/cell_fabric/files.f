-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_fabric_src_if.sv
rtl/if/kgw_fabric_sink_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/cell_fabric/cell_fabric.f
-f rtl/cell_fabric/cell_fabric_chk.f
dv/unit/cell_fabric/tb_cell_fabric.sv
