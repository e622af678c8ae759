#!/usr/bin/env bash
# unit_equiv.sh TOP FILELIST NETLIST STAGES OUTDIR [UNIT...]: proves a netlist
# whose modules keep their ports, as synth.tcl writes it, equal to the RTL one
# unit at a time. Each proof takes the top with every instance of one
# unit as built and all other units as black boxes, compared at their pins,
# so together they cover every unit and the top's own logic and wiring.
# Without UNIT the units are the modules of the top's instances, but for
# those also used inside another module, which stay with the top's logic.
# EQUIV_APART names units proved as tops of their own, with their ports free,
# and boxed in every other proof, which so covers their wiring.
# EQUIV_PROVE may name a few of the units to prove alone. EQUIV_UNSET=chosen
# lets registers that no reset sets power up as chosen after the reset, which
# is a weaker claim, and the summary says so on each line.
set -uo pipefail
top=$1; filelist=$2; netlist=$(realpath "$3"); stages=$(realpath "$4"); out=$5; shift 5
units=("$@")
wall=${EQUIV_WALL:-1800}
export TMPDIR=/tmp
tools=$(cd "$(dirname "$0")" && pwd)
source "$tools/asap7_libs.sh"
if [ ${#units[@]} -eq 0 ]; then
  read -r -a units < <(python3 "$tools/box_units.py" --units "$netlist" "$top")
fi
[ ${#units[@]} -gt 1 ] || { echo "fewer than two units"; exit 1; }
echo "units: ${units[*]}"

rm -rf "$out"
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
macro_libs=()
for macro in $(sed 's/#.*//' "$filelist" | xargs grep -ohE "fake(ram7|regfile)_[0-9]+x[0-9]+" | sort -u); do
  macro_libs+=(--lib "$lib_dir/$macro.lib")
  libs+=("$lib_dir/$macro.lib")
done

status=0
printf "%-16s %-8s %8s  %s\n" unit exit seconds verdict | tee "$out/summary.txt"
for unit in ${EQUIV_PROVE:-${units[@]}}; do
  dir=$out/$unit
  mkdir -p "$dir/in"
  boxes=()
  for other in "${units[@]}"; do
    [ "$other" = "$unit" ] || boxes+=(--blackbox "$other")
  done
  apart=0
  [[ " ${EQUIV_APART:-} " == *" $unit "* ]] && apart=1
  start=$(date +%s)

  # Reference with the other units boxed, one box per set of parameters, and
  # the netlist cut to match, or the unit alone
  if [ $apart -eq 1 ]; then
    proof_top=$unit
    ref_args=(--top "$unit")
    cut=(--apart "$netlist" "$unit" "$dir/in/net.v")
  else
    proof_top=$top
    ref_args=(--top "$top" --boxes-by-parameters "${boxes[@]}")
    cut=("$netlist" "$dir/in/ref.v" "$top" "$dir/in/net.v")
  fi
  if ! gatesyn ref "${ref_args[@]}" --ignore-assertions \
      --findings "$dir/in/ref.findings" "${macro_libs[@]}" -o "$dir/in/ref.v" -f "$filelist" \
      > "$dir/ref.log" 2>&1; then
    tail -5 "$dir/ref.log"
    printf "%-16s %-8s %8s  %s\n" "$unit" - - "reference not written" | tee -a "$out/summary.txt"
    status=1
    continue
  fi
  if ! python3 "$tools/box_units.py" "${cut[@]}" > "$dir/box.log" 2>&1; then
    cat "$dir/box.log"
    printf "%-16s %-8s %8s  %s\n" "$unit" - - "netlist not cut" | tee -a "$out/summary.txt"
    status=1
    continue
  fi
  # The stages are those of the whole design, so a unit apart goes unguided
  [ $apart -eq 1 ] || cp -r "$stages" "$dir/in/st"

  # Every clock and reset port of the top
  ports=$(grep -oE "input (\[[0-9]+:0\] )?[a-z_]*(clk|rst_n)\b" "$dir/in/ref.v" | sort -u)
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

  # Both designs start from a reset of two clock edges, registers are matched
  # by function, and with several clocks the pulse rule is off
  join() { local IFS=,; echo "$*"; }
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$proof_top'"
    echo "verilog_design2_top: '$proof_top'"
    echo "liberty_files: [$(printf "'%s'\n" "${libs[@]}" | paste -sd,)]"
    echo "coarse_cells: true"
    echo "golden_x: free"
    echo "registers: free"
    echo "mode: reset"
    echo "reset: {$(join "${resets[@]}")}"
    echo "reset_cycles: 2"
    echo "clock: [$(join "${clocks[@]}")]"
    if [ ${#clocks[@]} -gt 1 ]; then
      echo "control_rule: off"
      echo "crossings: best_effort"
    fi
    [ $apart -eq 1 ] || echo "hints: ['in/st']"
    [ "${EQUIV_UNSET:-}" = chosen ] && echo "unset_registers: chosen_after_reset"
    echo "threads: ${EQUIV_THREADS:-2}"
    echo "report_json: 'report.json'"
    echo "budget_wall_s: $wall"
  } > "$dir/job.yaml"
  (cd "$dir" && timeout $((wall + 120)) eqcheck --config job.yaml > eqcheck.log 2>&1)
  code=$?
  verdict=$(grep -o "Verdict: .*" "$dir/eqcheck.log" | cut -c1-160)
  [ "${EQUIV_UNSET:-}" = chosen ] && verdict="(unset registers chosen after reset) $verdict"
  printf "%-16s %-8s %8s  %s\n" "$unit" "$code" $(($(date +%s) - start)) "${verdict:-no verdict in the log}" \
    | tee -a "$out/summary.txt"
  # Only exit 0 is a proof; 2 (no answer) and a time-out fail like a difference
  [ $code -eq 0 ] || status=1
done
exit $status
