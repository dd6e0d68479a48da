#!/usr/bin/env bash
# Usage: run_tests.sh LIST OUT_DIR
#
# TEST_SIM is the command that runs one test, with @FILES@, @TOP@, @SEED@,
# @PLUSARGS@, @DIR@ and @MODEL@ filled in. TEST_BUILD, if set, runs once for
# each file list and top before the tests, with @BUILD_JOBS@ set to its share of
# the JOBS. JOBS, TEST_TIMEOUT (CPU seconds), TEST_FILTER, PYTHON (of the
# pre-commands) and ROOT (the tree the lists name) are optional. TEST_OMIT names
# a file of test names, one a line, that the run leaves out; a name that the list
# lacks fails the run.
# The tests start longest first by the seconds of the last run in OUT_DIR, or
# of the run in TEST_SECONDS. TEST_INPUTS names an earlier run whose generated inputs are copied
# rather than made again.
# TEST_RANDOM_START holds the options of a run from a random initial state, with
# @SEED@ and @MODULE@, for a test marked random_start=MODULE.
# TEST_SLOT_FILE names a file whose appearance adds one slot to the JOBS of the tests, for a
# job that ran beside them in that slot.
set -euo pipefail

self=$(readlink -f "$0")
repo=$(cd "$(dirname "$self")/.." && pwd)
root=$(readlink -f "${ROOT:-$repo}")
python=${PYTHON:-python3}
# the limit is on the CPU time of each process of a run, so that a loaded machine does not end a test,
# with ten times as much wall time behind it for a run that waits
timeout_s=${TEST_TIMEOUT:-300}
wall_s=$((timeout_s * 10))

