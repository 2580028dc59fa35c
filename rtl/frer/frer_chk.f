rtl/frer/kgw_frer_gen_chk.sv
rtl/frer/kgw_frer_chk.sv
