rtl/frer/kgw_frer_gen.sv
