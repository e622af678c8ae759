// One direction of a cable: transport delay, frame loss and link state
`timescale 1ns / 1fs
module wc_link #(
    parameter bit XGMII = 0
) (
    input  logic        tx_clk,
    input  logic [63:0] txd,
    input  logic [ 7:0] txc,
    output logic        rx_clk,
    output logic [63:0] rxd,
    output logic [ 7:0] rxc
);

  real delay_ns = 5.0;
  int unsigned loss_percent = 0;
  int drop_next = 0;
  bit up = 1;
  int unsigned frames = 0;
  int unsigned dropped = 0;

  logic [63:0] kept_d;
  logic [ 7:0] kept_c;
  bit in_frame = 0;
  bit dropping = 0;
  bit end_pending = 0;

  localparam logic [63:0] XGMII_IDLE = {8{8'h07}};

  typedef struct {
    real due;
    logic [63:0] data;
    logic [7:0] ctl;
  } word_t;

  typedef struct {
    real due;
    logic level;
  } edge_t;

  word_t words[$];
  edge_t edges[$];
  event word_in;
  event edge_in;

  function automatic logic frame_start(logic [63:0] d, logic [7:0] c);
    if (!XGMII) return c[0];
    return (c[0] && d[7:0] == 8'hFB) || (c[4] && d[39:32] == 8'hFB);
  endfunction

  function automatic logic frame_end(logic [63:0] d, logic [7:0] c);
    for (int l = 0; l < 8; l++) if (c[l] && d[8*l+:8] == 8'hFD) return 1;
    return 0;
  endfunction

  // Whole frames are dropped, decided as their first word goes by. The path has no register,
  // so the cable delay is exactly delay_ns.
  always @(txd, txc, up) begin
    if (end_pending || (!XGMII && !txc[0])) begin
      in_frame = 0;
      dropping = 0;
      end_pending = 0;
    end
    if (!in_frame && frame_start(txd, txc)) begin
      frames++;
      dropping = !up || drop_next > 0 || ($urandom % 100) < loss_percent;
      if (dropping) begin
        dropped++;
        if (drop_next > 0) drop_next--;
      end
      in_frame = 1;
    end
    if (XGMII && in_frame && frame_end(txd, txc)) end_pending = 1;
    kept_d = (dropping || !up) ? (XGMII ? XGMII_IDLE : 64'd0) : txd;
    kept_c = (dropping || !up) ? (XGMII ? 8'hFF : 8'h00) : txc;
    words.push_back('{$realtime + delay_ns, kept_d, kept_c});
    if (words.size() == 1) ->word_in;
  end

  // The receive clock is the delayed transmit clock, inverted so that it samples mid-bit. It
  // starts low with no event at time 0, as the transmit clocks do.
  logic rx_level = 1'b0;
  assign rx_clk = rx_level;
  always @(tx_clk) begin
    edges.push_back('{$realtime + delay_ns, !tx_clk});
    if (edges.size() == 1) ->edge_in;
  end

  // Delay lines. Every change is queued with its value and played out at its due time. An
  // intra-assignment delay would do the same in one line, but Verilator 5.052 takes its
  // right-hand side when the delay ends rather than when it starts. A line waits on its event
  // only when its queue is empty, so only the first entry triggers it.
  initial
    forever begin
      while (words.size() == 0) @(word_in);
      if (words[0].due > $realtime) #(words[0].due - $realtime);
      rxd = words[0].data;
      rxc = words[0].ctl;
      void'(words.pop_front());
    end

  initial
    forever begin
      while (edges.size() == 0) @(edge_in);
      if (edges[0].due > $realtime) #(edges[0].due - $realtime);
      rx_level = edges[0].level;
      void'(edges.pop_front());
    end

  initial begin
    rxd = XGMII ? XGMII_IDLE : 64'd0;
    rxc = XGMII ? 8'hFF : 8'h00;
  end

endmodule
