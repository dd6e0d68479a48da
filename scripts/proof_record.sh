#!/usr/bin/env bash
# Usage: proof_record.sh run|check ID SCRIPT ARG... | proof_record.sh others ID...
# run proves ID with SCRIPT ARG... and records its fingerprint in dv/proof_record.tsv on a pass
# only, check compares the recorded fingerprint with the files as they are now, and others fails on
# a recorded proof that is not among the IDs. A fingerprint covers every file that SCRIPT --inputs
# lists (a listed row by its text alone) and the command line itself.
set -euo pipefail

action=${1:?run, check or others}
shift
cd "$(dirname "$(readlink -f "$0")")/.."
record=dv/proof_record.tsv
note="# written by make mutant-proofs on each pass and compared by make proof-record-check"
header=$'proof\tsha256\tinputs'

# one line a thing the proof reads: its name and the SHA-256 of its text
entries() {
  local listing file row text
  listing=$("$1" --inputs "${@:2}") || return 1
  while read -r file row; do
    if [[ ! -f $file ]]; then
      echo "$id: cannot read $file" >&2
      return 1
    fi
    if [[ -n $row ]]; then
      text=$(awk -F'\t' -v row="$row" '$1 == row' "$file")
      if [[ $(grep -c '' <<<"$text") -ne 1 || -z $text ]]; then
        echo "$id: no single row $row in $file" >&2
        return 1
      fi
      printf '%s:%s\t%s\n' "$file" "$row" "$(sha256sum <<<"$text" | cut -c1-64)"
    else
      printf '%s\t%s\n' "$file" "$(sha256sum <"$file" | cut -c1-64)"
    fi
  done <<<"$listing"
  printf 'command\t%s\n' "$(printf '%q ' "$@" | sha256sum | cut -c1-64)"
}

# the record line of the proof: id, fingerprint, and each input with the start of its hash
line() {
  local list sum names
  list=$(entries "$@" | LC_ALL=C sort -u) || return 1
  sum=$(sha256sum <<<"$list" | cut -c1-64) || return 1
  names=$(awk -F'\t' '{ printf "%s%s=%s", (NR > 1 ? " " : ""), $1, substr($2, 1, 16) }' <<<"$list") || return 1
  printf '%s\t%s\t%s\n' "$id" "$sum" "$names"
}

proofs() {
  awk -F'\t' '!/^#/ && $1 != "proof"' "$record"
}

# replaces the line of the proof under a lock, since proofs may finish side by side
store() {
  local new=$1
  [[ -f $record ]] || printf '%s\n%s\n' "$note" "$header" >"$record"
  {
    flock 9
    local rest
    rest=$(proofs | awk -F'\t' -v id="$id" '$1 != id')
    {
      echo "$note"
      echo "$header"
      { [[ -z $rest ]] || echo "$rest"; [[ -z $new ]] || echo "$new"; } | LC_ALL=C sort
    } >"$record"
  } 9<"$record"
}

case $action in
  run)
    id=${1:?proof id}
    shift
    (($# > 0)) || { echo "$id: no proof command" >&2; exit 1; }
    before=$(line "$@")
    store ""
    status=0
    TIMEFORMAT="$id: %R s wall, %U s user, %S s sys"
    time "$@" || status=$?
    if ((status)); then
      echo "$id: failed with status $status, not recorded" >&2
      exit "$status"
    fi
    # a file changed during the proof may not be the one that it read
    after=$(line "$@")
    if [[ $after != "$before" ]]; then
      echo "$id: inputs changed while it ran, not recorded" >&2
      exit 1
    fi
    store "$after"
    echo "$id: passed and recorded"
    ;;
  check)
    id=${1:?proof id}
    shift
    (($# > 0)) || { echo "$id: no proof command" >&2; exit 1; }
    now=$(line "$@") || { echo "$id: no fingerprint" >&2; exit 1; }
    [[ -f $record ]] || { echo "$id: no record $record" >&2; exit 1; }
    past=$(proofs | awk -F'\t' -v id="$id" '$1 == id')
    if [[ -z $past ]]; then
      echo "$id: no recorded pass" >&2
      exit 1
    fi
    if [[ $(cut -f2 <<<"$past") == "$(cut -f2 <<<"$now")" ]]; then
      exit 0
    fi
    old=$(cut -f3 <<<"$past" | tr ' ' '\n')
    new=$(cut -f3 <<<"$now" | tr ' ' '\n')
    changed=$(LC_ALL=C comm -3 <(LC_ALL=C sort <<<"$old") <(LC_ALL=C sort <<<"$new") \
      | sed 's/^\t//; s/=.*//' | LC_ALL=C sort -u | paste -sd ' ')
    echo "$id: changed since its recorded pass: ${changed:-the fingerprint}" >&2
    exit 1
    ;;
  others)
    [[ -f $record ]] || { echo "no record $record" >&2; exit 1; }
    extra=$(proofs | cut -f1 | grep -vxF -f <(printf '%s\n' "$@") || true)
    if [[ -n $extra ]]; then
      echo "recorded but no proof of the recipe: $(paste -sd ' ' <<<"$extra")" >&2
      exit 1
    fi
    ;;
  *)
    echo "unknown action $action" >&2
    exit 1
    ;;
esac
