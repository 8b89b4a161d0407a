#!/usr/bin/env bash
# Line and branch coverage of each RTL file from merged Verilator coverage data
# Usage: rtl_coverage.sh MERGED_DAT EXCLUSIONS OUT_DIR TARGET RTL_FILE...
set -euo pipefail

merged=$1
exclusions=$2
out=$3
target=$4
shift 4

mkdir -p "$out/files"
header=$(head -n 1 "$merged")

# Every exclusion names a file, or a line of it, and gives its reason
if awk '!/^[[:space:]]*(#|$)/ && !($1 ~ /^rtl\/[^:]+\.v(:[0-9]+)?$/ && NF >= 2) { bad = 1; print "exclusion without a reason or a line: " $0 > "/dev/stderr" }
        END { exit bad }' "$exclusions"; then :; else exit 2; fi

# Points of one file, without the excluded lines
points_of() {
  awk -v file="$1" '
    BEGIN { sep = sprintf("\001"); key = sprintf("\002") }
    FNR == NR {
      if ($0 !~ /^[[:space:]]*(#|$)/) { split($1, at, ":"); skip[at[1] sep "l" key at[2]] = 1 }
      next
    }
    index($0, sep "f" key file sep) {
      line = $0
      sub(".*" sep "l" key, "", line)
      sub(sep ".*", "", line)
      if (!((file sep "l" key line) in skip)) print
    }' "$exclusions" "$merged"
}

# Covered and total points of a kind, from the summary of the data
count_of() {
  awk -v kind="$2" '$1 == kind { sub(/.*\(/, ""); sub(/\).*/, ""); gsub(/ /, ""); print }' "$1"
}

percent() {
  awk -v pair="$1" 'BEGIN { split(pair, n, "/"); if (n[2] == 0) print "-"; else printf "%.1f%%\n", 100 * n[1] / n[2] }'
}

: > "$out/all.points"
unmeasured=0
printf '%-28s %18s %18s\n' "file" "lines" "branches" | tee "$out/report.txt"
for file in "$@"; do
  name=$(basename "$file" .v)
  points_of "$file" > "$out/files/$name.points"
  cat "$out/files/$name.points" >> "$out/all.points"
  { echo "$header"; cat "$out/files/$name.points"; } > "$out/files/$name.dat"
  verilator_coverage "$out/files/$name.dat" > "$out/files/$name.summary" 2>&1
  lines=$(count_of "$out/files/$name.summary" line)
  branches=$(count_of "$out/files/$name.summary" branch)
  printf '%-28s %9s %8s %9s %8s\n' "$file" "${lines:-0/0}" "$(percent "${lines:-0/0}")" \
    "${branches:-0/0}" "$(percent "${branches:-0/0}")" | tee -a "$out/report.txt"

  # A file that no run compiled counts as not covered, unless it is excluded whole
  if [ "${lines:-0/0}" = "0/0" ] && [ "${branches:-0/0}" = "0/0" ] &&
    ! awk -v file="$file" '$1 == file { found = 1 } END { exit !found }' "$exclusions"; then
    echo "  no coverage data for $file" | tee -a "$out/report.txt"
    unmeasured=1
  fi
done

# Total over the listed files
{ echo "$header"; cat "$out/all.points"; } > "$out/rtl.dat"
verilator_coverage "$out/rtl.dat" > "$out/rtl.summary" 2>&1
lines=$(count_of "$out/rtl.summary" line)
branches=$(count_of "$out/rtl.summary" branch)
printf '%-28s %9s %8s %9s %8s\n' "total" "${lines:-0/0}" "$(percent "${lines:-0/0}")" \
  "${branches:-0/0}" "$(percent "${branches:-0/0}")" | tee -a "$out/report.txt"

# Both figures must reach the target
[ "$unmeasured" = 0 ] || exit 1
for pair in "${lines:-0/0}" "${branches:-0/0}"; do
  awk -v pair="$pair" -v target="$target" \
    'BEGIN { split(pair, n, "/"); exit !(n[2] > 0 && 100 * n[1] >= target * n[2]) }' || exit 1
done
