+define+MTM_BUILD_SMALL
-f rtl/mtm_large.f
