rtl/packer/kgw_packer_chk.sv
