#!/usr/bin/env bash
# Usage: mutant_proof.sh ID TOP FILE...
# Proves mutant ID of dv/mutants.tsv equal to the design with eqy, on module TOP
# read from the listed RTL files (packages first).
set -euo pipefail

id=${1:?mutant id}
top=${2:?top module}
shift 2
repo=$(cd "$(dirname "$(readlink -f "$0")")/.." && pwd)
work=$repo/build/proofs/$id
rm -rf "$work"
mkdir -p "$work/gate"

# the mutated copy of the one file the row names
python3 - "$repo" "$id" "$work/gate" <<'PY'
import csv, pathlib, sys
repo, mutant, gate = pathlib.Path(sys.argv[1]), sys.argv[2], pathlib.Path(sys.argv[3])
rows = [row for row in csv.DictReader(open(repo / "dv/mutants.tsv"), delimiter="\t") if row["id"] == mutant]
if not rows:
    sys.exit(f"no mutant {mutant}")
row = rows[0]
lines = (repo / row["file"]).read_text().split("\n")
index = int(row["line"]) - 1
if lines[index] != row["old"]:
    sys.exit(f"line {row['line']} of {row['file']} has changed")
lines[index] = row["new"]
(gate / pathlib.Path(row["file"]).name).write_text("\n".join(lines))
(gate / "file").write_text(row["file"])
PY

mutated=$(cat "$work/gate/file")
gold=()
gate=()
for file in "$@"; do
  gold+=("$repo/$file")
  if [[ $file == "$mutated" ]]; then
    gate+=("$work/gate/$(basename "$file")")
  else
    gate+=("$repo/$file")
  fi
done

cat >"$work/$id.eqy" <<CONFIG
[gold]
read_slang -D SYNTHESIS ${gold[*]} --top $top
prep -top $top

[gate]
read_slang -D SYNTHESIS ${gate[*]} --top $top
prep -top $top

[strategy sat]
use sat
depth 3
CONFIG

cd "$work"
eqy -f "$id.eqy"
