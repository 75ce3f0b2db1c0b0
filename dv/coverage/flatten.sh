#!/usr/bin/env bash
# Prints a file list with its nested -f lists expanded in place, one entry a line
set -euo pipefail

expand() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo $line)
    case $line in
      '') ;;
      -f\ *) expand "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

expand "$1"
