#!/usr/bin/env bash
# pnr_equiv.sh TOP FILELIST NETLIST STAGES OUTDIR: proves the routed netlist
# equal to the RTL of FILELIST, guided by the synthesis stages. With
# GOLDEN_NETLIST set, the golden is that netlist (the synthesized one) instead
# of the RTL, and STAGES is not used.
set -uo pipefail
top=$1; filelist=$2; netlist=$3; stages=$4; out=$5
wall=${EQUIV_WALL:-3600}
export TMPDIR=/tmp
source "$(dirname "$0")/asap7_libs.sh"

# eqcheck refuses links and inputs in its working folder, so the inputs are
# copied one folder below a real one
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
cp "$netlist" "$out/in/net.v"
if [ -n "${GOLDEN_NETLIST:-}" ]; then
  cp "$GOLDEN_NETLIST" "$out/in/gold.v"
else
  cp -r "$stages" "$out/in/st"
fi
# RAM macros named by the wrappers are black boxes, compared at their pins
macro_libs=()
for macro in $(sed 's/#.*//' "$filelist" | xargs grep -ohE "fake(ram7|regfile)_[0-9]+x[0-9]+" | sort -u); do
  macro_libs+=(--lib "$lib_dir/$macro.lib")
  libs+=("$lib_dir/$macro.lib")
done
if ! gatesyn ref --top "$top" --ignore-assertions --findings "$out/in/ref.findings" "${macro_libs[@]}" \
    -o "$out/in/ref.v" -f "$filelist" > "$out/ref.log" 2>&1; then
  tail -5 "$out/ref.log"; echo "reference not written"; exit 1
fi

# Every clock and reset port of the top, read from the reference
ports=$(grep -oE "input (\[[0-9]+:0\] )?[a-z_]*(clk|rst_n)\b" "$out/in/ref.v" | sort -u)
clocks=(); resets=()
while read -r _ range name; do
  [ -z "$range" ] && continue
  if [ -z "$name" ]; then name=$range; range=""; fi
  if [ -n "$range" ]; then
    high=$(echo "$range" | sed -E 's/\[([0-9]+):0\]/\1/')
    for ((bit = 0; bit <= high; bit++)); do
      case $name in *clk) clocks+=("'$name[$bit]'") ;; *) resets+=("'$name[$bit]': 0") ;; esac
    done
  else
    case $name in *clk) clocks+=("'$name'") ;; *) resets+=("'$name': 0") ;; esac
  fi
done <<< "$ports"
[ ${#clocks[@]} -gt 0 ] && [ ${#resets[@]} -gt 0 ] || { echo "no clock or reset ports found"; exit 1; }

# Both designs start from a reset of two clock edges, registers are matched
# by function, and with several clocks the pulse rule is off
join() { local IFS=,; echo "$*"; }
{
  echo "input_paths:"
  if [ -n "${GOLDEN_NETLIST:-}" ]; then
    echo "  - ['in/gold.v']"
    echo "  - ['in/net.v']"
    echo "coarse_cells: false"
  else
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "coarse_cells: true"
    echo "hints: ['in/st']"
  fi
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s'\n" "${libs[@]}" | paste -sd,)]"
  echo "golden_x: free"
  echo "registers: free"
  echo "mode: reset"
  echo "reset: {$(join "${resets[@]}")}"
  echo "reset_cycles: 2"
  echo "clock: [$(join "${clocks[@]}")]"
  echo "control_rule: off"
  echo "crossings: best_effort"
  echo "threads: ${EQUIV_THREADS:-4}"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: $wall"
} > "$out/job.yaml"
start=$(date +%s)
(cd "$out" && timeout $((wall + 120)) eqcheck --config job.yaml > eqcheck.log 2>&1)
status=$?
echo "exit $status after $(($(date +%s) - start)) s"
grep -o "Verdict: .*" "$out/eqcheck.log" | cut -c1-300 || echo "no verdict in the log"
# Only exit 0 is a proof; 2 (no answer) and a time-out fail like a difference
exit $status
