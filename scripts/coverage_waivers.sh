#!/usr/bin/env bash
# Turn the coverage waiver list into a Verilator configuration file
# Usage: coverage_waivers.sh WAIVERS > FILE.vlt
#
# Each waiver line is FILE LINES REASON, where FILE may be a glob and LINES
# is FIRST-LAST, or SYNTHESIS for every `ifndef SYNTHESIS part of the file.
# Lines that start with cover waive cover points and are read by the summary.
set -euo pipefail

echo '`verilator_config'
grep -vE '^[[:space:]]*(#|$|cover[[:space:]])' "$1" | while read -r pattern lines reason; do
  if [ -z "$reason" ]; then
    echo "waiver without a reason: $pattern $lines" >&2
    exit 1
  fi
  matched=0
  for file in $pattern; do
    [ -f "$file" ] || continue
    matched=1
    if [ "$lines" = SYNTHESIS ]; then
      awk -v file="$file" '
        /^[[:space:]]*`ifndef[[:space:]]+SYNTHESIS/ { start = NR; next }
        start && /^[[:space:]]*`(else|endif)/ {
          printf "coverage_off -file \"*%s\" -lines %d-%d\n", file, start, NR
          start = 0
        }' "$file"
    else
      echo "coverage_off -file \"*$file\" -lines $lines"
    fi
  done
  if [ $matched -eq 0 ]; then
    echo "waiver names no file: $pattern" >&2
    exit 1
  fi
done

# Only rtl/ counts, so the testbenches and macro models get no line or branch points, which
# would only make every build larger. Their cover groups stay. The gate-level testbenches are
# never built for coverage, and they share names with RTL files.
for file in $(find dv/top dv/unit dv/macros dv/bind -name '*.sv' -o -name '*.svh' | sort); do
  name=${file##*/}
  if [ -e "rtl/$name" ]; then
    echo "testbench file $file has the name of an RTL file" >&2
    exit 1
  fi
  echo "coverage_off -file \"*/$name\""
done
