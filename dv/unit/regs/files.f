-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_table_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/regs/regs.f
-f rtl/regs/regs_chk.f
dv/unit/regs/tb_regs.sv
