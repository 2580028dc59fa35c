rtl/pkg/kgw_pkg.sv
dv/gate/tb_reset_x.sv
