rtl/frer/kgw_frer_gen_chk.sv
