rtl/unpacker/kgw_unpacker_chk.sv
