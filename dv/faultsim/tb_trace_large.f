-f dv/top/tb_large.f
dv/faultsim/dor_fs_trace.sv
dv/faultsim/dor_fs_bind.sv
