#!/usr/bin/env bash
# pnr.sh TOP NETLIST SDC OUTDIR: the OpenROAD flow scripts on laypnr from the
# synthesized netlist, then the sign-off report of syn/pnr_report.tcl
set -uo pipefail
top=$1; netlist=$(realpath "$2"); sdc=$(realpath "$3"); out=$4
[ -n "${FLOW_HOME:-}" ] || { echo "FLOW_HOME must name the OpenROAD flow scripts folder"; exit 1; }
# Every run starts afresh, since the flow redoes its steps on a second call
# anyway and a kept step could hide a new netlist
rm -rf "$out"
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$out"
  PNR_TOP="$top" PNR_NETLIST="$netlist" PNR_SDC="$sdc" NUM_CORES="${NUM_CORES:-4}"
  OPENROAD_EXE="$(command -v laypnr)" POST_DETAIL_ROUTE_TCL="$PWD/tools/route_finish.tcl")
# A flow that stops after writing the final layout (at its extraction) is
# still reported, and fails
flow_status=0
if ! "${flow[@]}" > "$out/flow.log" 2>&1; then
  tail -10 "$out/flow.log"
  echo "the layout flow failed"
  flow_status=1
  [ -e "$out/results/asap7/$top/base/6_final.odb" ] || exit 1
fi
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=pnr_report \
  PNR_EXTRACT_TCL="$PWD/tools/extract_faults.tcl" > "$out/report.log" 2>&1 || {
  tail -20 "$out/report.log"; echo "the sign-off report did not run"; exit 1; }
# The sign-off table, which fails on a missing or unparsed section as on a
# figure that misses
python3 syn/pnr_check.py "$out/reports/asap7/$top/base"
status=$?
[ $flow_status -eq 0 ] || status=1
exit $status
