#!/usr/bin/env bash
# Builds every testbench under Verilator with coverage, runs the tests, merges and reports.
# Arguments: the test names. COV_DIR is the output folder.
set -uo pipefail
: "${COV_DIR:?}"
jobs=${JOBS:-$(nproc)}
export COV_DIR
# COV_KEEP=1 keeps the builds of an earlier run, and each is made again only when one of its
# sources is newer
if [ "${COV_KEEP:-0}" = 1 ]; then
  find "$COV_DIR" -mindepth 1 -maxdepth 1 ! -name obj -exec rm -rf {} +
else
  rm -rf "$COV_DIR"
fi
mkdir -p "$COV_DIR/obj"
rm -f "$COV_DIR"/obj/*/built "$COV_DIR"/obj/*/failed
failed=0

# Plan: every test target records its build without running. One make builds the programs
# that several tests share, so no two tests write the same image at once.
if ! BUILD_DIR="$COV_DIR/tests" COV_STEP=plan \
  make -k -s --no-print-directory -j "$jobs" $(printf 'test-%s ' "$@") > "$COV_DIR/plan.log" 2>&1; then
  cat "$COV_DIR/plan.log"
  echo "FAILED: coverage plan"
  exit 1
fi

# Builds
vl_root=$(verilator --getenv VERILATOR_ROOT)
# ccache keeps its files in the build folder, beside the coverage output, because CI runs with an
# empty home folder. Verilator's run-time library is then compiled once for all builds.
export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$COV_DIR/../ccache")}
export CCACHE_BASEDIR=$PWD CCACHE_NOHASHDIR=1
# The two top-level models build side by side and share the cores between them
vl_jobs=${VL_JOBS:-$(((jobs + 1) / 2))}
# The C sources of a file list (the reference model and its DPI-C layer) are compiled as C and
# linked into the model, because Verilator would compile them as C++
compile_c() {
  local obj=$1 source object
  : > "$obj/objects.txt"
  for source in $(grep '\.c$' "$obj/all.f"); do
    object=$(realpath -m "$obj/$(basename "$source" .c).o")
    ${CC:-cc} -std=c99 -O2 -I"$vl_root/include/vltstd" -c -o "$object" "$source" || return 1
    echo "$object" >> "$obj/objects.txt"
  done
}

# Line and branch points are counted in the RTL only, so the testbench folders get none. That
# leaves the testbenches' coroutines smaller to compile and cheaper to run.
testbench_off() {
  echo '`verilator_config'
  grep -v '^[-+]' "$1" | grep -v '^rtl/' | grep -v '^dv/coverage/' | xargs -r -n 1 dirname |
    sort -u | sed 's|.*|coverage_off -file "&/*"|'
}

build_one() {
  local key=$1 filelist=$2 top=$3 params=$4
  local obj=$COV_DIR/obj/$key
  local start=$SECONDS
  # A source is compared with the start of the build that read it, because it may have changed
  # while that build compiled
  if [ "${COV_KEEP:-0}" = 1 ] && [ -x "$obj/V$top" ] && [ -f "$obj/all.f" ] && [ -f "$obj/started" ] &&
    [ -z "$(find $(grep -v '^[-+]' "$obj/all.f") $(sed -n 's/^-I//p' "$obj/all.f") dv/coverage/cover \
      -newer "$obj/started" 2> /dev/null)" ]; then
    echo "kept $key"
    touch "$obj/built"
    return 0
  fi
  rm -rf "$obj"
  mkdir -p "$obj"
  touch "$obj/started"
  local TIMEFORMAT='cpu %U %S'
  { time {
    bash dv/coverage/flatten.sh "$filelist" > "$obj/all.f" &&
      bash dv/coverage/with_covers.sh "$obj/all.f" > "$obj/sources.f" &&
      testbench_off "$obj/sources.f" > "$obj/testbench.vlt" &&
      compile_c "$obj" &&
      # Warnings do not stop the build: lint runs on the RTL with -Wall elsewhere, and the
      # testbenches write design registers from outside to plant faults (MULTIDRIVEN).
      verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
        --timescale 1ns/1ps -Wno-fatal -j "$vl_jobs" --output-groups 0 \
        --Mdir "$obj" "$obj/testbench.vlt" -f "$obj/sources.f" --top-module "$top" $params \
        $(cat "$obj/objects.txt") -o "V$top" &&
      bash dv/coverage/compile.sh "$obj" "V$top" "$vl_jobs"
  }; } > "$obj/build.log" 2>&1
  local rc=$?
  if [ $rc -ne 0 ]; then
    touch "$obj/failed"
    grep -m 20 -E '%Error|error:' "$obj/build.log"
    echo "FAILED: coverage build $key, log $obj/build.log"
    return 1
  fi
  touch "$obj/built"
  echo "built $key in $((SECONDS - start)) s, $(awk '/^cpu /{ cpu = $2 + $3 } END { printf "%d", cpu }' \
    "$obj/build.log") CPU s"
}
export -f build_one compile_c testbench_off
export vl_root vl_jobs

