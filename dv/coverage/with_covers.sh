#!/usr/bin/env bash
# Prints the sources of a flattened file list with the cover modules of the test plan added.
# A list with RTL in it gets every RTL package, in the order of the large build's list, ahead
# of its own files, because the cover modules import packages that a unit list may not need.
set -euo pipefail
all=$1

grep -v '\.c$' "$all" | grep -v '^rtl/pkg/' | grep -v '\.sv$' || true
if grep -q '^rtl/pkg/dor_pkg\.sv$' "$all"; then
  bash dv/coverage/flatten.sh rtl/dor_large.f | grep '^rtl/pkg/'
  grep '\.sv$' "$all" | grep -v '^rtl/pkg/'
  bash dv/coverage/flatten.sh dv/coverage/cover/cover.f
else
  grep '\.sv$' "$all"
fi
