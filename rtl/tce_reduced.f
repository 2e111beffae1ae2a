+define+TCE_BUILD_REDUCED
-f rtl/tce_common.f
