#!/usr/bin/env bash
# equiv.sh TOP CLOCK|- RESET|- OUTDIR GOLD_ROOT GATE_ROOT FILE...: proves the copy of
# FILE... under GATE_ROOT equal to the one under GOLD_ROOT, top module TOP.
# EQUIV_MACROS may name a list of macro models under GOLD_ROOT; their modules
# are kept as black boxes in both designs and compared at their pins.
set -uo pipefail
top=$1; clock=$2; reset=$3; out=$4; gold=$5; gate=$6; shift 6
wall=${EQUIV_WALL:-300}
export TMPDIR=/tmp
source "$(dirname "$0")/asap7_libs.sh"

rm -rf "$out"
mkdir -p "$out/in/st"
out=$(cd "$out" && pwd -P)
gold_files=(); gate_files=(); boxes=()
for file in "$@"; do
  gold_files+=("$gold/$file"); gate_files+=("$gate/$file")
done
if [ -n "${EQUIV_MACROS:-}" ]; then
  while read -r file; do
    [ -n "$file" ] || continue
    gold_files+=("$gold/$file"); gate_files+=("$gold/$file")
    for name in $(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$gold/$file"); do
      boxes+=(--blackbox "$name")
    done
  done < <(sed 's/#.*//' "$gold/$EQUIV_MACROS")
fi

# The golden is the unmutated RTL as eqcheck's reference, the candidate the
# mutated RTL synthesized to cells
if ! gatesyn ref --top "$top" "${boxes[@]}" --ignore-assertions --findings "$out/in/ref.findings" \
    -o "$out/in/ref.v" "${gold_files[@]}" > "$out/ref.log" 2>&1; then
  tail -5 "$out/ref.log"; echo "reference not written"; exit 1
fi
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
if ! gatesyn --top "$top" "${boxes[@]}" "${lib_args[@]}" --threads 2 --same-polarity --stages "$out/in/st" \
    -o "$out/in/net.v" "${gate_files[@]}" > "$out/synth.log" 2>&1; then
  tail -5 "$out/synth.log"; echo "candidate not synthesized"; exit 1
fi

# Both designs start from a reset of two clock edges, and registers are
# matched by function, not by name. A combinational top (clock -) is compared
# as it is.
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["; printf "'%s', " "${libs[@]:0:4}"; printf "'%s']\n" "${libs[4]}"
  echo "coarse_cells: true"
  echo "golden_x: free"
  if [ "$clock" != - ]; then
    echo "registers: free"
    echo "mode: reset"
    echo "reset: {$reset: 0}"
    echo "reset_cycles: 2"
    echo "clock: ['$clock']"
  fi
  echo "hints: ['in/st']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: $wall"
} > "$out/job.yaml"
(cd "$out" && timeout $((wall + 60)) eqcheck --config job.yaml > eqcheck.log 2>&1)
status=$?
grep -o "Verdict: .*" "$out/eqcheck.log" | cut -c1-200 || echo "no verdict in the log"
# Only exit 0 is a proof; 2 (no answer) and a time-out fail like a difference
exit $status
