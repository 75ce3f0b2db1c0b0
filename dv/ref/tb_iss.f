dv/ref/dor_iss_pkg.sv
dv/ref/tb_iss.sv
dv/ref/dor_iss.c
dv/ref/dor_iss_dpi.c
