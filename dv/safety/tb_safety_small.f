+define+DOR_BUILD_SMALL
-f dv/safety/tb_safety.f
