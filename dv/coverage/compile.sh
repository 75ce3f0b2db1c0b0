#!/usr/bin/env bash
# Compiles a Verilator model in its own folder.
# Arguments: OBJDIR PREFIX JOBS
set -euo pipefail
obj=$1
prefix=$2
jobs=$3

# Model code at -O1, run-once code at -O0. The testbenches' timed processes become coroutines
# of tens of thousands of lines, which take six minutes at -O1 and half a minute at -O0. A file
# of them goes to the -O0 list unless it also holds part of the model's evaluation, because
# they wait on the clock most of the time.
list() {
  sed -n "/^$1 +=/,/^\$/p" "$obj/${prefix}_classes.mk" | sed '1d; s/\\//' | xargs
}
fast=()
slow=($(list VM_CLASSES_SLOW))
for class in $(list VM_CLASSES_FAST); do
  if grep -q '^VlCoroutine .*{$' "$obj/$class.cpp" &&
    ! grep -q '^void .*___\(act\|nba\|ico\)_.*{$' "$obj/$class.cpp"; then
    slow+=("$class")
  else
    fast+=("$class")
  fi
done

cache=()
command -v ccache > /dev/null && cache=(OBJCACHE=ccache)
make -C "$obj" -f "$prefix.mk" -j "$jobs" ${cache[@]+"${cache[@]}"} OPT_FAST=-O1 OPT_SLOW=-O0 \
  VM_CLASSES_FAST="${fast[*]}" VM_CLASSES_SLOW="${slow[*]}" "$prefix"
