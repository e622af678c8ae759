// Per-port state of the peer delay sequencer: exchange state, window bank,
// asCapable, pending work and the fence that drops results of a port that
// went down. It picks the next port with a computation step, an
// initialization or an interval tick waiting, and shows the sequencer the
// state of its job's port.
module wc_pdelay_ports
  import wc_pkg::*;
  import wc_pdelay_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    localparam int unsigned NP = CFG.num_ports
) (
    input  logic                      clk,
    // verilator lint_off SYNCASYNCNET
    // The only synchronous use of rst_n is in the assertions' disable clauses.
    input  logic                      rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the latency registers are read; timer events carry a domain and
    // stop bit we do not use.
    input  wc_regs_t                  regs,
    input  logic                      tmr_valid,
    input  wc_tmr_evt_t               tmr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      port_up      [NP],
    // Job register of the sequencer and the effects of its step
    input  op_e                       job_op,
    input  logic        [ PORT_W-1:0] job_port,
    input  logic        [ STEP_W-1:0] job_step,
    input  logic                      job_flag,
    input  logic        [       32:0] rate_q,
    // verilator lint_off UNUSEDSIGNAL
    // Only the effects on per-port state are read
    input  effects_t                  fx,
    // verilator lint_on UNUSEDSIGNAL
    output job_view_t                 job,
    output logic                      job_up,
    output logic                      job_fall,
    // Pending work and its selection
    output logic                      cont_any,
    output logic                      init_any,
    output logic                      tick_any,
    output logic        [ PORT_W-1:0] cont_port,
    output logic        [ PORT_W-1:0] init_port,
    output logic        [ PORT_W-1:0] tick_port,
    output cont_e                     cont_next,
    input  logic                      take_cont,
    input  logic                      take_init,
    input  logic                      take_tick,
    // ALU results
    input  logic                      alu_idle,
    input  logic                      rsp_cont,
    input  logic        [ PORT_W-1:0] rsp_port,
    input  cont_e                     rsp_cont_step,
    output logic                      fence        [NP],
    output logic                      fence_any,
    output logic                      bank         [NP],
    output logic                      as_capable   [NP],
    output logic        [NUM_IRQ-1:0] irq_set
);

  xstate_e xstate[NP];
  logic as_capable_q[NP];
  logic window_valid[NP];
  logic rate_valid[NP];
  logic request_parity[NP];
  logic responder_waiting[NP];
  logic tick_pending[NP];
  logic init_pending[NP];
  logic cont_pending[NP];
  cont_e cont_step[NP];
  logic port_up_q[NP];
  logic port_fall[NP];

  always_comb begin
    fence_any = 1'b0;
    for (int p = 0; p < NP; p++) begin
      port_fall[p] = port_up_q[p] && !port_up[p];
      fence_any |= fence[p];
    end
  end

  // Job selection
  logic tick_ready[NP];

  always_comb begin
    cont_any  = 1'b0;
    init_any  = 1'b0;
    tick_any  = 1'b0;
    cont_port = '0;
    init_port = '0;
    tick_port = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      tick_ready[p] = tick_pending[p] && port_up[p] && !init_pending[p] && !fence[p] &&
          xstate[p] != X_CALC;
      if (cont_pending[p]) begin
        cont_any  = 1'b1;
        cont_port = PORT_W'(p);
      end
      if (init_pending[p]) begin
        init_any  = 1'b1;
        init_port = PORT_W'(p);
      end
      if (tick_ready[p]) begin
        tick_any  = 1'b1;
        tick_port = PORT_W'(p);
      end
    end
  end

  // Per-port values of the job's port
  always_comb begin
    job.op = job_op;
    job.step = job_step;
    job.port = job_port;
    job.state = X_IDLE;
    job.bank = 1'b0;
    job.window = 1'b0;
    job.rate_valid = 1'b0;
    job.parity = 1'b0;
    job.waiting = 1'b0;
    job.flag = job_flag;
    job.rate_q = rate_q;
    job.ingress_latency = '0;
    job.egress_latency = '0;
    job_up = 1'b0;
    job_fall = 1'b0;
    cont_next = C_START;
    for (int p = 0; p < NP; p++) begin
      if (job_port == PORT_W'(p)) begin
        job.state = xstate[p];
        job.bank = bank[p];
        job.window = window_valid[p];
        job.rate_valid = rate_valid[p];
        job.parity = request_parity[p];
        job.waiting = responder_waiting[p];
        job.ingress_latency = regs.ingress_latency[p];
        job.egress_latency = regs.egress_latency[p];
        job_up = port_up[p];
        job_fall = port_fall[p];
      end
      if (cont_port == PORT_W'(p)) cont_next = cont_step[p];
    end
  end

  // Per-port state
  logic as_capable_d[NP];
  logic as_capable_change;

  always_comb begin
    as_capable_change = 1'b0;
    for (int p = 0; p < NP; p++) begin
      as_capable_d[p] = as_capable_q[p];
      if (fx.set_as_capable && job_port == PORT_W'(p)) as_capable_d[p] = fx.new_as_capable;
      if (port_fall[p] || !port_up[p]) as_capable_d[p] = 1'b0;
      as_capable_change |= as_capable_d[p] != as_capable_q[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) begin
        xstate[p] <= X_IDLE;
        as_capable_q[p] <= 1'b0;
        bank[p] <= 1'b0;
        window_valid[p] <= 1'b0;
        rate_valid[p] <= 1'b0;
        request_parity[p] <= 1'b0;
        responder_waiting[p] <= 1'b0;
        tick_pending[p] <= 1'b0;
        init_pending[p] <= 1'b1;
        cont_pending[p] <= 1'b0;
        cont_step[p] <= C_START;
        fence[p] <= 1'b0;
        port_up_q[p] <= 1'b0;
      end
      irq_set <= '0;
    end else begin
      irq_set <= '0;
      irq_set[IRQ_AS_CAPABLE] <= as_capable_change;
      irq_set[IRQ_PDELAY_MULTIPLE] <= fx.stop_pulse;

      for (int p = 0; p < NP; p++) begin
        logic mine;
        mine = job_port == PORT_W'(p);
        port_up_q[p] <= port_up[p];
        as_capable_q[p] <= as_capable_d[p];

        if (tmr_valid && tmr.kind == TMR_PDELAY_TX && tmr.port == PORT_W'(p) && port_up[p])
          tick_pending[p] <= 1'b1;
        if (take_tick && tick_port == PORT_W'(p)) tick_pending[p] <= 1'b0;
        if (take_init && init_port == PORT_W'(p)) init_pending[p] <= 1'b0;

        if (take_cont && cont_port == PORT_W'(p)) cont_pending[p] <= 1'b0;
        if (rsp_cont && rsp_port == PORT_W'(p)) begin
          cont_pending[p] <= 1'b1;
          cont_step[p] <= rsp_cont_step;
        end

        if (mine) begin
          if (fx.set_xstate) xstate[p] <= fx.new_xstate;
          if (fx.clear_window) window_valid[p] <= 1'b0;
          if (fx.commit_window) begin
            window_valid[p] <= 1'b1;
            bank[p] <= !bank[p];
          end
          if (fx.set_rate_valid) rate_valid[p] <= fx.new_rate_valid;
          if (fx.toggle_parity) request_parity[p] <= !request_parity[p];
          if (fx.set_waiting) responder_waiting[p] <= fx.new_waiting;
          if (fx.init_done) begin
            xstate[p] <= X_IDLE;
            rate_valid[p] <= 1'b0;
            window_valid[p] <= 1'b0;
            responder_waiting[p] <= 1'b0;
          end
          if (fx.abort_port) begin
            cont_pending[p] <= 1'b0;
            window_valid[p] <= 1'b0;
          end
        end

        if (alu_idle) fence[p] <= 1'b0;
        if (mine && fx.abort_port) fence[p] <= 1'b1;

        if (port_fall[p]) begin
          xstate[p] <= X_IDLE;
          window_valid[p] <= 1'b0;
          rate_valid[p] <= 1'b0;
          responder_waiting[p] <= 1'b0;
          tick_pending[p] <= 1'b0;
          init_pending[p] <= 1'b1;
          cont_pending[p] <= 1'b0;
          fence[p] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) as_capable[p] = as_capable_q[p];
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NP; p++) begin : g_port_assert
    a_down_not_capable :
    assert property (@(posedge clk) disable iff (!rst_n) !port_up[p] |=> !as_capable[p]);

    a_no_chain_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        cont_pending[p] |-> xstate[p] == X_CALC || fence[p]);
  end
`endif

endmodule
