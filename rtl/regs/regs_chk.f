rtl/regs/kgw_regs_chk.sv
