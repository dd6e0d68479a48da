#!/usr/bin/env bash
# Usage: cover_points.sh COVERAGE_DIR POINT_LIST
# POINT_LIST has a header row, then one point a row: name|plan item|test that hits it, or
# "excluded:" and the reason. Reads COVERAGE_DIR/merged/coverage.dat and each test's coverage.dat.
set -euo pipefail

dir=$1
list=$2
source_file=dv/tb/ff_tb_cover.sv

[[ -f $list ]] || { echo "missing cover point list $list"; exit 1; }
[[ -f $dir/merged/coverage.dat ]] || { echo "no merged coverage data in $dir"; exit 1; }

mapfile -t data < <(find "$dir" -mindepth 2 -maxdepth 2 -name coverage.dat -not -path "$dir/merged/*" | sort)

awk -v source_file="$source_file" -v merged="$dir/merged/coverage.dat" '
  function trim(s) { sub(/^[[:space:]]+/, "", s); sub(/[[:space:]]+$/, "", s); return s }
  function point_of(line,    start, stop, n, pairs, kv, i, key) {
    start = index(line, "\047"); stop = match(line, /\047 [0-9]+$/)
    count = substr(line, stop + 2) + 0
    n = split(substr(line, start + 1, stop - start - 1), pairs, "\001")
    delete key
    for (i = 1; i <= n; i++) { split(pairs[i], kv, "\002"); key[kv[1]] = kv[2] }
    if (key["t"] != "user" && key["t"] != "covergroup") return ""
    if (substr(key["f"], length(key["f"]) - length(source_file) + 1) != source_file) return ""
    return key["h"]
  }
  FNR == 1 { file_index++ }
  file_index == 1 {
    if ($0 ~ /^[[:space:]]*$/) next
    if (!header_seen) { header_seen = 1; next }
    if (split($0, field, "|") != 3) { print "unparsed line " FNR " of the point list: " $0; bad = 1; next }
    name = trim(field[1]); test = trim(field[3])
    if (name in planned) { print "point listed twice: " name; bad = 1; next }
    planned[name] = 1; order[++points] = name
    if (test ~ /^excluded:/) {
      excluded[name] = 1
      if (trim(substr(test, 10)) == "") { print "exclusion without a reason: " name; bad = 1 }
    } else if (test == "") {
      print "no test named for " name; bad = 1
    } else named[name] = test
    next
  }
  FILENAME == merged {
    if (!/^C /) next
    name = point_of($0)
    if (name == "") next
    present[name] = 1; hits[name] += count
    next
  }
  /^C / {
    name = point_of($0)
    if (name == "" || count == 0) next
    test = FILENAME; sub(/\/coverage\.dat$/, "", test); sub(/.*\//, "", test)
    if (!((name, test) in hit_by)) { hit_by[name, test] = 1; tests[name]++ }
    ran[test] = 1
    next
  }
  {
    test = FILENAME; sub(/\/coverage\.dat$/, "", test); sub(/.*\//, "", test)
    ran[test] = 1
  }
  END {
    printf "%-52s %9s %6s  %s\n", "cover point", "hits", "tests", "state"
    for (i = 1; i <= points; i++) {
      name = order[i]; state = ""
      if (!(name in present)) { state = "no data"; bad = 1 }
      else if (name in excluded) {
        state = "excluded"
        if (hits[name] > 0) { state = "excluded but hit"; bad = 1 }
      } else if (hits[name] == 0) { state = "not hit"; bad = 1 }
      else {
        covered++
        if (!(named[name] in ran)) { state = "named test " named[name] " has no data"; bad = 1 }
        else if (!((name, named[name]) in hit_by)) { state = "not hit by " named[name]; bad = 1 }
        else state = "hit"
      }
      if (name in excluded) skipped++
      printf "%-52s %9d %6d  %s\n", name, hits[name], tests[name], state
    }
    for (name in present) {
      if (!(name in planned)) { print "cover point not in the plan: " name; bad = 1 }
    }
    printf "cover points: %d of %d hit, %d excluded\n", covered, points - skipped, skipped
    exit bad
  }
' "$list" "$dir/merged/coverage.dat" "${data[@]}"