# Verilator's run-time library is the same for every build. Compiled once into the cache here,
# it is taken from there by each build instead of being compiled again about 25 times.
if command -v ccache > /dev/null; then
  runtime=$COV_DIR/obj/runtime
  mkdir -p "$runtime"
  printf 'module cov_runtime;\n  initial #1 $finish;\nendmodule\n' > "$runtime/cov_runtime.sv"
  verilator --cc --exe --main --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps \
    --Mdir "$runtime" "$runtime/cov_runtime.sv" > "$runtime/build.log" 2>&1 &&
    make -C "$runtime" -f Vcov_runtime.mk -j "$jobs" OBJCACHE=ccache verilated.o verilated_cov.o \
      verilated_covergroup.o verilated_threads.o verilated_timing.o >> "$runtime/build.log" 2>&1 ||
    echo "note: the run-time library was not cached first, log $runtime/build.log"
fi

# The top-level builds take longest, so they start first. The runs start at the same time,
# and each waits for its own build or for the end of all builds. On two cores the unit builds
# queue behind the top-level ones for as long as the suite runs beside them, so a run has no
# time limit of its own for the wait.
sort -u "$COV_DIR/plan.txt" |
  awk -F'\t' '{ print ($3 == "tb_dcls_top" ? 0 : $3 == "tb_core" ? 1 : 2) "\t" $0 }' |
  sort -s -k1,1n | cut -f2- > "$COV_DIR/builds.txt"
{
  tr '\t' '\n' < "$COV_DIR/builds.txt" |
    xargs -d '\n' -n 4 -P "$jobs" bash -c 'build_one "$@"' _ > "$COV_DIR/builds.log" 2>&1
  status=$?
  touch "$COV_DIR/builds.done"
  exit $status
} &
builder=$!

# Runs: the same targets, seeds and arguments as the test suite. The unit tests go first, because
# their builds are done long before the top-level ones, and then the top-level tests, the longest
# (by their cycle limit) first.
run_start=$SECONDS
touch "$COV_DIR/cycles.txt"
ordered=$(printf '%s\n' "$@" | LC_ALL=C sort |
  LC_ALL=C join -t $'\t' -a 1 - <(LC_ALL=C sort -u "$COV_DIR/cycles.txt") |
  awk -F'\t' '{ print (/^top_/ ? 1 : 0) "\t" ($2 == "" ? 0 : $2) "\t" $1 }' |
  sort -s -k1,1n -k2,2nr | cut -f3)
if ! TESTS="$ordered" KNOWN_FAILURES="" BUILD_DIR="$COV_DIR/tests" COV_STEP=run JOBS="$jobs" \
  bash dv/run_tests.sh > "$COV_DIR/runs.txt" 2>&1; then
  failed=1
