+define+DOR_BUILD_SMALL
-f dv/core/tb_core.f
