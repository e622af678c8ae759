#!/usr/bin/env bash
# synth.sh TOP FILELIST SDC OUTDIR: synthesis, then the flip-flop and multiplier report
set -euo pipefail
top=$1; filelist=$2; sdc=$3; out=$4
mkdir -p "$out"
export TMPDIR=/tmp
if ! gatesyn tools/synth.tcl "$top" "$filelist" "$sdc" "$out" > "$out/synth.log" 2>&1; then
  tail -30 "$out/synth.log"
  exit 1
fi
grep -E "FLOW-04[0-2]|ERROR|latch|loop" "$out/synth.log" || true
# A constraint that gatesyn could not apply is only a warning there (SDC-002), so it fails the run here
if grep -q "SDC-002" "$out/synth.log"; then
  grep "SDC-002" "$out/synth.log"
  echo "synthesis dropped constraint lines"
  exit 1
fi
# The flip-flop and multiplier check decides the exit status, after the timing is appended
status=0
python3 tools/synth_report.py "$out/stat.txt" "$out/estimate.txt" "$top" | tee "$out/report.txt" || status=1
grep -q "FLOW-040" "$out/synth.log" || { echo "no layout estimate (FLOW-040) in the log"; exit 1; }
grep -q "^Path from" "$out/estimate.txt" || { echo "no path in the layout estimate"; exit 1; }
{ echo "layout estimate (FLOW-040), and its latest paths of each kind, every clock's paths ranked together:"
  grep -o "\[FLOW-040\].*" "$out/synth.log"; grep "^Path from" "$out/estimate.txt"; } | tee -a "$out/report.txt"
[ -s "$out/clocks.txt" ] || { echo "no per-clock timing report"; exit 1; }
{ echo "worst path into each clock (ideal clocks, wires by fan-out, before repair):"; paste -d ' ' - - < "$out/clocks.txt"; } | tee -a "$out/report.txt"
# A top with AXI4-Stream outputs gets the worst path to each group, cell by cell
if [ -s "$out/outputs.txt" ]; then
  { echo "worst path to each group of AXI4-Stream outputs (ideal clocks, wires by fan-out):"; cat "$out/outputs.txt"; } | tee -a "$out/report.txt"
fi
exit $status
