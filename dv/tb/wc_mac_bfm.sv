// MAC model of one port: AXI4-Stream sink, completions and a transmit queue
`timescale 1ns / 1fs
module wc_mac_bfm
  import wc_tb_pkg::*;
#(
    parameter bit XGMII = 0
) (
    input  logic        clk,
    input  logic        active,
    input  logic [63:0] tdata,
    input  logic [ 7:0] tkeep,
    input  logic        tlast,
    input  logic [ 7:0] tuser,
    input  logic        tvalid,
    output logic        tready,
    output logic        cpl_valid,
    output logic [ 7:0] cpl_tag,
    output logic        cpl_dropped,
    input  logic        tx_clk,
    output logic [63:0] txd,
    output logic [ 7:0] txc
);

  // Settings. Engine frames wait latency_ns after tlast, then go out at the next frame boundary.
  int ready_percent = 100;
  bit early_completion = 0;
  int drop_next = 0;
  int drop_kind = -1;
  int corrupt_sync_fcs = 0;
  real latency_ns = 40.0;
  bit link = 1;
  int inst = 0;
  int port = 0;

  // Results
  int frames = 0;
  int dropped = 0;
  int errors = 0;
  int cut_by_reset = 0;
  int kind_count[8];
  real last_tlast_time;

  bytes_t current;
  logic [7:0] current_tag;
  bit in_frame = 0;
  bit held = 0;
  logic [63:0] held_data;
  logic [7:0] held_keep;
  logic held_last;
  logic [7:0] held_user;
  logic [7:0] completions[$];
  bit completion_dropped[$];
  real completion_due[$];
  int late_id[$];
  logic [7:0] late_tag[$];

  wc_phy_tx #(.XGMII(XGMII)) phy (
      .clk(tx_clk),
      .txd(txd),
      .txc(txc)
  );

  function automatic void fail(string text);
    errors++;
    $error("[mac %0d.%0d] %s", inst, port, text);
  endfunction

  function automatic void complete(logic [7:0] tag, bit was_dropped, real due);
    completions.push_back(tag);
    completion_dropped.push_back(was_dropped);
    completion_due.push_back(due);
  endfunction

  // A frame must be exactly its PTP message, padded to 60 bytes, so no frame was cut or merged
  task automatic frame_done();
    ptp_msg m;
    bytes_t with_fcs = current;
    int expected;
    bit drop;
    frames++;
    last_tlast_time = $realtime;
    append_fcs(with_fcs);
    m = parse_frame(with_fcs);
    // A MAC that gets the FCS of a Sync wrong; the shim must not make it right
    if (corrupt_sync_fcs > 0 && current_tag[7:5] == 3'(wc_pkg::TXK_SYNC)) begin
      with_fcs[with_fcs.size()-1] ^= 8'h5A;
      corrupt_sync_fcs--;
    end
    if (m == null) fail($sformatf("frame %0d of %0d bytes is not a gPTP frame", frames, current.size()));
    else begin
      expected = 14 + m.length;
      if (expected < 60) expected = 60;
      if (current.size() != expected)
        fail($sformatf("%s seq %0d is %0d bytes, messageLength gives %0d", m.name(), m.seq,
                       current.size(), expected));
    end
    kind_count[current_tag[7:5]]++;
    drop = !link || drop_next > 0 || drop_kind == int'(current_tag[7:5]);
    if (drop_next > 0) drop_next--;
    if (drop) begin
      dropped++;
      complete(current_tag, 1, $realtime + 20.0);
    end else begin
      int id = phy.send(with_fcs, $realtime + latency_ns);
      if (early_completion) complete(current_tag, 0, $realtime);
      else begin
        late_id.push_back(id);
        late_tag.push_back(current_tag);
      end
    end
    current = {};
  endtask

  initial begin
    tready = 0;
    cpl_valid = 0;
    cpl_tag = 0;
    cpl_dropped = 0;
  end

  always @(posedge clk) begin
    // Protocol: a stalled beat stays valid and unchanged
    // A core reset ends the stream, so a frame half taken then is thrown away
    if (!active) begin
      held = 0;
      if (in_frame) cut_by_reset++;
      in_frame = 0;
      current = {};
    end
    if (held && (!tvalid || tdata != held_data || tkeep != held_keep || tlast != held_last
                 || tuser != held_user))
      fail("tvalid dropped or the beat changed before tready");
    held = tvalid && !tready;
    held_data = tdata;
    held_keep = tkeep;
    held_last = tlast;
    held_user = tuser;

    if (active && tvalid && tready) begin
      if (!in_frame) current_tag = tuser;
      else if (tuser != current_tag) fail("tuser changed inside a frame");
      in_frame = 1;
      if (!tlast && tkeep != 8'hFF) fail($sformatf("tkeep %02h before tlast", tkeep));
      if (tkeep == 0 || (tkeep & (tkeep + 8'd1)) != 0) fail($sformatf("tkeep %02h not contiguous", tkeep));
      for (int b = 0; b < 8; b++) if (tkeep[b]) current.push_back(tdata[8*b+:8]);
      if (current.size() > 1600) fail("frame longer than 1600 bytes, tlast missing");
      if (tlast) begin
        in_frame = 0;
        frame_done();
      end
    end
    tready <= ($urandom % 100) < ready_percent;

    // Late completions follow the end of the frame on the wire, in order
    if (late_id.size() != 0 && phy.done_time.exists(late_id[0])) begin
      complete(late_tag[0], 0, $realtime + 30.0);
      void'(late_id.pop_front());
      void'(late_tag.pop_front());
    end

    if (completions.size() != 0 && completion_due[0] <= $realtime) begin
      cpl_valid <= 1;
      cpl_tag <= completions.pop_front();
      cpl_dropped <= completion_dropped.pop_front();
      void'(completion_due.pop_front());
    end else if (cpl_valid) begin
      cpl_valid <= 0;
      cpl_dropped <= 0;
    end
  end

endmodule
