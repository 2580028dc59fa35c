rtl/regs/kgw_regs_table.sv
rtl/regs/kgw_regs.sv
