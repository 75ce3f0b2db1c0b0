[tasks]
alu   comb
shift comb
add   comb
mul
div

[options]
mode prove
timeout 1800
comb: depth 1
mul: depth 2
div: depth 10

[engines]
smtbmc bitwuzla

[script]
alu:   read_slang -D SYNTHESIS -D FORMAL -I. --top fv_alu   dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_alu.sv
shift: read_slang -D SYNTHESIS -D FORMAL -I. --top fv_shift dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_shift.sv
add:   read_slang -D SYNTHESIS -D FORMAL -I. --top fv_add   dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_add.sv
mul:   read_slang -D SYNTHESIS -D FORMAL -I. --top fv_mul   dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_mul.sv
div:   read_slang -D SYNTHESIS -D FORMAL -I. --top fv_div   dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_div.sv
prep
async2sync

[files]
../../rtl/include/dor_assert.svh
fv_prop.svh
../../rtl/pkg/dor_pkg.sv
../../rtl/pkg/dor_core_pkg.sv
../../rtl/pkg/dor_res_pkg.sv
../../rtl/core/dor_res_gen.sv
../../rtl/core/dor_res_check.sv
../../rtl/core/dor_res_addsub.sv
../../rtl/core/dor_res_add.sv
../../rtl/core/dor_res_logic_chk.sv
../../rtl/core/dor_alu.sv
../../rtl/core/dor_res_shift_chk.sv
../../rtl/core/dor_shifter.sv
../../rtl/core/dor_res_mul_chk.sv
../../rtl/core/dor_mul.sv
../../rtl/core/dor_res_div_chk.sv
../../rtl/core/dor_div.sv
fv_alu.sv
fv_shift.sv
fv_add.sv
fv_mul.sv
fv_div.sv
