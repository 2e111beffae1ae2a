-f rtl/tce_common.f
