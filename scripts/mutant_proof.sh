#!/usr/bin/env bash
# Usage: mutant_proof.sh [--inputs] [--mux-undef] [--from-reset HARNESS | --observe WRAPPER CUT] ID TOP FILE...
# Proves mutant ID of dv/mutants.tsv equal to the design on module TOP, read from the listed
# RTL files (packages first). MUTANT_WORK names the folder of the work (build/mutants by default).
# With --inputs it lists what the proof reads instead, a file or a file and the id of its row a line.
set -euo pipefail

inputs=""
if [[ ${1:-} == --inputs ]]; then
  inputs=yes
  shift
fi
harness=""
wrapper=""
cut=""
mux_undef=""
if [[ ${1:-} == --mux-undef ]]; then
  mux_undef="opt_expr -mux_undef"
  shift
fi
if [[ ${1:-} == --from-reset ]]; then
  harness=${2:?harness file}
  shift 2
elif [[ ${1:-} == --observe ]]; then
  wrapper=${2:?wrapper file}
  cut=${3:?modules to cut}
  shift 3
fi
id=${1:?mutant id}
top=${2:?top module}
shift 2
(($# > 0)) || { echo "$id: no files" >&2; exit 1; }

# what the proof reads: the listed files and, for its header, the file of each cut module
if [[ -n $inputs ]]; then
  echo "scripts/mutant_proof.sh"
  echo "scripts/mutants.py"
  echo "dv/mutants.tsv $id"
  [[ -n $harness ]] && echo "$harness"
  [[ -n $wrapper ]] && echo "$wrapper"
  printf '%s\n' "$@"
  for entry in ${cut//,/ }; do
    echo "rtl/${entry%%:*}.sv"
  done
  exit 0
fi

repo=$(cd "$(dirname "$(readlink -f "$0")")/.." && pwd)
work=${MUTANT_WORK:-$repo/build/mutants}/proofs/$id
rm -rf "$work"
mkdir -p "$work"

# the mutated copy of rtl/, made as the mutant runs make it
python3 "$repo/scripts/mutants.py" mirror "$id" "$work/tree"

gold=()
gate=()
packages=()
for file in "$@"; do
  [[ ,${cut:-}, =~ ,$(basename "$file" .sv)[,:] ]] && continue
  gold+=("$repo/$file")
  gate+=("$work/tree/$file")
  [[ $file == *_pkg.sv ]] && packages+=("$repo/$file")
done

cd "$work"

# the list engine's sums unroll past the reader's default limit
read="read_slang --unroll-limit=100000"

# A unit too large for a miter as a whole is compared through WRAPPER, which instantiates it and
# passes on only the output fields that count. The modules of CUT (comma-separated) become empty
# boxes whose outputs are shared inputs of both copies and whose inputs are compared, and their files
# are left out of the list. An entry MODULE:FLAG:PORT:... compares the listed inputs only while the
# module's input FLAG is high, and shares the listed outputs only while FLAG is high, leaving them
# free in each copy otherwise. It stands for the rule that the module's state and its other outputs
# depend on those inputs only in FLAG cycles, and that those outputs count only in FLAG cycles.
# Both copies start with every register at zero and a free reset, so every state reached from reset
# is covered. A register without reset is cut as in the miters below, so that it may start at any
# value that both copies share.
if [[ -n $wrapper ]]; then
  top=$(basename "$wrapper" .sv)
  mutated=$(awk -F'\t' -v id="$id" '$1 == id { print $6 }' "$repo/dv/mutants.tsv")
  stubs=()
  boxes=""
  qualified=""
  for entry in ${cut//,/ }; do
    IFS=: read -r module flag ports <<<"$entry"
    if [[ $mutated == "rtl/$module.sv" ]]; then
      echo "$id: the mutated file $mutated is cut" >&2
      exit 1
    fi
    header=$(sed -n '/^module/,/^);/p' "$repo/rtl/$module.sv")
    if [[ -z $flag ]]; then
      printf '(* blackbox *)\n%s\nendmodule\n' "$header" >"$module.stub.sv"
      boxes+=" t:$module"
    else
      {
        echo "$header"
        links=""
        for port in ${ports//:/ }; do
          if grep -Eq "^ *input .*\b$port\b" <<<"$header"; then
            links+=", .$port($flag ? $port : '0)"
          else
            echo "  var type($port) ${port}__box, ${port}__free;"
            echo "  assign $port = $flag ? ${port}__box : ${port}__free;"
            links+=", .$port(${port}__box)"
          fi
        done
        echo "  ${module}__box u_box (.*$links);"
        echo "endmodule"
        echo "(* blackbox *)"
        sed "1s/^module $module\b/module ${module}__box/" <<<"$header"
        echo "endmodule"
      } >"$module.stub.sv"
      boxes+=" t:${module}__box"
      qualified+=" $module"
      continue
    fi
    stubs+=("$work/$module.stub.sv")
  done
  # a qualified stub is read on its own first, so that its free values become drivers of each copy
  side() {
    for module in $qualified; do
      echo "$read -D SYNTHESIS ${packages[*]} $work/$module.stub.sv --top $module"
      echo "setundef -undriven -anyseq $module"
    done
    echo "$read -D SYNTHESIS $* ${stubs[*]} $repo/$wrapper --top $top"
    echo "hierarchy -top $top"
    echo "proc"
    echo "flatten"
    echo "expose -evert-dff -sep __ t:\$dff"
    echo "expose -evert -sep __$boxes"
  }
  cat >"$id.sby" <<CONFIG
[options]
mode prove
timeout 600

[engines]
abc scorr; pdr

[script]
$(side "${gold[@]}")
rename $top gold
design -stash gold
$(side "${gate[@]}")
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
setundef -init -zero
CONFIG
  sby -f "$id.sby"
  exit
fi

if [[ -z $harness ]]; then
  cat >"$id.eqy" <<CONFIG
[gold]
$read -D SYNTHESIS ${gold[*]} --top $top
prep -top $top

[gate]
$read -D SYNTHESIS ${gate[*]} --top $top
prep -top $top

[strategy sat]
use sat
depth 3
CONFIG
  eqy -f "$id.eqy"
  exit
fi

# eqy compares the two from any matching state, and some mutants are equal only in the states
# reached from reset. Those are joined into one module, miter, that HARNESS instantiates, resets
# in its first cycle and drives as the design's users do. Every register starts at zero in both
# copies, so that scorr can pair up the registers that the mutant leaves alone.
# A register without reset would then start at zero only, where the design starts it at any
# value. Each one is cut into a shared input (its output) and a compared output (its next value),
# so the proof holds from any start value that both copies share.
# Every register of both copies is also an output of the miter (gold.NAME and gate.NAME), so that
# HARNESS can assert the invariants that make its proof inductive.
# With --mux-undef each copy reads an undefined mux input of the RTL as the other input of its mux,
# as synthesis may. The ones traced in ff_sc_dp sit on branches that cannot be taken (the
# fall-through of a complete case, code after a function's return), but left free and different in
# the two copies they keep its proof from deciding.
bench=$(basename "$harness" .sv)
cat >"$id.sby" <<CONFIG
[options]
mode prove
timeout 600

[engines]
abc scorr; pdr

[script]
$read -D SYNTHESIS ${gold[*]} --top $top
proc
$mux_undef
expose -evert-dff t:\$dff
rename $top gold
design -stash gold
$read -D SYNTHESIS ${gate[*]} --top $top
proc
$mux_undef
expose -evert-dff t:\$dff
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs gold gate miter
expose -dff miter/w:gold.* miter/w:gate.*
$read ${packages[*]} $repo/$harness --top $bench
prep -top $bench
flatten
setundef -undriven -anyseq
setundef -init -zero
CONFIG
sby -f "$id.sby"
