rtl/frer/kgw_frer_pkg.sv
rtl/frer/kgw_frer_gen.sv
rtl/frer/kgw_frer_eval.sv
rtl/frer/kgw_frer_events.sv
rtl/frer/kgw_frer.sv
