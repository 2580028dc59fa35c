-f rtl/common/common.f
-f rtl/common/common_chk.f
