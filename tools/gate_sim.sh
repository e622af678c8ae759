#!/usr/bin/env bash
# gate_sim.sh NETLIST TOP SEED LOG SOURCE... [+plusarg ...]: runs a testbench on
# a netlist in Poppy, with the platform's cell models and the project's macro
# models, from unknown state and without cell delays
set -u
netlist=$1; top=$2; seed=$3; log=$4; shift 4
[ -n "${FLOW_HOME:-}" ] || { echo "FLOW_HOME must name the OpenROAD flow scripts folder"; exit 1; }
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=()
for file in "$cells"/*RVT*.v "$cells"/empty.v; do models+=(-v "$file"); done
# Testbenches set the top's configuration parameter, which the netlist lacks,
# so a copy of the netlist gets one that nothing reads
copy=${log%.log}.netlist.v
sed -E 's/^module wc_gptp\(/module wc_gptp #(parameter CFG = 0) (/' "$netlist" > "$copy"
poppy sim --threads 1 -nospecify --top "$top" --seed "$seed" \
  "${models[@]}" -f rtl/macro_models.f "$copy" "$@" > "$log" 2>&1
status=$?
grep -q "TEST PASSED" "$log" || status=1
tail -3 "$log"
exit $status