fi
run_time=$((SECONDS - run_start))
wait $builder || failed=1
cat "$COV_DIR/builds.log" "$COV_DIR/runs.txt"

# Time of the builds and runs
{
  echo "Test pass: $run_time s from the start of the builds"
  find "$COV_DIR/tests" -name cpu.txt | while read -r cpu; do
    printf '%s %s\n' "$(awk '{ printf "%.1f", $1 + $2 }' "$cpu")" "$(dirname "${cpu#"$COV_DIR/tests/"}")"
  done | sort -rn > "$COV_DIR/cpu.txt"
  awk '{ total += $1 } END { printf "CPU time of the runs: %d s in %d runs\n", total, NR }' "$COV_DIR/cpu.txt"
  awk '/^built / { total += $(NF - 2); count++ } END { printf "CPU time of the builds: %d s in %d builds\n", total, count }' \
    "$COV_DIR/builds.log"
  echo "Slowest runs (CPU s):"
  head -n 10 "$COV_DIR/cpu.txt" | sed 's/^/  /'
} > "$COV_DIR/times.txt"

# Merge: all tests, and apart the top-level tests of each build and the unit tests
mapfile -t data < <(find "$COV_DIR/tests" -name coverage.dat | sort)
if [ ${#data[@]} -eq 0 ]; then
  echo "FAILED: no coverage data"
  exit 1
fi
large=()
small=()
unit=()
for dat in "${data[@]}"; do
  key=$(cat "$(dirname "$dat")/build.key" 2> /dev/null) || {
    echo "FAILED: no build key beside $dat"
    exit 1
  }
  case $key in
    dv_top_tb_large*) large+=("$dat") ;;
    dv_top_tb_small*) small+=("$dat") ;;
    *) unit+=("$dat") ;;
  esac
done
merge() {
  local name=$1
  shift
  verilator_coverage --write "$COV_DIR/$name.dat" "$@" &&
    verilator_coverage --write-info "$COV_DIR/$name.info" "$COV_DIR/$name.dat"
}
merge merged "${data[@]}" || failed=1
verilator_coverage --annotate "$COV_DIR/annotated" --annotate-min 1 "$COV_DIR/merged.dat" \
  > /dev/null || failed=1
find "$COV_DIR/annotated" -type f ! -name 'dor_*' -delete 2> /dev/null
if [ ${#unit[@]} -gt 0 ]; then
  merge unit "${unit[@]}" || failed=1
else
  : > "$COV_DIR/unit.info"
fi

# Reports: line and branch coverage of each build, then the cover points
: > "$COV_DIR/report.txt"
for build in large small; do
  if [ "$build" = large ]; then
    runs=(${large[@]+"${large[@]}"})
  else
    runs=(${small[@]+"${small[@]}"})
  fi
  if [ ${#runs[@]} -eq 0 ]; then
    echo "FAILED: no top-level test of the $build build passed, so it has no coverage" |
      tee -a "$COV_DIR/report.txt"
    failed=1
    continue
  fi
  merge "$build" "${runs[@]}" || failed=1
  awk -v build="$build" -f dv/coverage/report.awk dv/coverage/exclusions.txt \
    "$COV_DIR/$build.info" "$COV_DIR/unit.info" > "$COV_DIR/report_$build.txt" || failed=1
  cat "$COV_DIR/report_$build.txt" >> "$COV_DIR/report.txt"
  echo >> "$COV_DIR/report.txt"
done
awk -f dv/coverage/covers.awk dv/coverage/cover/points.txt "$COV_DIR/merged.dat" \
  >> "$COV_DIR/report.txt" || failed=1
cat "$COV_DIR/report.txt" "$COV_DIR/times.txt"
grep -h '^Target' "$COV_DIR"/report_*.txt 2> /dev/null
echo "coverage run took $SECONDS s"

if [ $failed -ne 0 ]; then
  echo "FAILED: coverage (a build or test failed, a build is under 90 %, or a cover point of the test plan was not hit)"
  exit 1
fi
echo "coverage target met"
