// Interval timers, receipt timeouts and the per-port-domain interval settings.
// Deadlines are 32-bit tick counts (2^-12 s) kept in the context RAM and compared
// with a tick clock derived from LocalClock. One sequencer owns every timer word:
// it serves the CSR channel first, then timer restarts and stops, then the sweep,
// which reads each timer word, and rewrites it only when a timer fires, arms or
// stops. Expired timers are broadcast one per cycle.
module wc_msg_timers
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type tmr_t = wc_tmr_evt_t,
    parameter type pdcfg_req_t = wc_pdcfg_req_t,
    parameter type pdcfg_rsp_t = wc_pdcfg_rsp_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Waiver: only the timer settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_regs_t                    regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [        NP-1:0] port_up,
    input  wc_time_t                    now,
    input  logic                        init_done,
    // timer events
    output logic                        tmr_valid,
    output tmr_t                        tmr,
    input  logic                        sync_tmr_set_valid,
    input  tmr_t                        sync_tmr_set,
    output logic                        sync_tmr_set_ready,
    input  logic                        bmca_tmr_set_valid,
    input  tmr_t                        bmca_tmr_set,
    output logic                        bmca_tmr_set_ready,
    // CSR channel
    input  logic                        pdcfg_valid,
    input  pdcfg_req_t                  pdcfg,
    output logic                        pdcfg_ready,
    output logic                        pdcfg_rsp_valid,
    output pdcfg_rsp_t                  pdcfg_rsp,
    // context RAM
    output ram_op_t                     ram_op,
    input  logic                        ram_grant,
    input  logic                        ram_rsp_valid,
    input  logic       [CTX_DATA_W-1:0] ram_rdata,
    output logic                        boost
);

  // Tick clock: seconds and the 2^-12 s slot within the second
  localparam logic [32:0] TICK_STEP = 33'd1953125;  // 244140.625 ns in 1/8 ns
  localparam int unsigned INDEX_W = 12;
  localparam int unsigned BOOST_WAIT = 4;

  logic [       19:0] tick_sec;
  logic [INDEX_W-1:0] tick_index;
  logic [       32:0] tick_boundary;
  logic [ TICK_W-1:0] ticks;
  logic [       32:0] now_eighths;
  logic               tick_jump;
  logic               tick_search;
  logic               tick_busy;
  logic [        3:0] search_bit;
  logic [       32:0] search_span;

  assign now_eighths = {now.ns, now.frac[15:13]};
  assign ticks = {tick_sec, tick_index};
  assign search_span = TICK_STEP << search_bit;

  // A new second or a LocalClock load moves now out of the current slot. We then
  // find the slot by binary search, one index bit a cycle, and hold the timer work
  // meanwhile. Counting up to the slot instead would run the ticks far faster than
  // time and fire every short interval timer once a sweep pass.
  assign tick_jump = now.sec[19:0] != tick_sec || now_eighths >= tick_boundary + TICK_STEP ||
      now_eighths + TICK_STEP < tick_boundary;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_sec <= '0;
      tick_index <= '0;
      tick_boundary <= TICK_STEP;
      tick_search <= 1'b0;
      search_bit <= '0;
    end else if (tick_search) begin
      if (now_eighths + TICK_STEP >= tick_boundary + search_span) begin
        tick_index[search_bit] <= 1'b1;
        tick_boundary <= tick_boundary + search_span;
      end
      search_bit <= search_bit - 1'b1;
      if (search_bit == '0) tick_search <= 1'b0;
    end else if (tick_jump) begin
      // An operation in flight finishes on the old ticks first
      if (!tick_busy) begin
        tick_sec <= now.sec[19:0];
        tick_index <= '0;
        tick_boundary <= TICK_STEP;
        tick_search <= 1'b1;
        search_bit <= 4'(INDEX_W - 1);
      end
    end else if (now_eighths >= tick_boundary && tick_index != '1) begin
      tick_index <= tick_index + 1'b1;
      tick_boundary <= tick_boundary + TICK_STEP;
    end
  end

  // Sequencer
  typedef enum logic [3:0] {
    S_IDLE,
    S_CFG_READ,
    S_CFG_ANSWER,
    S_CFG_TIMER_READ,
    S_CFG_TIMER_WRITE,
    S_CFG_TX_READ,
    S_CFG_TX_WRITE,
    S_SET_INTERVAL_READ,
    S_SET_INTERVAL,
    S_SET_READ,
    S_SET_WRITE,
    S_SWEEP_READ,
    S_SWEEP_EVAL,
    S_SWEEP_HOLD,
    S_SWEEP_WRITE,
    S_SWEEP_FIRE
  } seq_state_e;

  typedef enum logic [1:0] {
    PHASE_PD,
    PHASE_PORT,
    PHASE_DOMAIN
  } phase_e;

  typedef enum logic [1:0] {
    ACT_NONE,
    ACT_ARM,
    ACT_STOP,
    ACT_FIRE
  } action_e;

  seq_state_e                       seq_state;
  phase_e                           phase;
  logic       [         PORT_W-1:0] sweep_port;
  logic       [       DOMAIN_W-1:0] sweep_domain;
  action_e    [TIMERS_PER_WORD-1:0] action;
  logic       [TIMERS_PER_WORD-1:0] fire;
  logic       [                7:0] domain_ports;
  logic       [                4:0] set_shift;
  logic                             set_from_sync;
  tmr_t                             set_req;
  logic       [                3:0] wait_count;

  // Timer word helpers
  function automatic logic [TICK_W-1:0] deadline(input logic [CTX_DATA_W-1:0] word, input int i);
    return word[TIMER_BASE+TIMER_STRIDE*i+:TICK_W];
  endfunction

  function automatic logic enabled(input logic [CTX_DATA_W-1:0] word, input int i);
    return word[TIMER_BASE+TIMER_STRIDE*i+TICK_W];
  endfunction

  function automatic logic [CTX_DATA_W-1:0] set_timer(input logic [CTX_DATA_W-1:0] word,
                                                      input int i, input logic en,
                                                      input logic [TICK_W-1:0] value);
    logic [CTX_DATA_W-1:0] result;
    result = word;
    result[TIMER_BASE+TIMER_STRIDE*i+:TICK_W] = value;
    result[TIMER_BASE+TIMER_STRIDE*i+TICK_W] = en;
    return result;
  endfunction

  // Per-entry view of the swept word
  logic         [TIMERS_PER_WORD-1:0]      slot_used;
  logic         [TIMERS_PER_WORD-1:0]      periodic;
  logic         [TIMERS_PER_WORD-1:0]      running;
  logic         [TIMERS_PER_WORD-1:0][4:0] period_shift;
  wc_tmr_kind_e [TIMERS_PER_WORD-1:0]      slot_kind;
  logic         [     CTX_ADDR_W-1:0]      sweep_addr;

  // The swept port's state, selected over the ports
  logic       sweep_up;
  logic [7:0] sweep_log_pdelay;

  // Entry of a swept word's kinds, for an index below TIMERS_PER_WORD
  function automatic wc_tmr_kind_e kind_at(input logic [2:0] index);
    wc_tmr_kind_e kind;
    kind = TMR_SYNC_TX;
    for (int i = 0; i < TIMERS_PER_WORD; i++) if (32'(index) == i) kind = slot_kind[i];
    return kind;
  endfunction

  always_comb begin
    sweep_up = 1'b0;
    sweep_log_pdelay = '0;
    for (int p = 0; p < NP; p++) begin
      sweep_up = sweep_up | (port_up[p] && 32'(sweep_port) == p);
      sweep_log_pdelay = sweep_log_pdelay | (regs.log_pdelay_interval[p] & {8{32'(sweep_port) == p}});
    end
  end

  always_comb begin
    logic domain_on;
    domain_on = regs.domain_enable[sweep_domain];
    slot_used = '0;
    periodic = '0;
    running = '0;
    period_shift = '0;
    slot_kind = '{default: TMR_SYNC_TX};
    unique case (phase)
      PHASE_PD: begin
        sweep_addr = ctx_pd_addr(sweep_port, sweep_domain, 2'(PD_TIMER));
        slot_used = 5'b11111;
        periodic = 5'b00111;
        slot_kind = '{
            TMR_SIGNALING_RX_TIMEOUT,
            TMR_ANNOUNCE_RX_TIMEOUT,
            TMR_SIGNALING_TX,
            TMR_ANNOUNCE_TX,
            TMR_SYNC_TX
        };
        period_shift[0] = log_shift(ram_rdata[TW_LOG_SYNC+:8]);
        period_shift[1] = log_shift(ram_rdata[TW_LOG_ANNOUNCE+:8]);
        period_shift[2] = log_shift(ram_rdata[TW_LOG_SIGNALING+:8]);
        running[0] = sweep_up && domain_on && ram_rdata[TW_LOG_SYNC+:8] != LOG_DISABLED;
        running[1] = sweep_up && domain_on &&
            ram_rdata[TW_LOG_ANNOUNCE+:8] != LOG_DISABLED;
        running[2] = sweep_up && domain_on &&
            ram_rdata[TW_LOG_SIGNALING+:8] != LOG_DISABLED;
        running[3] = sweep_up;
        running[4] = sweep_up;
      end
      PHASE_PORT: begin
        sweep_addr = ctx_port_addr(sweep_port, 2'(PORT_TIMER));
        slot_used = 5'b00001;
        periodic = 5'b00001;
        slot_kind[0] = TMR_PDELAY_TX;
        period_shift[0] = log_shift(sweep_log_pdelay);
        running[0] = sweep_up && sweep_log_pdelay != LOG_DISABLED;
      end
      default: begin
        sweep_addr = domain_timer_addr(sweep_domain);
        slot_used = 5'b00011;
        slot_kind[0] = TMR_SYNC_RX_TIMEOUT;
        slot_kind[1] = TMR_FUP_TIMEOUT;
        running[1:0] = 2'b11;
      end
    endcase
  end

  // Evaluation of the first read
  action_e [TIMERS_PER_WORD-1:0] eval_action;
  logic                          eval_any;

  always_comb begin
    eval_any = 1'b0;
    for (int i = 0; i < TIMERS_PER_WORD; i++) begin
      logic [TICK_W-1:0] diff;
      logic expired;
      diff = ticks - deadline(ram_rdata, i);
      expired = enabled(ram_rdata, i) && !diff[TICK_W-1];
      eval_action[i] = ACT_NONE;
      if (slot_used[i]) begin
        if (enabled(ram_rdata, i) && !running[i]) eval_action[i] = ACT_STOP;
        else if (expired) eval_action[i] = ACT_FIRE;
        else if (periodic[i] && running[i] && !enabled(ram_rdata, i)) eval_action[i] = ACT_ARM;
      end
      if (eval_action[i] != ACT_NONE) eval_any = 1'b1;
    end
  end

  // Rewrite of the timer word; a late periodic timer restarts from now
  logic [CTX_DATA_W-1:0] sweep_word;

  always_comb begin
    sweep_word = ram_rdata;
    for (int i = 0; i < TIMERS_PER_WORD; i++) begin
      logic [TICK_W-1:0] period;
      logic [TICK_W-1:0] diff;
      logic late;
      period = TICK_W'(1) << period_shift[i];
      diff   = ticks - deadline(ram_rdata, i);
      late   = (diff >> period_shift[i]) != '0;
      unique case (action[i])
        ACT_ARM:  sweep_word = set_timer(sweep_word, i, 1'b1, ticks + period);
        ACT_STOP: sweep_word = set_timer(sweep_word, i, 1'b0, deadline(ram_rdata, i));
        ACT_FIRE: begin
          if (!periodic[i]) sweep_word = set_timer(sweep_word, i, 1'b0, deadline(ram_rdata, i));
          else if (late) sweep_word = set_timer(sweep_word, i, 1'b1, ticks + period);
          else sweep_word = set_timer(sweep_word, i, 1'b1, deadline(ram_rdata, i) + period);
        end
        default:  ;
      endcase
    end
  end

  // Restart or stop of a receipt timer
  logic [CTX_DATA_W-1:0] set_word;
  logic [CTX_ADDR_W-1:0] set_addr;
  logic                  set_domain_word;

  always_comb begin
    set_domain_word = set_req.kind inside {TMR_SYNC_RX_TIMEOUT, TMR_FUP_TIMEOUT};
    set_addr = set_domain_word ? domain_timer_addr(set_req.domain) :
        ctx_pd_addr(set_req.port, set_req.domain, 2'(PD_TIMER));
    set_word = ram_rdata;
    unique case (set_req.kind)
      TMR_SYNC_RX_TIMEOUT: begin
        set_word = set_timer(set_word, 0, !set_req.stop,
                             ticks + timeout_ticks(regs.sync_receipt_timeout, set_shift));
        set_word[TW_SYNC_PORT+:PORT_W] = set_req.port;
      end
      TMR_FUP_TIMEOUT: begin
        set_word = set_timer(
          set_word,
          1,
          !set_req.stop,
          ticks + timeout_ticks(
            8'd1, log_shift(regs.follow_up_timeout_log))
        );
        set_word[TW_FUP_PORT+:PORT_W] = set_req.port;
      end
      TMR_ANNOUNCE_RX_TIMEOUT:
      set_word = set_timer(
        set_word,
        3,
        !set_req.stop,
        ticks + timeout_ticks(
          regs.announce_receipt_timeout, log_shift(ram_rdata[TW_LOG_ANNOUNCE+:8]))
      );
      default:
      set_word = set_timer(
        set_word,
        4,
        !set_req.stop,
        ticks + timeout_ticks(
          regs.gptp_capable_receipt_timeout, log_shift(ram_rdata[TW_LOG_SIGNALING+:8]))
      );
    endcase
  end

  // CSR writes of an interval
  logic [CTX_DATA_W-1:0] cfg_timer_word;
  logic [CTX_DATA_W-1:0] cfg_tx_word;
  logic                  cfg_role;

  assign cfg_role = pdcfg.field == PDF_DESIRED_ROLE;

  always_comb begin
    cfg_timer_word = ram_rdata;
    unique case (pdcfg.field)
      PDF_LOG_SYNC_INTERVAL: cfg_timer_word[TW_LOG_SYNC+:8] = pdcfg.wdata;
      PDF_LOG_ANNOUNCE_INTERVAL: cfg_timer_word[TW_LOG_ANNOUNCE+:8] = pdcfg.wdata;
      default: cfg_timer_word[TW_LOG_SIGNALING+:8] = pdcfg.wdata;
    endcase
    cfg_tx_word = ram_rdata;
    cfg_tx_word[PD_LOG_SYNC+:8] = pdcfg.wdata;
  end

  // RAM operation of each state
  always_comb begin
    ram_op = '0;
    unique case (seq_state)
      S_CFG_READ: begin
        ram_op.valid = 1'b1;
        ram_op.addr  = ctx_pd_addr(pdcfg.port, pdcfg.domain, 2'(PD_TIMER));
      end
      S_CFG_TIMER_READ: begin
        ram_op.valid = 1'b1;
        ram_op.hold  = 1'b1;
        ram_op.addr  = ctx_pd_addr(pdcfg.port, pdcfg.domain, 2'(PD_TIMER));
      end
      S_CFG_TIMER_WRITE: begin
        ram_op.valid = 1'b1;
        ram_op.write = 1'b1;
        ram_op.addr  = ctx_pd_addr(pdcfg.port, pdcfg.domain, 2'(PD_TIMER));
        ram_op.wdata = cfg_timer_word;
      end
      S_CFG_TX_READ: begin
        ram_op.valid = 1'b1;
        ram_op.hold  = 1'b1;
        ram_op.addr  = ctx_pd_addr(pdcfg.port, pdcfg.domain, 2'(PD_TX));
      end
      S_CFG_TX_WRITE: begin
        ram_op.valid = 1'b1;
        ram_op.write = 1'b1;
        ram_op.addr  = ctx_pd_addr(pdcfg.port, pdcfg.domain, 2'(PD_TX));
        ram_op.wdata = cfg_tx_word;
      end
      S_SET_INTERVAL_READ: begin
        ram_op.valid = 1'b1;
        ram_op.addr  = ctx_pd_addr(set_req.port, set_req.domain, 2'(PD_TIMER));
      end
      S_SET_READ: begin
        ram_op.valid = 1'b1;
        ram_op.hold  = 1'b1;
        ram_op.addr  = set_addr;
      end
      S_SET_WRITE: begin
        ram_op.valid = 1'b1;
        ram_op.write = 1'b1;
        ram_op.addr  = set_addr;
        ram_op.wdata = set_word;
      end
      S_SWEEP_READ: begin
        ram_op.valid = 1'b1;
        ram_op.addr  = sweep_addr;
      end
      S_SWEEP_HOLD: begin
        ram_op.valid = 1'b1;
        ram_op.hold  = 1'b1;
        ram_op.addr  = sweep_addr;
      end
      S_SWEEP_WRITE: begin
        ram_op.valid = 1'b1;
        ram_op.write = 1'b1;
        ram_op.addr  = sweep_addr;
        ram_op.wdata = sweep_word;
      end
      default: ;
    endcase
  end

  // Handshakes
  logic       set_pending;
  logic [2:0] fire_index;

  assign set_pending = sync_tmr_set_valid || bmca_tmr_set_valid;
  assign tick_busy = seq_state inside {S_SET_INTERVAL_READ, S_SET_INTERVAL, S_SET_READ, S_SET_WRITE,
                                       S_SWEEP_READ, S_SWEEP_EVAL, S_SWEEP_HOLD, S_SWEEP_WRITE};
  assign pdcfg_ready = (seq_state == S_IDLE && init_done && pdcfg_valid && cfg_role) ||
      (seq_state == S_CFG_READ && ram_grant) ||
      (seq_state == S_CFG_TIMER_WRITE && ram_grant &&
       pdcfg.field != PDF_LOG_SYNC_INTERVAL) ||
      (seq_state == S_CFG_TX_WRITE && ram_grant);
  assign sync_tmr_set_ready = seq_state == S_SET_WRITE && ram_grant && set_from_sync;
  assign bmca_tmr_set_ready = seq_state == S_SET_WRITE && ram_grant && !set_from_sync;

  always_comb begin
    set_req = set_from_sync ? sync_tmr_set : bmca_tmr_set;
    fire_index = '0;
    for (int i = TIMERS_PER_WORD - 1; i >= 0; i--) if (fire[i]) fire_index = 3'(i);
  end

  // Next sweep entry
  logic   [  PORT_W-1:0] next_port;
  logic   [DOMAIN_W-1:0] next_domain;
  phase_e                next_phase;

  always_comb begin
    next_port   = sweep_port;
    next_domain = sweep_domain;
    next_phase  = phase;
    unique case (phase)
      PHASE_PD: begin
        if (32'(sweep_domain) == ND - 1) begin
          next_domain = '0;
          if (32'(sweep_port) == NP - 1) begin
            next_port  = '0;
            next_phase = PHASE_PORT;
          end else begin
            next_port = sweep_port + 1'b1;
          end
        end else begin
          next_domain = sweep_domain + 1'b1;
        end
      end
      PHASE_PORT: begin
        if (32'(sweep_port) == NP - 1) begin
          next_port  = '0;
          next_phase = PHASE_DOMAIN;
        end else begin
          next_port = sweep_port + 1'b1;
        end
      end
      default: begin
        if (32'(sweep_domain) == ND - 1) begin
          next_domain = '0;
          next_phase  = PHASE_PD;
        end else begin
          next_domain = sweep_domain + 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= S_IDLE;
      phase <= PHASE_PD;
      sweep_port <= '0;
      sweep_domain <= '0;
      action <= '{default: ACT_NONE};
      fire <= '0;
      domain_ports <= '0;
      set_shift <= '0;
      set_from_sync <= 1'b0;
      pdcfg_rsp_valid <= 1'b0;
      pdcfg_rsp <= '0;
      tmr_valid <= 1'b0;
      tmr <= '0;
      wait_count <= '0;
      boost <= 1'b0;
    end else begin
      pdcfg_rsp_valid <= 1'b0;
      tmr_valid <= 1'b0;

      if (ram_op.valid && !ram_grant && seq_state inside {S_SWEEP_READ, S_SWEEP_HOLD}) begin
        if (wait_count != '1) wait_count <= wait_count + 1'b1;
      end else begin
        wait_count <= '0;
      end
      boost <= ram_op.valid && !ram_grant && 32'(wait_count) + 1 >= BOOST_WAIT &&
          seq_state inside {S_SWEEP_READ, S_SWEEP_HOLD};

      unique case (seq_state)
        S_IDLE: begin
          if (!init_done) begin
            seq_state <= S_IDLE;
          end else if (pdcfg_valid && cfg_role) begin
            pdcfg_rsp_valid <= !pdcfg.write;
            pdcfg_rsp.rdata <= '0;
          end else if (pdcfg_valid) begin
            seq_state <= pdcfg.write ? S_CFG_TIMER_READ : S_CFG_READ;
          end else if (tick_jump || tick_search) begin
            seq_state <= S_IDLE;
          end else if (set_pending) begin
            set_from_sync <= sync_tmr_set_valid;
            seq_state <= (sync_tmr_set_valid && sync_tmr_set.kind == TMR_SYNC_RX_TIMEOUT &&
                          !sync_tmr_set.stop) ? S_SET_INTERVAL_READ : S_SET_READ;
          end else begin
            seq_state <= S_SWEEP_READ;
          end
        end
        S_CFG_READ: if (ram_grant) seq_state <= S_CFG_ANSWER;
        S_CFG_ANSWER: begin
          pdcfg_rsp_valid <= 1'b1;
          unique case (pdcfg.field)
            PDF_LOG_SYNC_INTERVAL: pdcfg_rsp.rdata <= ram_rdata[TW_LOG_SYNC+:8];
            PDF_LOG_ANNOUNCE_INTERVAL: pdcfg_rsp.rdata <= ram_rdata[TW_LOG_ANNOUNCE+:8];
            default: pdcfg_rsp.rdata <= ram_rdata[TW_LOG_SIGNALING+:8];
          endcase
          seq_state <= S_IDLE;
        end
        S_CFG_TIMER_READ: if (ram_grant) seq_state <= S_CFG_TIMER_WRITE;
        S_CFG_TIMER_WRITE: begin
          if (ram_grant) begin
            seq_state <= (pdcfg.field == PDF_LOG_SYNC_INTERVAL) ? S_CFG_TX_READ : S_IDLE;
          end
        end
        S_CFG_TX_READ: if (ram_grant) seq_state <= S_CFG_TX_WRITE;
        S_CFG_TX_WRITE: if (ram_grant) seq_state <= S_IDLE;
        S_SET_INTERVAL_READ: if (ram_grant) seq_state <= S_SET_INTERVAL;
        S_SET_INTERVAL: begin
          set_shift <= log_shift(ram_rdata[TW_LOG_SYNC+:8]);
          seq_state <= S_SET_READ;
        end
        S_SET_READ: if (ram_grant) seq_state <= S_SET_WRITE;
        S_SET_WRITE: if (ram_grant) seq_state <= S_IDLE;
        S_SWEEP_READ: if (ram_grant) seq_state <= S_SWEEP_EVAL;
        S_SWEEP_EVAL: begin
          action <= eval_action;
          domain_ports <= ram_rdata[7:0];
          for (int i = 0; i < TIMERS_PER_WORD; i++) fire[i] <= eval_action[i] == ACT_FIRE;
          if (!eval_any) begin
            sweep_port <= next_port;
            sweep_domain <= next_domain;
            phase <= next_phase;
            seq_state <= S_IDLE;
          end else begin
            seq_state <= S_SWEEP_HOLD;
          end
        end
        S_SWEEP_HOLD: if (ram_grant) seq_state <= S_SWEEP_WRITE;
        S_SWEEP_WRITE: begin
          if (ram_grant) seq_state <= (fire != '0) ? S_SWEEP_FIRE : S_IDLE;
          if (ram_grant && fire == '0) begin
            sweep_port <= next_port;
            sweep_domain <= next_domain;
            phase <= next_phase;
          end
        end
        S_SWEEP_FIRE: begin
          tmr_valid <= 1'b1;
          tmr.kind <= kind_at(fire_index);
          tmr.stop <= 1'b0;
          tmr.domain <= (phase == PHASE_PORT) ? '0 : sweep_domain;
          tmr.port <= (phase != PHASE_DOMAIN) ? sweep_port :
              (fire_index == 3'd0) ? domain_ports[TW_SYNC_PORT+:PORT_W] :
              domain_ports[TW_FUP_PORT+:PORT_W];
          fire[fire_index] <= 1'b0;
          if ((fire & ~(TIMERS_PER_WORD'(1) << fire_index)) == '0) begin
            sweep_port <= next_port;
            sweep_domain <= next_domain;
            phase <= next_phase;
            seq_state <= S_IDLE;
          end
        end
        default: seq_state <= S_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_sweep_port_index :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sweep_port) < NP);

  a_kind_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state == S_SWEEP_FIRE |-> 32'(fire_index) < TIMERS_PER_WORD);

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state inside {S_CFG_ANSWER, S_SET_INTERVAL, S_SWEEP_EVAL} |-> ram_rsp_valid);

  a_hold_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state inside {S_CFG_TIMER_WRITE, S_CFG_TX_WRITE, S_SET_WRITE, S_SWEEP_WRITE} |->
      ram_grant);

  a_pdcfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pdcfg_valid && !pdcfg_ready |=> pdcfg_valid && $stable(
      pdcfg
  ));

  a_tick_search_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tick_search |-> !tick_busy);

  a_tick_found :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      tick_search
  ) |-> !tick_jump || now.sec[19:0] != tick_sec);

  // The index starts again from zero in the first cycle of a search
  a_tick_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      tick_sec
  ) && !tick_search |-> tick_index >= $past(
      tick_index
  ));
`endif

endmodule
