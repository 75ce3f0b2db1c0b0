#!/usr/bin/env bash
# Draws planted-bug lines from the RTL once and appends them to mutants.tsv.
# Usage: draw.sh COUNT SEED [KIND]   (half the rows from control lines, half from datapath
# lines, or all of one KIND)
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:?count}
seed=${2:?seed}
table=dv/mutants/mutants.tsv
half=$((count / 2))

# Operators, tried in this order on a drawn line; the first that applies is used
old_ops=('==' '!=' '&&' '||' ' + ' ' - ' ' < ' ' >= ' ' > ' "1'b1" "1'b0" ' & ' ' | ' ' ^ ' '~')
new_ops=('!=' '==' '||' '&&' ' - ' ' + ' ' <= ' ' > ' ' >= ' "1'b0" "1'b1" ' | ' ' & ' ' | ' '')

candidates() {
  # Logic lines of the shipped RTL, without declarations, comments and assertion macros
  local file
  for file in rtl/{core,mem,epoch,recovery,bus,safety,sensor,actuator}/*.sv; do
    awk -v file="$file" '
      /`DOR_(ASSERT|COVER)/ { depth = 1; sub(/.*`DOR_(ASSERT|COVER)[A-Z_]*/, "") }
      depth > 0 {
        opened = gsub(/\(/, "(")
        closed = gsub(/\)/, ")")
        depth += opened - closed
        if (depth <= 1 && closed > 0 && $0 ~ /\)[[:space:]]*$/) depth = 0
        next
      }
      /^[[:space:]]*\/\// { next }
      { print file ":" FNR ":" $0 }
    ' "$file"
  done | grep -E "$1" |
    grep -vE 'assert|localparam|parameter|^\S+:[0-9]+:\s*(input|output|logic|typedef)' || true
}

control='(if \(|case|state|valid|ready|_en|enable|busy|stall|flush|done|\?)'
datapath='(assign|<=|=).*( \+ | - |\^| & | \| )'

pick() {
  local kind=$1 pattern=$2 n=$3 exclude=${4:-^$}
  candidates "$pattern" | grep -vE "$exclude" | shuf -n "$((n * 4))" --random-source=<(yes "$seed$kind") |
  while IFS= read -r row; do
    local file=${row%%:*} rest=${row#*:}
    local line=${rest%%:*} text=${rest#*:}
    for index in "${!old_ops[@]}"; do
      local old=${old_ops[$index]} new=${new_ops[$index]}
      if [[ "$text" == *"$old"* ]]; then
        local mutated=${text/"$old"/"$new"}
        printf '%s\t%s\t%s\t%s\t%s\n' "$kind" "$file" "$line" "$text" "$mutated"
        break
      fi
    done
  done | awk -F'\t' '!seen[$2 FS $3]++' | head -n "$n"
}

case "${3:-both}" in
  control) pick control "$control" "$count" ;;
  datapath) pick datapath "$datapath" "$count" "$control" ;;
  *)
    pick control "$control" "$half"
    pick datapath "$datapath" "$((count - half))" "$control"
    ;;
esac > build_draw.tmp

# Unit tests that must catch a planted bug in each file
test_for() {
  case "$1" in
    rtl/core/dor_alu.sv | rtl/core/dor_res_add*.sv | rtl/core/dor_res_logic_chk.sv | \
      rtl/core/dor_res_gen.sv | rtl/core/dor_res_check.sv) echo arith_alu,arith_add ;;
    rtl/core/dor_shifter.sv | rtl/core/dor_res_shift_chk.sv) echo arith_shift ;;
    rtl/core/dor_mul.sv | rtl/core/dor_res_mul_chk.sv) echo arith_mul ;;
    rtl/core/dor_div.sv | rtl/core/dor_res_div_chk.sv) echo arith_div ;;
    rtl/core/dor_rvc_expand.sv | rtl/core/dor_decode.sv) echo core_isa_rvc,core_isa_alu,core_traps ;;
    rtl/core/dor_csr.sv | rtl/core/dor_pmp.sv) echo core_system,core_irq,core_traps ;;
    rtl/core/*) echo core_stress_hazards,core_stress_mem,core_stress_system,core_inj_all ;;
    rtl/mem/*) echo tcm_random,tcm_race,tcm_scrub,tcm_secded ;;
    rtl/epoch/*) echo epoch_stress,epoch_mix,epoch_dr01_on,epoch_case3_rollback ;;
    rtl/recovery/dor_lockstep.sv) echo lockstep,lockstep_small ;;
    rtl/recovery/*) echo recovery ;;
    rtl/bus/dor_ahb_mgr.sv) echo ahb_random,ahb_timeout,ahb_pipeline ;;
    rtl/bus/dor_apb_sub.sv | rtl/bus/dor_regbus.sv) echo apb_random,apb_order,apb_reset ;;
    rtl/bus/dor_vic.sv) echo vic_priority,vic_edge_level,vic_ack,vic_mask ;;
    rtl/bus/dor_cycle_timer.sv) echo timer_count,timer_tick ;;
    rtl/bus/*) echo sys_regs,sys_rst_gen,sys_sync ;;
    rtl/safety/*) echo safety_ladder_rollback,safety_ladder_drain,safety_log_wrap,safety_wdog,safety_inject ;;
    rtl/sensor/*) echo sens_checks,sens_uart,sens_modes ;;
    rtl/actuator/*) echo act_limits,act_safe,act_pwm,act_check ;;
    *) echo - ;;
  esac
}

if [ ! -f "$table" ]; then
  echo "# Deliberate test bugs: each row is one planted fault, applied only to a copy of the tree by run.sh" > "$table"
  printf 'id\tkind\tfile\tline\told\tnew\ttest\n' >> "$table"
fi
start=$(($(awk -F'\t' '/^M/ { id = substr($1, 2) + 0; if (id > max) max = id } END { print max + 0 }' "$table") + 1))
n=$start
while IFS=$'\t' read -r kind file line old new; do
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$n" "$kind" "$file" "$line" "$old" "$new" \
    "$(test_for "$file")" >> "$table"
  n=$((n + 1))
done < build_draw.tmp
rm -f build_draw.tmp
echo "drew $((n - start)) rows into $table"
