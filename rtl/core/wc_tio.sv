// Time I/O drives a PPS and two periodic triggers per domain, captures events
// into a FIFO and carries the time bus. The sequencer computes every edge and
// timestamp through the ALU, the pulse outputs compare their loaded times
// with LocalClock, and one 1R1W RAM holds the event FIFO, the settings of
// every domain and the kept edge and falling time of every output.
module wc_tio
  import wc_pkg::*;
  import wc_tio_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type req_t = wc_alu_req_t,
    parameter type rsp_t = wc_alu_rsp_t,
    parameter type ureg_req_t = wc_ureg_req_t,
    parameter type ureg_rsp_t = wc_ureg_rsp_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned ND = CFG.num_domains
) (
    input logic     clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions
    input logic     rst_n,
    // verilator lint_on SYNCASYNCNET
    input wc_regs_t regs,
    input wc_time_t now,

    input logic event_in[NUM_PINS],

    input wc_vclk_anchor_t anchor        [ND],
    input logic            anchor_valid  [ND],
    input logic            anchor_changed[ND],
    input wc_time_t        bus_time,
    input logic            bus_valid,
    input logic            locked        [ND],
    input logic            gm_self       [ND],

    output logic alu_req_valid,
    output req_t alu_req,
    input  logic alu_req_ready,
    input  logic alu_rsp_valid,
    input  rsp_t alu_rsp,

    output logic       pps_out    [ND],
    output logic [1:0] trigger_out[ND],

    output logic [47:0] time_seconds,
    output logic [29:0] time_nanoseconds,
    output logic        time_valid,

    input  logic      ureg_valid,
    input  ureg_req_t ureg,
    output logic      ureg_ready,
    output logic      ureg_rsp_valid,
    output ureg_rsp_t ureg_rsp,

    output logic                   cnt_valid,
    output cnt_evt_t               cnt,
    input  logic                   cnt_ready,
    output logic     [NUM_IRQ-1:0] irq_set
);

  localparam int unsigned FIFO_DEPTH = CFG.event_fifo_depth;
  localparam int unsigned SETTING_WORDS = ND << DOMAIN_WORD_SHIFT;
  localparam int unsigned RAM_WORDS = FIFO_DEPTH + SETTING_WORDS;
  localparam int unsigned ADDR_W = $clog2(RAM_WORDS);
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FILL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CLEAR_W = $clog2(SETTING_WORDS);
  localparam int unsigned CAP_PTR_W = $clog2(CAPTURE_DEPTH);
  localparam int unsigned DROP_W = 3;
  localparam int unsigned PENDING_W = 8;

  // Settings clear after reset
  logic               clearing;
  logic [CLEAR_W-1:0] clear_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing    <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (32'(clear_index) == SETTING_WORDS - 1) clearing <= 1'b0;
    end
  end

  // Cycle count for event timestamps
  logic [COUNT_W-1:0] cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  // Event pins
  logic [NUM_PINS-1:0] pin_async;
  logic [NUM_PINS-1:0] pin_level;
  logic [NUM_PINS-1:0] pin_last;
  logic [NUM_PINS-1:0] pin_rise;
  logic [NUM_PINS-1:0] event_enable;

  always_comb begin
    for (int i = 0; i < NUM_PINS; i++) pin_async[i] = event_in[i];
  end

  wc_sync2 #(
      .WIDTH(NUM_PINS)
  ) u_pin_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pin_async),
      .q    (pin_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pin_last <= '0;
    else pin_last <= pin_level;
  end

  assign pin_rise = pin_level & ~pin_last & event_enable & {NUM_PINS{!clearing}};

  // Capture queue. The count written is that of the cycle before detection,
  // when the synchronizer's first flop took the new level.
  capture_t                 capture_entries[CAPTURE_DEPTH];
  logic     [CAP_PTR_W-1:0] capture_head;
  logic     [CAP_PTR_W-1:0] capture_tail;
  logic     [  CAP_PTR_W:0] capture_count;
  logic                     capture_full;
  logic                     capture_push;
  logic                     capture_valid;
  logic                     capture_pop;
  logic     [   DROP_W-1:0] capture_drops;

  assign capture_full  = capture_count == (CAP_PTR_W + 1)'(CAPTURE_DEPTH);
  assign capture_push  = pin_rise != '0 && !capture_full;
  assign capture_valid = capture_count != '0;
  assign capture_drops = capture_full ? DROP_W'($countones(pin_rise)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_head  <= '0;
      capture_tail  <= '0;
      capture_count <= '0;
    end else begin
      if (capture_push) capture_tail <= capture_tail + 1'b1;
      if (capture_pop) capture_head <= capture_head + 1'b1;
      capture_count <= capture_count + (CAP_PTR_W + 1)'(capture_push) -
          (CAP_PTR_W + 1)'(capture_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (capture_push) capture_entries[capture_tail] <= '{count: cycle - 1'b1, pins: pin_rise};
  end

  // Output control
  logic [      ND-1:0][OUTPUTS-1:0] enable;
  logic [      ND-1:0][OUTPUTS-1:0] run;
  logic [      ND-1:0][OUTPUTS-1:0] level;
  logic [      ND-1:0][OUTPUTS-1:0] busy;
  logic [      ND-1:0][OUTPUTS-1:0] armed;
  logic [      ND-1:0][OUTPUTS-1:0] rise;
  logic [      ND-1:0][OUTPUTS-1:0] fall;
  logic [      ND-1:0][OUTPUTS-1:0] wake;
  logic [      ND-1:0][OUTPUTS-1:0] stale;
  logic [      ND-1:0][OUTPUTS-1:0] edge_valid;
  logic [      ND-1:0][OUTPUTS-1:0] advance;
  logic [      ND-1:0][OUTPUTS-1:0] need_fall;
  logic [      ND-1:0][OUTPUTS-1:0] soon;
  logic [      ND-1:0][OUTPUTS-1:0] fall_valid;
  logic [      ND-1:0][OUTPUTS-1:0] target;
  logic [      ND-1:0][OUTPUTS-1:0] setting_write;
  logic [      ND-1:0]              pending;
  logic [      ND-1:0]              valid_last;
  key_t                             now_key;
  key_t                             fall_time;

  logic                             take_valid;
  logic [DOMAIN_W-1:0]              take_domain;
  logic [DOMAIN_W-1:0]              job_domain;
  logic [   OUT_W-1:0]              job_out;
  logic                             disarm;
  logic                             arm;
  logic                             arm_wake;
  key_t                             arm_time;
  logic                             invalid;

  assign now_key = key_of(now);

  // LocalClock 63 increments ahead. A recompute does not replace a rising
  // edge that is this close, because the output is off while its words are
  // written. That edge goes out from the old times instead.
  localparam int unsigned SOON_SHIFT = 6;
  localparam logic [46:0] SECOND_SCALED = {1'b0, NS_PER_SEC, 16'h0000};

  key_t        soon_key;
  logic [46:0] soon_span;
  // verilator lint_off UNUSEDSIGNAL
  // The key drops the low fraction byte
  logic [46:0] soon_plain;
  logic [46:0] soon_wrapped;
  // verilator lint_on UNUSEDSIGNAL

  assign soon_span = 47'(regs.lclk_increment) << SOON_SHIFT;
  assign soon_plain = {1'b0, now.ns, now.frac} + soon_span;
  assign soon_wrapped = {1'b0, now.ns, now.frac} + soon_span - SECOND_SCALED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soon_key <= '0;
    end else begin
      if (!soon_wrapped[46]) soon_key <= {now.sec[1:0] + 2'd1, soon_wrapped[45:8]};
      else soon_key <= {now.sec[1:0], soon_plain[45:8]};
    end
  end

  always_comb begin
    target = '0;
    target[job_domain][job_out] = 1'b1;
    for (int d = 0; d < ND; d++) begin
      for (int j = 0; j < OUTPUTS; j++) run[d][j] = enable[d][j] && anchor_valid[d];
    end
  end

  for (genvar d = 0; d < ND; d++) begin : g_domain
    for (genvar j = 0; j < OUTPUTS; j++) begin : g_output
      wc_tio_pulse u_pulse (
          .clk       (clk),
          .rst_n     (rst_n),
          .now_key   (now_key),
          .soon_key  (soon_key),
          .run       (run[d][j]),
          .arm       (arm && target[d][j]),
          .arm_wake  (arm_wake),
          .arm_time  (arm_time),
          .disarm    (disarm && target[d][j]),
          .fall_valid(fall_valid[d][j]),
          .fall_time (fall_time),
          .level     (level[d][j]),
          .soon      (soon[d][j]),
          .busy      (busy[d][j]),
          .armed     (armed[d][j]),
          .rise      (rise[d][j]),
          .fall      (fall[d][j]),
          .wake      (wake[d][j])
      );
    end

    assign pps_out[d] = level[d][OUT_PPS];
    assign trigger_out[d] = level[d][2:1];
  end

  // Output flags. An output is stale after a rising edge or a setting write
  // since its domain's recompute started. That recompute does not commit it,
  // and an arm after a write keeps no edge, so the recompute that the write
  // queued realigns the schedule with the new settings.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale      <= '0;
      edge_valid <= '0;
      advance    <= '0;
      pending    <= '0;
      valid_last <= '0;
    end else begin
      for (int d = 0; d < ND; d++) begin
        valid_last[d] <= anchor_valid[d];
        if (take_valid && take_domain == DOMAIN_W'(d)) pending[d] <= 1'b0;
        if (anchor_changed[d] || (anchor_valid[d] && !valid_last[d]) || fall[d] != '0 ||
            wake[d] != '0 || setting_write[d] != '0) begin
          pending[d] <= 1'b1;
        end
        for (int j = 0; j < OUTPUTS; j++) begin
          if (take_valid && take_domain == DOMAIN_W'(d)) stale[d][j] <= 1'b0;
          if (rise[d][j] || setting_write[d][j]) stale[d][j] <= 1'b1;
          if (fall[d][j]) advance[d][j] <= 1'b1;
          if (arm && target[d][j] && !stale[d][j]) begin
            edge_valid[d][j] <= 1'b1;
            advance[d][j] <= 1'b0;
          end
          if ((invalid && target[d][j]) || setting_write[d][j] || !run[d][j]) begin
            edge_valid[d][j] <= 1'b0;
            advance[d][j] <= 1'b0;
          end
        end
      end
    end
  end

  // RAM and its ports
  logic              ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic [      63:0] ram_wdata;
  logic              ram_re;
  logic [ADDR_W-1:0] ram_raddr;
  logic [      63:0] ram_rdata;

  wc_ram_1r1w #(
      .WORDS(RAM_WORDS),
      .WIDTH(64)
  ) u_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  function automatic logic [ADDR_W-1:0] setting_addr(input logic [DOMAIN_W-1:0] domain,
                                                     input logic [3:0] word);
    return ADDR_W'(FIFO_DEPTH + (32'(domain) << DOMAIN_WORD_SHIFT) + 32'(word));
  endfunction

  // Falling times are read as soon as a rising edge is output
  logic                           fall_read;
  logic                           fall_grant;
  logic [    ND-1:0][OUTPUTS-1:0] fall_pick;
  logic [    ND-1:0][OUTPUTS-1:0] fall_loading;
  logic [ADDR_W-1:0]              fall_addr;

  always_comb begin
    fall_pick = '0;
    fall_addr = '0;
    for (int d = ND - 1; d >= 0; d--) begin
      for (int j = OUTPUTS - 1; j >= 0; j--) begin
        if (need_fall[d][j]) begin
          fall_pick = '0;
          fall_pick[d][j] = 1'b1;
          fall_addr = setting_addr(DOMAIN_W'(d), fall_word(OUT_W'(j)));
        end
      end
    end
  end

  assign fall_read  = need_fall != '0;
  assign fall_grant = fall_read;
  assign fall_valid = fall_loading;
  assign fall_time  = ram_rdata[KEY_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_fall    <= '0;
      fall_loading <= '0;
    end else begin
      fall_loading <= fall_grant ? fall_pick : '0;
      need_fall <= (need_fall & ~(fall_grant ? fall_pick : '0) | rise) & run;
    end
  end

  // Sequencer
  logic seq_rd_req;
  logic [ADDR_W-1:0] seq_rd_addr;
  logic seq_rd_grant;
  logic seq_wr_req;
  logic [ADDR_W-1:0] seq_wr_addr;
  logic [63:0] seq_wr_data;
  logic seq_wr_grant;
  logic ev_valid;
  event_t ev_data;
  logic ev_ready;
  logic ev_drop;
  logic [ND-1:0] anchor_valid_vec;
  logic [ND-1:0] anchor_changed_vec;
  wc_vclk_anchor_t [ND-1:0] anchor_vec;

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      anchor_valid_vec[d] = anchor_valid[d];
      anchor_changed_vec[d] = anchor_changed[d];
      anchor_vec[d] = anchor[d];
    end
  end

  wc_tio_seq #(
      .CFG   (CFG),
      .req_t (req_t),
      .rsp_t (rsp_t),
      .ADDR_W(ADDR_W)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs          (regs),
      .now           (now),
      .cycle         (cycle),
      .anchor        (anchor_vec),
      .anchor_valid  (anchor_valid_vec),
      .anchor_changed(anchor_changed_vec),
      .alu_req_valid (alu_req_valid),
      .alu_req       (alu_req),
      .alu_req_ready (alu_req_ready),
      .alu_rsp_valid (alu_rsp_valid),
      .alu_rsp       (alu_rsp),
      .capture_valid (capture_valid),
      .capture       (capture_entries[capture_head]),
      .capture_pop   (capture_pop),
      .pending       (pending),
      .take_valid    (take_valid),
      .take_domain   (take_domain),
      .run           (run),
      .busy          (busy),
      .stale         (stale),
      .soon          (soon),
      .edge_valid    (edge_valid),
      .advance       (advance),
      .job_domain    (job_domain),
      .job_out       (job_out),
      .disarm        (disarm),
      .arm           (arm),
      .arm_wake      (arm_wake),
      .arm_time      (arm_time),
      .invalid       (invalid),
      .rd_req        (seq_rd_req),
      .rd_addr       (seq_rd_addr),
      .rd_grant      (seq_rd_grant),
      .rd_data       (ram_rdata),
      .wr_req        (seq_wr_req),
      .wr_addr       (seq_wr_addr),
      .wr_data       (seq_wr_data),
      .wr_grant      (seq_wr_grant),
      .ev_valid      (ev_valid),
      .ev_data       (ev_data),
      .ev_ready      (ev_ready),
      .ev_drop       (ev_drop)
  );

  // Event FIFO
  logic              fifo_we;
  logic [ PTR_W-1:0] fifo_waddr;
  logic [      63:0] fifo_wdata;
  logic              fifo_grant;
  logic              fifo_pop;
  logic [ PTR_W-1:0] fifo_head;
  logic [FILL_W-1:0] fifo_count;
  logic              fifo_empty;
  logic              fifo_full;
  logic              fifo_first;
  logic              fifo_dropped;

  wc_tio_fifo #(
      .DEPTH (FIFO_DEPTH),
      .DATA_W(64)
  ) u_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (ev_valid),
      .in_data        (ev_data),
      .in_ready       (ev_ready),
      .dropped        (fifo_dropped),
      .ram_we         (fifo_we),
      .ram_waddr      (fifo_waddr),
      .ram_wdata      (fifo_wdata),
      .ram_write_grant(fifo_grant),
      .pop            (fifo_pop),
      .head           (fifo_head),
      .count          (fifo_count),
      .empty          (fifo_empty),
      .full           (fifo_full),
      .first          (fifo_first)
  );

  // Register window decode
  logic                access;
  logic                is_domain;
  logic [DOMAIN_W-1:0] access_domain;
  logic [         3:0] access_word;
  logic                domain_ok;
  logic                setting_access;
  logic [         3:0] setting_word;
  logic [   OUT_W-1:0] setting_out;
  logic                head_access;
  logic                ureg_rd_req;
  logic                ureg_rd_grant;
  logic                ureg_wr_req;
  logic                ureg_wr_grant;
  logic [        31:0] setting_mask;

  assign access = ureg_valid && !clearing;
  assign is_domain = ureg.addr[7:6] == 2'b00;
  assign access_domain = ureg.addr[5:4];
  assign access_word = ureg.addr[3:0];
  assign domain_ok = is_domain && 32'(access_domain) < ND;
  assign setting_access = domain_ok && access_word >= 4'd1 && access_word <= 4'd11;
  assign setting_word = access_word - 4'd1;
  assign setting_out = setting_word == 4'(W_PPS_WIDTH) ? OUT_PPS :
      setting_word < 4'(W_TRIG_BASE + TRIG_WORDS) ? OUT_W'(1) : OUT_W'(2);
  assign head_access = !ureg.write && !fifo_empty &&
      (ureg.addr == R_EVT_SEC || ureg.addr == R_EVT_NS);
  assign ureg_rd_req = access && !ureg.write && (setting_access || head_access);
  assign ureg_wr_req = access && ureg.write && setting_access;

  always_comb begin
    logic [3:0] field;
    field = setting_word - trig_base(setting_out);
    setting_mask = 32'h3FFF_FFFF;
    if (setting_word != 4'(W_PPS_WIDTH)) begin
      if (field == 4'(T_SEC_LO)) setting_mask = 32'hFFFF_FFFF;
      else if (field == 4'(T_SEC_HI)) setting_mask = 32'h0000_FFFF;
    end
  end

  // Port arbitration. Reads go to falling times first, then software, then
  // the sequencer. Writes go to the clear, then software, then the FIFO and
  // the sequencer.
  assign ureg_rd_grant = ureg_rd_req && !fall_read;
  assign seq_rd_grant = seq_rd_req && !fall_read && !ureg_rd_req;
  assign ram_re = fall_read || ureg_rd_req || seq_rd_req;

  always_comb begin
    ram_raddr = seq_rd_addr;
    if (fall_read) ram_raddr = fall_addr;
    else if (ureg_rd_req)
      ram_raddr = head_access ? ADDR_W'(fifo_head) : setting_addr(access_domain, setting_word);
  end

  assign ureg_wr_grant = ureg_wr_req;
  assign fifo_grant = fifo_we && !clearing && !ureg_wr_req;
  assign seq_wr_grant = seq_wr_req && !clearing && !ureg_wr_req && !fifo_we;
  assign ram_we = clearing || ureg_wr_req || fifo_we || seq_wr_req;

  always_comb begin
    ram_waddr = seq_wr_addr;
    ram_wdata = seq_wr_data;
    if (clearing) begin
      ram_waddr = ADDR_W'(FIFO_DEPTH + 32'(clear_index));
      ram_wdata = '0;
    end else if (ureg_wr_req) begin
      ram_waddr = setting_addr(access_domain, setting_word);
      ram_wdata = 64'(ureg.wdata & setting_mask);
    end else if (fifo_we) begin
      ram_waddr = ADDR_W'(fifo_waddr);
      ram_wdata = fifo_wdata;
    end
  end

  assign ureg_ready = !clearing && (!ureg_rd_req || ureg_rd_grant);

  // Register window
  logic                 take;
  logic [         31:0] read_value;
  logic [          1:0] read_source;
  logic [         15:0] dropped_total;
  logic [   DROP_W-1:0] drops;
  logic [PENDING_W-1:0] cnt_pending;

  localparam logic [1:0] SRC_FLOP = 2'd0;
  localparam logic [1:0] SRC_LOW = 2'd1;
  localparam logic [1:0] SRC_HIGH = 2'd2;

  assign take = ureg_valid && ureg_ready;
  assign fifo_pop = take && !ureg.write && ureg.addr == R_EVT_NS;

  always_comb begin
    setting_write = '0;
    if (take && ureg.write && domain_ok) begin
      if (setting_access) setting_write[access_domain][setting_out] = 1'b1;
      if (access_word == R_CTRL) begin
        setting_write[access_domain] = enable[access_domain] ^ ureg.wdata[OUTPUTS-1:0];
      end
    end
  end

  // Flop registers read back in the next cycle
  logic [31:0] flop_value;
  logic [ND-1:0] time_domain_ok;
  logic [DOMAIN_W-1:0] selected;

  assign selected = regs.time_bus_domain;

  always_comb begin
    flop_value = '0;
    if (domain_ok && access_word == R_CTRL) flop_value = 32'(enable[access_domain]);
    else if (domain_ok && access_word == R_STATUS) begin
      flop_value = 32'({
        anchor_valid[access_domain], 2'b00, armed[access_domain], level[access_domain]
      });
    end else begin
      unique case (ureg.addr)
        R_EVT_CTRL: flop_value = 32'(event_enable);
        R_EVT_STATUS: flop_value = 32'({fifo_empty, fifo_full, 8'(fifo_count)});
        R_EVT_NS: flop_value = fifo_empty ? 32'hFFFF_FFFF : '0;
        R_EVT_DROPPED: flop_value = 32'(dropped_total);
        R_TIME_STATUS: flop_value = 32'({selected, time_valid});
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable <= '0;
      event_enable <= '0;
      ureg_rsp_valid <= 1'b0;
      read_value <= '0;
      read_source <= SRC_FLOP;
    end else begin
      ureg_rsp_valid <= take && !ureg.write;
      if (take && !ureg.write) begin
        read_value  <= flop_value;
        read_source <= SRC_FLOP;
        if (setting_access) read_source <= SRC_LOW;
        if (head_access) read_source <= ureg.addr == R_EVT_SEC ? SRC_HIGH : SRC_LOW;
      end
      if (take && ureg.write) begin
        if (domain_ok && access_word == R_CTRL) begin
          enable[access_domain] <= ureg.wdata[OUTPUTS-1:0];
        end
        if (ureg.addr == R_EVT_CTRL) event_enable <= ureg.wdata[NUM_PINS-1:0];
      end
    end
  end

  always_comb begin
    ureg_rsp = '0;
    unique case (read_source)
      SRC_LOW:  ureg_rsp.rdata = ram_rdata[31:0];
      SRC_HIGH: ureg_rsp.rdata = ram_rdata[63:32];
      default:  ureg_rsp.rdata = read_value;
    endcase
  end

  // Drops, counters and interrupts
  logic dropped_clear;
  logic [16:0] dropped_sum;

  assign drops = capture_drops + DROP_W'(fifo_dropped) + DROP_W'(ev_drop);
  assign dropped_clear = take && ureg.write && ureg.addr == R_EVT_DROPPED;
  assign dropped_sum = (dropped_clear ? 17'd0 : 17'(dropped_total)) + 17'(drops);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_total <= '0;
      cnt_pending <= '0;
      irq_set <= '0;
    end else begin
      dropped_total <= dropped_sum[16] ? 16'hFFFF : dropped_sum[15:0];
      if (32'(cnt_pending) + 32'(drops) >= (1 << PENDING_W)) cnt_pending <= '1;
      else cnt_pending <= cnt_pending + PENDING_W'(drops) - PENDING_W'(cnt_valid && cnt_ready);
      irq_set <= '0;
      irq_set[IRQ_EVENT_OVERFLOW] <= drops != '0;
      irq_set[IRQ_EVENT] <= fifo_first;
    end
  end

  assign cnt_valid = cnt_pending != '0;
  always_comb begin
    cnt = '0;
    cnt.port = '0;
    cnt.msg_type = 4'hF;
    cnt.kind = CNT_DISCARD;
    cnt.reason = RSN_EVENT_OVERFLOW;
  end

  // Time bus
  always_comb begin
    for (int d = 0; d < ND; d++) time_domain_ok[d] = anchor_valid[d] && (locked[d] || gm_self[d]);
  end

  assign time_seconds = bus_time.sec;
  assign time_nanoseconds = bus_time.ns;
  assign time_valid = bus_valid && 32'(selected) < ND && time_domain_ok[selected];

  // The fraction of the bus time is not carried
  logic unused;
  assign unused = ^{bus_time.frac, regs};

  // Assertions
`ifndef SYNTHESIS
  a_cnt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_valid && !cnt_ready |=> cnt_valid && $stable(
      cnt
  ));

  a_ureg_rsp_one :
  assert property (@(posedge clk) disable iff (!rst_n) ureg_rsp_valid |-> $past(
      take && !ureg.write
  ));

  a_one_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fall_grant, ureg_rd_grant, seq_rd_grant}
  ));

  a_one_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {clearing, ureg_wr_grant, fifo_grant, seq_wr_grant}
  ));

  a_capture_order :
  assert property (@(posedge clk) disable iff (!rst_n) capture_pop |-> capture_valid);

  a_fall_loaded_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (fall_valid & ~busy & run) == '0);

  a_no_stale_edge_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (edge_valid & ~$past(
      edge_valid
  ) & $past(
      stale
  )) == '0);

  a_no_setting_write_while_high :
  assert property (@(posedge clk) disable iff (!rst_n) seq_wr_grant |-> !busy[job_domain][job_out]);
`endif

endmodule
