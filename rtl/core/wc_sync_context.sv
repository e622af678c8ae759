// Loaded context of the Sync relay: the Follow_Up terms and TLV fields of one
// relay, shared by its jobs. The loader drains the jobs that use the context before it hands
// the context to a pairing Follow_Up or reloads it from the relay's bank in the
// context RAM for another relay whose egress records or waiting jobs need it.
module wc_sync_context
  import wc_pkg::*;
  import wc_sync_pkg::*;
#(
    parameter int unsigned ND = 4
) (
    input logic clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic            [ND-1:0][GEN_W-1:0] gen,
    input logic            [ND-1:0]            relay_ok,
    input logic            [ND-1:0]            stamped_any,
    input logic            [ND-1:0]            origin,
    // Waiver: only the three line fields of an anchor are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wc_vclk_anchor_t                     anchor        [ND],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [ND-1:0]            domain_reset,
    input logic            [ND-1:0]            domain_advance,
    input logic            [ND-1:0]            domain_clear,
    input logic            [  15:0]            held_sequence [ND],
    input logic                                users,

    // Job that waits for its relay to be loaded
    input logic                wait_found,
    input logic [DOMAIN_W-1:0] wait_domain,
    input logic [   GEN_W-1:0] wait_gen,
    input logic                                fup_active,

    input logic                    pair_request,
    input logic                    pair_load,
    input logic                    pair_accept,
    input logic     [DOMAIN_W-1:0] pair_domain,
    input logic     [        15:0] pair_sequence,
    input wc_ts80_t                pair_origin,
    input logic     [W0_TLV_W-1:0] pair_tlv,
    input wc_dur_t                 pair_correction,
    input wc_rate_t                pair_rate,

    output logic                  read_want,
    output logic [CTX_ADDR_W-1:0] read_addr,
    output logic [           1:0] read_word,
    input  logic                  read_grant,
    input  logic                  rsp_valid,
    input  logic [           1:0] rsp_word,
    // Waiver: the words hold other fields beside the context
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CTX_DATA_W-1:0] rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                    terms_done,
    input logic     [DOMAIN_W-1:0] terms_domain,
    input logic     [   GEN_W-1:0] terms_gen,
    input logic                    base_write,
    input logic                    base_final,
    input wc_dur_t                 base_wdata,
    input logic                    rate_write,
    input wc_rate_t                rate_wdata,

    output logic                    idle,
    output logic                    pair_granted,
    output logic     [DOMAIN_W-1:0] loader_domain,
    output logic     [   GEN_W-1:0] loader_gen,
    output logic     [DOMAIN_W-1:0] context_domain,
    output logic     [   GEN_W-1:0] context_gen,
    output logic                    context_ready,
    output logic                    context_paired,
    output logic                    context_rate_ok,
    output logic                    context_base_ok,
    output logic                    context_ingress_ok,
    output logic     [        15:0] context_sequence,
    output wc_ts80_t                context_origin,
    output wc_time_t                context_ingress,
    output wc_dur_t                 context_base,
    output wc_rate_t                context_rate,
    output logic     [W0_TLV_W-1:0] context_tlv
);

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_DRAIN,
    LD_GRANT,
    LD_PAIR_READ,
    LD_READ0,
    LD_READ1,
    LD_WAIT
  } loader_e;

  loader_e                loader;
  logic                   pair_loaded;
  logic                   rate_seen;
  logic                   base_seen;
  logic                   terms_current;
  logic    [         1:0] loader_got;
  logic                   loader_origin;
  logic                   loader_pair;
  logic    [DOMAIN_W-1:0] reload_domain;
  logic    [   GEN_W-1:0] reload_gen;
  logic                   reload_found;
  logic                   reload_wait;
  logic                   context_needed;

  assign idle = loader == LD_IDLE;

  // A one-step prepare starts once the pairing has read the ingress time and
  // takes the rate and base from the cycles where their ALU results are
  // written, ahead of the end of the Follow_Up terms
  assign terms_current = gen[context_domain] == context_gen && !domain_reset[context_domain] &&
      !domain_advance[context_domain];
  assign context_paired = context_ready || (pair_loaded && context_ingress_ok && terms_current);
  assign context_rate_ok = context_ready || ((rate_seen || rate_write) && terms_current);
  assign context_base_ok = context_ready || ((base_seen || base_final) && terms_current);
  assign pair_granted = loader == LD_GRANT;

  // A grandmaster domain takes its anchor in the drain step, with no reads
  logic            anchor_load;
  wc_vclk_anchor_t loader_anchor;

  assign anchor_load   = loader == LD_DRAIN && !users && !loader_pair && origin[loader_domain];
  assign loader_anchor = anchor[loader_domain];

  // The ref_id of the current origination is the held sequenceId of its
  // domain. We copy it at the load, because the jobs offer their requests from
  // the loaded context and the sequencer may move it while a request waits.
  // An old origination reads its ref_id from its bank word 0.
  logic loader_current;

  assign loader_current = loader_gen == gen[loader_domain];

  // Context reads: word 0 and word 1 of the relay's bank, and for a pairing
  // only the ingress time in word 1
  always_comb begin
    read_want = loader inside {LD_PAIR_READ, LD_READ0, LD_READ1};
    read_word = loader == LD_READ0 ? READ_ORIGIN : loader == LD_READ1 ? READ_TERMS : READ_INGRESS;
    read_addr = ctx_relay_addr(loader_domain, loader_gen, loader != LD_READ0);
  end

  // A relay is still there in the next cycle: the current one unless it ends,
  // and an old one unless the domain is cleared
  function automatic logic relay_lives(input logic [DOMAIN_W-1:0] domain,
                                       input logic [GEN_W-1:0] relay_gen);
    return relay_gen == gen[domain] ? relay_ok[domain] && !domain_reset[domain] :
        !domain_clear[domain];
  endfunction

  // Relay to reload. Waiting jobs hold their slots, so they come first, even
  // before the stamped records of a loaded current relay, which need a free
  // slot to be read back.
  always_comb begin
    logic loaded_current;
    loaded_current = context_gen == gen[context_domain];
    context_needed = context_ready && loaded_current && stamped_any[context_domain];
    reload_found = 1'b0;
    reload_domain = '0;
    reload_gen = '0;
    for (int d = ND - 1; d >= 0; d--) begin
      if (relay_ok[d] && stamped_any[d] &&
          !(context_ready && context_domain == DOMAIN_W'(d) && loaded_current)) begin
        reload_found = 1'b1;
        reload_domain = DOMAIN_W'(d);
        reload_gen = gen[d];
      end
    end
    reload_wait = wait_found &&
        !(context_ready && context_domain == wait_domain && context_gen == wait_gen);
    if (reload_wait) begin
      reload_found = 1'b1;
      reload_domain = wait_domain;
      reload_gen = wait_gen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loader             <= LD_IDLE;
      loader_domain      <= '0;
      loader_gen         <= '0;
      loader_got         <= '0;
      loader_origin      <= 1'b0;
      loader_pair        <= 1'b0;
      context_domain     <= '0;
      context_gen        <= '0;
      context_ready      <= 1'b0;
      context_ingress_ok <= 1'b0;
      pair_loaded        <= 1'b0;
      rate_seen          <= 1'b0;
      base_seen          <= 1'b0;
    end else begin
      unique case (loader)
        LD_IDLE:
        if (pair_request) begin
          loader        <= LD_DRAIN;
          loader_pair   <= 1'b1;
          context_ready <= 1'b0;
        end else if (reload_found && !fup_active && (reload_wait || !context_needed)) begin
          loader        <= LD_DRAIN;
          loader_pair   <= 1'b0;
          loader_domain <= reload_domain;
          loader_gen    <= reload_gen;
          context_ready <= 1'b0;
        end
        // An old origination still needs its ref_id from bank word 0
        LD_DRAIN:
        if (anchor_load && loader_current) begin
          loader <= LD_IDLE;
          context_domain <= loader_domain;
          context_gen <= loader_gen;
          context_ready <= relay_lives(loader_domain, loader_gen);
        end else if (anchor_load) begin
          loader        <= LD_READ0;
          loader_got    <= 2'b10;
          loader_origin <= 1'b1;
          context_ready <= 1'b0;
        end else if (!users) begin
          loader        <= loader_pair ? LD_GRANT : LD_READ0;
          loader_got    <= '0;
          loader_origin <= 1'b0;
          context_ready <= 1'b0;
        end
        LD_GRANT:
        if (pair_accept) begin
          loader             <= LD_PAIR_READ;
          loader_domain      <= pair_domain;
          loader_gen         <= gen[pair_domain];
          context_domain     <= pair_domain;
          context_gen        <= gen[pair_domain];
          context_ready      <= 1'b0;
          context_ingress_ok <= 1'b0;
        end else if (!pair_request && reload_found) begin
          // After an abandoned pairing the loader stays drained until a reload
          // needs it, so the Follow_Up pairs in two cycles when offered again
          loader <= LD_IDLE;
        end
        LD_PAIR_READ: if (read_grant) loader <= LD_IDLE;
        LD_READ0: if (read_grant) loader <= loader_got[1] ? LD_WAIT : LD_READ1;
        LD_READ1: if (read_grant) loader <= LD_WAIT;
        // A clearing in this cycle has not reached gen yet, so it is checked here
        LD_WAIT:
        if (loader_got == 2'b11) begin
          loader <= LD_IDLE;
          context_domain <= loader_domain;
          context_gen <= loader_gen;
          context_ready <= relay_lives(loader_domain, loader_gen);
        end
        default: loader <= LD_IDLE;
      endcase

      if (pair_load) context_ingress_ok <= 1'b0;

      // Terms seen since the pairing, kept while a drain waits for the users
      if (!(loader inside {LD_IDLE, LD_DRAIN}) || (loader == LD_DRAIN && !users)) begin
        pair_loaded <= loader == LD_PAIR_READ && read_grant;
        rate_seen   <= 1'b0;
        base_seen   <= 1'b0;
      end else begin
        if (rate_write) rate_seen <= 1'b1;
        if (base_final) base_seen <= 1'b1;
      end

      if (rsp_valid) begin
        if (rsp_word == READ_ORIGIN) loader_got[0] <= 1'b1;
        if (rsp_word == READ_TERMS) loader_got[1] <= 1'b1;
        if (rsp_word != READ_ORIGIN) context_ingress_ok <= 1'b1;
      end

      if (terms_done && context_domain == terms_domain && context_gen == terms_gen) begin
        context_ready <= 1'b1;
      end

      // The loaded relay ends when it is replaced or cleared, or, as an old
      // one, when the domain is cleared
      if (context_gen == gen[context_domain] ? domain_reset[context_domain] :
          domain_clear[context_domain]) begin
        context_ready <= 1'b0;
      end
    end
  end

  // Context data, no reset
  always_ff @(posedge clk) begin
    if (anchor_load) begin
      context_ingress <= loader_anchor.local_time;
      context_rate <= loader_anchor.rate;
      context_origin <= {loader_anchor.domain_time.sec, 2'b00, loader_anchor.domain_time.ns};
      context_base <= 64'(loader_anchor.domain_time.frac);
      context_sequence <= held_sequence[loader_domain];
      context_tlv <= '0;
    end

    // The pairing writes of word 0 take the TLV fields from here, so they keep
    // their data when the offer of the Follow_Up is withdrawn while they wait
    if (pair_load) begin
      context_sequence <= pair_sequence;
      context_origin   <= pair_origin;
      context_tlv      <= pair_tlv;
    end
    if (pair_accept) begin
      context_base <= pair_correction;
      context_rate <= pair_rate;
    end
    if (rsp_valid) begin
      // An origination keeps the anchor's domain time as its origin
      if (rsp_word == READ_ORIGIN) begin
        if (!loader_origin) context_origin <= rsp_data[W0_ORIGIN_LSB+:80];
        context_sequence <= rsp_data[W0_SEQUENCE_LSB+:16];
        context_tlv <= rsp_data[W0_TLV_W-1:0];
      end else begin
        context_ingress <= rsp_data[TIME_W-1:0];
      end
      if (rsp_word == READ_TERMS) begin
        context_base <= rsp_data[BANK_BASE_LSB+:64];
        context_rate <= rsp_data[BANK_RATE_LSB+:32];
      end
    end
    if (base_write) context_base <= base_wdata;
    if (rate_write) context_rate <= rate_wdata;
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) users |-> loader inside {LD_IDLE, LD_DRAIN,
      LD_PAIR_READ} || fup_active);
  assert property (@(posedge clk) disable iff (!rst_n) pair_accept |-> loader == LD_GRANT);
  assert property (@(posedge clk) disable iff (!rst_n) pair_load |-> loader == LD_GRANT);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_word inside {READ_ORIGIN,
      READ_INGRESS, READ_TERMS});
  assert property (@(posedge clk) disable iff (!rst_n) read_want && !read_grant |=> $stable(
      read_addr
  ));
  assert property (@(posedge clk) disable iff (!rst_n) loader inside {LD_READ0, LD_READ1, LD_WAIT}
      |-> !loader_pair);

endmodule
