#!/usr/bin/env bash
# Runs every test target in parallel and prints the closing count.
set -u
: "${TESTS:?no tests listed}"
jobs=${JOBS:-$(nproc)}
results="$BUILD_DIR/results"
# Runs side by side take one core each (tools/tools.mk)
if [ "$jobs" -gt 1 ]; then
  export SIM_SHARED=1
fi
rm -rf "$results"
mkdir -p "$results"

# Reference runs that two or more of the tests read (the fault-free streams) are made first,
# each once. Tests that start side by side would otherwise each make their own copy. A reference
# run that fails here is tried again by each test that needs it, which then fails with its log.
# A coverage run skips this step, because its unit tests start before the top-level models are
# built and should not wait for them.
shared=
[ -z "${COV_STEP:-}" ] && shared=$(make -pq --no-print-directory 2> /dev/null |
  awk -v tests=" $TESTS " -v build="$BUILD_DIR/" '
    /^test-[^ :]+:( |$)/ {
      name = substr($1, 6, length($1) - 6)
      if (index(tests, " " name " ") == 0) next
      for (i = 2; i <= NF; i++) {
        if (index($i, build) == 1 && index($i, build "sw/") != 1) count[$i]++
      }
    }
    END { for (file in count) if (count[file] > 1) print file }' | sort)
# CPU time is user plus system time of a command's whole process tree, as bash's time keyword
# gives it for the children it waited for
TIMEFORMAT='%U %S'
export LC_NUMERIC=C
shared_cpu=0
if [ -n "$shared" ]; then
  { time make -k -s --no-print-directory -j "$jobs" $shared > "$results/shared.out" 2>&1 ||
    echo "note: a shared reference run failed, log $results/shared.out" >&3; } 3>&1 2> "$results/shared.cpu"
  shared_cpu=$(awk '{ printf "%.1f", $1 + $2 }' "$results/shared.cpu")
fi

run_one() {
  local name=$1
  local start=$SECONDS verdict=pass
  local TIMEFORMAT='%U %S'
  { time make -s --no-print-directory "test-$name" > "$results/$name.out" 2>&1 || verdict=fail; } \
    2> "$results/$name.cpu"
  echo "$verdict $((SECONDS - start)) $(awk '{ printf "%.1f", $1 + $2 }' "$results/$name.cpu")" \
    > "$results/$name.status"
}
export -f run_one
export results

printf '%s\n' $TESTS | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
unexpected=0
for name in $TESTS; do
  # A test that left no status (killed, or never started) counts as failed
  verdict=missing
  secs=-
  cpu=-
  [ -f "$results/$name.status" ] && read -r verdict secs cpu < "$results/$name.status"
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    printf 'PASS  %-40s %4ss %7s CPU s\n' "$name" "$secs" "$cpu"
  else
    failed=$((failed + 1))
    if [[ " $KNOWN_FAILURES " == *" $name "* ]]; then
      printf 'FAIL  %-40s %4ss %7s CPU s  (known issue)\n' "$name" "$secs" "$cpu"
    else
      unexpected=$((unexpected + 1))
      printf 'FAIL  %-40s %4ss %7s CPU s\n' "$name" "$secs" "$cpu"
      sed 's/^/      /' "$results/$name.out" | tail -n 15
    fi
  fi
done

# CPU time of the run: the shared reference runs and every test, in CPU seconds
cat "$results"/*.status 2> /dev/null |
  awk -v shared="$shared_cpu" '{ tests += $3; count++ }
    END { printf "CPU time: %.0f s, of which %.0f s in %d tests and %.0f s in shared reference runs\n",
      tests + shared, tests, count, shared }'
echo "$passed passed, $failed failed"
if [ "$unexpected" -ne 0 ]; then
  echo "$unexpected failures are not listed as known issues"
  exit 1
fi
