-f rtl/common/common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_time_if.sv
-f rtl/time_base/time_base.f
