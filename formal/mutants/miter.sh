#!/usr/bin/env bash
# Mutant equivalence on a miter of the two RTL copies, proved by ABC
set -euo pipefail

for variable in PROOF_ORIGINAL PROOF_MUTANT PROOF_TOP PROOF_FILES PROOF_DIR; do
  if [[ -z ${!variable:-} ]]; then
    echo "error: $variable is not set" >&2
    exit 2
  fi
done
limit=${PROOF_BUDGET:-600}
work=$(realpath "$PROOF_DIR")
mkdir -p "$work"

read_options="$PROOF_FILES --top $PROOF_TOP"
for parameter in ${PROOF_PARAMETERS:-}; do
  read_options+=" -G $parameter"
done

# Keep boxes as instances, then turn their pins into ports of the top
# Both copies then share the outputs of each box and compare its inputs.
boxes=""
for box in ${PROOF_BOXES:-}; do
  read_options+=" --blackboxed-module $box"
  boxes+=" $PROOF_TOP/t:$box*"
done

# Flatten both copies at once
flatten() {
  local copy=$1 source_dir=$2
  (cd "$source_dir" && yosys -q -l "$work/$copy.log" -p "
    read_slang $read_options
    hierarchy -check -top $PROOF_TOP
    proc
    flatten
    ${boxes:+expose -evert$boxes}
    hierarchy -top $PROOF_TOP
    memory_map
    opt_clean
    async2sync
    stat
    write_rtlil $work/$copy.il")
}
echo "== flatten both copies"
flatten original "$PROOF_ORIGINAL" &
original_job=$!
flatten mutant "$PROOF_MUTANT" &
mutant_job=$!
wait "$original_job"
wait "$mutant_job"

# Build the miter
# Both copies start from all-zero flip-flops, storage without a reset
# included, and the asynchronous reset is synchronous. Every trace after a
# reset of the block is a trace from that start with rst_n low first.
echo "== miter"
yosys -q -l "$work/miter.log" -p "
  read_rtlil $work/original.il
  rename $PROOF_TOP original
  read_rtlil $work/mutant.il
  rename $PROOF_TOP mutant
  miter -equiv -flatten original mutant miter
  hierarchy -top miter
  setundef -undriven -anyseq
  setundef -init -zero
  opt -fast
  techmap
  opt -fast
  dffunmap
  aigmap
  setundef -zero
  opt_clean
  stat
  write_aiger -zinit $work/miter.aig"

# Prove that the miter never triggers
# Merge the registers that induction shows equal (signal correspondence)
# first, because dprove alone made no progress on the large control block.
# dprove then searches the rest for a difference and proves it by induction
# and reachability.
echo "== sequential equivalence, $limit s for the reachability step"
yosys-abc -c "read_aiger $work/miter.aig; print_stats; &get; &scorr; &put; print_stats; dprove -T $limit" \
  | tee "$work/dprove.log"
if grep -q 'Networks are equivalent' "$work/dprove.log"; then
  echo "== equivalent"
  exit 0
fi
if grep -qi 'not equivalent' "$work/dprove.log"; then
  echo "== not equivalent"
  exit 1
fi
echo "== undecided"
exit 3
