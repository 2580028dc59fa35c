rtl/cell_fabric/kgw_cell_fabric_chk.sv
