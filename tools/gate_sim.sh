#!/usr/bin/env bash
# gate_sim.sh NETLIST TOP SEED LOG SOURCE... [+plusarg ...]: runs a testbench on
# a netlist in Poppy, with the platform's cell models and the project's macro
# models, from unknown state and without cell delays. With GATE_SUFFIX set, the
# netlist's modules are renamed with that suffix instead
set -u
netlist=$1; top=$2; seed=$3; log=$4; shift 4
[ -n "${FLOW_HOME:-}" ] || { echo "FLOW_HOME must name the OpenROAD flow scripts folder"; exit 1; }
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=()
for file in "$cells"/*RVT*.v "$cells"/empty.v; do models+=(-v "$file"); done
copy=${log%.log}.netlist.v
if [ -n "${GATE_SUFFIX:-}" ]; then
  # Every module of the copy, and every instance of one, takes the suffix, so the
  # netlist can sit beside the RTL it came from
  awk -v suffix="$GATE_SUFFIX" '
    function base(word) { sub(/\(.*/, "", word); return word }
    function rename(name, at) { at = index($0, name); $0 = substr($0, 1, at - 1) name suffix substr($0, at + length(name)) }
    NR == FNR { if ($1 == "module") ours[base($2)] = 1; next }
    $1 == "module" { rename(base($2)) }
    ($1 in ours) { rename($1) }
    { print }' "$netlist" "$netlist" > "$copy"
else
  # Testbenches set the top's configuration parameter, which the netlist lacks,
  # so a copy of the netlist gets one that nothing reads
  sed -E 's/^module wc_gptp\(/module wc_gptp #(parameter CFG = 0) (/' "$netlist" > "$copy"
fi
poppy sim --threads 1 -nospecify --top "$top" --seed "$seed" \
  "${models[@]}" -f rtl/macro_models.f "$copy" "$@" > "$log" 2>&1
status=$?
grep -q "TEST PASSED" "$log" || status=1
tail -3 "$log"
# CPU seconds of the simulation, user and system together
times > "$log.times"
awk 'NR == 2 { split($1, u, "m"); split($2, s, "m"); printf "simulation CPU seconds: %.0f\n", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' "$log.times"
exit $status
