-Irtl/include
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
rtl/pkg/dor_core_pkg.sv
rtl/top/dor_dcls_top.sv
