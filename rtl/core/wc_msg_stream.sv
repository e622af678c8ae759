// Transmit frame buffer and the per-port AXI4-Stream outputs. Each port owns
// two slots; the scheduler reserves one, the builder fills and commits it, and
// the port streams its oldest ready slot. Words of even index sit in bank 0 and
// odd ones in bank 1, so each bank gives one read a cycle to one port by
// round robin. A read is issued when the port's output register is empty or the
// MAC was ready in the previous cycle, and a beat that arrives while the register
// is still full is dropped and read again. The beat's tlast, tkeep and tag are
// loaded into the output register with it, so every m_axis output comes straight
// from a flop. A frame whose first beat has been offered always runs to tlast, and
// its slot stays sent until its count event is taken.
module wc_msg_stream
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic        [      NP-1:0]                  port_up,
    input  logic        [      NP-1:0][   SERIAL_W-1:0] epoch,
    // slot management
    input  logic                                        reserve_valid,
    input  job_t                                        reserve_job,
    input  logic                                        commit_valid,
    input  logic                                        abort_valid,
    input  logic        [  PORT_W-1:0]                  done_port,
    input  logic                                        done_slot,
    // a one-step Sync committed two-step, and its Sync record
    input  logic                                        done_two_step,
    input  rec_idx_t                                    done_rec,
    // tlast of a one-step Sync taken
    output logic        [      NP-1:0]                  sync_tlast,
    output logic        [      NP-1:0]                  slot_free,
    output logic        [      NP-1:0]                  free_slot,
    // builder writes
    input  logic        [         1:0]                  bank_we,
    input  logic        [         1:0][BANK_ADDR_W-1:0] bank_waddr,
    input  logic        [         1:0][           63:0] bank_wdata,
    // frames out
    output logic        [      NP-1:0][           63:0] m_axis_tdata,
    output logic        [      NP-1:0][            7:0] m_axis_tkeep,
    output logic        [      NP-1:0]                  m_axis_tlast,
    output logic        [      NP-1:0][            7:0] m_axis_tuser,
    output logic        [      NP-1:0]                  m_axis_tvalid,
    input  logic        [      NP-1:0]                  m_axis_tready,
    // path trace of Announce frames
    input  logic        [      ND-1:0][            7:0] path_len,
    output logic                                        pt_rd_valid,
    output logic        [DOMAIN_W-1:0]                  pt_rd_domain,
    output logic        [         7:0]                  pt_rd_beat,
    input  logic                                        pt_rd_ready,
    input  logic        [        63:0]                  pt_rd_data,
    output logic        [      ND-1:0]                  pt_busy,
    // one sent-frame count per port
    output logic        [      NP-1:0]                  tx_evt_valid,
    output wc_tx_kind_e [      NP-1:0]                  tx_evt_kind,
    input  logic        [      NP-1:0]                  tx_evt_ack
);

  // Slot state
  slot_state_e [NP-1:0][         1:0] slot_state;
  rec_idx_t    [NP-1:0][         1:0] slot_rec;
  logic        [NP-1:0]               head;
  logic        [NP-1:0]               stream_slot;

  // Stream state; beat counts the beats loaded into the output register, and a
  // read is in flight for exactly the cycle before it arrives
  logic        [NP-1:0][  BEAT_W-1:0] beat;
  logic        [NP-1:0]               ready_seen;
  logic        [NP-1:0]               inflight;
  logic        [NP-1:0]               started;
  logic        [   2:0]               arrive_valid;
  logic        [   2:0][  PORT_W-1:0] arrive_port;
  logic        [NP-1:0]               issue_ok;
  logic        [NP-1:0]               load;
  logic        [NP-1:0]               cancel;
  logic        [NP-1:0]               last_accept;
  rec_idx_t    [NP-1:0]               head_rec;
  logic        [NP-1:0][  BEAT_W-1:0] head_beats;
  wc_tx_kind_e [NP-1:0]               head_kind;
  logic        [NP-1:0][DOMAIN_W-1:0] head_domain;
  logic        [NP-1:0]               path_beat;
  logic        [NP-1:0][SERIAL_W-1:0] stream_serial;

  // Output register fields beside tdata. Every frame has an even length, so
  // tkeep bytes 0 and 1 are always kept and each higher pair of keep bits is
  // driven by one flop.
  localparam int unsigned KEEP_PAIRS = 3;

  logic        [NP-1:0]                 load_last;
  logic        [NP-1:0][           7:0] load_keep;
  logic        [NP-1:0][KEEP_PAIRS-1:0] keep_pairs;
  wc_tx_kind_e [NP-1:0]                 tag_kind;
  logic        [NP-1:0][  DOMAIN_W-1:0] tag_domain;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      stream_slot[p] = (slot_state[p][head[p]] == SLOT_FREE &&
                        slot_state[p][!head[p]] != SLOT_FREE) ? !head[p] : head[p];
      free_slot[p] = (slot_state[p][stream_slot[p]] == SLOT_FREE) ? stream_slot[p] :
          !stream_slot[p];
      slot_free[p] = slot_state[p][0] == SLOT_FREE || slot_state[p][1] == SLOT_FREE;
      head_rec[p] = slot_rec[p][stream_slot[p]];
      head_kind[p] = rec_kind(head_rec[p]);
      head_domain[p] = rec_domain(head_rec[p]);
      head_beats[p] = slot_beats(head_rec[p], path_len[head_domain[p]]);
      path_beat[p] = head_kind[p] == TXK_ANNOUNCE && beat[p] >= BEAT_W'(ANNOUNCE_SLOT_BEATS);
      inflight[p] = (arrive_valid[0] && 32'(arrive_port[0]) == p) ||
          (arrive_valid[1] && 32'(arrive_port[1]) == p) ||
          (arrive_valid[2] && 32'(arrive_port[2]) == p);
      started[p] = beat[p] != '0;

      // Last flag and keep of the beat that arrives next
      load_last[p] = beat[p] + 1'b1 == head_beats[p];
      load_keep[p] = load_last[p] ? slot_last_keep(head_rec[p], path_len[head_domain[p]]) : 8'hFF;

      // The read must not wait on tready, which is a late input. We guess from its
      // last value and drop the beat if the guess was wrong. No read follows the
      // last beat, which is held with tlast until it is taken.
      issue_ok[p] = slot_state[p][stream_slot[p]] == SLOT_READY &&
          !(m_axis_tvalid[p] && m_axis_tlast[p]) && !inflight[p] &&
          (!m_axis_tvalid[p] || ready_seen[p]) && (started[p] || port_up[p]);
      last_accept[p] = m_axis_tvalid[p] && m_axis_tready[p] && m_axis_tlast[p];
      sync_tlast[p] = last_accept[p] && head_rec[p] >= rec_idx_t'(REC_ONE_STEP);
      tx_evt_valid[p] = slot_state[p][stream_slot[p]] == SLOT_SENT;
      tx_evt_kind[p] = head_kind[p];
    end
  end

  // Bank read arbitration; each bank resumes after the port it served last
  logic [1:0][     PORT_W-1:0] rr_next;
  logic [1:0]                  bank_re;
  logic [1:0][     PORT_W-1:0] bank_port;
  logic [1:0][BANK_ADDR_W-1:0] bank_raddr;
  logic [1:0][           63:0] bank_rdata;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [MAX_PORTS-1:0] want;
      logic                 port_slot;
      logic [   BEAT_W-1:0] port_beat;
      rr_next[b] = (32'(arrive_port[b]) >= NP - 1) ? '0 : arrive_port[b] + 1'b1;
      want = '0;
      for (int p = 0; p < NP; p++) want[p] = issue_ok[p] && !path_beat[p] && beat[p][0] == b[0];
      {bank_re[b], bank_port[b]} = round_robin(want, rr_next[b], NP);
      port_slot = 1'b0;
      port_beat = '0;
      for (int p = 0; p < NP; p++) begin
        port_slot = port_slot | (stream_slot[p] && 32'(bank_port[b]) == p);
        port_beat = port_beat | (beat[p] & {BEAT_W{32'(bank_port[b]) == p}});
      end
      bank_raddr[b] = slot_base(bank_port[b], port_slot) + BANK_ADDR_W'(port_beat >> 1);
    end
  end

  // Path-trace reads, one a cycle, lowest port first; an Announce waits for
  // them between beats
  logic [PORT_W-1:0] path_port;

  always_comb begin
    pt_rd_valid = 1'b0;
    path_port   = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      if (issue_ok[p] && path_beat[p]) begin
        pt_rd_valid = 1'b1;
        path_port   = PORT_W'(p);
      end
    end
    pt_rd_domain = '0;
    pt_rd_beat   = '0;
    for (int p = 0; p < NP; p++) begin
      logic here;
      here = 32'(path_port) == p;
      pt_rd_domain = pt_rd_domain | (head_domain[p] & {DOMAIN_W{here}});
      pt_rd_beat = pt_rd_beat | (8'(beat[p] - BEAT_W'(ANNOUNCE_SLOT_BEATS)) & {8{here}});
    end
    for (int d = 0; d < ND; d++) begin
      pt_busy[d] = 1'b0;
      for (int p = 0; p < NP; p++) begin
        for (int s = 0; s < 2; s++) begin
          if (slot_state[p][s] inside {SLOT_BUILDING, SLOT_READY} &&
              slot_rec[p][s] == rec_idx_t'(REC_ANNOUNCE + d)) begin
            pt_busy[d] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    wc_ram_1r1w #(
        .WORDS(BANK_WORDS),
        .WIDTH(64)
    ) u_bank (
        .clk  (clk),
        .we   (bank_we[b]),
        .waddr(bank_waddr[b]),
        .wdata(bank_wdata[b]),
        .re   (bank_re[b]),
        .raddr(bank_raddr[b]),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid <= '0;
      arrive_port  <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        arrive_valid[b] <= bank_re[b];
        if (bank_re[b]) arrive_port[b] <= bank_port[b];
      end
      arrive_valid[2] <= pt_rd_valid && pt_rd_ready;
      arrive_port[2]  <= path_port;
    end
  end

  // Arriving beats; path-trace beats come with their first byte on top
  logic [NP-1:0][63:0] arrive_data;
  logic [63:0] path_data;

  always_comb begin
    for (int b = 0; b < 8; b++) path_data[8*b+:8] = pt_rd_data[63-8*b-:8];
  end

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      load[p] = 1'b0;
      cancel[p] = 1'b0;
      arrive_data[p] = bank_rdata[0];
      for (int b = 0; b < 3; b++) begin
        if (arrive_valid[b] && 32'(arrive_port[b]) == p) begin
          arrive_data[p] = (b == 2) ? path_data : bank_rdata[b[0]];
          if (!started[p] && !port_up[p]) cancel[p] = 1'b1;
          else load[p] = !m_axis_tvalid[p] || m_axis_tready[p];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
      ready_seen <= '0;
      m_axis_tvalid <= '0;
      m_axis_tdata <= '0;
      m_axis_tlast <= '0;
      keep_pairs <= '1;
      stream_serial <= '0;
      tag_kind <= '0;
      tag_domain <= '0;
    end else begin
      ready_seen <= m_axis_tready;
      for (int p = 0; p < NP; p++) begin
        if (m_axis_tvalid[p] && m_axis_tready[p]) m_axis_tvalid[p] <= 1'b0;

        // The tag takes the link epoch of the first beat, so a frame that
        // runs on past a link down keeps its old serial to tlast
        if (load[p] && !started[p]) stream_serial[p] <= epoch[p];

        if (load[p]) begin
          beat[p] <= beat[p] + 1'b1;
          m_axis_tvalid[p] <= 1'b1;
          m_axis_tdata[p] <= arrive_data[p];
          m_axis_tlast[p] <= load_last[p];
          tag_kind[p] <= head_kind[p];
          tag_domain[p] <= head_domain[p];
          for (int i = 0; i < KEEP_PAIRS; i++) keep_pairs[p][i] <= load_keep[p][2*i+2];
        end

        if (cancel[p] || last_accept[p]) beat[p] <= '0;
      end
    end
  end

  // Slot bookkeeping
  rec_idx_t reserve_rec;

  always_comb begin
    if (reserve_job.one_step) begin
      reserve_rec = rec_idx_t'(REC_ONE_STEP) + rec_idx_t'(reserve_job.domain);
    end else begin
      reserve_rec = rec_index(reserve_job.kind, reserve_job.domain);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state <= '0;
      slot_rec <= '0;
      head <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        head[p] <= stream_slot[p];
        for (int s = 0; s < 2; s++) begin
          if (!port_up[p] && slot_state[p][s] == SLOT_READY &&
              !(s == 32'(stream_slot[p]) && (started[p] || inflight[p]))) begin
            slot_state[p][s] <= SLOT_FREE;
          end
        end
        if (last_accept[p]) slot_state[p][stream_slot[p]] <= SLOT_SENT;
        if (cancel[p] || tx_evt_ack[p]) slot_state[p][stream_slot[p]] <= SLOT_FREE;
      end

      if (reserve_valid) begin
        slot_state[reserve_job.port][reserve_job.slot] <= SLOT_BUILDING;
        slot_rec[reserve_job.port][reserve_job.slot]   <= reserve_rec;
      end
      if (commit_valid) slot_state[done_port][done_slot] <= SLOT_READY;
      if (commit_valid && done_two_step) slot_rec[done_port][done_slot] <= done_rec;
      if (abort_valid) slot_state[done_port][done_slot] <= SLOT_FREE;
    end
  end

  // Outputs wired from the output register
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      m_axis_tkeep[p] = {
        {2{keep_pairs[p][2]}}, {2{keep_pairs[p][1]}}, {2{keep_pairs[p][0]}}, 2'b11
      };
      m_axis_tuser[p] = {tag_kind[p], tag_domain[p], stream_serial[p]};
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NP; p++) begin : g_check
    a_axis_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[p] && !m_axis_tready[p] |=> m_axis_tvalid[p] &&
        $stable(
        m_axis_tdata[p]
    ) && $stable(
        m_axis_tlast[p]
    ) && $stable(
        m_axis_tuser[p]
    ) && $stable(
        m_axis_tkeep[p]
    ));

    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(bank_re[0] && bank_re[1] && bank_port[0] == bank_port[1]));

    a_load_has_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        load[p] |-> !m_axis_tvalid[p] || m_axis_tready[p]);

    a_drop_mid_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        inflight[p] && m_axis_tvalid[p] |-> started[p]);

    a_one_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(slot_state[p][0] == SLOT_SENT && slot_state[p][1] == SLOT_SENT));

    a_keep_pairs :
    assert property (@(posedge clk) disable iff (!rst_n)
        load[p] |-> load_keep[p] == {{2{load_keep[p][6]}}, {2{load_keep[p][4]}},
                                     {2{load_keep[p][2]}}, 2'b11});

    a_last_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[p] |-> m_axis_tlast[p] == (beat[p] == head_beats[p]));

    a_tag_streams :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[p] |-> m_axis_tuser[p][7:3] == {head_kind[p], head_domain[p]});

    a_head_streams :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid[p] |-> head[p] == stream_slot[p]);

    a_stream_ready_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[p] |-> slot_state[p][stream_slot[p]] == SLOT_READY);
  end

  a_port_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_re[0] |-> 32'(bank_port[0]) < NP) and (bank_re[1] |-> 32'(bank_port[1]) < NP) and
      (pt_rd_valid |-> 32'(path_port) < NP));

  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid |-> slot_state[reserve_job.port][reserve_job.slot] == SLOT_FREE);

  a_commit_building :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid || abort_valid |-> slot_state[done_port][done_slot] == SLOT_BUILDING);
`endif

endmodule
