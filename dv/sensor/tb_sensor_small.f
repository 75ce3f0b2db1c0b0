+define+DOR_BUILD_SMALL
-f dv/sensor/tb_sensor.f
