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

run_one() {
  local name=$1
  local start=$SECONDS
  if make -s --no-print-directory "test-$name" > "$results/$name.out" 2>&1; then
    echo "pass $((SECONDS - start))" > "$results/$name.status"
  else
    echo "fail $((SECONDS - start))" > "$results/$name.status"
  fi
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
  [ -f "$results/$name.status" ] && read -r verdict secs < "$results/$name.status"
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    printf 'PASS  %-40s %4ss\n' "$name" "$secs"
  else
    failed=$((failed + 1))
    if [[ " $KNOWN_FAILURES " == *" $name "* ]]; then
      printf 'FAIL  %-40s %4ss  (known issue)\n' "$name" "$secs"
    else
      unexpected=$((unexpected + 1))
      printf 'FAIL  %-40s %4ss\n' "$name" "$secs"
      sed 's/^/      /' "$results/$name.out" | tail -n 15
    fi
  fi
done

echo "$passed passed, $failed failed"
if [ "$unexpected" -ne 0 ]; then
  echo "$unexpected failures are not listed as known issues"
  exit 1
fi
