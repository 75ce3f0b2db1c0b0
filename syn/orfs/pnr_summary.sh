#!/bin/sh
# Route, DRC and timing of every path group of one unit layout, failing on any fault:
# pnr_summary.sh WORK_HOME UNIT
set -e
status=0
work=$1
unit=$2
base=ihp-sg13g2/$unit/base
logs=$work/logs/$base
results=$work/results/$base
lib=$PDK_ROOT/ihp-sg13g2/libs.ref
flow_lib=$FLOW_HOME/platforms/ihp-sg13g2/lib

slow="$flow_lib/sg13g2_stdcell_slow_1p08V_125C.lib"
fast="$flow_lib/sg13g2_stdcell_fast_1p32V_m40C.lib"
for macro in RM_IHPSG13_1P_8192x32_c4 RM_IHPSG13_1P_4096x8_c3_bm_bist; do
  slow="$slow $lib/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib"
  fast="$fast $lib/sg13g2_sram/lib/${macro}_fast_1p32V_m55C.lib"
done

python3 - "$logs" "$results/6_final.def" <<'PY' || status=1
import json, re, sys
logs, def_file = sys.argv[1:3]
route = json.load(open(f"{logs}/5_2_route.json"))
final = json.load(open(f"{logs}/6_report.json"))
grt = json.load(open(f"{logs}/5_1_grt.json"))
print(f"instances {final['finish__design__instance__count__stdcell']}"
      f" (macros {final['finish__design__instance__count__macros']})")
print(f"cell area {final['finish__design__instance__area__stdcell']:.0f} um2,"
      f" core area {final['finish__design__core__area']:.0f} um2")

# Every net with two or more connections must carry wiring in the final DEF
text = open(def_file).read()
nets = text[text.index("\nNETS "):text.index("END NETS")]
connected = unrouted = 0
for statement in nets.split(";")[1:]:
    statement = statement.strip()
    if not statement.startswith("- "):
        continue
    if len(re.findall(r"\(\s*\S+\s+\S+\s*\)", statement.split("+")[0])) < 2:
        continue
    connected += 1
    unrouted += "+ ROUTED" not in statement
print(f"nets unrouted {unrouted} of {connected}")
print(f"router DRC violations {route['detailedroute__route__drc_errors']}")
print(f"antenna violations {route.get('detailedroute__antenna__violating__nets', 'n/a')}")
print(f"flow worst setup {final['finish__timing__setup__ws']:.3f}"
      f" hold {final['finish__timing__hold__ws']:.3f}")
sys.exit(1 if unrouted or route['detailedroute__route__drc_errors'] else 0)
PY
UNIT_RESULTS=$results UNIT_TOP=$unit SLOW_LIBS=$slow FAST_LIBS=$fast \
  UNIT_PATHS=$work/paths.rpt UNIT_PATHS_INTERNAL=$work/paths_internal.rpt \
  sta -no_init -no_splash -exit "$(dirname "$0")/corner_timing.tcl" > "$work/corners.log" 2>&1 ||
  { tail -n 20 "$work/corners.log"; echo "corner timing failed, see corners.log"; exit 1; }

# Worst slack of every path group at each corner. Each of the four sections must list the clock
# and the asynchronous group, and a line that reads as neither fails the summary.
awk -v required="clk asynchronous" '
  /^(slow|fast) (max|min)$/ { key = $1 " " ($2 == "max" ? "setup" : "hold"); sections++; next }
  key == "" || NF == 0 || /^Group +Slack$/ || /^-+$/ { next }
  $NF ~ /^-?[0-9]+(\.[0-9]+)?$/ {
    group = $0
    sub(/ +[^ ]+$/, "", group)
    print key " " group " slack " $NF
    seen[key "/" group] = 1
    if ($NF + 0 < 0) failed = failed " " key "/" group
    next
  }
  { print "unparsed timing line: " $0; unparsed++ }
  END {
    n = split(required, groups, " ")
    split("slow setup,slow hold,fast setup,fast hold", keys, ",")
    for (k = 1; k <= 4; k++)
      for (g = 1; g <= n; g++)
        if (!((keys[k] "/" groups[g]) in seen)) missing = missing " " keys[k] "/" groups[g]
    if (sections != 4 || unparsed || missing != "") {
      print "corner timing incomplete (sections " sections ", missing" missing "), see corners.log"
      exit 1
    }
    if (failed != "") {
      print "negative slack:" failed
      exit 1
    }
  }' "$work/corners.log" || status=1

for report in paths paths_internal; do
  echo "$report (start, end, cells, slow-corner setup slack):"
  awk '/^Startpoint:/ { start = $2; cells = 0 } /^Endpoint:/ { end = $2 }
       /\/(X|Y|Q|Q_N) \(/ { cells++ }
       /slack \(/ { print "  " start " " end " " cells " " $1 }' "$work/$report.rpt"
done
exit $status
