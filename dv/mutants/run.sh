#!/usr/bin/env bash
# Mutant runner
set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: $0 TABLE OUTPUT_DIR [ID...]" >&2
  exit 2
fi
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=$(realpath "$1")
output_dir=$(realpath -m "$2")
shift 2
cd "$root"
waiver_file=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
test_list=dv/tests.list

for variable in SIM_COMMAND MUTANT_BUILD_COMMAND; do
  if [[ -z ${!variable:-} ]]; then
    echo "error: $variable is not set" >&2
    exit 2
  fi
done

# Read the waivers
declare -A waiver=()
if [[ -f $waiver_file ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z $id || $id == \#* || $id == id ]] && continue
    if [[ -z ${reason:-} ]]; then
      echo "error: $waiver_file: waiver $id has no reason" >&2
      exit 2
    fi
    waiver[$id]=$reason
  done <"$waiver_file"
fi
if ((${#waiver[@]} > 2)); then
  echo "error: $waiver_file waives ${#waiver[@]} mutants, at most two are allowed" >&2
  exit 2
fi

# Read the rows proved equivalent, which formal/mutants/prove.sh checks
proof_file=${MUTANT_PROOFS:-formal/mutants/proofs.tsv}
declare -A proved=()
if [[ -f $proof_file ]]; then
  while IFS=$'\t' read -r id _; do
    [[ -z $id || $id == \#* || $id == id ]] && continue
    proved[$id]=1
  done <"$proof_file"
fi

# Select the rows
rows=()
while IFS= read -r row; do
  [[ -z $row || $row == \#* ]] && continue
  IFS=$'\t' read -r id unit _ <<<"$row"
  [[ $id == id ]] && continue
  if [[ $# -gt 0 && " $* " != *" $id "* ]]; then
    continue
  fi
  if [[ -n ${MUTANT_UNITS:-} && " $MUTANT_UNITS " != *" $unit "* ]]; then
    continue
  fi
  rows+=("$row")
done <"$table"
total=${#rows[@]}
if ((total == 0)); then
  echo "error: no row selected from $table" >&2
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$output_dir"

# Copy the sources that a test reads
copy_sources() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv "$1"/
}

# Build and run one test in a copy, setting outcome and detail
run_test() {
  local dir=$1 name=$2 limit=$3 entry files top status line
  outcome=error
  detail=""
  entry=$(awk -v name="$name" '$1 == name {print $2, $3; exit}' "$dir/$test_list")
  if [[ -z $entry ]]; then
    detail="test $name is not in $test_list"
    return
  fi
  read -r files top <<<"$entry"

  # Build first, so that a fault of the build is never taken for a kill
  mkdir -p "$dir/build"
  if ! (cd "$dir" && TEST_NAME=$name TEST_FILES=$files TEST_TOP=$top TEST_SEED=1 TEST_ARGS="" \
    TEST_DIR=$dir/build timeout --kill-after=10 "$limit" bash -c "$MUTANT_BUILD_COMMAND") \
    </dev/null >"$dir/build.log" 2>&1; then
    outcome=unbuilt
    detail="does not build, see $dir/build.log"
    return
  fi

  status=0
  (cd "$dir" && TESTS=$name TEST_TIMEOUT=$limit SIM_COMMAND=$SIM_COMMAND \
    bash dv/run_tests.sh "$test_list" "$dir/sim") >"$dir/test.log" 2>&1 || status=$?
  line=$(grep -E '^\[1/1\] ' "$dir/test.log" || true)
  detail=${line#* [A-Z][A-Z][A-Z][A-Z] (}
  detail=${detail%)}
  if [[ $status -eq 0 && $line == *" PASS ("* ]]; then
    outcome=passed
  elif [[ $line == *" FAIL (timed out"* ]]; then
    outcome=timeout
    detail="timed out after $limit s"
  elif [[ $line == *" FAIL ("* ]]; then
    outcome=failed
  else
    detail="the test runner gave no result, see $dir/test.log"
  fi
}

# Run each test once without a mutant
declare -A baseline=()
declare -A baseline_detail=()
declare -A seconds=()
mapfile -t tests < <(printf '%s\n' "${rows[@]}" | awk -F'\t' '!seen[$7]++ {print $7}')
copy_sources "$output_dir/baseline"
for name in "${tests[@]}"; do
  printf 'baseline %s ... ' "$name"
  run_test "$output_dir/baseline" "$name" "${TEST_TIMEOUT:-600}"
  baseline[$name]=$outcome
  baseline_detail[$name]=$detail
  if [[ $outcome == passed ]]; then
    seconds[$name]=$(sed -E 's/.*, ([0-9]+)(\.[0-9]+)? s$/\1/' <<<"$detail")
    echo "PASS ($detail)"
  else
    echo "FAIL ($detail)"
  fi
done

killed=0
proved_count=0
survived=0
no_kill=0
gone=0
waived=0
survivors=()
no_kills=()
gone_rows=()

# Apply one mutant to a fresh copy, run its test and write the outcome
run_mutant() {
  local i=$1 id unit file number class operator name old new dir result limit
  IFS=$'\t' read -r id unit file number class operator name old new <<<"${rows[i]}"
  dir=$output_dir/$id
  copy_sources "$dir"
  result=""
  moved=""

  # Follow a line that edits above it have moved, if its text is unique
  if [[ -f $dir/$file && "$(sed -n "${number}p" "$dir/$file")" != "$old" ]]; then
    mapfile -t matches < <(OLD_TEXT=$old awk '$0 == ENVIRON["OLD_TEXT"] {print NR}' "$dir/$file")
    if ((${#matches[@]} == 1)); then
      moved=", moved to line ${matches[0]}"
      number=${matches[0]}
    fi
  fi
  if [[ ! -f $dir/$file ]] || [[ "$(sed -n "${number}p" "$dir/$file")" != "$old" ]]; then
    result="line gone"
    detail="line $number of $file no longer reads as the old text, or reads so more than once"
  elif [[ ${baseline[$name]} != passed ]]; then
    result="no kill"
    detail="the test fails without the mutant: ${baseline_detail[$name]}"
  else
    MUTANT_NEW=$new awk -v number="$number" 'NR == number {print ENVIRON["MUTANT_NEW"]; next} {print}' \
      "$dir/$file" >"$dir/mutated.sv"
    mv "$dir/mutated.sv" "$dir/$file"
    limit=${MUTANT_TIMEOUT:-$((120 + 5 * (${seconds[$name]} + 1)))}
    run_test "$dir" "$name" "$limit"
    detail=$detail$moved
    case $outcome in
      failed) result=killed ;;
      passed) result=survived ;;
      *) result="no kill" ;;
    esac
  fi
  printf '%s\t%s\n' "$result" "$detail" >"$dir/outcome"
  printf '%s ... %s (%s)\n' "$id" "$result" "$detail"
}

# Run the mutants, at most $jobs at a time
jobs=${MUTANT_JOBS:-$(nproc)}
running=0
for ((i = 0; i < total; i++)); do
  if ((running >= jobs)); then
    wait -n || true
    running=$((running - 1))
  fi
  run_mutant "$i" 2>"$output_dir/progress.$i" &
  running=$((running + 1))
done
wait
echo

for ((i = 0; i < total; i++)); do
  IFS=$'\t' read -r id unit file number class operator name old new <<<"${rows[i]}"
  dir=$output_dir/$id
  printf '[%d/%d] %s %s %s:%s %s (%s) ... ' $((i + 1)) "$total" "$id" "$unit" "$file" "$number" \
    "$operator" "$name"
  if [[ -f $dir/outcome ]]; then
    IFS=$'\t' read -r result detail <"$dir/outcome"
  else
    result="no kill"
    detail="the runner wrote no outcome, see $output_dir/progress.$i"
  fi

  # Report and count
  if [[ -n ${waiver[$id]:-} ]]; then
    waived=$((waived + 1))
    if [[ $result == killed ]]; then
      echo "killed ($detail), although waived, so the waiver can go"
    else
      echo "$result ($detail), waived: ${waiver[$id]}"
    fi
    continue
  fi
  if [[ -n ${proved[$id]:-} ]]; then
    if [[ $result == survived ]]; then
      result=proved
      detail="$detail, proved equivalent in $proof_file"
    else
      result="$result although proved"
      detail="$detail, so the proof in $proof_file or the test is wrong"
    fi
  fi
  echo "$result ($detail)"
  case $result in
    killed) killed=$((killed + 1)) ;;
    proved) proved_count=$((proved_count + 1)) ;;
    survived)
      survived=$((survived + 1))
      survivors+=("$id")
      ;;
    "line gone")
      gone=$((gone + 1))
      gone_rows+=("$id")
      ;;
    *)
      no_kill=$((no_kill + 1))
      no_kills+=("$id")
      ;;
  esac
done

# Print the summary
echo "killed $killed, proved $proved_count, survived $survived, no kill $no_kill, line gone $gone, waived $waived"
if ((survived > 0)); then
  echo "survived: ${survivors[*]} (each needs a new test or a proof of equivalence)"
fi
if ((no_kill > 0)); then
  echo "no kill: ${no_kills[*]} (a time-out, or a row that does not build and leaves the table for removed.tsv)"
fi
if ((gone > 0)); then
  echo "line gone: ${gone_rows[*]} (these rows leave the table for removed.tsv)"
fi
failed=$((survived + no_kill + gone))
echo "$((killed + proved_count)) passed, $failed failed"
((failed == 0))
