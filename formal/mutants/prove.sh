#!/usr/bin/env bash
# Mutant equivalence proofs
set -euo pipefail

if [[ $# -lt 1 ]]; then
  echo "usage: $0 OUTPUT_DIR [ID...]" >&2
  exit 2
fi
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
output_dir=$(realpath -m "$1")
shift
cd "$root"
proofs=formal/mutants/proofs.tsv
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
limit=${PROOF_TIMEOUT:-900}

# A row names its checker. The flow's checker is reached only through this
# command, which sees the PROOF_* variables below and exits with 0 when the two
# copies are equivalent. A row of checker abc runs miter.sh beside this script.
if [[ -z ${MUTANT_PROOF_COMMAND:-} ]]; then
  echo "error: MUTANT_PROOF_COMMAND is not set" >&2
  exit 2
fi

# Select the proofs
rows=()
while IFS= read -r row; do
  [[ -z $row || $row == \#* ]] && continue
  IFS=$'\t' read -r id _ <<<"$row"
  [[ $id == id ]] && continue
  if [[ $# -gt 0 && " $* " != *" $id "* ]]; then
    continue
  fi
  rows+=("$row")
done <"$proofs"
total=${#rows[@]}
if ((total == 0)); then
  echo "error: no proof selected from $proofs" >&2
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$output_dir"

# Make the two copies of one mutant, setting problem when that fails
prepare() {
  local id=$1 dir=$2 row number old new
  problem=""
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [[ -z $row ]]; then
    problem="$id is not in $table"
    return
  fi
  IFS=$'\t' read -r _ _ file number _ _ _ old new <<<"$row"
  rm -rf "$dir"
  mkdir -p "$dir/original" "$dir/mutant"
  cp -r rtl "$dir/original/"
  cp -r rtl "$dir/mutant/"
  # Follow a line that edits above it have moved, if its text is unique
  if [[ "$(sed -n "${number}p" "$dir/mutant/$file")" != "$old" ]]; then
    mapfile -t matches < <(OLD_TEXT=$old awk '$0 == ENVIRON["OLD_TEXT"] {print NR}' "$dir/mutant/$file")
    if ((${#matches[@]} == 1)); then
      number=${matches[0]}
    fi
  fi
  if [[ "$(sed -n "${number}p" "$dir/mutant/$file")" != "$old" ]]; then
    problem="line $number of $file no longer reads as the old text, or reads so more than once"
    return
  fi
  MUTANT_NEW=$new awk -v number="$number" 'NR == number {print ENVIRON["MUTANT_NEW"]; next} {print}' \
    "$dir/mutant/$file" >"$dir/mutated.sv"
  mv "$dir/mutated.sv" "$dir/mutant/$file"
  if [[ $(diff -rq "$dir/original" "$dir/mutant" | wc -l) -ne 1 ]]; then
    problem="the copies differ in more than $file"
  fi
}

# Check that a proof compares the module that holds the change
check_scope() {
  local file=$1 top=$2 boxes=$3 box
  if ! grep -Eq "^module +$top\b" "$file"; then
    echo "$file does not hold module $top"
    return
  fi
  for box in $boxes; do
    if grep -Eq "^module +$box\b" "$file"; then
      echo "$box is kept as a box but holds the change"
      return
    fi
  done
}

passed=0
failed=0
failed_proofs=()
declare -A problems=()
declare -A changed=()

for ((i = 0; i < total; i++)); do
  IFS=$'\t' read -r id build top files parameters boxes checker reason <<<"${rows[i]}"
  [[ $boxes == - ]] && boxes=""
  printf '[%d/%d] %s %s %s (%s) ... ' $((i + 1)) "$total" "$id" "$build" "$top" "$checker"

  # Prepare each mutant once for all of its builds
  if [[ -z ${problems[$id]+set} ]]; then
    file=""
    prepare "$id" "$output_dir/$id"
    problems[$id]=$problem
    changed[$id]=$file
  fi
  problem=${problems[$id]}
  if [[ -z $problem ]]; then
    problem=$(check_scope "$output_dir/$id/mutant/${changed[$id]}" "$top" "$boxes")
  fi

  # Pick the checker
  case $checker in
    flow) command=$MUTANT_PROOF_COMMAND ;;
    abc) command="bash $root/formal/mutants/miter.sh" ;;
    *) problem=${problem:-"unknown checker '$checker'"} ;;
  esac
  if [[ -n $problem ]]; then
    echo "FAIL ($problem)"
    failed=$((failed + 1))
    failed_proofs+=("$id/$build")
    continue
  fi

  # Prove the copies equivalent at the ports of the top
  work=$output_dir/$id/$build
  rm -rf "$work"
  mkdir -p "$work"
  start=$SECONDS
  status=0
  PROOF_ORIGINAL=$output_dir/$id/original PROOF_MUTANT=$output_dir/$id/mutant PROOF_TOP=$top \
    PROOF_FILES=$files PROOF_PARAMETERS=$parameters PROOF_BOXES=$boxes PROOF_DIR=$work \
    timeout --kill-after=10 "$limit" bash -c "$command" \
    </dev/null >"$work/proof.log" 2>&1 || status=$?
  seconds=$((SECONDS - start))
  if ((status == 0)); then
    echo "PASS (equivalent, $seconds s)"
    passed=$((passed + 1))
  else
    if ((status == 124)); then
      echo "FAIL (timed out after $limit s, see $work/proof.log)"
    else
      echo "FAIL (not proved, status $status, see $work/proof.log)"
    fi
    failed=$((failed + 1))
    failed_proofs+=("$id/$build")
  fi
done

if ((failed > 0)); then
  echo "not proved: ${failed_proofs[*]}"
fi
echo "$passed passed, $failed failed"
((failed == 0))
