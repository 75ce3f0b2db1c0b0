-f rtl/dor_large.f
-f dv/tb/tb_dcls_top.f
