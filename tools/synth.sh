#!/usr/bin/env bash
# Synthesis and timing with gatesyn
set -euo pipefail

out=${SYNTH_OUT:?SYNTH_OUT is not set}
stages=${SYNTH_STAGES:-}
mkdir -p "$out"
rm -f "$out/summary.txt"

# Clear the stages of an earlier run, so that a proof never reads stale ones
if [[ -n $stages ]]; then
  rm -rf "$stages"
fi
"${SYNTH:-gatesyn}" "$(dirname "$0")/synth.tcl" 2>&1 | tee "$out/synth.log"
if [[ -n $stages && ! -f $stages/ladder.txt ]]; then
  echo "error: synthesis wrote no stages to $stages" >&2
  exit 1
fi

# Add the slack of the layout estimate (note FLOW-040) to the summary
note=$(grep -m 1 '\[FLOW-040\]' "$out/synth.log" || true)
if [[ $note =~ met\ with\ (-?[0-9.]+)\ ps ]]; then
  slack=${BASH_REMATCH[1]}
elif [[ $note =~ missed\ by\ (-?[0-9.]+)\ ps ]]; then
  slack=-${BASH_REMATCH[1]}
else
  echo "error: no slack in the log of synthesis" >&2
  exit 1
fi
if [[ ! -f $out/summary.txt ]]; then
  echo "error: synthesis wrote no summary" >&2
  exit 1
fi
printf '%-30s %s ps\n' 'worst setup slack, estimate' "$slack" >>"$out/summary.txt"

echo "== synth: summary ($out/summary.txt)"
sed 's/^/   /' "$out/summary.txt"

# Fail when the estimate misses the clock
if [[ $slack == -* ]]; then
  echo "error: the clock is missed by ${slack#-} ps by the estimate of the layout" >&2
  exit 1
fi
