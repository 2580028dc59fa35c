rtl/packer/kgw_packer_pkg.sv
rtl/packer/kgw_packer_divider.sv
rtl/packer/kgw_packer_calendar.sv
rtl/packer/kgw_packer_queue.sv
rtl/packer/kgw_packer_prefetch.sv
rtl/packer/kgw_packer_select.sv
rtl/packer/kgw_packer_write.sv
rtl/packer/kgw_packer_build.sv
rtl/packer/kgw_packer_send.sv
rtl/packer/kgw_packer_release.sv
rtl/packer/kgw_packer_regs.sv
rtl/packer/kgw_packer.sv
