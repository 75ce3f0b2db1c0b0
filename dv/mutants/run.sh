#!/usr/bin/env bash
# Applies each planted bug of mutants.tsv to a copy of the tree and runs the tests named for it.
# Usage: run.sh [ID...]   (default: every row whose unit is listed in MUTANT_UNITS, or all)
# A row is killed when one of its tests fails. A copy that does not parse is no kill.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=$PWD/${BUILD_DIR:-build}/mutants
waived=" ${MUTANT_WAIVED:-} "
equivalent=" ${MUTANT_EQUIVALENT:-} "
units=" ${MUTANT_UNITS:-} "
jobs=${JOBS:-$(nproc)}
if [ "$jobs" -gt 1 ]; then
  export SIM_SHARED=1
fi
rm -rf "$work"
mkdir -p "$work"

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6
  local copy="$work/$id"
  mkdir -p "$copy"
  cp -r Makefile rtl dv sw tools syn formal "$copy"/

  # The recorded line, or the nearest line with the same text if edits have moved it
  local found
  found=$(awk -v want="$old" -v at="$line" '
    $0 == want { d = (FNR > at) ? FNR - at : at - FNR; if (best == "" || d < bestd) { best = FNR; bestd = d } }
    END { print best }' "$copy/$file")
  if [ -z "$found" ]; then
    echo "$id line-gone $file:$line" > "$copy/result"
    return
  fi
  python3 - "$copy/$file" "$found" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
rows = open(path).read().split('\n')
rows[line - 1] = new
open(path, 'w').write('\n'.join(rows))
PY
  if ! make -s -C "$copy" lint-mutant > "$copy/build.log" 2>&1; then
    echo "$id no-build $file:$found" > "$copy/result"
    return
  fi
  local test
  for test in ${tests//,/ }; do
    if ! make -s -C "$copy" "test-$test" BUILD_DIR="$copy/build" > "$copy/$test.log" 2>&1; then
      # A testbench that does not compile is no kill
      if grep -qE '^[^ ]+:[0-9]+: error:' "$copy/$test.log"; then
        echo "$id no-build $file:$found $test" > "$copy/result"
      else
        echo "$id killed $file:$found $test" > "$copy/result"
      fi
      return
    fi
  done
  echo "$id survived $file:$found $tests" > "$copy/result"
}
export -f run_row
export work

rows=()
while IFS=$'\t' read -r id kind file line old new tests; do
  case "$id" in M*) ;; *) continue ;; esac
  [ "$tests" = - ] && continue
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  unit=$(echo "$file" | cut -d/ -f2)
  if [ $# -eq 0 ] && [ -n "${MUTANT_UNITS:-}" ] && [[ "$units" != *" $unit "* ]]; then
    continue
  fi
  rows+=("$id" "$file" "$line" "$old" "$new" "$tests")
done < "$table"

for ((i = 0; i < ${#rows[@]}; i += 6)); do
  printf '%s\0' "${rows[@]:i:6}"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$@"' _

killed=0
survived=0
other=0
status=0
for result in "$work"/*/result; do
  [ -f "$result" ] || continue
  read -r id verdict place test < "$result"
  case "$verdict" in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [[ "$equivalent" == *" $id "* ]]; then
        verdict="equivalent"
      elif [[ "$waived" != *" $id "* ]]; then
        status=1
        verdict=SURVIVED
      else
        verdict="survived (waived)"
      fi
      ;;
    *) other=$((other + 1)) ;;
  esac
  printf '%-4s %-18s %-40s %s\n' "$id" "$verdict" "$place" "${test:-}"
done
echo "mutants: $killed killed, $survived survived (proved equivalent or waived ones included), $other not built or line gone"
exit $status
