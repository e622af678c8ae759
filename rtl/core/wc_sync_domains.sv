// Pairing state of every domain, the relay records of every port and domain,
// and one old-relay entry per port and domain for a relayed Sync still in
// flight when the next relay starts. The sequencer decides one action a cycle
// and this module applies it, together with the record updates of reports and
// jobs, the timer events and the interval ticks of grandmaster domains. It
// also finds the relay bank of the next relay of each domain.
module wc_sync_domains
  import wc_pkg::*;
  import wc_sync_pkg::*;
#(
    parameter int unsigned NP = 10,
    parameter int unsigned ND = 4
) (
    input logic clk,
    input logic rst_n,

    input wc_role_vec_t                 port_role,
    input logic         [       NP-1:0] port_up,
    input logic         [       NP-1:0] as_capable,
    input logic         [MAX_PORTS-1:0] one_step_enable,
    input logic         [       ND-1:0] gm_change,
    input logic         [       ND-1:0] gm_self,
    input logic                         anchor_valid   [ND],
    input logic                         tmr_valid,
    // Waiver: stop is unused in events
    /* verilator lint_off UNUSEDSIGNAL */
    input wc_tmr_evt_t                  tmr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sequencer step
    input action_e                action,
    input logic    [DOMAIN_W-1:0] action_domain,
    input logic    [      ND-1:0] domain_reset,
    input logic    [      ND-1:0] domain_advance,
    input logic    [      ND-1:0] domain_shift,
    input logic    [      ND-1:0] domain_clear,
    input logic    [      ND-1:0] rx_timer_queued,
    input logic    [      ND-1:0] fup_timer_queued,
    input logic    [DOMAIN_W-1:0] rx_domain,
    input logic    [        15:0] rx_sequence_id,
    input logic                   rx_one_step,
    input logic                   pair_accept,
    input logic    [DOMAIN_W-1:0] pair_domain,

    // Record updates
    input logic                 report_taken,
    input logic                 report_ends,
    input logic                 report_old,
    input logic [   PORT_W-1:0] rpt_port,
    input logic [ DOMAIN_W-1:0] rpt_domain,
    input logic [         15:0] rpt_ref_id,
    input logic                 record_start,
    input logic                 prepare_start,
    input logic [   PORT_W-1:0] record_port,
    input logic [ DOMAIN_W-1:0] context_domain,
    input logic [    GEN_W-1:0] context_gen,
    input logic [ DOMAIN_W-1:0] loader_domain,
    input logic [    GEN_W-1:0] loader_gen,
    input logic                 job_busy        [JOBS],
    input logic [    GEN_W-1:0] job_gen         [JOBS],
    input logic                 job_stale       [JOBS],
    input logic                 job_old         [JOBS],
    input logic [   PORT_W-1:0] job_port        [JOBS],
    input logic [ DOMAIN_W-1:0] job_domain      [JOBS],
    input logic                 job_record_busy [JOBS],
    input logic                 job_ingress_done[JOBS],
    input logic                 job_stamped     [JOBS],
    input logic                 job_port_end    [JOBS],
    input logic                 job_slot_sent   [JOBS],
    input logic                 job_prepare     [JOBS],
    input logic [MAX_PORTS-1:0] job_slot_mask   [JOBS],
    input logic                 job_fup_done    [JOBS],
    input logic                 record_waiting  [  NP][ND],

    // Domain state
    output logic              [PORT_W-1:0] slave_port          [ND],
    output logic                           slave_valid         [ND],
    output logic              [      15:0] held_sequence       [ND],
    output wc_sync_state_e                 sync_state          [ND],
    output logic              [ GEN_W-1:0] gen                 [ND],
    output logic                           ingress_ok          [ND],
    output logic                           relay_ok            [ND],
    output logic                           one_step_held       [ND],
    output logic                           gm_pending          [ND],
    output logic                           sync_timeout_pending[ND],
    output logic                           fup_timeout_pending [ND],
    output logic              [    ND-1:0] origin_pending,
    output wc_sync_pd_state_e              pd_state            [NP][ND],
    output logic              [ GEN_W-1:0] bank_next           [ND],
    output logic                           bank_found          [ND],

    // Old-relay entry of the report's port and domain
    output logic             old_match,
    output logic [GEN_W-1:0] old_match_bank,

    // Role views
    output logic [MAX_PORTS-1:0] master_mask  [ND],
    output logic [MAX_PORTS-1:0] eligible_mask[ND],
    output logic                 slave_changed[ND],
    output logic                 stamped_any  [ND],

    output logic [ND-1:0] sync_timeout,
    output logic [NUM_IRQ-1:0] irq_set
);

  logic [PORT_W-1:0] slave_now   [ND];
  logic              old_valid   [NP][ND];
  logic [ GEN_W-1:0] old_bank    [NP][ND];
  logic [      15:0] old_sequence[NP][ND];
  logic              slave_found [ND];
  logic [PORT_W-1:0] first_master[ND];

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      slave_now[d] = '0;
      slave_found[d] = 1'b0;
      first_master[d] = '0;
      master_mask[d] = '0;
      eligible_mask[d] = '0;
      stamped_any[d] = 1'b0;
      for (int p = NP - 1; p >= 0; p--) begin
        if (port_role[d][p] == ROLE_SLAVE) begin
          slave_now[d]   = PORT_W'(p);
          slave_found[d] = 1'b1;
        end
        master_mask[d][p]   = port_role[d][p] == ROLE_MASTER;
        eligible_mask[d][p] = master_mask[d][p] && port_up[p] && as_capable[p];
        if (eligible_mask[d][p]) first_master[d] = PORT_W'(p);
        if (pd_state[p][d] == PD_STAMPED) stamped_any[d] = 1'b1;
      end
      slave_changed[d] = slave_found[d] != slave_valid[d] ||
          (slave_found[d] && slave_now[d] != slave_port[d]);
    end
  end

  // Index of the lowest clear bit, found by groups of four to keep it shallow.
  // The last group and its last bit are taken when nothing before is clear.
  function automatic logic [GEN_W-1:0] first_clear(input logic [RELAY_BANKS-1:0] bits);
    logic [2:0] group_open;
    logic [1:0] group;
    logic [2:0] members;
    for (int g = 0; g < 3; g++) group_open[g] = bits[4*g+:4] != 4'hF;
    group = group_open[0] ? 2'd0 : group_open[1] ? 2'd1 : group_open[2] ? 2'd2 : 2'd3;
    members = bits[4*group+:3];
    return {group, !members[0] ? 2'd0 : !members[1] ? 2'd1 : !members[2] ? 2'd2 : 2'd3};
  endfunction

  // Next relay bank of each domain: the first one after the current bank that
  // no old-relay entry, job or loaded context of the domain names. A
  // grandmaster domain can fill all 16 with NP entries, JOBS jobs, the loaded
  // context, the loader's bank and the current relay, so the sequencer starts
  // no new relay or clearing while bank_found is low.
  logic [RELAY_BANKS-1:0] bank_used [ND];
  logic [RELAY_BANKS-1:0] bank_ahead[ND];

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      bank_used[d] = '0;
      bank_used[d][gen[d]] = 1'b1;
      for (int p = 0; p < NP; p++) begin
        if (old_valid[p][d]) bank_used[d][old_bank[p][d]] = 1'b1;
      end
      for (int j = 0; j < JOBS; j++) begin
        if (job_busy[j] && job_domain[j] == DOMAIN_W'(d)) bank_used[d][job_gen[j]] = 1'b1;
      end
      if (context_domain == DOMAIN_W'(d)) bank_used[d][context_gen] = 1'b1;
      if (loader_domain == DOMAIN_W'(d)) bank_used[d][loader_gen] = 1'b1;

      // Rotated so that bit 0 is the bank after the current one
      for (int i = 0; i < RELAY_BANKS; i++) bank_ahead[d][i] = bank_used[d][gen[d]+GEN_W'(i+1)];
      bank_found[d] = bank_ahead[d] != '1;
      bank_next[d] = gen[d] + GEN_W'(1) + first_clear(bank_ahead[d]);
    end
  end

  // Sent records that become old-relay entries at a shift
  logic [NP-1:0] old_take;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      old_take[p] = domain_advance[action_domain] && domain_shift[action_domain] &&
          pd_state[p][action_domain] == PD_SENT && eligible_mask[action_domain][p] &&
          !old_valid[p][action_domain];
    end
  end

  // A report that names the port's old relay
  always_comb begin
    old_match = 1'b0;
    old_match_bank = '0;
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        if (rpt_port == PORT_W'(p) && rpt_domain == DOMAIN_W'(d)) begin
          old_match = old_valid[p][d] && old_sequence[p][d] == rpt_ref_id;
          old_match_bank = old_bank[p][d];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_set <= '0;
      sync_timeout <= '0;
      for (int d = 0; d < ND; d++) begin
        slave_port[d] <= '0;
        slave_valid[d] <= 1'b0;
        held_sequence[d] <= '0;
        sync_state[d] <= SS_NONE;
        gen[d] <= '0;
        ingress_ok[d] <= 1'b0;
        relay_ok[d] <= 1'b0;
        one_step_held[d] <= 1'b0;
        gm_pending[d] <= 1'b0;
        sync_timeout_pending[d] <= 1'b0;
        fup_timeout_pending[d] <= 1'b0;
        origin_pending[d] <= 1'b0;
        for (int p = 0; p < NP; p++) begin
          pd_state[p][d]  <= PD_IDLE;
          old_valid[p][d] <= 1'b0;
        end
      end
    end else begin
      irq_set <= '0;
      sync_timeout <= '0;


      // Per-record updates from jobs and reports
      if (record_start && !prepare_start) pd_state[record_port][context_domain] <= PD_BUSY;
      for (int j = 0; j < JOBS; j++) begin
        if (job_record_busy[j] && !job_stale[j] && !job_old[j]) begin
          if (job_stamped[j]) pd_state[job_port[j]][job_domain[j]] <= PD_STAMPED;
          if (job_port_end[j]) pd_state[job_port[j]][job_domain[j]] <= PD_IDLE;
        end

        // The ports of a one-step request are sent once it is taken, and the
        // ports still waiting are released when a prepare ends without one
        if (job_prepare[j] && !job_stale[j]) begin
          for (int p = 0; p < NP; p++) begin
            if (record_waiting[p][job_domain[j]]) begin
              if (job_slot_sent[j] && job_slot_mask[j][p]) pd_state[p][job_domain[j]] <= PD_SENT;
              if (job_port_end[j]) pd_state[p][job_domain[j]] <= PD_IDLE;
            end
          end
        end
        if (job_ingress_done[j] && !job_stale[j]) begin
          ingress_ok[job_domain[j]] <= 1'b1;
        end
        if (job_fup_done[j] && !job_stale[j] && sync_state[job_domain[j]] == SS_PAIRED) begin
          relay_ok[job_domain[j]] <= 1'b1;
        end
      end

      // A report takes a sent record, which no job update above touches. It
      // comes after them because the report path from wc_msg is the long one.
      if (report_taken && report_old) begin
        old_valid[rpt_port][rpt_domain] <= 1'b0;
      end else if (report_taken) begin
        pd_state[rpt_port][rpt_domain] <= report_ends ? PD_IDLE : PD_BUSY;
      end

      // A port that stops being an eligible master drops only its own record
      // and old relay. A grandmaster domain whose gm_self falls ends them all.
      for (int d = 0; d < ND; d++) begin
        for (int p = 0; p < NP; p++) begin
          if (!eligible_mask[d][p]) pd_state[p][d] <= PD_IDLE;
          if (!eligible_mask[d][p] || domain_clear[d] || (!slave_valid[d] && !gm_self[d])) begin
            old_valid[p][d] <= 1'b0;
          end
        end
        if (gm_change[d]) gm_pending[d] <= 1'b1;

        // An event that comes while a start or stop of its timer still waits in
        // the timer queue belongs to the deadline that the queued one replaces
        if (tmr_valid && tmr.domain == DOMAIN_W'(d)) begin
          if (tmr.kind == TMR_SYNC_RX_TIMEOUT && !rx_timer_queued[d]) begin
            sync_timeout_pending[d] <= 1'b1;
          end
          if (tmr.kind == TMR_FUP_TIMEOUT && !fup_timer_queued[d]) begin
            fup_timeout_pending[d] <= 1'b1;
          end
        end

        // A grandmaster sends at the sync interval of its lowest master port
        if (!gm_self[d] || slave_valid[d] || !anchor_valid[d]) begin
          origin_pending[d] <= 1'b0;
        end else if (tmr_valid && tmr.kind == TMR_SYNC_TX && tmr.domain == DOMAIN_W'(d) &&
                     eligible_mask[d] != '0 && tmr.port == first_master[d]) begin
          origin_pending[d] <= 1'b1;
        end
      end

      // Sequencer actions. A paired relay that a new one follows moves its sent
      // records into the old-relay entries, since it has no stamped ones and
      // its busy ones are held by jobs. A port whose entry still holds an older
      // relay keeps it: that Sync is still in flight in wc_msg, which then
      // replaces the waiting Sync of this relay with the new one.
      if (domain_advance[action_domain]) begin
        gen[action_domain] <= bank_next[action_domain];
        for (int p = 0; p < NP; p++) begin
          if (old_take[p]) old_valid[p][action_domain] <= 1'b1;
        end
      end
      if (domain_advance[action_domain] || domain_reset[action_domain]) begin
        ingress_ok[action_domain] <= 1'b0;
        relay_ok[action_domain]   <= 1'b0;
        for (int p = 0; p < NP; p++) pd_state[p][action_domain] <= PD_IDLE;
      end

      unique case (action)
        ACT_ORIGIN: begin
          sync_state[action_domain] <= SS_PAIRED;
          relay_ok[action_domain] <= 1'b1;
          held_sequence[action_domain] <= held_sequence[action_domain] + 16'd1;
          one_step_held[action_domain] <= 1'b0;
          origin_pending[action_domain] <= 1'b0;
          for (int p = 0; p < NP; p++) begin
            pd_state[p][action_domain] <= !eligible_mask[action_domain][p] ? PD_IDLE :
                one_step_enable[p] ? PD_BUSY : PD_SENT;
          end
        end
        ACT_CLEAR: begin
          slave_port[action_domain] <= slave_now[action_domain];
          slave_valid[action_domain] <= slave_found[action_domain];
          sync_state[action_domain] <= SS_NONE;
          gm_pending[action_domain] <= gm_change[action_domain];
          sync_timeout_pending[action_domain] <= 1'b0;
          fup_timeout_pending[action_domain] <= 1'b0;
        end
        ACT_SYNC_TIMEOUT: begin
          sync_state[action_domain] <= SS_NONE;
          sync_timeout_pending[action_domain] <= 1'b0;
          fup_timeout_pending[action_domain] <= 1'b0;
          irq_set[IRQ_SYNC_TIMEOUT] <= 1'b1;
          sync_timeout[action_domain] <= 1'b1;
        end
        ACT_FUP_TIMEOUT: begin
          fup_timeout_pending[action_domain] <= 1'b0;
          if (sync_state[action_domain] == SS_HELD) sync_state[action_domain] <= SS_ABANDONED;
        end
        ACT_SYNC: begin
          sync_state[rx_domain] <= SS_HELD;
          held_sequence[rx_domain] <= rx_sequence_id;
          one_step_held[rx_domain] <= rx_one_step;
          sync_timeout_pending[rx_domain] <= 1'b0;
          fup_timeout_pending[rx_domain] <= 1'b0;
          for (int p = 0; p < NP; p++) begin
            pd_state[p][rx_domain] <= !eligible_mask[rx_domain][p] ? PD_IDLE :
                (rx_one_step && one_step_enable[p]) ? PD_BUSY : PD_SENT;
          end
        end
        default: ;
      endcase

      if (pair_accept) sync_state[pair_domain] <= SS_PAIRED;
    end
  end

  // Old-relay entry data, no reset: read only while the entry is valid
  always_ff @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (old_take[p]) begin
        old_bank[p][action_domain] <= gen[action_domain];
        old_sequence[p][action_domain] <= held_sequence[action_domain];
      end
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) report_taken |-> 32'(rpt_port) < NP &&
      (report_old ? old_match : pd_state[rpt_port][rpt_domain] == PD_SENT));
  assert property (@(posedge clk) disable iff (!rst_n) domain_advance[action_domain] |->
      bank_found[action_domain]);
  assert property (@(posedge clk) disable iff (!rst_n) domain_clear != '0 |-> domain_advance != '0);
  assert property (@(posedge clk) disable iff (!rst_n) domain_shift[action_domain] |->
      relay_ok[action_domain] && !stamped_any[action_domain]);
  assert property (@(posedge clk) disable iff (!rst_n) record_start && !prepare_start |->
      32'(record_port) < NP);
  for (genvar j = 0; j < JOBS; j++) begin : g_job_sva
    assert property (@(posedge clk) disable iff (!rst_n) job_prepare[j] |-> !job_record_busy[j]);
  end
  assert property (@(posedge clk) disable iff (!rst_n) action == ACT_ORIGIN |->
      origin_pending[action_domain] && gm_self[action_domain] && !slave_valid[action_domain]);
  for (genvar d = 0; d < ND; d++) begin : g_domain_sva
    assert property (@(posedge clk) disable iff (!rst_n) origin_pending[d] && !gm_self[d] |=>
        !origin_pending[d]);
  end

endmodule
