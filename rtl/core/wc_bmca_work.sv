// Work waiting for the BMCA sequencer, as flags: receipt timeouts to age,
// Announce and Signaling to request per port and domain, Sync receipt timeouts
// and domain updates per domain. The sequencer takes one item at a time when
// it is idle; the pick logic here chooses which.
module wc_bmca_work
  import wc_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       tmr_valid,
    // Waiver: stop is unused in events
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_tmr_evt_t                tmr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [      ND-1:0] sync_timeout,
    input  logic        [      ND-1:0] update_request,
    input  logic        [      ND-1:0] external,
    input  logic                       init_end,
    // the sequencer is idle with no Announce waiting, its counter event and
    // request registers are free
    input  logic                       idle,
    input  logic                       evt_free,
    input  logic                       tx_free,
    // ports whose next request would not wait, and a request handed back
    input  logic        [      NP-1:0] tx_room,
    input  logic                       retry,
    input  logic        [DOMAIN_W-1:0] retry_domain,
    input  logic        [  PORT_W-1:0] retry_port,
    input  logic                       retry_signaling,
    input  logic                       requeue,
    input  logic        [DOMAIN_W-1:0] requeue_domain,
    output logic                       pick_sync_age,
    output logic        [DOMAIN_W-1:0] sync_age_domain,
    output logic                       pick_age,
    output logic        [DOMAIN_W-1:0] age_domain,
    output logic        [  PORT_W-1:0] age_port,
    output logic                       pick_update,
    output logic        [DOMAIN_W-1:0] update_domain,
    output logic                       pick_signaling,
    output logic                       pick_announce,
    output logic        [DOMAIN_W-1:0] pick_domain,
    output logic        [  PORT_W-1:0] pick_port
);

  logic [      ND-1:0][NP-1:0] age_pending;
  logic [      ND-1:0][NP-1:0] announce_pending;
  logic [      ND-1:0][NP-1:0] signaling_pending;
  logic [      ND-1:0]         sync_age_pending;
  logic [      ND-1:0]         update_pending;
  logic [DOMAIN_W-1:0]         last_update;

  logic                        pick_found;

  // Picks, lowest port and domain first; a request waits while its port has
  // no room, and the others go ahead of it
  always_comb begin
    pick_age = age_pending != '0;
    age_domain = '0;
    age_port = '0;
    pick_found = 1'b0;
    pick_domain = '0;
    pick_port = '0;
    for (int d = ND - 1; d >= 0; d--) begin
      for (int p = NP - 1; p >= 0; p--) begin
        if (age_pending[d][p]) begin
          age_domain = DOMAIN_W'(d);
          age_port   = PORT_W'(p);
        end
        if ((announce_pending[d][p] || signaling_pending[d][p]) && tx_room[p]) begin
          pick_found  = 1'b1;
          pick_domain = DOMAIN_W'(d);
          pick_port   = PORT_W'(p);
        end
      end
    end
    pick_signaling = pick_found && signaling_pending[pick_domain][pick_port];
    pick_announce = pick_found && !pick_signaling && announce_pending[pick_domain][pick_port];

    // Domains take turns, so a burst of events in one cannot hold off another
    pick_update = update_pending != '0;
    update_domain = '0;
    for (int i = ND - 1; i >= 0; i--) begin
      int unsigned d;
      d = 32'(last_update) + 1 + 32'(i);
      if (d >= ND) d = d - ND;
      if (d >= ND) d = d - ND;
      if (d < ND && update_pending[d]) update_domain = DOMAIN_W'(d);
    end
    pick_sync_age   = sync_age_pending != '0;
    sync_age_domain = '0;
    for (int d = ND - 1; d >= 0; d--) if (sync_age_pending[d]) sync_age_domain = DOMAIN_W'(d);
  end

  // Flags
  logic [ND-1:0][NP-1:0] tmr_hit;

  always_comb begin
    tmr_hit = '0;
    if (tmr_valid && 32'(tmr.domain) < ND && 32'(tmr.port) < NP)
      tmr_hit[tmr.domain][tmr.port] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_pending <= '0;
      announce_pending <= '0;
      signaling_pending <= '0;
      sync_age_pending <= '0;
      update_pending <= '0;
      last_update <= '0;
    end else begin
      if (tmr_valid && tmr.kind == TMR_ANNOUNCE_RX_TIMEOUT) age_pending <= age_pending | tmr_hit;
      if (tmr_valid && tmr.kind == TMR_ANNOUNCE_TX) announce_pending <= announce_pending | tmr_hit;
      if (tmr_valid && tmr.kind == TMR_SIGNALING_TX) begin
        signaling_pending <= signaling_pending | tmr_hit;
      end
      sync_age_pending <= sync_age_pending | sync_timeout;
      // External domains run no selection
      update_pending   <= (update_pending | update_request) & ~external;

      if (init_end) update_pending <= ~external;

      // The sequencer takes the item it is offered, in this order
      if (idle) begin
        if (pick_sync_age) begin
          sync_age_pending[sync_age_domain] <= 1'b0;
        end else if (pick_age) begin
          if (evt_free) age_pending[age_domain][age_port] <= 1'b0;
        end else if (pick_update) begin
          update_pending[update_domain] <= update_request[update_domain] && !external[update_domain];
          last_update <= update_domain;
        end else if (tx_free && pick_signaling) begin
          signaling_pending[pick_domain][pick_port] <= 1'b0;
        end else if (tx_free && pick_announce) begin
          announce_pending[pick_domain][pick_port] <= 1'b0;
        end
      end

      // Information that ages or improves queues an update
      if (requeue) update_pending[requeue_domain] <= 1'b1;

      if (retry) begin
        if (retry_signaling) signaling_pending[retry_domain][retry_port] <= 1'b1;
        else announce_pending[retry_domain][retry_port] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_pick_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_signaling || pick_announce |-> signaling_pending[pick_domain][pick_port] ||
      announce_pending[pick_domain][pick_port]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
