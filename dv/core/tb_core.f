-f dv/core/core_rtl.f
dv/ref/dor_iss_pkg.sv
dv/core/tb_core.sv
dv/ref/dor_iss.c
dv/ref/dor_iss_dpi.c
