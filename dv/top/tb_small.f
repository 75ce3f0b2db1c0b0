-f rtl/dor_small.f
-f dv/tb/tb_dcls_top.f
