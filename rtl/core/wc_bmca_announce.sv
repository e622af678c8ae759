// Received Announce against the stored information of its port. The checks
// give the discard reason at once. The comparison with the port's stored
// entry, or with the master vector the port would send, is registered in the
// sequencer's entry and master steps and decides between a superior, a
// repeated and an inferior Announce.
module wc_bmca_announce
  import wc_pkg::*;
  import wc_bmca_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type rx_msg_t = wc_rx_msg_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Waiver: the identity, domain and priority fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_regs_t                                  regs,
    input  rx_msg_t                                   rx,
    input  wc_bmca_entry_t                            entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [      ND-1:0][    NP-1:0] capable,
    input  logic           [      ND-1:0]             slave_valid,
    input  logic           [      ND-1:0][PORT_W-1:0] slave_port,
    input  logic           [DOMAIN_W-1:0]             domain,
    input  logic           [  PORT_W-1:0]             port,
    input  logic                                      entry_step,
    input  logic                                      master_step,
    output wc_bmca_entry_t                            rx_entry,
    output wc_cnt_reason_e                            rx_reason,
    output logic                                      rx_superior,
    output logic                                      rx_repeated,
    output logic                                      rx_slave
);

  wc_body_announce_t body;
  wc_bmca_vector_t   message;

  assign body = wc_body_announce_t'(rx.body);

  always_comb begin
    message.root = root_of_announce(body);
    message.steps_removed = body.steps_removed;
    message.source = rx.source_port_id;
    message.port_number = 16'(rx.port) + 16'd1;
  end

  always_comb begin
    rx_entry = '0;
    rx_entry.info = INFO_RECEIVED;
    rx_entry.flags = rx.flags;
    rx_entry.time_source = body.time_source;
    rx_entry.utc_offset = body.current_utc_offset;
    rx_entry.source = rx.source_port_id;
    rx_entry.steps_removed = body.steps_removed;
    rx_entry.root = message.root;
  end

  // Checks, in order
  logic rx_own;
  logic rx_loop;
  logic rx_steps;
  logic rx_incapable;

  always_comb begin
    rx_own = rx.source_port_id.clock_identity == regs.clock_identity;
    rx_loop = body.path_loop;
    rx_steps = body.steps_removed >= 16'd255;
    rx_incapable = !(32'(rx.port) < NP && capable[rx.domain][rx.port]);
    if (rx_own) rx_reason = RSN_OWN;
    else if (rx_loop) rx_reason = RSN_LOOP;
    else if (rx_steps) rx_reason = RSN_STEPS_REMOVED;
    else if (rx_incapable) rx_reason = RSN_NOT_CAPABLE;
    else rx_reason = RSN_NONE;
  end

  // Comparison
  logic rx_received;
  logic rx_same;
  logic rx_equal;
  logic rx_better;

  assign rx_repeated = rx_received && rx_same && rx_equal;
  assign rx_superior = rx_received && rx_same ? !rx_equal : rx_better;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_received <= 1'b0;
      rx_same <= 1'b0;
      rx_equal <= 1'b0;
      rx_better <= 1'b0;
      rx_slave <= 1'b0;
    end else begin
      if (entry_step) begin
        rx_received <= entry.info == INFO_RECEIVED;
        rx_same <= entry.source == message.source;
        rx_equal <= entry.root == message.root && entry.steps_removed == message.steps_removed &&
            entry.utc_offset == rx_entry.utc_offset &&
            entry.time_source == rx_entry.time_source && entry.flags == rx_entry.flags;
        rx_slave <= slave_valid[domain] && slave_port[domain] == port;
        if (entry.info == INFO_RECEIVED) begin
          rx_better <= message < stored_vector(entry, port);
        end else if (!slave_valid[domain]) begin
          rx_better <= message <
              master_vector(system_of(regs, domain).root, 16'd0, regs.clock_identity, port);
        end
      end

      // Against the master vector of a port, from the slave port's entry
      if (master_step) begin
        rx_better <= message <
            master_vector(entry.root, entry.steps_removed + 16'd1, regs.clock_identity, port);
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_step && master_step));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
