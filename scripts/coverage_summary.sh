#!/usr/bin/env bash
# Usage: coverage_summary.sh COVERAGE_DIR SOURCE_DIR
set -euo pipefail

dir=$1
sources=$(readlink -f "$2")

mapfile -t data < <(find "$dir" -name coverage.dat -not -path "$dir/merged/*" | sort)
if [[ ${#data[@]} -eq 0 ]]; then
  echo "no coverage data in $dir"
  exit 1
fi

mkdir -p "$dir/merged"
verilator_coverage --write "$dir/merged/coverage.dat" "${data[@]}"
verilator_coverage --filter-type line --write-info "$dir/merged/line.info" "$dir/merged/coverage.dat"
verilator_coverage --filter-type branch --write-info "$dir/merged/branch.info" "$dir/merged/coverage.dat"
verilator_coverage --annotate "$dir/annotated" --annotate-points "$dir/merged/coverage.dat" >/dev/null

# per file: points and points hit, over the sources below SOURCE_DIR
figures() {
  awk -v sources="$sources/" -v kind="$2" '
    /^SF:/ { file = substr($0, 4); keep = index(file, sources) == 1 }
    keep && kind == "line" && /^DA:/ {
      split(substr($0, 4), f, ","); total[file]++; if (f[2] > 0) hit[file]++
    }
    keep && kind == "branch" && /^BRDA:/ {
      split(substr($0, 6), f, ","); total[file]++; if (f[4] > 0) hit[file]++
    }
    END { for (file in total) printf "%s %d %d\n", file, hit[file], total[file] }
  ' "$1" | sort
}

figures "$dir/merged/line.info" line >"$dir/line.txt"
figures "$dir/merged/branch.info" branch >"$dir/branch.txt"

{
  printf '%-40s %15s %15s\n' file lines branches
  join -a 1 -a 2 -e '0' -o '0,1.2,1.3,2.2,2.3' "$dir/line.txt" "$dir/branch.txt" |
    awk -v sources="$sources/" '{
      printf "%-40s %7d/%-7d %7d/%-7d\n", substr($1, length(sources) + 1), $2, $3, $4, $5
    }'
  for file in "$sources"/*.sv; do
    if ! grep -q "^$file " "$dir/line.txt"; then
      printf '%-40s %15s\n' "${file#"$sources"/}" "no data"
    fi
  done
  awk '{ hit += $2; total += $3 } END {
    printf "line coverage %.1f%% (%d of %d, files with data)\n", total ? 100 * hit / total : 0, hit, total
  }' "$dir/line.txt"
  awk '{ hit += $2; total += $3 } END {
    printf "branch coverage %.1f%% (%d of %d, files with data)\n", total ? 100 * hit / total : 0, hit, total
  }' "$dir/branch.txt"
} | tee "$dir/summary.txt"
