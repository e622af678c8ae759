#!/usr/bin/env bash
# pnr.sh TOP NETLIST SDC OUTDIR: the OpenROAD flow scripts on laypnr from the
# synthesized netlist, then the sign-off report of syn/pnr_report.tcl
set -uo pipefail
top=$1; netlist=$(realpath "$2"); sdc=$(realpath "$3"); out=$4
[ -n "${FLOW_HOME:-}" ] || { echo "FLOW_HOME must name the OpenROAD flow scripts folder"; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$out"
  PNR_TOP="$top" PNR_NETLIST="$netlist" PNR_SDC="$sdc" NUM_CORES="${NUM_CORES:-4}"
  OPENROAD_EXE="$(command -v laypnr)")
if ! "${flow[@]}" > "$out/flow.log" 2>&1; then
  tail -30 "$out/flow.log"
  echo "the layout flow failed"
  exit 1
fi
grep -h "Elapsed time" "$out"/logs/asap7/"$top"/base/*.log | awk '{print $3}' | tr '\n' ' ' > "$out/times.txt"
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=pnr_report > "$out/report.log" 2>&1
status=$?
summary=$out/reports/asap7/$top/base/pnr_summary.txt
[ -s "$summary" ] || { tail -20 "$out/report.log"; echo "no sign-off summary"; exit 1; }
cat "$summary"
exit $status
