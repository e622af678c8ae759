# Whitecap-gPTP timing constraints for the product build, ASAP7 units (ps)
set core_period 2222
set gmii_period 8000
set xgmii_period 6400
set num_gmii 8
set num_xgmii 2
# Part of a core period kept for the setup window of a synchronizer's first flop
set sync_setup 100

# Port names of bit b of a flattened per-port vector
proc port_bits {name index width} {
  set names {}
  for {set bit [expr {$index * $width}]} {$bit < ($index + 1) * $width} {incr bit} {
    lappend names "$name\[$bit\]"
  }
  return $names
}

create_clock -name clk -period $core_period [get_ports clk]

# Every port half has a clock of its own, unrelated to the core and to the
# others. The clocks are not declared asynchronous as a group, because a clock
# group would override the crossing limits below. Each crossing is named
# instead, and a crossing left out is timed as a synchronous path and shows up
# as a violation.
foreach {kind count period} [list gmii $num_gmii $gmii_period xgmii $num_xgmii $xgmii_period] {
  for {set i 0} {$i < $count} {incr i} {
    foreach half {rx tx} {
      set clock_name ${kind}_${half}_clk_$i
      create_clock -name $clock_name -period $period [get_ports [port_bits ${kind}_${half}_clk $i 1]]
    }
  }
}

# Core-side ports. They meet the bridge's own registered logic on the core
# clock, so each side gets 40% of the period for its clock-to-out or setup
# and the wire, and the engine keeps the other 60%.
set core_inputs [get_ports {s_axil_awaddr* s_axil_awprot* s_axil_awvalid s_axil_wdata* s_axil_wstrb*
  s_axil_wvalid s_axil_bready s_axil_araddr* s_axil_arprot* s_axil_arvalid s_axil_rready
  m_axis_tready* cpl_valid* cpl_tag* cpl_dropped*}]
set core_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bresp* s_axil_bvalid s_axil_arready
  s_axil_rdata* s_axil_rresp* s_axil_rvalid m_axis_tdata* m_axis_tkeep* m_axis_tlast* m_axis_tuser*
  m_axis_tvalid* pps_out* trigger_out* time_seconds* time_nanoseconds* time_valid irq}]
# Latest arrival: the driving flop's clock-to-out and the wire
set_input_delay -clock clk -max [expr {0.4 * $core_period}] $core_inputs
# Earliest arrival: the driving flop's shortest clock-to-out
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs
# Receiver's input logic and setup
set_output_delay -clock clk -max [expr {0.4 * $core_period}] $core_outputs
# Receiver's hold: the output must not change for 2% of the period after the edge
set_output_delay -clock clk -min [expr {-0.02 * $core_period}] $core_outputs

# Line-side ports, each timed to its own half's clock. The MAC and the PHY
# interface register them next to the engine, and the transmit data passes
# straight through the shim, so 30% of the period is left outside on each
# side and 40% for the pass-through.
for {set i 0} {$i < $num_gmii} {incr i} {
  set rx_inputs [get_ports [concat [port_bits gmii_rxd $i 8] [port_bits gmii_rx_dv $i 1] [port_bits gmii_rx_er $i 1]]]
  set tx_inputs [get_ports [concat [port_bits gmii_txd_in $i 8] [port_bits gmii_tx_en_in $i 1] [port_bits gmii_tx_er_in $i 1]]]
  set tx_outputs [get_ports [concat [port_bits gmii_txd_out $i 8] [port_bits gmii_tx_en_out $i 1] [port_bits gmii_tx_er_out $i 1]]]
  # Latest arrival: the PHY interface's or MAC's clock-to-out and the wire
  set_input_delay -clock gmii_rx_clk_$i -max [expr {0.3 * $gmii_period}] $rx_inputs
  set_input_delay -clock gmii_tx_clk_$i -max [expr {0.3 * $gmii_period}] $tx_inputs
  # Earliest arrival: their shortest clock-to-out
  set_input_delay -clock gmii_rx_clk_$i -min [expr {0.05 * $gmii_period}] $rx_inputs
  set_input_delay -clock gmii_tx_clk_$i -min [expr {0.05 * $gmii_period}] $tx_inputs
  # The PHY interface's setup and the wire
  set_output_delay -clock gmii_tx_clk_$i -max [expr {0.3 * $gmii_period}] $tx_outputs
  # The PHY interface's hold, 2% of the period after the edge
  set_output_delay -clock gmii_tx_clk_$i -min [expr {-0.02 * $gmii_period}] $tx_outputs
}
for {set i 0} {$i < $num_xgmii} {incr i} {
  set rx_inputs [get_ports [concat [port_bits xgmii_rxd $i 64] [port_bits xgmii_rxc $i 8]]]
  set tx_inputs [get_ports [concat [port_bits xgmii_txd_in $i 64] [port_bits xgmii_txc_in $i 8]]]
  set tx_outputs [get_ports [concat [port_bits xgmii_txd_out $i 64] [port_bits xgmii_txc_out $i 8]]]
  # Latest arrival: the PHY interface's or MAC's clock-to-out and the wire
  set_input_delay -clock xgmii_rx_clk_$i -max [expr {0.3 * $xgmii_period}] $rx_inputs
  set_input_delay -clock xgmii_tx_clk_$i -max [expr {0.3 * $xgmii_period}] $tx_inputs
  # Earliest arrival: their shortest clock-to-out
  set_input_delay -clock xgmii_rx_clk_$i -min [expr {0.05 * $xgmii_period}] $rx_inputs
  set_input_delay -clock xgmii_tx_clk_$i -min [expr {0.05 * $xgmii_period}] $tx_inputs
  # The PHY interface's setup and the wire
  set_output_delay -clock xgmii_tx_clk_$i -max [expr {0.3 * $xgmii_period}] $tx_outputs
  # The PHY interface's hold, 2% of the period after the edge
  set_output_delay -clock xgmii_tx_clk_$i -min [expr {-0.02 * $xgmii_period}] $tx_outputs
}

