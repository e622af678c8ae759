// Role update of one domain, stepped by the BMCA sequencer. The selection
// sweep compares each port's stored vector with the best so far, starting from
// the system's own vector. The role sweep then gives every port its role and
// info state against that best vector, and the end step publishes the roles,
// the slave port and any grandmaster change.
module wc_bmca_update
  import wc_pkg::*;
  import wc_bmca_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Waiver: the identity, domain and priority fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_regs_t                                  regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [      ND-1:0][    NP-1:0] capable,
    input  logic           [      ND-1:0]             forget,
    // Vector RAM read data: a port's entry, or the grandmaster record
    // Waiver: the Announce extras of the entry are not compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_bmca_entry_t                            entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [        63:0]             record,
    input  logic           [DOMAIN_W-1:0]             domain,
    input  logic           [  PORT_W-1:0]             sweep,
    // Steps of the sequencer
    input  logic                                      start,
    input  logic           [DOMAIN_W-1:0]             start_domain,
    input  logic                                      select,
    input  logic                                      record_read,
    input  logic                                      role_write,
    input  logic                                      finish,
    // Grandmaster identity to record, and the info state of the swept port
    output logic           [        63:0]             gm_identity,
    output wc_bmca_info_e                             sweep_info,
    // Results
    output logic                                      role_commit,
    output logic           [      NP-1:0][       1:0] role_value,
    output logic           [      ND-1:0]             slave_valid,
    output logic           [      ND-1:0][PORT_W-1:0] slave_port,
    output logic           [      ND-1:0]             gm_change,
    output logic                                      slave_event,
    output logic           [DOMAIN_W-1:0]             slave_event_domain,
    output logic                                      slave_event_self
);

  // The best vector's portNumber is that of best_port, so it is not stored
  typedef struct packed {
    wc_bmca_root_t root;
    logic [15:0]   steps_removed;
    wc_port_id_t   source;
  } best_t;

  best_t                        best_held;
  wc_bmca_vector_t              best;
  logic                         best_self;
  logic            [PORT_W-1:0] best_port;
  logic            [    ND-1:0] record_valid;
  logic                         gm_differs;

  always_comb begin
    best.root = best_held.root;
    best.steps_removed = best_held.steps_removed;
    best.source = best_held.source;
    best.port_number = best_self ? 16'd0 : 16'(best_port) + 16'd1;
  end

  assign gm_identity = best_self ? regs.clock_identity : best.root.gm_identity;

  // Candidate of the selection sweep and role of the role sweep
  wc_bmca_vector_t              candidate;
  logic                         candidate_ok;
  wc_bmca_vector_t              port_vector;
  wc_bmca_vector_t              port_master;
  logic            [      15:0] gm_steps;
  logic            [PORT_W-1:0] candidate_port;

  // The selection sweep looks at the port one behind it
  assign candidate_port = sweep - 1'b1;

  always_comb begin
    candidate = stored_vector(entry, candidate_port);
    candidate.steps_removed = entry.steps_removed + 16'd1;
    candidate_ok = 32'(candidate_port) < NP &&
        (entry.info == INFO_RECEIVED && capable[domain][candidate_port] && candidate < best);
    gm_steps = best_self ? 16'd0 : best.steps_removed;
    port_vector = stored_vector(entry, sweep);
    port_master = master_vector(best.root, gm_steps, regs.clock_identity, sweep);
  end

  logic [1:0] sweep_role;

  always_comb begin
    sweep_info = INFO_MINE;
    sweep_role = ROLE_MASTER;
    if (!(32'(sweep) < NP && capable[domain][sweep])) begin
      sweep_role = ROLE_DISABLED;
      sweep_info = INFO_DISABLED;
    end else if (!best_self && sweep == best_port) begin
      sweep_role = ROLE_SLAVE;
      sweep_info = entry.info;
    end else if (entry.info == INFO_RECEIVED && port_vector < port_master) begin
      sweep_role = ROLE_PASSIVE;
      sweep_info = INFO_RECEIVED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_held <= '0;
      best_self <= 1'b1;
      best_port <= '0;
      gm_differs <= 1'b0;
      role_value <= '0;
      role_commit <= 1'b0;
      slave_valid <= '0;
      slave_port <= '0;
      record_valid <= '0;
      gm_change <= '0;
      slave_event <= 1'b0;
      slave_event_domain <= '0;
      slave_event_self <= 1'b0;
    end else begin
      gm_change   <= '0;
      slave_event <= 1'b0;
      role_commit <= 1'b0;

      if (start) begin
        best_held <= best_t'(system_of(regs, start_domain) >> 16);
        best_self <= 1'b1;
        best_port <= '0;
      end

      if (select && candidate_ok) begin
        best_held <= best_t'(candidate >> 16);
        best_self <= 1'b0;
        best_port <= candidate_port;
      end

      if (record_read) gm_differs <= record != gm_identity;

      if (role_write) role_value[sweep] <= sweep_role;

      if (finish) begin
        logic changed;
        role_commit <= 1'b1;
        slave_valid[domain] <= !best_self;
        slave_port[domain] <= best_self ? '0 : best_port;
        changed = best_self != !slave_valid[domain] ||
            (!best_self && best_port != slave_port[domain]);
        record_valid[domain] <= regs.domain_enable[domain];
        if (record_valid[domain] && regs.domain_enable[domain] &&
            (changed || (!best_self && gm_differs))) begin
          gm_change[domain] <= 1'b1;
        end
        if (changed) begin
          slave_event <= 1'b1;
          slave_event_domain <= domain;
          slave_event_self <= best_self;
        end
      end

      // A domain that changes mode starts again without a slave port
      for (int d = 0; d < ND; d++) begin
        if (forget[d]) begin
          slave_valid[d]  <= 1'b0;
          record_valid[d] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_candidate_port :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> 32'(candidate_port) < NP);
  a_role_port :
  assert property (@(posedge clk) disable iff (!rst_n) role_write |-> 32'(sweep) < NP);
  a_slave_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) finish && !best_self |-> 32'(best_port) < NP);
  a_commit_slave :
  assert property (@(posedge clk) disable iff (!rst_n)
      role_commit && slave_valid[domain] |->
      role_value[slave_port[domain]] inside {ROLE_SLAVE, ROLE_DISABLED});
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {start, select, record_read, role_write, finish}
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
