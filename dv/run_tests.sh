#!/usr/bin/env bash
# Test runner
#
# Usage: dv/run_tests.sh LIST OUTPUT_DIR
#
# Every test of LIST runs through the shell command in SIM_COMMAND, which sees
# TEST_NAME, TEST_FILES, TEST_TOP, TEST_SEED, TEST_ARGS, TEST_DIR and
# TEST_RANDOM_INIT (the module named by a +random_init=MODULE argument). Set TESTS
# to a list of names to run only those, SEED to override every seed, and
# TEST_TIMEOUT to change the limit of one test in seconds. TEST_JOBS tests run at
# once (the number of cores unless set).
set -euo pipefail

if [[ $# -ne 2 ]]; then
  echo "usage: $0 LIST OUTPUT_DIR" >&2
  exit 2
fi
list=$1
output_dir=$2
timeout_seconds=${TEST_TIMEOUT:-1200}

if [[ -z ${SIM_COMMAND:-} ]]; then
  echo "error: SIM_COMMAND is not set" >&2
  exit 2
fi
if [[ ! -f $list ]]; then
  echo "error: test list $list does not exist" >&2
  exit 2
fi

# Read the list
names=()
known=()
files=()
tops=()
arguments=()
while read -r name file_list top rest; do
  [[ -z $name || $name == \#* ]] && continue
  if [[ -z ${file_list:-} || -z ${top:-} ]]; then
    echo "error: $list: test $name needs a file list and a top module" >&2
    exit 2
  fi
  # A name marked with ! is a listed known issue: it runs, and its failure is
  # reported but does not fail the run, unless its file list is missing or it
  # times out
  known_issue=0
  if [[ $name == !* ]]; then
    name=${name#!}
    known_issue=1
  fi
  if [[ -n ${TESTS:-} && " $TESTS " != *" $name "* ]]; then
    continue
  fi
  names+=("$name")
  known+=("$known_issue")
  files+=("$file_list")
  tops+=("$top")
  arguments+=("${rest:-}")
done <"$list"

total=${#names[@]}
if [[ $total -eq 0 ]]; then
  echo "error: no test selected from $list" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$output_dir"
jobs=${TEST_JOBS:-$(nproc)}

# Run one test and write its verdict line to its folder
run_one() {
  local i=$1 name test_dir log seed start status missing random_init tenths elapsed summary reason
  name=${names[i]}
  test_dir=$output_dir/$name
  log=$test_dir/run.log
  rm -rf "$test_dir"
  mkdir -p "$test_dir"

  # Derive a fixed seed from the name unless one is given
  if [[ -n ${SEED:-} ]]; then
    seed=$SEED
  else
    seed=$(($(printf '%s' "$name" | cksum | cut -d' ' -f1) % 2147483647 + 1))
  fi

  start=${EPOCHREALTIME//[!0-9]/}
  status=0
  missing=""
  if [[ ! -f ${files[i]} ]]; then
    missing="file list ${files[i]} does not exist"
    echo "$missing" >"$log"
  else
    # A +random_init=MODULE argument starts MODULE from random register values
    random_init=""
    if [[ " ${arguments[i]} " =~ \ \+random_init=([^ ]+)\  ]]; then
      random_init=${BASH_REMATCH[1]}
    fi
    TEST_NAME=$name TEST_FILES=${files[i]} TEST_TOP=${tops[i]} TEST_SEED=$seed \
      TEST_ARGS=${arguments[i]} TEST_DIR=$test_dir TEST_RANDOM_INIT=$random_init \
      timeout --kill-after=10 "$timeout_seconds" bash -c "$SIM_COMMAND" </dev/null >"$log" 2>&1 ||
      status=$?
  fi
  tenths=$(((${EPOCHREALTIME//[!0-9]/} - start) / 100000))
  elapsed=$((tenths / 10)).$((tenths % 10))

  # Pass only on exit 0 and a last summary line with checks passed and none failed
  summary=$(grep -E '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1 || true)
  reason=$missing
  if [[ -n $reason ]]; then
    :
  elif [[ $status -eq 124 || $status -eq 137 ]]; then
    reason="timed out after ${timeout_seconds} s"
  elif [[ $status -ne 0 ]]; then
    reason="exit status $status"
  elif [[ -z $summary ]]; then
    reason="no summary line in the log"
  elif ! [[ $summary =~ (^|[^0-9])([0-9]+)\ passed,\ 0\ failed[[:space:]]*$ ]] ||
    [[ ${BASH_REMATCH[2]} -eq 0 ]]; then
    reason="summary: $summary"
  fi

  # A listed known issue may fail, but not time out or lose its file list
  if [[ -z $reason ]]; then
    if [[ ${known[i]} -eq 1 ]]; then
      printf 'pass\tPASS (%s, %s s), listed as a known issue: take it off the list\n' "$summary" \
        "$elapsed" >"$test_dir/verdict"
    else
      printf 'pass\tPASS (%s, %s s)\n' "$summary" "$elapsed" >"$test_dir/verdict"
    fi
  elif [[ ${known[i]} -eq 1 && -z $missing && $status -ne 124 && $status -ne 137 ]]; then
    printf 'known\tKNOWN ISSUE, FAILS (%s, %s s)\n' "$reason" "$elapsed" >"$test_dir/verdict"
  else
    printf 'fail\tFAIL (%s, %s s)\n' "$reason" "$elapsed" >"$test_dir/verdict"
  fi
  printf '[%d/%d] %s (seed %s) ... %s\n' $((i + 1)) "$total" "$name" "$seed" \
    "$(cut -f2 "$test_dir/verdict")"
}

# Run the tests, at most $jobs at a time
running=0
for ((i = 0; i < total; i++)); do
  if ((running >= jobs)); then
    wait -n || true
    running=$((running - 1))
  fi
  run_one "$i" &
  running=$((running + 1))
done
wait

# Count the verdicts in list order
passed=0
failed=0
failed_names=()
known_names=()
for ((i = 0; i < total; i++)); do
  name=${names[i]}
  verdict=$(cut -f1 "$output_dir/$name/verdict" 2>/dev/null || echo fail)
  case $verdict in
    pass) passed=$((passed + 1)) ;;
    known)
      known_names+=("$name")
      grep -m 5 'FAIL' "$output_dir/$name/run.log" | sed "s/^/    $name: /" || true
      ;;
    *)
      failed=$((failed + 1))
      failed_names+=("$name")
      echo "---- last lines of $output_dir/$name/run.log"
      tail -n 20 "$output_dir/$name/run.log" | sed 's/^/    /'
      echo "----"
      ;;
  esac
done

if [[ ${#known_names[@]} -ne 0 ]]; then
  echo "known issues that fail, not counted below: ${known_names[*]}"
fi
if [[ $failed -ne 0 ]]; then
  echo "failed: ${failed_names[*]}"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
