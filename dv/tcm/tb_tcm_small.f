-f dv/tcm/tb_tcm.f
dv/tcm/tb_tcm_small.sv
