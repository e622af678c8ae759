+define+WC_GATE_NETLIST
-f dv/gate/chain_tb.f
