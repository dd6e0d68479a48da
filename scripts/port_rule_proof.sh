#!/usr/bin/env bash
# Usage: port_rule_proof.sh MODULE:FLAG:PORT:... FILE...
# Proves the port rule that a qualified cut entry of mutant_proof.sh --observe stands for, on
# MODULE read from the listed RTL files (packages first). MUTANT_WORK names the folder of the work
# (build/mutants by default). With --inputs it lists the files that the proof reads instead.
set -euo pipefail

inputs=""
if [[ ${1:-} == --inputs ]]; then
  inputs=yes
  shift
fi
entry=${1:?cut entry}
shift
IFS=: read -r module flag ports <<<"$entry"
if [[ -z $flag || -z $ports ]]; then
  echo "$entry: no flag or no ports" >&2
  exit 1
fi
repo=$(cd "$(dirname "$(readlink -f "$0")")/.." && pwd)

files=()
for file in "$@"; do
  [[ $file == /* ]] || file=$repo/$file
  files+=("$file")
done
source=$(printf '%s\n' "${files[@]}" | grep "/$module.sv$" || true)
if [[ -z $source ]]; then
  echo "$entry: $module.sv is not among the files" >&2
  exit 1
fi

if [[ -n $inputs ]]; then
  echo "scripts/port_rule_proof.sh"
  printf '%s\n' "$@"
  exit 0
fi

work=${MUTANT_WORK:-$repo/build/mutants}/rules/$module
rm -rf "$work"
mkdir -p "$work"
cd "$work"

# Both copies are the wrapper below, and the miter shares every input and compares every output of
# them. A listed input reaches the unit only while FLAG is high and is free in each copy otherwise,
# and a listed output leaves the wrapper only while FLAG is high. Registers with reset start at
# zero under a free reset, and a register without reset is cut into a shared input (its output) and
# a compared output (its next value), as in the mutant miters.
# The free values enter as inputs that become internal once the copy is read, because the reader
# folds an undriven variable into an undefined constant. The undefined mux inputs of the RTL sit on
# branches that cannot be taken (the fall-through of a complete case, code after a function's
# return), and each takes the other input, so the two copies stay alike for the solver.
header=$(sed -n '/^module/,/^);/p' "$source")
frees=""
links=""
{
  sed "1s/^module $module\b/module ${module}__rule/; /^);/d" <<<"$header"
  for port in ${ports//:/ }; do
    if grep -Eq "^ *input .*\b$port\b" <<<"$header"; then
      frees+="    , input var type($port) ${port}__free"$'\n'
      links+=", .$port($flag ? $port : ${port}__free)"
    elif ! grep -Eq "^ *output .*\b$port\b" <<<"$header"; then
      echo "$entry: $module has no port $port" >&2
      exit 1
    fi
  done
  printf '%s);\n' "$frees"
  for port in ${ports//:/ }; do
    if grep -Eq "^ *output .*\b$port\b" <<<"$header"; then
      echo "  var type($port) ${port}__unit;"
      echo "  assign $port = $flag ? ${port}__unit : '0;"
      links+=", .$port(${port}__unit)"
    fi
  done
  echo "  $module u_unit (.*$links);"
  echo "endmodule"
} >"${module}__rule.sv"

cat >"$module.sby" <<CONFIG
[options]
mode prove
timeout 600

[engines]
abc scorr; pdr

[script]
read_slang --unroll-limit=100000 -D SYNTHESIS ${files[*]} $work/${module}__rule.sv --top ${module}__rule
hierarchy -top ${module}__rule
proc
flatten
opt_expr -mux_undef
delete -port w:*__free
setundef -undriven -anyseq
expose -evert-dff -sep __ t:\$dff
rename ${module}__rule gold
copy gold gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
setundef -init -zero
CONFIG
sby -f "$module.sby"