# file list with absolute paths
absolute_list() {
  local list=$1 word
  [[ -f $list ]] || { echo "missing file list $list" >&2; return 1; }
  while read -r -a words || [[ ${#words[@]} -gt 0 ]]; do
    local i=0
    while [[ $i -lt ${#words[@]} ]]; do
      word=${words[$i]}
      case $word in
        //* | \#*) break ;;
        -f | -F) i=$((i + 1)); absolute_list "$(resolve "${words[$i]}")" ;;
        -y | -v) i=$((i + 1)); echo "$word $(resolve "${words[$i]}")" ;;
        +incdir+*) echo "+incdir+$(resolve "${word#+incdir+}")" ;;
        -* | +*) echo "$word" ;;
        *) resolve "$word" ;;
      esac
      i=$((i + 1))
    done
  done <"$list"
}

resolve() {
  case $1 in
    /*) echo "$1" ;;
    *) echo "$root/$1" ;;
  esac
}

model_name() {
  local list=${1%.f}
  echo "${list//\//_}-$2"
}

fill() {
  local text=$1
  text=${text//@FILES@/$2}
  text=${text//@TOP@/$3}
  text=${text//@SEED@/$4}
  text=${text//@PLUSARGS@/$5}
  text=${text//@DIR@/$6}
  text=${text//@MODEL@/$7}
  echo "$text"
}

# one test: name files top seed [+plusargs] [xfail] [pre: command]
run_one() {
  local line=$1 out=$2
  local name files top seed plusargs="" xfail=0 pre=""
  read -r name files top seed rest <<<"$line"
  local dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  local -a rest_words
  read -r -a rest_words <<<"${rest:-}"
  local i
  for i in "${!rest_words[@]}"; do
    case ${rest_words[$i]} in
      xfail) xfail=1 ;;
      random_start=*)
        local start_option=${TEST_RANDOM_START:-}
        start_option=${start_option//@SEED@/$seed}
        plusargs="$plusargs ${start_option//@MODULE@/${rest_words[$i]#random_start=}}"
        ;;
      pre:) pre="${rest_words[*]:$((i + 1))}"; break ;;
      +*) plusargs="$plusargs ${rest_words[$i]}" ;;
      *)
        echo "bad field ${rest_words[$i]}" >"$dir/reason"
        return 1
        ;;
    esac
  done

  echo "$xfail" >"$dir/xfail"
  local status=fail reason=""
  local start=$SECONDS

  local model="${MODEL_DIR:-$out/models}/$(model_name "$files" "$top")"
  if [[ ! -f $model/files.f ]]; then
    reason="file list $files not expanded"
  elif [[ -n $pre ]] && ! inputs "$name" "$dir" "$pre" >"$dir/pre.log" 2>&1; then
    reason="pre-command, log $dir/pre.log"
  else
    local command
    command=$(fill "$TEST_SIM" "$model/files.f" "$top" "$seed" "$plusargs" "$dir" "$model")
    echo "$command" >"$dir/command"
    local rc=0
    (cd "$dir" && ulimit -t "$timeout_s" &&
      /usr/bin/time -f '%U %S' -o "$dir/cpu" timeout "$wall_s" bash -c "$command") >"$dir/sim.log" 2>&1 || rc=$?
    if [[ $rc -eq 124 ]]; then
      reason="time-out after ${wall_s} s of wall time, log $dir/sim.log"
    elif [[ $rc -eq 137 || $rc -eq 152 ]] &&
      awk -v limit="$timeout_s" 'END { exit !($1 + $2 >= 0.95 * limit) }' "$dir/cpu"; then
      reason="time-out after ${timeout_s} s of CPU time, log $dir/sim.log"
    elif [[ $rc -ne 0 ]]; then
      reason="exit $rc, log $dir/sim.log"
    elif ! grep -qx 'TEST PASSED' "$dir/sim.log"; then
      reason="no pass line, log $dir/sim.log"
    else
      status=pass
    fi
  fi
  echo "$status" >"$dir/status"
  echo "$reason" >"$dir/reason"
  echo $((SECONDS - start)) >"$dir/seconds"
}

# the inputs of a test: copied from the same test of the run in TEST_INPUTS when it ran the same
# pre-command and no generator has changed since, otherwise made by the pre-command
inputs() {
  local name=$1 dir=$2 pre=$3
  local source=${TEST_INPUTS:-}/$name
  if [[ -n ${TEST_INPUTS:-} && -f $source/pre.files && "$(cat "$source/pre.command" 2>/dev/null)" == "$pre" &&
    -z "$(find "$root/dv" "$root/scripts" -name '*.py' -newer "$source/pre.files" -print -quit)" ]]; then
    echo "inputs copied from $source"
    local file
    while read -r file; do
      cp -pr "$source/$file" "$dir/$file" || return 1
    done <"$source/pre.files"
    return 0
  fi
  local before
  before=$(ls -A "$dir")
  run_pre "$dir" "$pre" || return 1
  echo "$pre" >"$dir/pre.command"
  local made
  made=$(comm -13 <(echo "$before" | sort) <(ls -A "$dir" | grep -vx 'pre.command' | sort))
  echo "$made" >"$dir/pre.files"
}

# generators run one BLAS thread each, since the tests already fill every core
run_pre() {
  local dir=$1 pre=$2
  local -a words
  read -r -a words <<<"$pre"
  export OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 MKL_NUM_THREADS=1
  if [[ ${words[0]} == *.py && -f $root/${words[0]} ]]; then
    (cd "$dir" && "$python" "$root/${words[0]}" "${words[@]:1}")
  else
    (cd "$dir" && ROOT=$root bash -c "$pre")
  fi
}

# one expanded file list for every test of a list and top, so that the simulator's compile cache,
# which keys on the path of the list, serves them all
expand_list() {
  local files=$1 top=$2 out=$3
  local model="${MODEL_DIR:-$out/models}/$(model_name "$files" "$top")"
  mkdir -p "$model"
  if ! absolute_list "$root/$files" >"$model/files.f.new" 2>"$model/files.log"; then
    rm -f "$model/files.f" "$model/files.f.new"
    return 0
  fi
  cmp -s "$model/files.f.new" "$model/files.f" 2>/dev/null || mv "$model/files.f.new" "$model/files.f"
  rm -f "$model/files.f.new"
}

build_model() {
  local files=$1 top=$2 out=$3
  local model="${MODEL_DIR:-$out/models}/$(model_name "$files" "$top")"
  local command
  command=$(fill "$TEST_BUILD" "$model/files.f" "$top" "" "" "" "$model")
  command=${command//@BUILD_JOBS@/${BUILD_JOBS:-1}}
  if (cd "$model" && bash -c "$command") >"$model/build.log" 2>&1; then
    echo "built $top from $files"
  else
    echo "BUILD FAILED $top from $files (see $model/build.log)"
    return 1
  fi
}

if [[ ${1:-} == --one ]]; then
  run_one "$2" "$3" || true
  exit 0
fi
if [[ ${1:-} == --build ]]; then
  build_model "$3" "$4" "$2"
  exit
fi

list=${1:?test list}
out=${2:?output folder}
jobs=${JOBS:-$(nproc)}
if [[ $jobs -gt $(nproc) ]]; then
  jobs=$(nproc)
fi
: "${TEST_SIM:?TEST_SIM names the simulator command}"
[[ -f $list ]] || { echo "missing test list $list"; exit 1; }
mkdir -p "$out"
out=$(readlink -f "$out")

# test lines, with "include LIST" lines expanded
list_lines() {
  local name rest
  while read -r name rest; do
    if [[ $name == include ]]; then
      if [[ -f $root/$rest ]]; then
        list_lines "$root/$rest"
      else
        echo "@missing $rest"
      fi
    else
      echo "$name $rest"
    fi
  done < <(sed -e 's/[[:space:]]*#.*//' -e '/^[[:space:]]*$/d' "$1")
}

mapfile -t lines < <(list_lines "$list")
if [[ -n ${TEST_OMIT:-} ]]; then
  [[ -f $TEST_OMIT ]] || { echo "missing test name file $TEST_OMIT"; exit 1; }
  names=$(sed -e 's/[[:space:]]*#.*//' -e '/^[[:space:]]*$/d' "$TEST_OMIT")
  unknown=$(printf '%s\n' "${lines[@]}" | awk 'NR == FNR { known[$1] = 1; next } !($1 in known)' - <(echo "$names"))
  if [[ -n $unknown ]]; then
    echo "tests of $TEST_OMIT not in $list: $unknown"
    exit 1
  fi
  mapfile -t lines < <(printf '%s\n' "${lines[@]}" | awk 'NR == FNR { omit[$1] = 1; next } !($1 in omit)' <(echo "$names") -)
fi
if [[ -n ${TEST_FILTER:-} ]]; then
  mapfile -t lines < <(printf '%s\n' "${lines[@]}" | awk -v re="$TEST_FILTER" '$1 ~ re')
fi
if [[ ${#lines[@]} -eq 0 || -z ${lines[0]} ]]; then
  echo "no tests in $list"
  echo "0 passed, 0 failed"
  exit 1
fi

missing=$(printf '%s\n' "${lines[@]}" | awk '$1 == "@missing" {print $2}')
if [[ -n $missing ]]; then
  echo "missing test lists: $missing"
  exit 1
fi

duplicates=$(printf '%s\n' "${lines[@]}" | awk '{print $1}' | sort | uniq -d)
if [[ -n $duplicates ]]; then
  echo "duplicate test names: $duplicates"
  exit 1
fi

# one model for each pair of file list and top
mapfile -t pairs < <(printf '%s\n' "${lines[@]}" | awk '{print $2, $3}' | sort -u)
for pair in "${pairs[@]}"; do
  read -r files top <<<"$pair"
  expand_list "$files" "$top" "$out"
done

# the models build side by side, each with an equal share of the jobs
if [[ -n ${TEST_BUILD:-} ]]; then
  BUILD_JOBS=$((jobs / ${#pairs[@]} > 0 ? jobs / ${#pairs[@]} : 1))
  export BUILD_JOBS
  printf '%s\n' "${pairs[@]}" |
    xargs -P "$jobs" -L 1 "$self" --build "$out" 2>&1 | sed 's/^/  /' || true
fi

# xargs takes one more process on SIGUSR1, which ends it if it comes before xargs catches the signal
usr1_caught() {
  local caught
  caught=$(awk '$1 == "SigCgt:" { print $2 }' "/proc/$1/status" 2>/dev/null)
  [[ -n $caught ]] && (((0x$caught >> 9) & 1))
}
give_slot() {
  local runner=""
  while kill -0 "$$" 2>/dev/null; do
    [[ -n $runner ]] || runner=$(cat "$out/.runner" 2>/dev/null || true)
    if [[ -n $runner && -e $TEST_SLOT_FILE ]] && usr1_caught "$runner"; then
      kill -USR1 "$runner"
      return
    fi
    sleep 1
  done
}
rm -f "$out/.runner"
watcher=""
if [[ -n ${TEST_SLOT_FILE:-} ]]; then
  give_slot &
  watcher=$!
fi

# the longest tests of the last run, or of the run in TEST_SECONDS, go first
seconds_dir=${TEST_SECONDS:-$out}
for i in "${!lines[@]}"; do
  read -r name _ <<<"${lines[$i]}"
  printf '%s\t%s\t%s\n' "$(cat "$seconds_dir/$name/seconds" 2>/dev/null || echo 0)" "$i" "${lines[$i]}"
done | sort -t $'\t' -k1,1nr -k2,2n | cut -f 3- | tr '\n' '\0' | {
  echo "$BASHPID" >"$out/.runner"
  exec xargs -0 -P "$jobs" -I{} "$self" --one {} "$out"
}
if [[ -n $watcher ]]; then
  kill "$watcher" 2>/dev/null || true
  wait "$watcher" 2>/dev/null || true
fi
rm -f "$out/.runner"

passed=0
failed=0
expected=()
unexpected=()
for line in "${lines[@]}"; do
  read -r name _ <<<"$line"
  dir=$out/$name
  status=$(cat "$dir/status" 2>/dev/null || echo fail)
  reason=$(cat "$dir/reason" 2>/dev/null || echo "not run")
  seconds=$(cat "$dir/seconds" 2>/dev/null || echo 0)
  xfail=$(cat "$dir/xfail" 2>/dev/null || echo 0)
  if [[ $xfail == 1 ]]; then
    if [[ $status == pass ]]; then
      printf 'XPASS %-32s %4ss  expected to fail, passed\n' "$name" "$seconds"
      unexpected+=("$name")
    else
      printf 'XFAIL %-32s %4ss  %s\n' "$name" "$seconds" "${reason//"$PWD"\//}"
      expected+=("$name")
    fi
  elif [[ $status == pass ]]; then
    printf 'PASS  %-32s %4ss\n' "$name" "$seconds"
    passed=$((passed + 1))
  else
    printf 'FAIL  %-32s %4ss  %s\n' "$name" "$seconds" "${reason//"$PWD"\//}"
    failed=$((failed + 1))
  fi
done

if [[ ${#expected[@]} -gt 0 ]]; then
  echo "${#expected[@]} expected failures: ${expected[*]}"
fi
if [[ ${#unexpected[@]} -gt 0 ]]; then
  echo "${#unexpected[@]} expected failures passed: ${unexpected[*]}"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
