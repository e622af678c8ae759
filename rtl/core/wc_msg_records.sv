// Awaiting-completion records. A record per port, kind and domain is taken when
// its frame is scheduled and released only when both the shim's report and a
// 'sent' completion have arrived, or on 'dropped'. A Sync record is held on
// until wc_sync takes its routed report. The state is two flags per record in
// flops, and the sequenceId and ref_id sit in the context RAM. Reports are
// matched by port, type, domain and sequenceId through one RAM read and routed
// to their owner; a dropped Sync or Pdelay frame goes to its owner as a report
// with dropped set.
module wc_msg_records
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type stamp_t = wc_tx_stamp_t,
    parameter type rpt_t = wc_tx_rpt_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Waiver: only the domain numbers are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_regs_t                                regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [        NP-1:0]               port_up,
    // record life
    input  logic                                    alloc_valid,
    // Waiver: a record is named by port, kind and domain
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                                    alloc_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    release_valid,
    input  logic     [    PORT_W-1:0]               release_port,
    input  rec_idx_t                                release_rec,
    output logic     [        NP-1:0][ NUM_REC-1:0] record_free,
    output logic     [        NP-1:0][SERIAL_W-1:0] epoch,
    // MAC completions and shim reports
    input  logic     [        NP-1:0]               cpl_valid,
    input  logic     [        NP-1:0][         7:0] cpl_tag,
    input  logic     [        NP-1:0]               cpl_dropped,
    input  logic     [        NP-1:0]               stamp_valid,
    input  stamp_t   [        NP-1:0]               stamp,
    output logic     [        NP-1:0]               stamp_ready,
    // context RAM
    output ram_op_t                                 ram_op,
    input  logic                                    ram_grant,
    input  logic                                    ram_rsp_valid,
    input  logic     [CTX_DATA_W-1:0]               ram_rdata,
    // reports to owners
    output rpt_t                                    rpt,
    output logic                                    sync_rpt_valid,
    input  logic                                    sync_rpt_ready,
    output logic                                    pdelay_rpt_valid,
    input  logic                                    pdelay_rpt_ready,
    // reports without a record
    output logic                                    nrec_evt_valid,
    output cnt_evt_t                                nrec_evt,
    input  logic                                    nrec_evt_ack,
    output logic                                    nrec_irq,
    // a two-step Sync report, as it enters the guard
    output logic                                    sync_stamped_valid,
    output logic     [    PORT_W-1:0]               sync_stamped_port,
    output logic     [  DOMAIN_W-1:0]               sync_stamped_domain
);

  // Waiver: record arrays have NUM_REC entries and are indexed by rec_idx_t,
  // whose values from REC_ANNOUNCE up name slots only and never index them
  /* verilator lint_off WIDTHTRUNC */
  // Record state: waiting for the report, waiting for the completion, or
  // dropped and waiting to be announced (routed kinds only)
  logic [NP-1:0][NUM_REC-1:0] need_rpt;
  logic [NP-1:0][NUM_REC-1:0] need_cpl;
  logic [NP-1:0][NUM_REC-1:0] drop;
  logic [NP-1:0] port_up_q;
  logic [NP-1:0] stale;
  logic [NP-1:0] port_fell;

  assign port_fell = port_up_q & ~port_up;

  // A Sync record stays taken while its routed report, matched or dropped,
  // waits for wc_sync. The next Sync of the port and domain is thus not picked
  // before wc_sync has seen the report and can still replace that Sync.
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      record_free[p] = ~(need_rpt[p] | need_cpl[p] | drop[p]);
      if (sync_rpt_valid && 32'(rpt.port) == p) begin
        record_free[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(rpt.domain)] = 1'b0;
      end
    end
  end

  // Report decode
  // Waiver: a report is matched on type, domain and sequenceId only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic stamp_record(input stamp_t s, output rec_idx_t index);
    /* verilator lint_on UNUSEDSIGNAL */
    index = '0;
    unique case (s.msg_type)
      MSG_SYNC, MSG_FOLLOW_UP: begin
        for (int d = ND - 1; d >= 0; d--) begin
          if (regs.domain_number[d] == s.domain_number) begin
            index = rec_idx_t'(s.msg_type == MSG_SYNC ? REC_SYNC : REC_FUP) + rec_idx_t'(d);
            return 1'b1;
          end
        end
        return 1'b0;
      end
      MSG_PDELAY_REQ: begin
        index = rec_idx_t'(REC_PDREQ);
        return 1'b1;
      end
      MSG_PDELAY_RESP: begin
        index = rec_idx_t'(REC_PDRESP);
        return 1'b1;
      end
      MSG_PDELAY_RESP_FUP: begin
        index = rec_idx_t'(REC_PDFUP);
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [CTX_ADDR_W-1:0] record_addr(input logic [PORT_W-1:0] port,
                                                        input rec_idx_t index);
    if (index < rec_idx_t'(REC_PDREQ)) return ctx_pd_addr(port, rec_domain(index), 2'(PD_TX));
    return ctx_port_addr(port, 2'(PORT_TX));
  endfunction

  // Engine input: a report by round robin, else a dropped frame to announce
  logic     [PORT_W-1:0] rr_next;
  logic                  free_to_start;
  logic                  stamp_found;
  logic     [PORT_W-1:0] stamp_port;
  rec_idx_t              stamp_rec;
  logic                  stamp_known;
  logic                  stamp_lookup;
  logic                  stamp_general;
  logic                  drop_found;
  logic     [PORT_W-1:0] drop_port;
  rec_idx_t              drop_rec;
  logic                  stage_valid;

  assign free_to_start = !stage_valid && !sync_rpt_valid && !pdelay_rpt_valid && !nrec_evt_valid;

  // The chosen port's stamp, selected over the ports
  stamp_t               stamp_sel;
  logic   [NUM_REC-1:0] stamp_row;
  logic                 stamp_need_rpt;

  always_comb begin
    {stamp_found, stamp_port} = round_robin(MAX_PORTS'(stamp_valid), rr_next, NP);
    stamp_sel = '0;
    stamp_row = '0;
    for (int p = 0; p < NP; p++) begin
      logic here;
      here = 32'(stamp_port) == p;
      stamp_sel = stamp_sel | (stamp[p] & {$bits(stamp_t) {here}});
      stamp_row = stamp_row | (need_rpt[p] & {NUM_REC{here}});
    end
    stamp_known = stamp_record(stamp_sel, stamp_rec);
    stamp_general = stamp_sel.msg_type inside {MSG_ANNOUNCE, MSG_SIGNALING};
    stamp_need_rpt = 1'b0;
    for (int r = 0; r < NUM_REC; r++) begin
      stamp_need_rpt = stamp_need_rpt | (stamp_row[r] && 32'(stamp_rec) == r);
    end
    stamp_lookup = stamp_known && stamp_need_rpt;

    drop_found = 1'b0;
    drop_port = '0;
    drop_rec = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      for (int r = NUM_REC - 1; r >= 0; r--) begin
        if (drop[p][r]) begin
          drop_found = 1'b1;
          drop_port  = PORT_W'(p);
          drop_rec   = rec_idx_t'(r);
        end
      end
    end
  end

  // Stage: the item whose record word is being read. Its port, record and
  // stamp fields go straight into the report register, which is idle whenever
  // an item is taken, so the stamp is not copied twice.
  logic                    stage_drop;
  logic                    stage_bad;
  logic     [  PORT_W-1:0] stage_port;
  rec_idx_t                stage_rec;
  logic                    stage_match;
  logic     [        15:0] record_seq;
  logic     [        15:0] record_ref;
  logic                    guard_write;
  logic                    take_stamp;
  logic                    take_drop;
  logic                    skip_stamp;

  // The stage port's state, selected over the ports
  logic                    stage_need_rpt;
  logic     [ NUM_REC-1:0] stage_row;
  logic     [SERIAL_W-1:0] stage_epoch;
  logic                    stage_stale;
  logic                    stamp_stale;

  always_comb begin
    stage_need_rpt = 1'b0;
    stage_epoch = '0;
    stage_stale = 1'b0;
    stamp_stale = 1'b0;
    stage_row = '0;
    for (int p = 0; p < NP; p++) begin
      logic here;
      here = 32'(stage_port) == p;
      stage_row = stage_row | (need_rpt[p] & {NUM_REC{here}});
      stage_epoch = stage_epoch | (epoch[p] & {SERIAL_W{here}});
      stage_stale = stage_stale | (stale[p] && here);
      stamp_stale = stamp_stale | (stale[p] && 32'(stamp_port) == p);
    end
    for (int r = 0; r < NUM_REC; r++) begin
      stage_need_rpt = stage_need_rpt | (stage_row[r] && 32'(stage_rec) == r);
    end
  end

  assign stage_drop = rpt.dropped;
  assign stage_port = rpt.port;
  assign stage_rec  = rec_index(rpt.kind, rpt.domain);

  always_comb begin
    unique case (stage_rec)
      rec_idx_t'(REC_PDREQ): begin
        record_seq = ram_rdata[PT_PDREQ_REC_SEQ+:16];
        record_ref = ram_rdata[PT_PDREQ_REC_REF+:16];
      end
      rec_idx_t'(REC_PDRESP): begin
        record_seq = ram_rdata[PT_PDRESP_REC_SEQ+:16];
        record_ref = ram_rdata[PT_PDRESP_REC_REF+:16];
      end
      rec_idx_t'(REC_PDFUP): begin
        record_seq = ram_rdata[PT_PDFUP_REC_SEQ+:16];
        record_ref = '0;
      end
      default: begin
        record_seq = (stage_rec < rec_idx_t'(REC_FUP)) ? ram_rdata[PD_SYNC_REC_SEQ+:16] :
            ram_rdata[PD_FUP_REC_SEQ+:16];
        record_ref = ram_rdata[PD_SYNC_REC_REF+:16];
      end
    endcase
    stage_match = stage_valid && !stage_drop && ram_rsp_valid && stage_need_rpt &&
        record_seq == rpt.sequence_id;
    guard_write = stage_match && stage_rec < rec_idx_t'(REC_FUP) && rpt.two_step;
  end

  assign sync_stamped_valid  = stage_valid && guard_write;
  assign sync_stamped_port   = stage_port;
  assign sync_stamped_domain = rpt.domain;

  // RAM access: the lookup read, then the guard update of a two-step Sync
  always_comb begin
    ram_op = '0;
    take_stamp = 1'b0;
    take_drop = 1'b0;
    skip_stamp = 1'b0;
    if (stage_valid) begin
      ram_op.valid = guard_write;
      ram_op.write = 1'b1;
      ram_op.addr = record_addr(stage_port, stage_rec);
      ram_op.wdata = ram_rdata;
      ram_op.wdata[PD_GUARD_PREV_SEQ+:16] = ram_rdata[PD_GUARD_SEQ+:16];
      ram_op.wdata[PD_GUARD_PREV_VALID] = ram_rdata[PD_GUARD_VALID];
      ram_op.wdata[PD_GUARD_PREV_EPOCH+:SERIAL_W] = ram_rdata[PD_GUARD_EPOCH+:SERIAL_W];
      ram_op.wdata[PD_GUARD_SEQ+:16] = record_seq;
      ram_op.wdata[PD_GUARD_VALID] = 1'b1;
      ram_op.wdata[PD_GUARD_EPOCH+:SERIAL_W] = stage_epoch;
    end else if (free_to_start && stamp_found) begin
      if (stamp_lookup) begin
        ram_op.valid = 1'b1;
        ram_op.hold  = stamp_rec < rec_idx_t'(REC_FUP) && stamp_sel.two_step;
        ram_op.addr  = record_addr(stamp_port, stamp_rec);
        take_stamp   = ram_grant;
      end else begin
        skip_stamp = 1'b1;
      end
    end else if (free_to_start && drop_found) begin
      ram_op.valid = 1'b1;
      ram_op.addr = record_addr(drop_port, drop_rec);
      take_drop = ram_grant;
    end
  end

  always_comb begin
    stamp_ready = '0;
    stamp_ready[stamp_port] = take_stamp || skip_stamp;
  end

  // Record state
  logic [NP-1:0][NUM_REC-1:0] cpl_hit;
  logic [NP-1:0]              cpl_ok;

  always_comb begin
    cpl_hit = '0;
    for (int p = 0; p < NP; p++) begin
      wc_tag_t tag;
      tag = wc_tag_t'(cpl_tag[p]);
      cpl_ok[p] = cpl_valid[p] && kind_has_record(tag.kind) && tag.serial == epoch[p];
      if (cpl_ok[p]) cpl_hit[p][rec_index(tag.kind, tag.domain)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_rpt <= '0;
      need_cpl <= '0;
      drop <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        for (int r = 0; r < NUM_REC; r++) begin
          logic here;
          logic rpt_next;
          logic cpl_next;
          logic drop_next;
          logic alloc_here;
          here = 32'(stage_port) == p && 32'(stage_rec) == r;
          rpt_next = need_rpt[p][r];
          cpl_next = need_cpl[p][r];
          drop_next = drop[p][r];

          // A drop before the report is announced, after the report it frees
          if (cpl_hit[p][r] && cpl_next) begin
            cpl_next = 1'b0;
            if (cpl_dropped[p]) begin
              drop_next = rpt_next && rec_routed(rec_idx_t'(r));
              rpt_next  = 1'b0;
            end
          end
          if (stage_match && here) begin
            rpt_next  = 1'b0;
            drop_next = 1'b0;
          end
          if (stage_valid && stage_drop && here) drop_next = 1'b0;

          alloc_here = alloc_valid && kind_has_record(alloc_job.kind) && 32'(alloc_job.port) == p &&
              32'(rec_index(alloc_job.kind, alloc_job.domain)) == r;
          if (alloc_here) begin
            rpt_next  = 1'b1;
            cpl_next  = 1'b1;
            drop_next = 1'b0;
          end
          if ((release_valid && 32'(release_port) == p && 32'(release_rec) == r) || !port_up[p])
          begin
            rpt_next  = 1'b0;
            cpl_next  = 1'b0;
            drop_next = 1'b0;
          end
          need_rpt[p][r] <= rpt_next;
          need_cpl[p][r] <= cpl_next;
          drop[p][r] <= drop_next;
        end
      end
    end
  end

  // Engine state, link epochs and the report register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next <= '0;
      stage_valid <= 1'b0;
      stage_bad <= 1'b0;
      port_up_q <= '0;
      stale <= '0;
      epoch <= '0;
      rpt <= '0;
      sync_rpt_valid <= 1'b0;
      pdelay_rpt_valid <= 1'b0;
      nrec_evt_valid <= 1'b0;
      nrec_evt <= '0;
      nrec_irq <= 1'b0;
    end else begin
      port_up_q <= port_up;
      nrec_irq  <= 1'b0;

      if (take_stamp || skip_stamp) begin
        rr_next <= (32'(stamp_port) == NP - 1) ? '0 : stamp_port + 1'b1;
      end

      if (take_stamp || take_drop) begin
        rec_idx_t index;
        index = take_drop ? drop_rec : stamp_rec;
        stage_valid <= 1'b1;
        // A Sync that the shim marked bad left with none of its flags set
        stage_bad <= !take_drop && stamp_sel.msg_type == MSG_SYNC && !stamp_sel.two_step &&
            !stamp_sel.one_step_done && !stamp_sel.fallback;
        rpt.port <= take_drop ? drop_port : stamp_port;
        rpt.domain <= rec_domain(index);
        rpt.kind <= rec_kind(index);
        rpt.sequence_id <= stamp_sel.sequence_id;
        rpt.tx_ts.count <= take_drop ? '0 : stamp_sel.ts_count;
        rpt.tx_ts.lane <= take_drop ? '0 : stamp_sel.ts_lane;
        rpt.dropped <= take_drop;
        // The frame's own mode goes to the owner, so that the Follow_Up of a
        // Sync never depends on ONE_STEP_ENABLE as it is when the report comes
        rpt.two_step <= !take_drop && stamp_sel.two_step;
      end else if (stage_valid && ram_rsp_valid) begin
        stage_valid <= 1'b0;
      end

      // Outcome
      if (stage_valid && ram_rsp_valid) begin
        if (stage_drop || stage_match) begin
          rpt.sequence_id <= record_seq;
          rpt.ref_id <= record_ref;
          if (rec_routed(stage_rec)) begin
            if (stage_rec < rec_idx_t'(REC_FUP)) sync_rpt_valid <= 1'b1;
            else pdelay_rpt_valid <= 1'b1;
          end
        end
        if (stage_match) stale[stage_port] <= 1'b0;
      end
      if (sync_rpt_valid && sync_rpt_ready) sync_rpt_valid <= 1'b0;
      if (pdelay_rpt_valid && pdelay_rpt_ready) pdelay_rpt_valid <= 1'b0;

      // Reports with no record, except those of frames cut off by a link down and
      // those of Announce and Signaling, which have no record
      if ((skip_stamp && !stamp_stale && !stamp_general) ||
          (stage_valid && !stage_drop && ram_rsp_valid && !stage_match && !stage_stale)) begin
        nrec_evt_valid <= 1'b1;
        nrec_evt.port <= skip_stamp ? stamp_port : stage_port;
        nrec_evt.msg_type <= skip_stamp ? stamp_sel.msg_type : kind_msg_type(rpt.kind);
        nrec_evt.kind <= CNT_DISCARD;
        nrec_evt.reason <= RSN_NO_RECORD;
        nrec_irq <= 1'b1;
      end else if (stage_valid && ram_rsp_valid && stage_match && stage_bad) begin
        // The same event register counts a matched Sync that no receiver takes
        nrec_evt_valid <= 1'b1;
        nrec_evt.port <= stage_port;
        nrec_evt.msg_type <= 4'(MSG_SYNC);
        nrec_evt.kind <= CNT_DISCARD;
        nrec_evt.reason <= RSN_ONESTEP_MISMATCH;
      end else if (nrec_evt_ack) begin
        nrec_evt_valid <= 1'b0;
      end

      for (int p = 0; p < NP; p++) begin
        if (port_fell[p]) begin
          epoch[p] <= epoch[p] + 1'b1;
          stale[p] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && kind_has_record(
      alloc_job.kind
  ) |-> record_free[alloc_job.port][rec_index(
      alloc_job.kind, alloc_job.domain
  )]);

  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (drop & (need_rpt | need_cpl)) == '0);

  a_port_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stamp_found |-> 32'(stamp_port) < NP) and (stage_valid |-> 32'(stage_port) < NP));

  a_stage_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> ram_rsp_valid);

  a_one_report_out :
  assert property (@(posedge clk) disable iff (!rst_n) !(sync_rpt_valid && pdelay_rpt_valid));

  a_sync_rpt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_rpt_valid && !sync_rpt_ready |=> sync_rpt_valid && $stable(
      rpt
  ));

  a_pdelay_rpt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pdelay_rpt_valid && !pdelay_rpt_ready |=> pdelay_rpt_valid && $stable(
      rpt
  ));

  a_stamp_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) (stamp_ready & ~stamp_valid) == '0);
`endif

  /* verilator lint_on WIDTHTRUNC */

endmodule
