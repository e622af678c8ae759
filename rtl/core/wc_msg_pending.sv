// Transmit requests and the pending flags. A request sets a flag per port and
// record (kind and domain) and writes its body into the context RAM. The ref_id
// of a Sync request waits in one register until it is written to its domain's
// ref word. Follow_Ups of a port and domain queue two deep, each place with a
// body word and a TLV word, and a request that finds both places taken is
// handed back. The scheduler picks one flag a cycle,
// by round robin over ports with a free slot and, within a port, Follow_Ups
// first. The pick reserves the slot and the record and hands the job to the
// builder. A Sync flag is only picked on a master port, and while its port and
// domain have room for the Follow_Ups it may owe, and it is withdrawn once its
// port leaves the master role.
module wc_msg_pending
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type tx_req_t = wc_tx_req_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic     [        NP-1:0]              port_up,
    // Waiver: roles of the ports and domains beyond NP and ND are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_role_vec_t                           port_role,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   init_done,
    // requests
    input  logic                                   sync_tx_valid,
    input  tx_req_t                                sync_tx,
    output logic                                   sync_tx_ready,
    output logic                                   sync_tx_retry,
    output logic                                   sync_replace_valid,
    output logic     [        NP-1:0]              sync_replace_ports,
    input  logic                                   pdelay_tx_valid,
    input  tx_req_t                                pdelay_tx,
    output logic                                   pdelay_tx_ready,
    input  logic                                   bmca_tx_valid,
    // Waiver: the builder reads the body and ref_id of a BMCA request
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_req_t                                bmca_tx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   bmca_tx_ready,
    output logic                                   bmca_tx_retry,
    output logic     [        NP-1:0]              bmca_tx_room,
    input  logic     [        ND-1:0]              bmca_tx_hold,
    input  logic                                   bmca_done,
    // context RAM
    output ram_op_t                                ram_op,
    input  logic                                   ram_grant,
    input  logic     [CTX_DATA_W-1:0]              ram_rdata,
    // scheduling state
    input  logic     [        NP-1:0][NUM_REC-1:0] record_free,
    input  logic     [        NP-1:0]              slot_free,
    input  logic     [        NP-1:0]              free_slot,
    output logic                                   job_valid,
    output job_t                                   job,
    output logic                                   job_lost,
    input  logic                                   job_ready,
    input  logic                                   build_active,
    // Waiver: a conflict is decided by port, kind and domain
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                                   build_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   pick_valid,
    output job_t                                   pick_job,
    output logic     [        NP-1:0][ND-1:0]      fup_head,
    // Follow_Ups that wc_sync still owes each port and domain, two-step Syncs
    // reported by wc_msg_records and Follow_Up guards read by the builder
    input  logic     [        NP-1:0][ND-1:0][1:0] fup_owed,
    input  logic                                   sync_stamped_valid,
    input  logic     [    PORT_W-1:0]              sync_stamped_port,
    input  logic     [  DOMAIN_W-1:0]              sync_stamped_domain,
    input  logic                                   fup_guard_valid,
    input  logic     [    PORT_W-1:0]              fup_guard_port,
    input  logic     [  DOMAIN_W-1:0]              fup_guard_domain,
    input  logic                                   fup_guard_latest,
    input  logic                                   fup_guard_prev,
    output logic                                   sync_ref_valid,
    output logic     [  DOMAIN_W-1:0]              sync_ref_domain,
    output logic     [          15:0]              sync_ref_id,
    // one-step requests, loaded by wc_msg_slots
    output logic                                   os_start_ok,
    input  logic                                   os_start,
    input  logic     [        NP-1:0]              os_start_load,
    input  logic                                   os_take,
    input  logic     [        NP-1:0]              os_flag_set,
    input  logic     [  DOMAIN_W-1:0]              os_load_domain,
    input  logic     [        NP-1:0]              os_one_step,
    input  logic     [        NP-1:0][DOMAIN_W-1:0] os_one_step_domain,
    output logic                                   req_valid,
    output logic     [  DOMAIN_W-1:0]              req_domain,
    output logic     [        NP-1:0]              req_ports,
    // counter events
    output logic     [        NP-1:0]              sync_evt_valid,
    output cnt_evt_t [        NP-1:0]              sync_evt,
    input  logic     [        NP-1:0]              sync_evt_ack,
    output logic     [           2:0]              req_evt_valid,
    output cnt_evt_t [           2:0]              req_evt,
    input  logic     [           2:0]              req_evt_ack
);

  // Waiver: record arrays have NUM_REC entries and are indexed by rec_idx_t,
  // whose values from REC_ANNOUNCE up name slots only and never index them
  /* verilator lint_off WIDTHTRUNC */
  localparam int unsigned SRC_SYNC = 0;
  localparam int unsigned SRC_PDELAY = 1;
  localparam int unsigned SRC_BMCA = 2;

  // Bodies kept in the context RAM fit below the ref_id of their word
  if ($bits(wc_tx_body_pdelay_t) > REQ_BODY_W ||
      $bits(wc_tx_body_fup_t) - FUP_TLV_W > REQ_BODY_W) begin : g_body_width
    $error("a request body does not fit its context word");
  end

  logic [NP-1:0][NUM_REC-1:0] pending;

  // Scheduler outputs, used by the Sync source to see a Sync pick
  logic              flag_pick;
  logic              bmca_pick;
  logic [PORT_W-1:0] pick_port;
  logic [PORT_W-1:0] sched_next;

  // A port's flag of a record, zero for a port number beyond NP
  // Waiver: the index names a record, below NUM_REC
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pending_at(input logic [PORT_W-1:0] port, input rec_idx_t index);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NUM_REC-1:0] row;
    logic               value;
    row   = '0;
    value = 1'b0;
    for (int p = 0; p < NP; p++) row = row | (pending[p] & {NUM_REC{32'(port) == p}});
    for (int r = 0; r < NUM_REC; r++) value = value | (row[r] && 32'(index) == r);
    return value;
  endfunction

  // A port's bit of a vector, zero for a port number beyond NP
  function automatic logic bit_at(input logic [NP-1:0] vector, input logic [PORT_W-1:0] port);
    logic value;
    value = 1'b0;
    for (int p = 0; p < NP; p++) value = value | (vector[p] && 32'(port) == p);
    return value;
  endfunction

  // A port and domain's bit, zero beyond NP and ND
  function automatic logic pd_bit_at(input logic [NP-1:0][ND-1:0] vector,
                                     input logic [PORT_W-1:0] port,
                                     input logic [DOMAIN_W-1:0] domain);
    logic value;
    value = 1'b0;
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        value = value | (vector[p][d] && 32'(port) == p && 32'(domain) == d);
      end
    end
    return value;
  endfunction

  function automatic logic [PORT_W-1:0] first_port(input logic [MAX_PORTS-1:0] mask);
    for (int p = 0; p < NP; p++) if (mask[p]) return PORT_W'(p);
    return '0;
  endfunction

  function automatic cnt_evt_t discard(input logic [PORT_W-1:0] port, input wc_tx_kind_e kind,
                                       input wc_cnt_reason_e reason);
    cnt_evt_t evt;
    evt.port = port;
    evt.msg_type = kind_msg_type(kind);
    evt.kind = CNT_DISCARD;
    evt.reason = reason;
    return evt;
  endfunction

  // Builder conflicts: a body or ref is not rewritten while a job reads it
  function automatic logic busy_with(input logic [PORT_W-1:0] port, input rec_idx_t index);
    return (job_valid && job.port == port && rec_index(job.kind, job.domain) == index) ||
        (build_active && build_job.port == port &&
         rec_index(build_job.kind, build_job.domain) == index);
  endfunction

  // Follow_Up queue. The pending Follow_Up of a port and domain is its flag,
  // or its job once picked, and one more request can wait behind it. Place 0
  // is port-domain word 1 with its TLV word, place 1 the queue word with its
  // own, and fup_head names the place of the older one. Once the older one has
  // been built or abandoned, the newer one becomes pending in its place.
  logic [NP-1:0][ND-1:0] fup_queued;
  logic [NP-1:0][ND-1:0] fup_building;
  logic [NP-1:0][ND-1:0] fup_promote;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        fup_building[p][d] = busy_with(PORT_W'(p), rec_idx_t'(REC_FUP) + rec_idx_t'(d));
        fup_promote[p][d] = fup_queued[p][d] && !fup_building[p][d] &&
            !pending[p][rec_idx_t'(REC_FUP)+rec_idx_t'(d)];
      end
    end
  end

  // Room for the Follow_Ups of a port and domain. Its Sync is picked only
  // while every Follow_Up it may then owe fits in the two places and is still
  // named by the guard, which holds the last two two-step Syncs reported. So
  // at most one Follow_Up may still be to come, held by wc_sync or in a place,
  // and if one is, at most one two-step Sync may have been reported since the
  // Sync of the last Follow_Up built. A Sync whose Follow_Up wc_sync drops
  // counts until the next Follow_Up is built, or stops counting once nothing
  // is to come. The room is a flop, cleared while the Sync record is busy,
  // since a report taken by wc_sync frees the record in the cycle its job
  // starts.
  logic [NP-1:0][ND-1:0][1:0] fup_unbuilt;
  logic [NP-1:0][ND-1:0]      sync_room;
  logic [NP-1:0][ND-1:0]      sync_room_next;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        logic [2:0] coming;
        coming = 3'(fup_owed[p][d]) +
            3'(pending[p][rec_idx_t'(REC_FUP)+rec_idx_t'(d)] || fup_building[p][d]) +
            3'(fup_queued[p][d]);
        sync_room_next[p][d] = coming == 3'd0 || (coming == 3'd1 && fup_unbuilt[p][d] <= 2'd1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fup_unbuilt <= '0;
      sync_room   <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          sync_room[p][d] <= sync_room_next[p][d] &&
              record_free[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(d)];
          if (sync_stamped_valid && 32'(sync_stamped_port) == p &&
              32'(sync_stamped_domain) == d && fup_unbuilt[p][d] != 2'd2) begin
            fup_unbuilt[p][d] <= fup_unbuilt[p][d] + 2'd1;
          end
          if (fup_guard_valid && 32'(fup_guard_port) == p && 32'(fup_guard_domain) == d) begin
            if (fup_guard_latest) fup_unbuilt[p][d] <= 2'd0;
            else if (fup_guard_prev) fup_unbuilt[p][d] <= 2'd1;
          end
        end
        if (!port_up[p]) fup_unbuilt[p] <= '0;
      end
    end
  end

  // Sync source
  logic                  pdelay_hold;
  logic     [PORT_W-1:0] sync_port;
  rec_idx_t              sync_rec;
  logic     [    NP-1:0] sync_mask;
  logic     [    NP-1:0] sync_hit;
  logic     [    NP-1:0] sync_event;
  logic                  sync_is_sync;
  logic                  sync_is_fup;
  logic                  sync_port_ok;
  logic                  sync_conflict;
  logic                  sync_fup_queued;
  logic                  sync_fup_head;
  logic                  sync_place;
  logic                  sync_write;
  logic                  sync_tlv_written;
  logic                  sync_ref_room;
  logic                  sync_reason_room;
  logic                  sync_evt_cancel;
  logic                  sync_accept;
  logic                  sync_discard;
  logic                  sync_hand_back;
  logic                  sync_one_step;
  logic                  sync_apply;
  logic                  sync_domain_busy;
  // Waiver: only the one-step flag of the body is read here
  /* verilator lint_off UNUSEDSIGNAL */
  wc_tx_body_onestep_t   sync_body;
  /* verilator lint_on UNUSEDSIGNAL */
  // Waiver: only the TLV fields are read from this view, the body word takes
  // the rest from the request as it is
  /* verilator lint_off UNUSEDSIGNAL */
  wc_tx_body_fup_t       sync_fup_body;
  /* verilator lint_on UNUSEDSIGNAL */

  // A Follow_Up take writes the TLV word of its place in one cycle and the
  // body word in a later one, and is taken with the second write. The offer
  // stays unchanged until taken, so only the place of the first write is kept.
  logic                  fup_tlv_done;
  logic                  fup_tlv_place;

  always_comb begin
    sync_port = first_port(sync_tx.port_mask);
    sync_rec = rec_index(sync_tx.kind, sync_tx.domain);
    sync_is_sync = sync_tx.kind == TXK_SYNC;
    sync_is_fup = sync_tx.kind == TXK_FOLLOW_UP;
    sync_body = wc_tx_body_onestep_t'(sync_tx.body);
    sync_fup_body = wc_tx_body_fup_t'(sync_tx.body);
    sync_one_step = sync_is_sync && !sync_tx.cancel && sync_body.one_step;
    sync_port_ok = bit_at(port_up, sync_port) && 32'(sync_tx.domain) < ND;
    for (int p = 0; p < NP; p++) begin
      sync_mask[p]  = sync_tx.port_mask[p] && port_up[p];
      sync_hit[p]   = pending[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(sync_tx.domain)];
      // a newer Sync of the domain also withdraws older ones outside its mask,
      // except a one-step Sync, which only replaces those of its mask
      sync_event[p] = sync_hit[p] &&
          ((sync_tx.cancel || sync_one_step) ? sync_tx.port_mask[p] && port_up[p] : 1'b1);
    end
    // A Follow_Up that finds the pending place of its port and domain taken
    // goes into the queue place
    sync_conflict = busy_with(sync_port, sync_rec) || pending_at(sync_port, sync_rec);
    sync_fup_queued = pd_bit_at(fup_queued, sync_port, sync_tx.domain);
    sync_fup_head = pd_bit_at(fup_head, sync_port, sync_tx.domain);
    sync_place = fup_tlv_done ? fup_tlv_place : sync_conflict ^ sync_fup_head;
    sync_write = sync_tx_valid && init_done && sync_is_fup && sync_port_ok && !sync_fup_queued &&
        !req_evt_valid[SRC_SYNC];
    sync_discard = sync_tx_valid && init_done && !sync_is_sync &&
        !(sync_is_fup && sync_port_ok) && !req_evt_valid[SRC_SYNC];
    // A Follow_Up that finds both places taken is handed back, so wc_sync can
    // send other ports meanwhile
    sync_hand_back = sync_tx_valid && init_done && sync_is_fup && sync_port_ok && sync_fup_queued;
    // a ref_id of another domain still waiting for its write holds a request
    sync_ref_room = sync_tx.cancel || !sync_ref_valid || sync_ref_domain == sync_tx.domain;
    sync_reason_room = sync_evt_valid == '0 || sync_evt_cancel == sync_tx.cancel;
    // A Sync request that sets flags waits while a Sync of its domain, on any
    // port, waits for the builder or is being built. That frame still reads
    // the domain's ref_id, which the request would replace, and for a one-step
    // request the sequenceId read for each slot must be the one its frame is
    // built with. Syncs of the domain are not picked while the request is held
    // (see the scheduler), so the wait is one build at most.
    sync_domain_busy =
        (job_valid && job.kind == TXK_SYNC && job.domain == sync_tx.domain) ||
        (build_active && build_job.kind == TXK_SYNC && build_job.domain == sync_tx.domain);
    os_start_ok = sync_tx_valid && init_done && sync_one_step &&
        (sync_event & sync_evt_valid) == '0 && sync_reason_room && sync_ref_room && !sync_domain_busy;
    if (sync_one_step) begin
      sync_accept = os_take;
    end else if (sync_is_sync) begin
      sync_accept = sync_tx_valid && init_done && (sync_event & sync_evt_valid) == '0 &&
          sync_reason_room && sync_ref_room && (sync_tx.cancel || !sync_domain_busy);
    end else if (sync_is_fup && sync_port_ok) begin
      sync_accept = sync_write && fup_tlv_done && ram_grant && !pdelay_hold;
    end else begin
      sync_accept = sync_discard;
    end
    sync_tlv_written = sync_write && !fup_tlv_done && ram_grant && !pdelay_hold;
  end

  assign sync_tx_ready = sync_accept || sync_hand_back;
  assign sync_tx_retry = sync_hand_back;

  // Pending Syncs that a newer Sync request of the domain replaces, for
  // wc_sync, whose record of such a Sync can then never be reported
  assign sync_replace_valid = sync_apply && !sync_tx.cancel && sync_event != '0;
  assign sync_replace_ports = sync_event;

  // A Sync request is applied to the flags when it is taken, or for a
  // one-step Sync when its loads start. wc_msg_slots hears of every port
  // whose Sync flag of the domain it sets or clears.
  assign sync_apply = sync_one_step ? os_start : sync_accept && sync_is_sync;
  assign req_valid = sync_apply;
  assign req_domain = sync_tx.domain;
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      req_ports[p] = (sync_tx.cancel || sync_one_step) ? sync_tx.port_mask[p] : 1'b1;
    end
  end

  // Ports that left the master role. The lowest such domain of a port has its
  // Sync flag withdrawn and counted as replaced, once the port's discard event
  // is free and no Sync request is applied in the cycle. A flag seen pending
  // off the master role is marked left until then, because wc_sync and the
  // one-step slot have already dropped its Sync even if the role comes back.
  logic [NP-1:0]               leave;
  logic [NP-1:0][DOMAIN_W-1:0] leave_domain;
  logic [NP-1:0]               withdraw;
  logic [NP-1:0][      ND-1:0] left_master;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      leave[p] = 1'b0;
      leave_domain[p] = '0;
      for (int d = ND - 1; d >= 0; d--) begin
        if (pending[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(d)] &&
            (port_role[d][p] != ROLE_MASTER || left_master[p][d])) begin
          leave[p] = 1'b1;
          leave_domain[p] = DOMAIN_W'(d);
        end
      end
      withdraw[p] = leave[p] && port_up[p] && !sync_apply && !sync_evt_valid[p] &&
          (sync_evt_valid == '0 || !sync_evt_cancel);
    end
  end

  // A flag written again by a request or a slot is a fresh one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_master <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          if (pending[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(d)] &&
              port_role[d][p] != ROLE_MASTER) begin
            left_master[p][d] <= 1'b1;
          end
        end
        if (sync_apply && req_ports[p]) left_master[p][sync_tx.domain] <= 1'b0;
        if (withdraw[p]) left_master[p][leave_domain[p]] <= 1'b0;
        if (os_flag_set[p]) left_master[p][os_load_domain] <= 1'b0;
        if (!port_up[p]) left_master[p] <= '0;
      end
    end
  end

  // Pdelay source; Pdelay_Req keeps its ref_id in port word 0, so it needs a
  // read-modify-write, and its write is skipped if the builder took the flag
  // in between.
  logic     [PORT_W-1:0] pdelay_port;
  rec_idx_t              pdelay_rec;
  logic                  pdelay_kind_ok;
  logic                  pdelay_port_ok;
  logic                  pdelay_conflict;
  logic                  pdelay_write;
  logic                  pdelay_accept;
  logic                  pdelay_discard;

  always_comb begin
    pdelay_port = first_port(pdelay_tx.port_mask);
    pdelay_rec = rec_index(pdelay_tx.kind, '0);
    pdelay_kind_ok = pdelay_tx.kind inside {TXK_PDELAY_REQ, TXK_PDELAY_RESP, TXK_PDELAY_RESP_FUP};
    pdelay_port_ok = bit_at(port_up, pdelay_port);
    pdelay_conflict = busy_with(pdelay_port, pdelay_rec);
    pdelay_write = pdelay_tx_valid && init_done && pdelay_kind_ok && pdelay_port_ok &&
        !pdelay_conflict && !req_evt_valid[SRC_PDELAY];
    pdelay_discard = pdelay_tx_valid && init_done && !(pdelay_kind_ok && pdelay_port_ok) &&
        !req_evt_valid[SRC_PDELAY];
    if (pdelay_hold) pdelay_accept = pdelay_write;
    else if (pdelay_kind_ok && pdelay_port_ok)
      pdelay_accept = pdelay_write && ram_grant && !sync_write && pdelay_tx.kind != TXK_PDELAY_REQ;
    else pdelay_accept = pdelay_discard;
  end

  assign pdelay_tx_ready = pdelay_accept;

  always_comb begin
    ram_op = '0;
    if (pdelay_hold) begin
      ram_op.valid = pdelay_write;
      ram_op.write = 1'b1;
      ram_op.addr = ctx_port_addr(pdelay_port, 2'(PORT_TX));
      ram_op.wdata = ram_rdata;
      ram_op.wdata[PT_PDREQ_REF+:16] = pdelay_tx.ref_id;
    end else if (sync_write) begin
      ram_op.valid = 1'b1;
      ram_op.write = 1'b1;
      if (fup_tlv_done) begin
        ram_op.addr  = fup_body_addr(sync_port, sync_tx.domain, sync_place);
        ram_op.wdata = body_word(sync_tx.ref_id, sync_tx.body);
      end else begin
        // the place decides late, so it picks between two finished sums
        ram_op.addr  = sync_place ? ctx_fup_tlv_addr(sync_port, sync_tx.domain, 1'b1) :
            ctx_fup_tlv_addr(sync_port, sync_tx.domain, 1'b0);
        ram_op.wdata = CTX_DATA_W'(sync_fup_body.tlv);
      end
    end else if (pdelay_write) begin
      ram_op.valid = 1'b1;
      unique case (pdelay_tx.kind)
        TXK_PDELAY_REQ: begin
          ram_op.hold = 1'b1;
          ram_op.addr = ctx_port_addr(pdelay_port, 2'(PORT_TX));
        end
        TXK_PDELAY_RESP: begin
          ram_op.write = 1'b1;
          ram_op.addr  = ctx_port_addr(pdelay_port, 2'(PORT_PDRESP_BODY));
        end
        default: begin
          ram_op.write = 1'b1;
          ram_op.addr  = ctx_port_addr(pdelay_port, 2'(PORT_PDFUP_BODY));
        end
      endcase
      ram_op.wdata = body_word(pdelay_tx.ref_id, pdelay_tx.body);
    end else if (sync_ref_valid) begin
      ram_op.valid = 1'b1;
      ram_op.write = 1'b1;
      ram_op.addr  = sync_ref_addr(sync_ref_domain);
      ram_op.wdata = body_word(sync_ref_id, '0);
    end
  end

  logic sync_ref_written;
  assign sync_ref_written = sync_ref_valid && ram_grant && !pdelay_hold && !sync_write &&
      !pdelay_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pdelay_hold <= 1'b0;
    else pdelay_hold <= !pdelay_hold && ram_grant && ram_op.hold;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fup_tlv_done  <= 1'b0;
      fup_tlv_place <= 1'b0;
    end else if (sync_tlv_written) begin
      fup_tlv_done  <= 1'b1;
      fup_tlv_place <= sync_place;
    end else if (!sync_tx_valid || sync_tx_ready) begin
      fup_tlv_done <= 1'b0;
    end
  end

  // BMCA source: one Announce or Signaling request at a time. It is held,
  // body and all, until the builder is done with it, so the builder reads it
  // in place. It becomes a job when no flag can be picked, and also at the
  // latest after one flag job: a flag picked while it waits gives it the next
  // turn, and its port's flags wait meanwhile, so its free slot stays free.
  logic [PORT_W-1:0] bmca_port;
  logic              bmca_kind_ok;
  logic              bmca_port_ok;
  logic              bmca_slot_free;
  logic              bmca_free_slot;
  logic              bmca_picked;
  logic              bmca_refuse;
  logic              bmca_hand_back;
  logic              bmca_wait;
  logic              bmca_turn;
  logic              bmca_held;

  // A request for a port with both slots busy is handed back at once, so one
  // stalled MAC cannot hold up the Announce and Signaling of every other port.
  // wc_bmca asks again once the port shows room. An Announce whose domain has
  // changed its slave port since the request was made is handed back as well,
  // because its vector and path are the old ones, and wc_bmca drops it.
  always_comb begin
    bmca_port = first_port(bmca_tx.port_mask);
    bmca_kind_ok = kind_from_bmca(bmca_tx.kind) && 32'(bmca_tx.domain) < ND;
    bmca_port_ok = bit_at(port_up, bmca_port);
    bmca_slot_free = bit_at(slot_free, bmca_port);
    bmca_free_slot = bit_at(free_slot, bmca_port);
    bmca_held = 1'b0;
    for (int d = 0; d < ND; d++) begin
      bmca_held = bmca_held | (bmca_tx_hold[d] && 32'(bmca_tx.domain) == d);
    end
    bmca_held = bmca_held && bmca_tx.kind == TXK_ANNOUNCE;
    bmca_refuse = bmca_tx_valid && init_done && !bmca_picked && !(bmca_kind_ok && bmca_port_ok) &&
        !req_evt_valid[SRC_BMCA];
    bmca_hand_back = bmca_tx_valid && init_done && !bmca_picked && bmca_kind_ok && bmca_port_ok &&
        (!bmca_slot_free || bmca_held);
    bmca_wait = bmca_tx_valid && init_done && !bmca_picked && bmca_kind_ok && bmca_port_ok &&
        bmca_slot_free && !bmca_held;
    for (int p = 0; p < NP; p++) bmca_tx_room[p] = !port_up[p] || slot_free[p];
  end

  assign bmca_tx_ready = bmca_refuse || bmca_hand_back || bmca_done;
  assign bmca_tx_retry = bmca_hand_back;

  // Scheduler
  logic     [    NP-1:0][NUM_REC-1:0] candidate;
  logic     [    NP-1:0]              eligible;
  rec_idx_t [    NP-1:0]              choice;
  rec_idx_t                           pick_choice;
  logic                               pick_free_slot;
  logic                               pick_one_step;
  logic                               pick_port_found;
  logic                               os_started;

  localparam rec_idx_t [NUM_REC-1:0] SERVICE_ORDER = '{
      rec_idx_t'(REC_PDREQ),
      rec_idx_t'(REC_SYNC + 3),
      rec_idx_t'(REC_SYNC + 2),
      rec_idx_t'(REC_SYNC + 1),
      rec_idx_t'(REC_SYNC),
      rec_idx_t'(REC_PDRESP),
      rec_idx_t'(REC_PDFUP),
      rec_idx_t'(REC_FUP + 3),
      rec_idx_t'(REC_FUP + 2),
      rec_idx_t'(REC_FUP + 1),
      rec_idx_t'(REC_FUP)
  };

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      candidate[p] = pending[p] & record_free[p];
      for (int d = 0; d < ND; d++) begin
        if (left_master[p][d]) candidate[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(d)] = 1'b0;
        if (port_role[d][p] != ROLE_MASTER || !sync_room[p][d]) begin
          candidate[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(d)] = 1'b0;
        end
      end
      // Syncs of a held Sync request's domain wait on every port, so no Sync
      // is picked in the cycle a request sets or clears its flag. The
      // exception is a one-step Sync whose slot answered after the request's
      // loads started.
      if (sync_tx_valid && sync_is_sync &&
          !(sync_one_step && os_started && os_one_step[p] &&
            os_one_step_domain[p] == sync_tx.domain)) begin
        candidate[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(sync_tx.domain)] = 1'b0;
      end
      eligible[p] = port_up[p] && slot_free[p] && candidate[p] != '0 &&
          !(bmca_wait && 32'(bmca_port) == p);
      choice[p] = SERVICE_ORDER[0];
      for (int i = NUM_REC - 1; i >= 0; i--) begin
        if (candidate[p][SERVICE_ORDER[i]]) choice[p] = SERVICE_ORDER[i];
      end
    end
    {pick_port_found, pick_port} = round_robin(MAX_PORTS'(eligible), sched_next, NP);
    // The picked port's choice, selected over the ports
    pick_choice = '0;
    pick_free_slot = 1'b0;
    pick_one_step = 1'b0;
    for (int p = 0; p < NP; p++) begin
      logic here;
      here = 32'(pick_port) == p;
      pick_choice = pick_choice | (choice[p] & {REC_W{here}});
      pick_free_slot = pick_free_slot | (free_slot[p] && here);
      // a Sync whose slot answered is built one-step
      pick_one_step = pick_one_step | (here && os_one_step[p] && choice[p] < rec_idx_t'(REC_FUP) &&
                                       os_one_step_domain[p] == rec_domain(choice[p]));
    end
    bmca_pick = (!job_valid || job_ready) && bmca_wait && (!pick_port_found || bmca_turn);
    flag_pick = pick_port_found && (!job_valid || job_ready) && !bmca_pick;
    pick_valid = flag_pick || bmca_pick;
    if (flag_pick) begin
      pick_job.port     = pick_port;
      pick_job.kind     = rec_kind(pick_choice);
      pick_job.domain   = rec_domain(pick_choice);
      pick_job.slot     = pick_free_slot;
      pick_job.one_step = pick_one_step;
    end else begin
      pick_job.port     = bmca_port;
      pick_job.kind     = bmca_tx.kind;
      pick_job.domain   = bmca_tx.domain;
      pick_job.slot     = bmca_free_slot;
      pick_job.one_step = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) os_started <= 1'b0;
    else if (os_take) os_started <= 1'b0;
    else if (os_start) os_started <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bmca_turn <= 1'b0;
    else if (bmca_pick) bmca_turn <= 1'b0;
    else if (flag_pick && bmca_wait) bmca_turn <= 1'b1;
  end

  // A job whose port went down while it waited is abandoned by the builder,
  // even if the port is up again when it starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid   <= 1'b0;
      job         <= '0;
      job_lost    <= 1'b0;
      sched_next  <= '0;
      bmca_picked <= 1'b0;
    end else begin
      if (bmca_pick) bmca_picked <= 1'b1;
      else if (bmca_done) bmca_picked <= 1'b0;
      if (pick_valid) begin
        job_valid <= 1'b1;
        job       <= pick_job;
        job_lost  <= 1'b0;
        if (flag_pick) sched_next <= (32'(pick_port) == NP - 1) ? '0 : pick_port + 1'b1;
      end else begin
        if (job_ready) job_valid <= 1'b0;
        if (job_valid && !bit_at(port_up, job.port)) job_lost <= 1'b1;
      end
    end
  end

  // Pending flags; a Pdelay pick in the same cycle as a new request of the
  // same record clears the flag, since the job reads the newer body
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      sync_ref_valid <= 1'b0;
      sync_ref_domain <= '0;
      sync_ref_id <= '0;
    end else begin
      if (sync_ref_written) sync_ref_valid <= 1'b0;
      if (sync_apply) begin
        for (int p = 0; p < NP; p++) begin
          if (sync_tx.cancel) begin
            if (sync_mask[p]) pending[p][sync_rec] <= 1'b0;
          end else if (sync_one_step) begin
            // a loaded port gets its flag when its slot answers
            if (sync_tx.port_mask[p]) pending[p][sync_rec] <= sync_mask[p] && !os_start_load[p];
          end else begin
            pending[p][sync_rec] <= sync_mask[p];
          end
        end
        if (!sync_tx.cancel) begin
          sync_ref_valid  <= 1'b1;
          sync_ref_domain <= sync_tx.domain;
          sync_ref_id     <= sync_tx.ref_id;
        end
      end
      if (sync_accept && sync_is_fup && sync_port_ok && !sync_conflict) begin
        pending[sync_port][sync_rec] <= 1'b1;
      end
      if (pdelay_accept && pdelay_kind_ok && pdelay_port_ok) begin
        pending[pdelay_port][pdelay_rec] <= 1'b1;
      end
      if (flag_pick) pending[pick_job.port][rec_index(pick_job.kind, pick_job.domain)] <= 1'b0;
      for (int p = 0; p < NP; p++) begin
        if (withdraw[p]) pending[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(leave_domain[p])] <= 1'b0;
        if (os_flag_set[p]) pending[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(os_load_domain)] <= 1'b1;
        for (int d = 0; d < ND; d++) begin
          if (fup_promote[p][d]) pending[p][rec_idx_t'(REC_FUP)+rec_idx_t'(d)] <= 1'b1;
        end
        if (!port_up[p]) pending[p] <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fup_queued <= '0;
      fup_head   <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          if (fup_promote[p][d]) begin
            fup_queued[p][d] <= 1'b0;
            fup_head[p][d]   <= !fup_head[p][d];
          end
          // A take that finds no Follow_Up before it names its own place,
          // which may be the other one if the older left after the TLV write
          if (sync_accept && sync_is_fup && sync_port_ok && 32'(sync_port) == p &&
              32'(sync_tx.domain) == d) begin
            if (sync_conflict) fup_queued[p][d] <= 1'b1;
            else fup_head[p][d] <= sync_place;
          end
        end
        if (!port_up[p]) fup_queued[p] <= '0;
      end
    end
  end

  // Counter events; a Sync discard keeps only its reason
  // One reason for every held Sync discard; a request of the other reason
  // waits until they are all counted
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      sync_evt[p] =
          discard(PORT_W'(p), TXK_SYNC, sync_evt_cancel ? RSN_SYNC_TIMEOUT : RSN_REPLACED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_evt_valid <= '0;
      sync_evt_cancel <= '0;
      req_evt_valid <= '0;
      req_evt <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        if (sync_apply && sync_event[p]) begin
          sync_evt_valid[p]  <= 1'b1;
          sync_evt_cancel <= sync_tx.cancel;
        end else if (withdraw[p]) begin
          sync_evt_valid[p]  <= 1'b1;
          sync_evt_cancel <= 1'b0;
        end else if (sync_evt_ack[p]) begin
          sync_evt_valid[p] <= 1'b0;
        end
      end

      if (sync_accept && !sync_is_sync && !(sync_is_fup && sync_port_ok)) begin
        req_evt_valid[SRC_SYNC] <= 1'b1;
        req_evt[SRC_SYNC] <= discard(
            sync_port, sync_tx.kind, sync_is_fup ? RSN_LINK_DOWN : RSN_TYPE
        );
      end else if (req_evt_ack[SRC_SYNC]) begin
        req_evt_valid[SRC_SYNC] <= 1'b0;
      end

      if (pdelay_accept && pdelay_kind_ok && pdelay_port_ok && pending_at(pdelay_port, pdelay_rec))
      begin
        req_evt_valid[SRC_PDELAY] <= 1'b1;
        req_evt[SRC_PDELAY] <= discard(pdelay_port, pdelay_tx.kind, RSN_REPLACED);
      end else if (pdelay_accept && !(pdelay_kind_ok && pdelay_port_ok)) begin
        req_evt_valid[SRC_PDELAY] <= 1'b1;
        req_evt[SRC_PDELAY] <= discard(
            pdelay_port, pdelay_tx.kind, pdelay_kind_ok ? RSN_LINK_DOWN : RSN_TYPE
        );
      end else if (req_evt_ack[SRC_PDELAY]) begin
        req_evt_valid[SRC_PDELAY] <= 1'b0;
      end

      if (bmca_refuse) begin
        req_evt_valid[SRC_BMCA] <= 1'b1;
        req_evt[SRC_BMCA] <= discard(
            bmca_port, bmca_tx.kind, bmca_kind_ok ? RSN_LINK_DOWN : RSN_TYPE
        );
      end else if (req_evt_ack[SRC_BMCA]) begin
        req_evt_valid[SRC_BMCA] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_sync_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_tx_valid && !sync_tx_ready |=> sync_tx_valid && $stable(
      sync_tx
  ));

  a_pdelay_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pdelay_tx_valid && !pdelay_tx_ready |=> pdelay_tx_valid && $stable(
      pdelay_tx
  ));

  a_bmca_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bmca_tx_valid && !bmca_tx_ready |=> bmca_tx_valid && $stable(
      bmca_tx
  ));

  a_pick_port_index :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> 32'(pick_job.port) < NP);

  a_job_port_index :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> 32'(job.port) < NP);

  a_request_port_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sync_tx_valid |-> 32'(sync_port) < NP) and (pdelay_tx_valid |-> 32'(pdelay_port) < NP) and
      (bmca_tx_valid |-> 32'(bmca_port) < NP));

  a_bmca_held_not_picked :
  assert property (@(posedge clk) disable iff (!rst_n) bmca_pick |-> !bmca_held);

  a_bmca_done_picked :
  assert property (@(posedge clk) disable iff (!rst_n) bmca_done |-> bmca_picked);

  a_bmca_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {bmca_refuse, bmca_hand_back, bmca_done, bmca_pick}
  ));

  a_pick_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_pick |-> pending[pick_job.port][rec_index(
      pick_job.kind, pick_job.domain
  )] && record_free[pick_job.port][rec_index(
      pick_job.kind, pick_job.domain
  )]);

  a_sync_pick_master :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_pick && pick_job.kind == TXK_SYNC |-> port_role[pick_job.domain][pick_job.port] ==
      ROLE_MASTER);

  // a Sync flag is never picked in the cycle a request of its domain changes it
  a_sync_pick_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_pick && pick_job.kind == TXK_SYNC && sync_apply |-> pick_job.domain != sync_tx.domain);

  a_sync_apply_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_apply && !sync_tx.cancel |-> !sync_domain_busy);

  for (genvar p = 0; p < NP; p++) begin : g_check
    a_down_clears :
    assert property (@(posedge clk) disable iff (!rst_n) !port_up[p] |=> pending[p] == '0 ||
        port_up[p]);
  end

  // a flag marked left is still pending and is never picked
  for (genvar p = 0; p < NP; p++) begin : g_left
    for (genvar d = 0; d < ND; d++) begin : g_domain
      a_left_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          left_master[p][d] |-> pending[p][rec_idx_t'(REC_SYNC)+rec_idx_t'(d)]);
    end
  end

  a_left_not_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_pick && pick_job.kind == TXK_SYNC |-> !left_master[pick_job.port][pick_job.domain]);

  // a Follow_Up request never overwrites a body that is still to be built
  a_fup_place_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_accept && sync_is_fup && sync_port_ok |-> !sync_fup_queued);

  // a Follow_Up is taken with its body write, after the TLV write of the same
  // place, and one that goes behind the pending one takes the other place
  a_fup_tlv_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_accept && sync_is_fup && sync_port_ok |-> fup_tlv_done);

  a_fup_tlv_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_accept && sync_is_fup && sync_port_ok && sync_conflict |-> sync_place != sync_fup_head);

  a_fup_tlv_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      fup_tlv_done |-> sync_tx_valid && $stable(sync_tx));

  a_sync_hand_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_hand_back |-> sync_is_fup && !sync_accept && sync_fup_queued);

  // the guard is read under the RAM hold, so no two-step report comes with it
  a_fup_unbuilt_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(sync_stamped_valid && fup_guard_valid));

  for (genvar p = 0; p < NP; p++) begin : g_fup
    for (genvar d = 0; d < ND; d++) begin : g_domain
      // the older Follow_Up is pending or in the builder, never both
      a_fup_one_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(pending[p][rec_idx_t'(REC_FUP)+rec_idx_t'(d)] && fup_building[p][d]));

      a_fup_promoted :
      assert property (@(posedge clk) disable iff (!rst_n)
          fup_promote[p][d] && port_up[p] |=> pending[p][rec_idx_t'(REC_FUP)+rec_idx_t'(d)] &&
          !fup_queued[p][d]);
    end
  end
`endif

  /* verilator lint_on WIDTHTRUNC */

endmodule
