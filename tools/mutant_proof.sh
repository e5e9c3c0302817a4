#!/usr/bin/env bash
# Mutant equivalence with gatesyn and eqcheck
#
# Run by formal/mutants/prove.sh through MUTANT_PROOF_COMMAND. The mutant copy
# is synthesized, then eqcheck proves its netlist equal to the reference of
# the mutant and to the reference of the original, both from one reset cycle
# with registers free. Both must pass, so the original and the mutant are
# equal at the ports of PROOF_TOP.
set -euo pipefail

for variable in PROOF_ORIGINAL PROOF_MUTANT PROOF_TOP PROOF_FILES PROOF_DIR; do
  if [[ -z ${!variable:-} ]]; then
    echo "error: $variable is not set" >&2
    exit 2
  fi
done
threads=${JOBS:-2}
library_dir=${PROOF_LIBRARY_DIR:-${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM}
libraries=(
  "$library_dir/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz"
  "$library_dir/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz"
  "$library_dir/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz"
  "$library_dir/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz"
  "$library_dir/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib"
)

# Options shared by the references and the netlist
read -ra files <<<"$PROOF_FILES"
options=(--top "$PROOF_TOP")
for parameter in ${PROOF_PARAMETERS:-}; do
  options+=(-G "$parameter")
done
if [[ -n ${PROOF_BOXES:-} ]]; then
  for box in $PROOF_BOXES; do
    options+=(--blackbox "$box")
  done
  options+=(--boxes-by-parameters)
fi
library_options=()
for library in "${libraries[@]}"; do
  library_options+=(--lib "$library")
done

# eqcheck refuses inputs in its own folder, so they go one folder below
work=$(realpath "$PROOF_DIR")
mkdir -p "$work/original" "$work/mutant/stages"

echo "== reference of the original"
(cd "$PROOF_ORIGINAL" && gatesyn ref "${options[@]}" -o "$work/original/ref.v" "${files[@]}")
echo "== reference of the mutant"
(cd "$PROOF_MUTANT" && gatesyn ref "${options[@]}" -o "$work/mutant/ref.v" "${files[@]}")
echo "== netlist of the mutant"
(cd "$PROOF_MUTANT" && gatesyn "${options[@]}" "${library_options[@]}" --same-polarity \
  --threads "$threads" --stages "$work/mutant/stages" -o "$work/mutant/net.v" "${files[@]}")

# Write a job that compares the netlist with one reference
write_job() {
  local golden=$1 job=$2 library list=""
  for library in "${libraries[@]}"; do
    list+="${list:+, }'$library'"
  done
  cat >"$job" <<JOB
input_paths:
  - ['$golden/ref.v', '$golden/ref.v.boxes']
  - ['mutant/net.v', '$golden/ref.v.boxes']
verilog_design1_top: '$PROOF_TOP'
verilog_design2_top: '$PROOF_TOP'
liberty_files: [$list]
mode: reset
reset: {rst_n: 0}
reset_cycles: 1
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['mutant/stages']
threads: $threads
budget_wall_s: ${PROOF_BUDGET:-600}
report_json: $golden.json
JOB
}

cd "$work"
for golden in mutant original; do
  echo "== netlist of the mutant against the reference of the $golden"
  write_job "$golden" "$golden.yaml"
  eqcheck --config "$golden.yaml"
done
echo "== equivalent"
