+define+DOR_BUILD_SMALL
-f rtl/dor_large.f
