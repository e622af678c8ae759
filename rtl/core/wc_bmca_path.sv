// Path trace of each domain. Entries from the drain are kept, one stream at a
// time, as transmit beats in a free bank of the path-trace RAM, with our own
// clockIdentity appended. An accepted Announce of the slave port makes that
// bank the domain's path, and the streamer reads it back beat by beat. The path
// that the streamer sees changes only while no Announce of the domain is held in
// a transmit slot.
module wc_bmca_path
  import wc_pkg::*;
  import wc_bmca_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic             [            63:0]      clock_identity,
    input  logic                                     pt_valid,
    input  wc_pt_entry_t                             pt,
    input  logic             [          NP-1:0]      slave_any,
    input  logic                                     refresh_valid,
    input  wc_bmca_refresh_t                         refresh,
    input  logic                                     slave_event,
    input  logic             [    DOMAIN_W-1:0]      slave_event_domain,
    input  logic                                     slave_event_self,
    input  logic             [          ND-1:0]      busy,
    input  logic                                     rd_valid,
    input  logic             [    DOMAIN_W-1:0]      rd_domain,
    input  logic             [BEAT_INDEX_W-1:0]      rd_beat,
    output logic                                     rd_ready,
    output logic             [            63:0]      rd_data,
    output logic             [          ND-1:0][7:0] path_len,
    output logic             [          ND-1:0]      path_wait
);

  // Entries are registered first, since the drain drives them from its RAM
  logic         entry_valid;
  wc_pt_entry_t entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      entry <= '0;
    end else begin
      entry_valid <= pt_valid;
      if (pt_valid) entry <= pt;
    end
  end

  // Paths as applied by Announces, and as seen by the streamer
  wc_bmca_path_e [       ND-1:0]             mode;
  logic          [       ND-1:0][BANK_W-1:0] bank;
  logic          [       ND-1:0][       7:0] count;
  wc_bmca_path_e [       ND-1:0]             view_mode;
  logic          [       ND-1:0][BANK_W-1:0] view_bank;
  logic          [       ND-1:0][       7:0] view_count;
  logic          [       ND-1:0]             view_behind;

  // Stream being kept, then the kept stream until it is used or replaced
  logic                                      capture;
  logic                                      kept;
  logic          [   PORT_W-1:0]             capture_port;
  logic          [   BANK_W-1:0]             capture_bank;
  logic          [          7:0]             capture_next;
  logic          [          7:0]             kept_entries;
  logic          [         15:0]             carry;
  logic          [          2:0][      63:0] lanes;
  logic                                      flush;
  logic          [          4:0]             flush_word;

  // Free banks
  logic          [NUM_BANKS-1:0]             used;
  logic                                      free_found;
  logic          [   BANK_W-1:0]             free_bank;

  always_comb begin
    used = '0;
    for (int d = 0; d < ND; d++) begin
      if (mode[d] == PATH_BANK) used[bank[d]] = 1'b1;
      if (view_mode[d] == PATH_BANK) used[view_bank[d]] = 1'b1;
    end
    if (capture || kept) used[capture_bank] = 1'b1;
    free_found = 1'b0;
    free_bank  = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (!used[b]) begin
        free_found = 1'b1;
        free_bank  = BANK_W'(b);
      end
    end
  end

  // The kept stream becomes the path of the refreshed domain
  logic consume;
  assign consume = refresh_valid && kept && capture_port == refresh.port &&
      kept_entries == refresh.entries && !refresh.overflow && refresh.entries != 8'd0 &&
      32'(refresh.entries) < BANK_BEATS;

  // Entry handling
  logic              start;
  logic              follow;
  logic              take;
  logic              cut;
  logic [       1:0] lane;
  logic [      63:0] beat;
  logic [      63:0] own_beat;
  logic              write_entry;
  logic [     255:0] entry_word;
  logic [BANK_W-1:0] target_bank;

  // Guarded by the port range, so that a port index past the table reads zero
  logic              entry_slave;

  assign entry_slave = 32'(entry.port) < NP && slave_any[entry.port];

  always_comb begin
    lane = entry.index[1:0];
    beat = {(entry.index == 8'd0) ? 16'h0000 : carry, entry.clock_identity[63:16]};
    own_beat = {entry.clock_identity[15:0], clock_identity[63:16]};
    // A kept stream's bank is reused by the next stream
    target_bank = (capture || (kept && !consume)) ? capture_bank : free_bank;
    start = entry_valid && entry.index == 8'd0 && entry_slave && !flush &&
        (!capture || entry.port == capture_port) &&
        (capture || (kept && !consume) || free_found);
    follow = entry_valid && capture && entry.port == capture_port &&
        entry.index == capture_next && 32'(entry.index) < BANK_BEATS;
    take = start || follow;
    cut = entry_valid && capture && entry.port == capture_port && !take;

    entry_word = {64'h0, lanes[2], lanes[1], lanes[0]};
    entry_word[64*lane+:64] = beat;
    // The appended identity joins this word unless the entry filled it
    if (entry.last && lane != 2'd3) entry_word[64*(32'(lane)+1)+:64] = own_beat;
    for (int l = 0; l < 4; l++) if (l > 32'(lane) + 1) entry_word[64*l+:64] = '0;
    write_entry = take && (lane == 2'd3 || entry.last);
  end

  // Path-trace RAM: stream writes first, streamer reads in the other cycles
  logic                 ram_en;
  logic                 ram_we;
  logic [PT_ADDR_W-1:0] ram_addr;
  logic [        255:0] ram_wdata;
  logic [        255:0] ram_rdata;
  logic                 read_bank;

  assign rd_ready = !write_entry && !flush;
  assign read_bank = rd_valid && rd_ready && view_mode[rd_domain] == PATH_BANK &&
      rd_beat < BEAT_INDEX_W'(view_count[rd_domain]);

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    if (write_entry) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = {(start ? target_bank : capture_bank), entry.index[6:2]};
      ram_wdata = entry_word;
    end else if (flush) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = {capture_bank, flush_word};
      // carry holds the last entry's low bytes
      ram_wdata = {192'h0, carry, clock_identity[63:16]};
    end else if (read_bank) begin
      ram_en   = 1'b1;
      ram_addr = {view_bank[rd_domain], rd_beat[6:2]};
    end
  end

  wc_ram_sp #(
      .WORDS(NUM_BANKS * BANK_BEATS / 4),
      .WIDTH(256)
  ) u_paths (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture <= 1'b0;
      kept <= 1'b0;
      capture_port <= '0;
      capture_bank <= '0;
      capture_next <= '0;
      kept_entries <= '0;
      carry <= '0;
      lanes <= '0;
      flush <= 1'b0;
      flush_word <= '0;
    end else begin
      flush <= 1'b0;
      if (take) begin
        if (start) begin
          capture_port <= entry.port;
          capture_bank <= target_bank;
          kept <= 1'b0;
        end
        carry <= entry.clock_identity[15:0];
        if (lane != 2'd3) lanes[lane] <= beat;
        if (entry.last) begin
          capture <= 1'b0;
          // An entry at the last beat of a bank leaves no room for our identity
          kept <= entry.index != 8'(BANK_BEATS - 1);
          kept_entries <= entry.index + 1'b1;
          if (lane == 2'd3 && entry.index != 8'(BANK_BEATS - 1)) begin
            flush <= 1'b1;
            flush_word <= entry.index[6:2] + 1'b1;
          end
        end else begin
          capture <= 1'b1;
          capture_next <= entry.index + 1'b1;
        end
      end else if (cut) begin
        capture <= 1'b0;
      end
      if (consume && !start) kept <= 1'b0;
    end
  end

  // The view keeps the old path while busy, so after a slave change Announces
  // wait until it has moved on, whatever the new mode is
  logic [ND-1:0] slave_change;

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      slave_change[d] = slave_event && slave_event_domain == DOMAIN_W'(d);
    end
  end

  // Path changes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode <= {ND{PATH_OWN}};
      bank <= '0;
      count <= '0;
      view_mode <= {ND{PATH_OWN}};
      view_bank <= '0;
      view_count <= '0;
      view_behind <= '0;
    end else begin
      if (refresh_valid) begin
        if (refresh.overflow || 32'(refresh.entries) >= BANK_BEATS) begin
          mode[refresh.domain] <= PATH_NONE;
        end else if (refresh.entries == 8'd0) begin
          mode[refresh.domain] <= PATH_OWN;
        end else if (consume) begin
          mode[refresh.domain]  <= PATH_BANK;
          bank[refresh.domain]  <= capture_bank;
          count[refresh.domain] <= refresh.entries + 1'b1;
        end
      end
      if (slave_event) mode[slave_event_domain] <= slave_event_self ? PATH_OWN : PATH_WAIT;

      for (int d = 0; d < ND; d++) begin
        view_behind[d] <= slave_change[d] || (view_behind[d] && busy[d]);
        if (!busy[d]) begin
          view_mode[d]  <= mode[d];
          view_bank[d]  <= bank[d];
          view_count[d] <= count[d];
        end
      end
    end
  end

  // Read data, formed from the registered request
  logic [    DOMAIN_W-1:0] read_domain;
  logic [BEAT_INDEX_W-1:0] read_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_domain <= '0;
      read_beat   <= '0;
    end else if (rd_valid && rd_ready) begin
      read_domain <= rd_domain;
      read_beat   <= rd_beat;
    end
  end

  always_comb begin
    logic [7:0] length;
    length  = (view_mode[read_domain] == PATH_BANK) ? view_count[read_domain] : 8'd1;
    rd_data = '0;
    unique case (view_mode[read_domain])
      PATH_OWN, PATH_BANK: begin
        if (read_beat >= BEAT_INDEX_W'(length)) begin
          rd_data = {clock_identity[15:0], 48'h0};
        end else if (view_mode[read_domain] == PATH_OWN) begin
          rd_data = {16'd8, clock_identity[63:16]};
        end else begin
          rd_data = ram_rdata[64*read_beat[1:0]+:64];
        end
        if (read_beat == '0) rd_data[63:48] = {5'b0, length, 3'b000};
      end
      default: rd_data = '0;
    endcase
  end

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      unique case (view_mode[d])
        PATH_OWN:  path_len[d] = 8'd1;
        PATH_BANK: path_len[d] = view_count[d];
        default:   path_len[d] = 8'd0;
      endcase
      path_wait[d] = mode[d] == PATH_WAIT || view_behind[d];
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_entry_port :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> 32'(entry.port) < NP);
  a_no_write_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_entry && flush));
  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && target_bank != capture_bank |-> !used[target_bank]);
  for (genvar d = 0; d < ND; d++) begin : g_domain
    a_view_stable :
    assert property (@(posedge clk) disable iff (!rst_n) busy[d] |=> $stable(
        view_mode[d]
    ) && $stable(
        view_count[d]
    ) && $stable(
        view_bank[d]
    ));
    a_count_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        mode[d] == PATH_BANK |-> count[d] != 0 && 32'(count[d]) <= BANK_BEATS);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
