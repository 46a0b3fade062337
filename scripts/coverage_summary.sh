#!/usr/bin/env bash
# Line, branch and cover point figures from merged Verilator counts, and the verdict of every run
# Usage: coverage_summary.sh MERGED.dat RUN_DIR KNOWN_FAILURES WAIVERS RUN...
#
# A line or branch point is taken once across every instance and parameter set of its module,
# and is hit when any of them hit it. Only files in rtl/ count, so testbenches and macro models
# stay out. A cover point is one bin of a testbench covergroup, by its covergroup path. The
# summary fails when lines or branches are under LIMIT percent, when a cover point is never hit
# and not waived, when there is no cover point at all, or when a run failed and is not a known
# failure.
set -euo pipefail
counts=$1
run_dir=$2
known_file=$3
waivers=$4
shift 4
limit=90
status=0

modules=$(ls rtl/*.sv | grep -v '_pkg\.sv$' | sed 's#.*/##' | tr '\n' ' ')
cover_waivers=$(awk '$1 == "cover" && NF >= 3 { print $2 }' "$waivers" | tr '\n' ' ')

awk -v modules="$modules" -v limit=$limit -v waived="$cover_waivers" -v waiver_file="$waivers" '
  BEGIN { FS = "\001" }
  /^C / {
    count = $NF
    sub(/^.*'"'"' /, "", count)
    file = ""; line = ""; column = ""; type = ""; comment = ""; name = ""
    for (i = 2; i <= NF; i++) {
      split($i, pair, "\002")
      if (pair[1] == "f") file = pair[2]
      else if (pair[1] == "l") line = pair[2]
      else if (pair[1] == "n") column = pair[2]
      else if (pair[1] == "t") type = pair[2]
      else if (pair[1] == "o") comment = pair[2]
      else if (pair[1] == "h") name = pair[2]
    }
    sub(/'"'"'.*$/, "", name)
    if (type == "covergroup") {
      if (!(name in cover)) { cover[name] = 0; order_cover[++covers] = name }
      cover[name] += count
      next
    }
    if (type != "line" && type != "branch") next
    if (file !~ /(^|\/)rtl\/[^\/]+$/) next
    sub(/^.*\//, "", file)
    key = file SUBSEP line SUBSEP column SUBSEP type SUBSEP comment
    if (!(key in hit)) { hit[key] = 0; total[file, type]++; files[file] = 1 }
    if (count + 0 > 0 && !hit[key]) { hit[key] = 1; covered[file, type]++ }
  }
  function cell(h, t) {
    return t ? sprintf("%6d / %-6d %5.1f%%", h, t, 100 * h / t) : sprintf("%6s   %-6s %6s", "-", "", "-")
  }
  function waiver_of(point,    i, patterns, n) {
    n = split(waived, patterns, " ")
    for (i = 1; i <= n; i++) if (index(point, patterns[i]) == 1) return patterns[i]
    return ""
  }
  END {
    printf "%-24s %-22s %-22s\n", "RTL file", "lines", "branches"
    for (file in files) {
      order[++n] = file
      for (i = n; i > 1 && order[i - 1] > order[i]; i--) {
        swap = order[i]; order[i] = order[i - 1]; order[i - 1] = swap
      }
    }
    for (i = 1; i <= n; i++) {
      file = order[i]
      printf "%-24s %-22s %-22s\n", file, cell(covered[file, "line"], total[file, "line"]), \
        cell(covered[file, "branch"], total[file, "branch"])
      line_hit += covered[file, "line"]; line_total += total[file, "line"]
      branch_hit += covered[file, "branch"]; branch_total += total[file, "branch"]
    }
    printf "%-24s %-22s %-22s\n", "total", cell(line_hit, line_total), cell(branch_hit, branch_total)
    failed = 0
    if (!line_total || 100 * line_hit < limit * line_total) {
      printf "FAIL line coverage under %d%%\n", limit; failed = 1
    }
    if (!branch_total || 100 * branch_hit < limit * branch_total) {
      printf "FAIL branch coverage under %d%%\n", limit; failed = 1
    }
    split(modules, list, " ")
    for (i in list) if (!(list[i] in files)) missing = missing " " list[i]
    if (missing != "") printf "RTL files with no point in any run:%s\n", missing

    printf "\n%-60s %8s  %s\n", "cover point", "count", "waiver"
    for (i = 1; i <= covers; i++) {
      point = order_cover[i]
      pattern = waiver_of(point)
      printf "%-60s %8d  %s\n", point, cover[point], pattern != "" ? "waived (" pattern ")" : ""
      if (cover[point] > 0) hits++
      else if (pattern != "") waived_count++
      else unhit++
    }
    printf "cover points: %d of %d hit, %d waived, %d missed\n", hits, covers, waived_count, unhit
    if (!covers) { printf "FAIL no cover points in the counts\n"; failed = 1 }
    if (unhit) { printf "FAIL %d cover points never hit and not waived\n", unhit; failed = 1 }
    exit failed
  }' "$counts" || status=1

declare -A known
if [ -f "$known_file" ]; then
  while read -r name reason; do
    case $name in '' | '#'*) continue ;; esac
    known[$name]=${reason:-no reason given}
  done < "$known_file"
fi

echo
for run in "$@"; do
  verdict=$(cat "$run_dir/$run.result" 2> /dev/null || echo 'fail (no result)')
  if [ "$verdict" = pass ]; then
    note=
  elif [ -n "${known[$run]+set}" ]; then
    note="known failure, counts left out"
  else
    note="counts left out"
    status=1
  fi
  printf '%-32s %-36s %s\n' "$run" "$verdict" "$note"
done
[ $status -eq 0 ] || echo "FAIL coverage, see above"
exit $status
