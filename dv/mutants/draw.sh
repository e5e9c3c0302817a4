#!/usr/bin/env bash
# Mutant draw
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"
here=dv/mutants
table=${MUTANT_TABLE:-$here/mutants.tsv}
removed=$here/removed.tsv
units=$here/units.tsv
test_list=${TEST_LIST:-dv/tests.list}
seed=groix-mtc-mutants

if [[ $# -eq 0 ]]; then
  echo "usage: $0 UNIT..." >&2
  exit 2
fi
for tool in shuf openssl python3; do
  command -v "$tool" >/dev/null || {
    echo "error: $tool is not on PATH" >&2
    exit 1
  }
done

# Make a byte stream for shuf, fixed by its seed text
seeded_stream() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -md sha256 </dev/zero 2>/dev/null
}

scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT

# Start the table
if [[ ! -f $table ]]; then
  {
    echo "# Deliberate test bugs. dv/mutants/run.sh applies each row to a copy of the RTL, never to the product."
    printf 'id\tunit\tfile\tline\tclass\toperator\ttest\told\tnew\n'
  } >"$table"
fi

# Gather the rows drawn before, kept or removed
cat "$table" >"$scratch/rows"
if [[ -f $removed ]]; then
  cat "$removed" >>"$scratch/rows"
fi
awk -F'\t' '!/^#/ && $1 != "id" {print $3 FS $8}' "$scratch/rows" >"$scratch/taken"
last_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ {n = substr($1, 2) + 0; if (n > m) m = n} END {print m + 0}' \
  "$scratch/rows")

status=0
for unit in "$@"; do
  entry=$(awk -F'\t' -v unit="$unit" '!/^#/ && $1 == unit' "$units")
  if [[ -z $entry ]]; then
    echo "error: unit $unit is not listed in $units" >&2
    status=1
    continue
  fi
  IFS=$'\t' read -r _ file_list rows control_rows testbench_dir <<<"$entry"
  echo "== draw $unit"

  # Count what the table holds already
  have_control=$(awk -F'\t' -v unit="$unit" '!/^#/ && $2 == unit && $5 == "control"' "$table" | wc -l)
  have_data=$(awk -F'\t' -v unit="$unit" '!/^#/ && $2 == unit && $5 == "data"' "$table" | wc -l)
  need_control=$((control_rows - have_control))
  need_data=$((rows - control_rows - have_data))
  ((need_control < 0)) && need_control=0
  ((need_data < 0)) && need_data=0
  if ((need_control + need_data == 0)); then
    echo "$unit: the table holds its $rows rows, nothing to draw"
    continue
  fi

  # Collect the RTL files of the unit
  if [[ ! -f $file_list ]]; then
    echo "error: $unit: file list $file_list does not exist" >&2
    status=1
    continue
  fi
  files=()
  while read -r path; do
    case $path in
      "" | \#* | //* | -* | */gx_pkg.sv | */gx_top_large.sv | */gx_top_small.sv) ;;
      *.sv) files+=("$path") ;;
    esac
  done <"$file_list"

  # Find the test of each file
  declare -A test_of=()
  missing=0
  for path in "${files[@]}"; do
    module=$(basename "$path" .sv)
    test_of[$path]=$(awk -v dir="$testbench_dir/" -v module="$module" '
      /^[[:space:]]*(#|$)/ {next}
      index($2, dir) == 1 {
        if (first == "") first = $1
        if (index($3, module) == 1 && own == "") own = $1
      }
      END {print (own != "") ? own : first}' "$test_list")
    if [[ -z ${test_of[$path]} ]]; then
      missing=1
    fi
  done
  if ((missing)); then
    echo "error: $unit: $test_list has no test under $testbench_dir, nothing drawn" >&2
    status=1
    unset test_of
    continue
  fi

  # List candidate lines that no row holds yet
  python3 "$here/candidates.py" "$here/operators.txt" "${files[@]}" >"$scratch/options"
  awk -F'\t' -v taken="$scratch/taken" '
    BEGIN {while ((getline line <taken) > 0) held[line] = 1}
    !(($1 FS $5) in held)' "$scratch/options" >"$scratch/free"
  awk -F'\t' '!seen[$1 FS $2]++ {print $1 FS $2 FS $3}' "$scratch/free" >"$scratch/lines"
  echo "$unit: $(wc -l <"$scratch/lines") candidate lines in ${#files[@]} files"

  # Shuffle the lines and take each class in turn
  shuf --random-source=<(seeded_stream "$seed:$unit") "$scratch/lines" >"$scratch/order"
  awk -F'\t' -v control="$need_control" -v data="$need_data" '
    {line[NR] = $0; class[NR] = $3}
    END {
      for (i = 1; i <= NR; i++) {
        if (class[i] == "control" && control > 0) {control--; taken[i] = 1}
        if (class[i] == "data" && data > 0) {data--; taken[i] = 1}
      }
      # Fill a class that ran short from the other one
      spare = control + data
      if (spare > 0) {
        printf "short of %d control and %d data lines, filled from the other class\n", \
          control, data > "/dev/stderr"
      }
      for (i = 1; i <= NR && spare > 0; i++) {
        if (!taken[i]) {spare--; taken[i] = 1}
      }
      for (i = 1; i <= NR; i++) if (taken[i]) print line[i]
    }' "$scratch/order" >"$scratch/picked"

  # Pick the operator of each line and append its row
  while IFS=$'\t' read -r path number class; do
    choice=$(awk -F'\t' -v path="$path" -v number="$number" '$1 == path && $2 == number' \
      "$scratch/free" | shuf -n 1 --random-source=<(seeded_stream "$seed:$path:$number"))
    IFS=$'\t' read -r _ _ _ operator old new <<<"$choice"
    last_id=$((last_id + 1))
    id=$(printf 'M%02d' "$last_id")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$path" "$number" "$class" \
      "$operator" "${test_of[$path]}" "$old" "$new" >>"$table"
    echo "$id $path:$number $class $operator, caught by ${test_of[$path]}"
  done <"$scratch/picked"
  unset test_of
done

echo "$(awk -F'\t' '!/^#/ && $1 != "id"' "$table" | wc -l) rows in $table"
exit $status
