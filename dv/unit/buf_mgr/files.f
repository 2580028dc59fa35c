-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_table_if.sv
rtl/if/kgw_buf_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/buf_mgr/buf_mgr.f
-f rtl/buf_mgr/buf_mgr_chk.f
dv/unit/buf_mgr/buf_mgr_model.sv
dv/unit/buf_mgr/tb_buf_mgr.sv
