rtl/unpacker/kgw_unpacker_stream.sv
rtl/unpacker/kgw_unpacker_walk.sv
rtl/unpacker/kgw_unpacker_fanout.sv
rtl/unpacker/kgw_unpacker_launch.sv
rtl/unpacker/kgw_unpacker.sv
