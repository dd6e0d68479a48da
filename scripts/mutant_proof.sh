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
mkdir -p "$work"

# the mutated copy of rtl/, made as the mutant runs make it
python3 "$repo/scripts/mutants.py" mirror "$id" "$work/tree"

gold=()
gate=()
for file in "$@"; do
  gold+=("$repo/$file")
  gate+=("$work/tree/$file")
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
