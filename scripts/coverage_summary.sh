#!/usr/bin/env bash
# Usage: coverage_summary.sh COVERAGE_DIR SOURCE_DIR [EXCLUSIONS [COVER_POINTS]]
# COVERAGE_GATE is the percentage of the line and of the branch points that must be hit, 90 unless set.
# An EXCLUSIONS line holds a file of the repository, optionally a line or FIRST-LAST range, and the reason.
# COVER_POINTS is the test plan's list of cover points, checked by cover_points.sh.
set -euo pipefail

self=$(readlink -f "$0")
repo=$(cd "$(dirname "$self")/.." && pwd -P)
dir=$1
sources=$(readlink -f "$2")
exclusions=${3:-/dev/null}
points=${4:-}
gate=${COVERAGE_GATE:-90}
problems=()

# runs
for model in "$dir"/models/*/; do
  [[ -d $model ]] || continue
  if [[ ! -x $model/obj/sim ]]; then
    problems+=("build of $(basename "$model") failed, log ${model}build.log")
  fi
done
for status in "$dir"/*/status; do
  [[ -f $status ]] || continue
  test_dir=$(dirname "$status")
  name=$(basename "$test_dir")
  if [[ $(cat "$status") == pass ]]; then
    [[ -f $test_dir/coverage.dat ]] || problems+=("$name passed but left no coverage.dat")
  elif [[ $(cat "$test_dir/xfail" 2>/dev/null) != 1 ]]; then
    problems+=("$name failed: $(cat "$test_dir/reason" 2>/dev/null)")
  fi
done

mapfile -t data < <(find "$dir" -name coverage.dat -not -path "$dir/merged/*" | sort)
if [[ ${#data[@]} -eq 0 ]]; then
  printf 'coverage failed: %s\n' "${problems[@]}" "no coverage data in $dir"
  exit 1
fi
[[ -f $exclusions ]] || { echo "missing exclusion file $exclusions"; exit 1; }

mkdir -p "$dir/merged"
verilator_coverage --write "$dir/merged/coverage.dat" "${data[@]}"
verilator_coverage --filter-type 'line|branch' --annotate "$dir/annotated" --annotate-points \
  "$dir/merged/coverage.dat" >/dev/null

# one row a file: path, line points hit and total, branch points hit and total, excluded points;
# a point is one source location, hit if any instance in any test hit it
find "$sources" -name '*.sv' | sort >"$dir/merged/sources.txt"
awk -v root="$repo/" -v sources="$sources/" -v table="$dir/merged/table.txt" '
  FILENAME == ARGV[1] {
    sub(/[[:space:]]*#.*/, "")
    if (NF == 0) next
    if (NF < 2) { print "exclusion without a reason: " $0; bad = 1; next }
    file = ($1 ~ /^\//) ? $1 : root $1
    n_ex++; ex_file[n_ex] = file; ex_text[n_ex] = $1 " " $2
    if ($2 ~ /^[0-9]+(-[0-9]+)?$/) {
      if (NF < 3) { print "exclusion without a reason: " $0; bad = 1; next }
      split($2, range, "-"); ex_first[n_ex] = range[1]; ex_last[n_ex] = (2 in range) ? range[2] : range[1]
    } else {
      ex_first[n_ex] = 0; ex_last[n_ex] = 0; whole[file] = 1
    }
    next
  }
  FILENAME == ARGV[2] { listed[$0] = 1; next }
  /^C / {
    start = index($0, "\047"); stop = match($0, /\047 [0-9]+$/)
    count = substr($0, stop + 2) + 0
    n = split(substr($0, start + 1, stop - start - 1), pairs, "\001")
    delete key
    for (i = 1; i <= n; i++) { split(pairs[i], kv, "\002"); key[kv[1]] = kv[2] }
    file = key["f"]
    if (index(file, sources) != 1) next
    seen[file] = 1
    if (key["t"] != "line" && key["t"] != "branch") next
    point = file SUBSEP key["l"] SUBSEP key["n"] SUBSEP key["t"] SUBSEP key["o"]
    kind[point] = key["t"]; where[point] = file; at[point] = key["l"] + 0
    if (count > 0) hit[point] = 1
  }
  END {
    for (point in kind) {
      file = where[point]; excluded = file in whole
      for (e = 1; e <= n_ex; e++) {
        if (ex_file[e] == file && ex_first[e] > 0 && at[point] >= ex_first[e] && at[point] <= ex_last[e]) {
          excluded = 1; used[e] = 1
        }
      }
      if (file in whole) whole_points[file]++
      if (excluded) { skipped[file]++; continue }
      total[file, kind[point]]++
      if (point in hit) got[file, kind[point]]++
    }
    for (e = 1; e <= n_ex; e++) {
      if (!(ex_file[e] in listed)) { print "exclusion of a file not in the sources: " ex_text[e]; bad = 1 }
      else if (ex_first[e] > 0 && !used[e]) { print "exclusion matches no point: " ex_text[e]; bad = 1 }
    }
    for (file in whole_points) { print "whole-file exclusion of a file with points: " substr(file, length(root) + 1); bad = 1 }
    for (file in listed) {
      state = (file in seen) ? "data" : "none"
      if (file in whole) state = "excluded"
      printf "%s %s %d %d %d %d %d\n", file, state, got[file, "line"], total[file, "line"],
        got[file, "branch"], total[file, "branch"], skipped[file] > table
    }
    exit bad
  }
' "$exclusions" "$dir/merged/sources.txt" "$dir/merged/coverage.dat" || problems+=("exclusion file $exclusions")

sort -o "$dir/merged/table.txt" "$dir/merged/table.txt"
awk -v sources="$sources/" -v gate="$gate" '
  function figure(h, t) { return t ? sprintf("%5.1f%% %6d/%-6d", 100 * h / t, h, t) : sprintf("%6s %6d/%-6d", "-", h, t) }
  BEGIN { printf "%-28s %21s %21s %9s\n", "file", "lines", "branches", "excluded" }
  {
    name = substr($1, length(sources) + 1)
    if ($2 == "none") { printf "%-28s %21s\n", name, "no data"; missing = missing " " name; next }
    note = ($2 == "excluded") ? "file" : ($7 > 0 ? $7 : "")
    printf "%-28s %21s %21s %9s\n", name, figure($3, $4), figure($5, $6), note
    if ($2 == "excluded") next
    line_hit += $3; line_total += $4; branch_hit += $5; branch_total += $6
  }
  END {
    printf "%-28s %21s %21s\n", "total", figure(line_hit, line_total), figure(branch_hit, branch_total)
    if (missing != "") { print "no coverage data for" missing; bad = 1 }
    if (line_total == 0 || 100 * line_hit < gate * line_total) { print "line coverage under " gate "%"; bad = 1 }
    if (branch_total == 0 || 100 * branch_hit < gate * branch_total) { print "branch coverage under " gate "%"; bad = 1 }
    exit bad
  }
' "$dir/merged/table.txt" | tee "$dir/summary.txt" || problems+=("figures")

if [[ -n $points ]]; then
  "$repo/scripts/cover_points.sh" "$dir" "$points" | tee -a "$dir/summary.txt" || problems+=("cover points")
fi

if [[ ${#problems[@]} -gt 0 ]]; then
  printf 'coverage failed: %s\n' "${problems[@]}" | tee -a "$dir/summary.txt"
  exit 1
fi
echo "coverage passed, gate ${gate}%" | tee -a "$dir/summary.txt"
