#!/usr/bin/env bash
# Applies each planted bug of mutants.tsv to a copy of the tree and runs the test named for it.
# Usage: run.sh [ID...]   (default: every row whose test column names a test)
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${BUILD_DIR:-build}/mutants
waived=" ${MUTANT_WAIVED:-} "
mkdir -p "$work"

killed=0
survived=0
nobuild=0
status=0
while IFS=$'\t' read -r id kind file line old new test; do
  [ "$id" = id ] && continue
  [ "$test" = - ] && continue
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv sw tools "$copy"/ 2>/dev/null
  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$current" != "$old" ]; then
    echo "$id  line gone  $file:$line"
    nobuild=$((nobuild + 1))
    continue
  fi
  python3 - "$copy/$file" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
rows = open(path).read().split('\n')
rows[line - 1] = new
open(path, 'w').write('\n'.join(rows))
PY
  if ! make -s -C "$copy" "lint-mutant" > "$copy/build.log" 2>&1; then
    echo "$id  no build  $file:$line"
    nobuild=$((nobuild + 1))
    continue
  fi
  if make -s -C "$copy" "test-$test" BUILD_DIR="$PWD/$copy/build" > "$copy/test.log" 2>&1; then
    if [[ "$waived" == *" $id "* ]]; then
      echo "$id  survived (waived)  $file:$line  $test"
    else
      echo "$id  SURVIVED  $file:$line  $test"
      status=1
    fi
    survived=$((survived + 1))
  else
    echo "$id  killed  $file:$line  $test"
    killed=$((killed + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $nobuild not built"
exit $status
