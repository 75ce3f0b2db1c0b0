[tasks]
alu   comb
shift comb
add   comb
mul_stage
mul_value mul_lemma
mul_residue mul_lemma
mul_half mul_lemma
div_clean div
div_flip div
div_part div

[options]
mode prove
timeout 1800
comb: depth 1
mul_stage: depth 2
mul_lemma: depth 1
div_clean: depth 10
div_flip: depth 10
div_part: depth 1

[engines]
smtbmc bitwuzla

[script]
alu:   read_slang -D SYNTHESIS -D FORMAL -I. --top fv_alu   dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_alu.sv
shift: read_slang -D SYNTHESIS -D FORMAL -I. --top fv_shift dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_shift.sv
add:   read_slang -D SYNTHESIS -D FORMAL -I. --top fv_add   dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_add.sv
mul_stage: read_slang -D SYNTHESIS -D FORMAL -I. --top fv_mul   dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_mul.sv
mul_lemma: read_slang -D SYNTHESIS -D FORMAL -D FV_LEMMAS_ASSUMED -I. --top fv_mul   dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_mul.sv
div:   read_slang -D SYNTHESIS -D FORMAL -I. --top fv_div   dor_pkg.sv dor_core_pkg.sv dor_res_pkg.sv dor_res_gen.sv dor_res_check.sv dor_res_addsub.sv dor_res_add.sv dor_res_logic_chk.sv dor_alu.sv dor_res_shift_chk.sv dor_shifter.sv dor_res_mul_chk.sv dor_mul.sv dor_res_div_chk.sv dor_div.sv fv_div.sv
prep
async2sync
# each task keeps the assertions it proves, and the count guards against a renamed one
mul_stage: chformal -assert -remove fv_mul/NoFalseFlag fv_mul/ResultValue fv_mul/ResultResidue fv_mul/ResultFlipFlagged fv_mul/HalfFlipFlagged
mul_stage: select -assert-count 4 t:$assert
mul_value: chformal -assert -remove fv_mul/NoFalseFlag fv_mul/ResultResidue fv_mul/ResultFlipFlagged fv_mul/HalfFlipFlagged fv_mul/OperandFlipFlagged
mul_value: select -assert-count 1 t:$assert
mul_residue: chformal -assert -remove fv_mul/ResultValue fv_mul/HalfFlipFlagged fv_mul/OperandFlipFlagged
mul_residue: select -assert-count 3 t:$assert
div_clean: chformal -assert -remove fv_div/OperandFlipFlagged fv_div/LockstepControl fv_div/PartFlipFlagged
div_clean: select -assert-count 4 t:$assert
div_flip: chformal -assert -remove fv_div/NoFalseFlag fv_div/ResultValue fv_div/ResultResidue fv_div/ResultFlipFlagged fv_div/PartFlipFlagged
div_flip: select -assert-count 2 t:$assert
div_part: chformal -assert -remove fv_div/NoFalseFlag fv_div/ResultValue fv_div/ResultResidue fv_div/ResultFlipFlagged fv_div/OperandFlipFlagged fv_div/LockstepControl
div_part: select -assert-count 1 t:$assert
mul_half: chformal -assert -remove fv_mul/NoFalseFlag fv_mul/ResultValue fv_mul/ResultResidue fv_mul/ResultFlipFlagged fv_mul/OperandFlipFlagged
mul_half: select -assert-count 1 t:$assert
mul_lemma: select -assert-count 8 t:$assume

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
