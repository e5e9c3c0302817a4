#!/usr/bin/env bash
# Netlist equivalence with gatesyn's reference and eqcheck
#
# Usage: tools/equiv.sh NAME NETLIST
#
# With EQUIV_GOLDEN_NETLIST set, the golden is that netlist instead of the
# reference of the RTL, and registers are paired one to one by name.
set -euo pipefail

if [[ $# -ne 2 ]]; then
  echo "usage: $0 NAME NETLIST" >&2
  exit 2
fi
name=$1
netlist=$2
for variable in EQUIV_TOP EQUIV_FILES EQUIV_LIBS EQUIV_DIR EQUIV_CLOCKS; do
  if [[ -z ${!variable:-} ]]; then
    echo "error: $variable is not set" >&2
    exit 2
  fi
done
if [[ ! -f $netlist ]]; then
  echo "error: no netlist $netlist" >&2
  exit 1
fi
stages=${EQUIV_STAGES:-}
if [[ -n $stages && ! -f $stages/ladder.txt ]]; then
  echo "error: no stages of synthesis in $stages" >&2
  exit 1
fi
threads=${EQUIV_THREADS:-${JOBS:-2}}
budget=${EQUIV_BUDGET:-3600}
read -ra libraries <<<"$EQUIV_LIBS"
read -ra clocks <<<"$EQUIV_CLOCKS"
read -ra physical <<<"${EQUIV_PHYSICAL:-}"

mkdir -p "$EQUIV_DIR"
work=$(realpath "$EQUIV_DIR")

golden_netlist=${EQUIV_GOLDEN_NETLIST:-}
if [[ -n $golden_netlist && ! -f $golden_netlist ]]; then
  echo "error: no golden netlist $golden_netlist" >&2
  exit 1
fi

if [[ -z $golden_netlist ]]; then
  # Write the reference of the RTL
  echo "== equiv $name: reference of $EQUIV_TOP"
  mkdir -p "$work/ref"
  library_options=()
  for library in "${libraries[@]}"; do
    library_options+=(--lib "$library")
  done
  gatesyn ref --top "$EQUIV_TOP" "${library_options[@]}" --threads "$threads" \
    --findings "$work/ref/findings.txt" -o "$work/ref/ref.v" -f "$EQUIV_FILES" \
    >"$work/ref/ref.log" 2>&1 || {
    tail -n 20 "$work/ref/ref.log"
    echo "error: the reference was not written" >&2
    exit 1
  }

  # Let an x of the reference take any value where the RTL leaves values open
  golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/ref/findings.txt"; then
    golden_x=dont_care
    echo "== equiv $name: the reference holds x, so golden_x is dont_care"
    grep -E '^(x|undriven|full_case|parallel_case) |can pass the end' "$work/ref/findings.txt" |
      sed 's/^/   /' || true
  fi
fi

# Copy the netlist and its stages below the work folder
# eqcheck refuses inputs in its own folder and paths through symbolic links.
echo "== equiv $name: netlist $netlist"
rm -rf "${work:?}/$name"
mkdir -p "$work/$name"
cp "$netlist" "$work/$name/netlist.v"
if [[ -n $golden_netlist ]]; then
  echo "== equiv $name: golden netlist $golden_netlist"
  cp "$golden_netlist" "$work/$name/golden.v"
fi
hints=""
if [[ -n $stages ]]; then
  cp -r "$stages" "$work/$name/stages"
  hints="hints: ['$name/stages']"
fi

# Drop only the cells without logic that the netlist holds
dropped=()
if [[ ${#physical[@]} -gt 0 ]]; then
  echo "== equiv $name: cells without logic in the netlist"
  for cell in "${physical[@]}"; do
    count=$(grep -cE "^\s*$cell\s" "$work/$name/netlist.v" || true)
    printf '   %-24s %s\n' "$cell" "$count"
    if [[ $count -gt 0 ]]; then
      dropped+=("$cell")
    fi
  done
fi

# Write the job
quoted() {
  local item list=""
  for item in "$@"; do
    list+="${list:+, }'$item'"
  done
  printf '[%s]' "$list"
}
job=$work/$name.yaml
{
  echo "input_paths:"
  if [[ -n $golden_netlist ]]; then
    echo "  - ['$name/golden.v']"
    echo "  - ['$name/netlist.v']"
  else
    echo "  - ['ref/ref.v', 'ref/ref.v.boxes']"
    echo "  - ['$name/netlist.v', 'ref/ref.v.boxes']"
  fi
  echo "verilog_design1_top: '$EQUIV_TOP'"
  echo "verilog_design2_top: '$EQUIV_TOP'"
  echo "liberty_files: $(quoted "${libraries[@]}")"
  if [[ -n $golden_netlist ]]; then
    echo "registers: paired"
  else
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
  fi
  echo "clock: $(quoted "${clocks[@]}")"
  if [[ ${#dropped[@]} -gt 0 ]]; then
    echo "ignored_cells: $(quoted "${dropped[@]}")"
  fi
  [[ -n $hints ]] && echo "$hints"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  if [[ -n ${EQUIV_MEMORY:-} ]]; then
    echo "budget_rss_gb: $EQUIV_MEMORY"
  fi
  echo "report_json: $name.json"
  echo "log_file: $name.log"
} >"$job"
echo "== equiv $name: job $job"
sed 's/^/   /' "$job"

# Run in the work folder, and pass on exit 0 alone
echo "== equiv $name: eqcheck, budget $budget s"
start=$SECONDS
status=0
(cd "$work" && eqcheck --config "$name.yaml") >"$work/$name.out" 2>&1 || status=$?
tail -n 30 "$work/$name.out" | sed 's/^/   /'
elapsed=$((SECONDS - start))
case $status in
  0) echo "== equiv $name: equivalent ($elapsed s)" ;;
  1) echo "== equiv $name: NOT equivalent ($elapsed s), see $work/$name.out" ;;
  2) echo "== equiv $name: no answer within the budget ($elapsed s), which is not a pass" ;;
  *) echo "== equiv $name: eqcheck stopped with exit $status ($elapsed s), see $work/$name.out" ;;
esac
exit $((status == 0 ? 0 : 1))
