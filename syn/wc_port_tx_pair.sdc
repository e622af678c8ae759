# Constraints of the transmit shim pair, ASAP7 units (ps), with the same port
# budgets and crossing limits as the product build
set core_period 2222
set gmii_period 8000
set xgmii_period 6400
set sync_setup 100

create_clock -name clk -period $core_period [get_ports clk]
create_clock -name gmii_tx_clk -period $gmii_period [get_ports gmii_tx_clk]
create_clock -name xgmii_tx_clk -period $xgmii_period [get_ports xgmii_tx_clk]

# Core-side ports. The Gray count comes from a core register in the product.
set core_inputs [get_ports {stamp_ready* slot_valid* slot\[* slot_clear*}]
set core_outputs [get_ports {stamp_valid* stamp\[* slot_ready* slot_busy* tx_up* fallback_count_pulse*}]
set_input_delay -clock clk -max [expr {0.4 * $core_period}] $core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock clk -max [expr {0.4 * $core_period}] $core_outputs
set_output_delay -clock clk -min [expr {0.05 * $core_period}] $core_outputs
set_input_delay -clock clk -max 0 [get_ports count_gray*]

# Line-side ports
foreach {kind period inputs outputs} [list \
    gmii $gmii_period {gmii_txd_in* gmii_tx_en_in gmii_tx_er_in} {gmii_txd_out* gmii_tx_en_out gmii_tx_er_out} \
    xgmii $xgmii_period {xgmii_txd_in* xgmii_txc_in*} {xgmii_txd_out* xgmii_txc_out*}] {
  set_input_delay -clock ${kind}_tx_clk -max [expr {0.3 * $period}] [get_ports $inputs]
  set_input_delay -clock ${kind}_tx_clk -min [expr {0.05 * $period}] [get_ports $inputs]
  set_output_delay -clock ${kind}_tx_clk -max [expr {0.3 * $period}] [get_ports $outputs]
  set_output_delay -clock ${kind}_tx_clk -min [expr {0.05 * $period}] [get_ports $outputs]
}

set_false_path -from [get_ports {rst_n *_rst_n}]

# Crossings, as in the product constraints
foreach {shim period} [list u_gmii $gmii_period u_xgmii $xgmii_period] {
  set_max_delay -ignore_clock_latency $core_period -from [get_ports count_gray*] \
    -to [get_pins $shim/u_count_sync/meta*/D]
  set_max_delay -ignore_clock_latency $core_period -to [get_pins $shim/u_fifo/u_rd_ptr_sync/meta*/D]
  set_max_delay -ignore_clock_latency $period -to [get_pins $shim/u_fifo/u_wr_ptr_sync/meta*/D]
  set_max_delay -ignore_clock_latency [expr {2 * $core_period - $sync_setup}] -from [get_cells $shim/u_fifo/mem*]
  set_max_delay -ignore_clock_latency $period -to [get_pins $shim/u_fifo/u_reset/u_rd_peer_sync/meta*/D]
  set_max_delay -ignore_clock_latency $core_period -to [get_pins $shim/u_fifo/u_reset/u_wr_peer_sync/meta*/D]
  set_false_path -from [get_clocks clk] -to [get_cells $shim/u_fifo/u_reset/u_wr_held_rst_sync/*]
  set_max_delay -ignore_clock_latency $period -to [get_pins $shim/u_toggle_sync/meta*/D]
}

# One-step slot handshake: the request and acknowledge toggles get the core
# period. The slot data is held by the core until acknowledged and read in
# the transmit clock without a destination copy, so it is limited the same way.
set_max_delay -ignore_clock_latency $core_period -from [get_ports {slot\[*}] \
  -to [get_clocks {gmii_tx_clk xgmii_tx_clk}]
set_max_delay -ignore_clock_latency $core_period -from [get_cells {u_gmii/command_clear* u_xgmii/command_clear*}] \
  -to [get_clocks {gmii_tx_clk xgmii_tx_clk}]
foreach sync [get_cells -hierarchical -quiet {u_request_sync u_ack_sync}] {
  set_max_delay -ignore_clock_latency $core_period -to [get_pins "[get_full_name $sync]/meta*/D"]
}
foreach held [get_cells -hierarchical -quiet u_dst_held_rst_sync] {
  set_false_path -from [get_clocks clk] -to [get_cells "[get_full_name $held]/*"]
}