# Resets, link state and event pins. Each is given the delays of a core-side
# or line-side input of its own clock, so that every port is constrained, and
# each then goes through a synchronizer inside, so the paths from them are
# cut. Resets also stay unbuffered until the clock tree is built.
set async_core_inputs [get_ports {rst_n link_up* event_in*}]
set_input_delay -clock clk -max [expr {0.4 * $core_period}] $async_core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $async_core_inputs
foreach {kind count period} [list gmii $num_gmii $gmii_period xgmii $num_xgmii $xgmii_period] {
  for {set i 0} {$i < $count} {incr i} {
    foreach half {rx tx} {
      set reset_port [get_ports [port_bits ${kind}_${half}_rst_n $i 1]]
      set_input_delay -clock ${kind}_${half}_clk_$i -max [expr {0.3 * $period}] $reset_port
      set_input_delay -clock ${kind}_${half}_clk_$i -min [expr {0.05 * $period}] $reset_port
    }
  }
}
set_false_path -from [get_ports {rst_n *_rst_n* link_up* event_in*}]

# Clock-domain crossings of port p, both halves. Each limit is one period of
# the launching clock and leaves out clock latency, so the bits of a Gray word
# arrive within one source cycle of each other and the receiver never sees a
# value more than one step from a real one. The limits end at data pins, so
# the reset pins of the same flops keep their own clock's recovery check.
# A crossing gets its limit on the latest arrival and no hold check, because
# the launching and capturing clocks are unrelated and a hold check between
# them compares edges that have no fixed distance.
proc crossing {limit args} {
  set_max_delay -ignore_clock_latency $limit {*}$args
  set_false_path -hold {*}$args
}

proc port_period {p} {
  global num_gmii gmii_period xgmii_period
  if {$p < $num_gmii} { return $gmii_period }
  return $xgmii_period
}

for {set p 0} {$p < $num_gmii + $num_xgmii} {incr p} {
  set period [port_period $p]
  foreach half {rx tx} {
    set prefix "g_port\[$p\].u_$half"

    # Gray cycle count from wc_lclk, sampled at SFD with at most one count of error
    crossing $core_period -from [get_cells u_lclk/count_gray*] \
      -to [get_pins $prefix/u_count_sync/meta*/D]

    # FIFO read pointer, core to port half
    crossing $core_period -to [get_pins $prefix/u_fifo/u_rd_ptr_sync/meta*/D]

    # FIFO write pointer, port half to core
    crossing $period -to [get_pins $prefix/u_fifo/u_wr_ptr_sync/meta*/D]

    # FIFO rows are read by the core without a register in between. The last
    # slice of a row is written at the port edge that moves the write pointer.
    # A pointer with a short path can be caught by the synchronizer's first
    # flop at the next core edge, and the core's flop takes the row two core
    # edges after that, so a row path gets two core periods less that flop's
    # setup window. The rows' own hold paths, in the port half's clock, stay
    # checked.
    set_max_delay -ignore_clock_latency [expr {2 * $core_period - $sync_setup}] \
      -from [get_cells $prefix/u_fifo/mem*]
    set_false_path -hold -from [get_cells $prefix/u_fifo/mem*] -to [get_clocks clk]

    # Reset crossing, port half to core. The port half's reset clears only its
    # own "up" level, which reaches the core through this synchronizer, so it
    # is limited like the write pointer beside it.
    crossing $period -to [get_pins $prefix/u_fifo/u_reset/u_rd_peer_sync/meta*/D]

    # The core's echo of that level, core to port half
    crossing $core_period -to [get_pins $prefix/u_fifo/u_reset/u_wr_peer_sync/meta*/D]

    # Core reset into the port half: asserted asynchronously and released by
    # the port half's own synchronizer, so no recovery check applies
    set_false_path -from [get_clocks clk] -to [get_cells $prefix/u_fifo/u_reset/u_wr_held_rst_sync/*]
  }

  # One-step slot release and fallback toggles, transmit half to core
  crossing $period -to [get_pins "g_port\[$p\].u_tx/u_toggle_sync/meta*/D"]
}

# One-step slot of each transmit half. The handshake (wc_hs_reg) moves the
# slot command from the core into the transmit clock, and its request and
# acknowledge toggles get the core period, the shorter of the two. The
# command's data is the message engine's held slot register, read by the
# transmit half without a copy, and the egress latency is added to the
# prepared correction on the way into the slot's flops. Its limit is one
# period of the transmit clock. The core holds the data stable from the
# request until the answer, and the request toggle passes the two-flop
# synchronizer before the slot takes the data, so at least one transmit
# period passes between the request reaching the synchronizer and the edge
# that takes the data. For the same reason the path needs no hold check.
# Names are spelled out because the layout reads a flat netlist.
for {set p 0} {$p < $num_gmii + $num_xgmii} {incr p} {
  set period [port_period $p]
  set handshake "g_port\[$p\].u_tx/u_slot_handshake"
  foreach sync {u_request_sync u_ack_sync} {
    crossing $core_period -to [get_pins $handshake/$sync/meta*/D]
  }
  set_false_path -from [get_clocks clk] -to [get_cells $handshake/u_dst_held_rst_sync/*]
  crossing $period -from [get_clocks clk] -to [get_pins "g_port\[$p\].u_tx/u_slot/*/D"]
}
