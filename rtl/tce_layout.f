+define+TCE_BUILD_LAYOUT
-f rtl/tce_common.f
