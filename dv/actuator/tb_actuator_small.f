+define+DOR_BUILD_SMALL
-f dv/actuator/tb_actuator.f
