-f rtl/common/common_chk.f
