#!/usr/bin/env bash
# One test of a coverage run: record the Verilator build it needs, or run it on that build.
# Arguments: plan|run FILELIST TOP SEED ARGS WORKDIR TARGET, as the test target passes them.
set -euo pipefail
step=$1
filelist=$2
top=$3
seed=$4
args=$5
workdir=$6
target=${7:-}
: "${COV_DIR:?}"

# Parameter overrides are built in, everything else is a plusarg of the run
params=()
plusargs=()
for arg in $args; do
  case $arg in
    -G*) params+=("$arg") ;;
    +*) plusargs+=("$arg") ;;
    *)
      echo "FAILED: the coverage run has no equivalent for option $arg of $top"
      exit 1
      ;;
  esac
done
key=$(echo "${filelist%.f} ${params[*]}" | sed -E 's/[^A-Za-z0-9]+/_/g; s/_$//')

case $step in
  plan)
    mkdir -p "$COV_DIR"
    printf '%s\t%s\t%s\t%s\n' "$key" "$filelist" "$top" "${params[*]}" >> "$COV_DIR/plan.txt"
    # The cycle limit orders the runs
    cycles=$(printf '%s\n' ${plusargs[@]+"${plusargs[@]}"} | sed -n 's/^+max_cycles=//p' | tail -n 1)
    case $target in
      test-*) printf '%s\t%s\n' "${target#test-}" "${cycles:-0}" >> "$COV_DIR/cycles.txt" ;;
    esac
    ;;
  run)
    # The builds may still be under way
    obj=$COV_DIR/obj/$key
    while [ ! -e "$obj/built" ] && [ ! -e "$obj/failed" ] && [ ! -e "$COV_DIR/builds.done" ]; do
      sleep 2
    done
    binary=$obj/V$top
    if [ ! -e "$obj/built" ] || [ ! -x "$binary" ]; then
      echo "FAILED: no coverage build $key for $top"
      exit 1
    fi
    mkdir -p "$workdir"
    echo "$key" > "$workdir/build.key"
    rc=0
    # Variables start at zero, except in the top-level testbench. There the TCMs and peripherals
    # are reset through the reset synchronizer, whose output would sit at zero from time zero
    # without ever falling, so four-state variables start at all ones instead.
    init=0
    [ "$top" = tb_dcls_top ] && init=1
    TIMEFORMAT='%U %S'
    { time timeout "${COV_TIMEOUT:-3600}" "$binary" "+verilator+rand+reset+$init" "+verilator+seed+$seed" \
      "+verilator+coverage+file+$workdir/coverage.dat" ${plusargs[@]+"${plusargs[@]}"} \
      > "$workdir/sim.log" 2>&1 || rc=$?; } 2> "$workdir/cpu.txt"
    if [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$workdir/sim.log"; then
      rm -f "$workdir/coverage.dat"
      tail -n 30 "$workdir/sim.log"
      echo "FAILED: $top seed $seed under Verilator (exit $rc), log $workdir/sim.log"
      exit 1
    fi
    ;;
  *)
    echo "FAILED: unknown coverage step $step"
    exit 1
    ;;
esac
