// Step decoder for messages, transmit reports, interval ticks and port setup.
// It names the RAM word a step needs and the effects it has once it fires.
module wc_pdelay_msg_step
  import wc_pkg::*;
  import wc_pdelay_pkg::*;
#(
    parameter type rx_msg_t = wc_rx_msg_t,
    parameter type tx_rpt_t = wc_tx_rpt_t
) (
    // verilator lint_off UNUSEDSIGNAL
    // Only the peer delay registers and the fields of a Pdelay message are read.
    input wc_regs_t regs,
    input job_view_t job,
    input rx_msg_t rx,
    input tx_rpt_t rpt,
    // verilator lint_on UNUSEDSIGNAL
    input logic [RAM_W-1:0] rdv,
    input logic [RAM_W-1:0] rd_q,
    input logic [RAM_W-1:0] ram_rdata,
    input logic alu_start_ok,
    input logic tx_free,
    input logic [63:0] held_requester_clock,
    output step_cmd_t cmd
);

  // Views of whole words and of the message body
  // verilator lint_off UNUSEDSIGNAL
  // Each view is read only in part.
  wc_body_pdelay_t rx_body;
  stat_word_t stat_held;
  request_word_t request_held;
  // verilator lint_on UNUSEDSIGNAL
  wc_port_id_t this_port_id;
  stat_word_t stat_rdv;
  tick_word_t tick_rdv;

  always_comb begin
    rx_body = wc_body_pdelay_t'(rx.body);
    this_port_id.clock_identity = regs.clock_identity;
    this_port_id.port_number = 16'(job.port) + 16'd1;
    stat_rdv = stat_word_t'(rdv);
    stat_held = stat_word_t'(rd_q);
    tick_rdv = tick_word_t'(rdv);
    request_held = request_word_t'(rd_q);
  end

  // Tick arithmetic on W_TICK
  tick_word_t tick_next;
  logic tick_counts_lost;
  logic tick_lost_over;
  logic tick_stop;
  logic tick_send;
  logic [1:0] multiple_next;

  always_comb begin
    tick_counts_lost = job.state inside {X_WAIT_T1, X_WAIT_RESP, X_WAIT_FUP, X_LOST, X_MULTI};
    tick_next = tick_rdv;
    tick_next.spare = '0;
    if (tick_counts_lost) tick_next.lost = saturating_increment(tick_rdv.lost);
    tick_lost_over = tick_counts_lost && tick_next.lost > regs.allowed_lost_responses;

    multiple_next  = tick_rdv.multiple;
    if (job.state == X_MULTI) multiple_next = tick_rdv.multiple + 2'd1;
    else if (job.state != X_IDLE) multiple_next = 2'd0;
    tick_stop = job.state == X_MULTI && multiple_next == MULTIPLE_LIMIT;
    tick_next.multiple = tick_stop ? 2'd0 : multiple_next;

    tick_send = 1'b0;
    tick_next.holdoff = 16'd0;
    if (tick_stop) begin
      if (regs.pdelay_holdoff_intervals != 16'd0)
        tick_next.holdoff = regs.pdelay_holdoff_intervals - 16'd1;
      else tick_send = 1'b1;
    end else if (tick_rdv.holdoff != 16'd0) begin
      tick_next.holdoff = tick_rdv.holdoff - 16'd1;
    end else begin
      tick_send = 1'b1;
    end
  end

  // Receive checks
  logic requester_ok;
  logic resp_seq_ok;
  logic fup_seq_ok;
  logic fup_source_ok;

  always_comb begin
    requester_ok = rx_body.requesting_port_id == this_port_id;
    resp_seq_ok = rx.sequence_id == stat_rdv.sequence_id;
    fup_seq_ok = rx.sequence_id == stat_held.sequence_id;
    fup_source_ok = rx.source_port_id.clock_identity == ram_rdata &&
        rx.source_port_id.port_number == stat_held.responder_port;
  end

  always_comb begin
    // Defaults
    cmd = '0;
    cmd.gate = 1'b1;
    cmd.fx.alu_op = ALU_TDIFF;
    cmd.fx.a = rd_q;
    cmd.fx.b = ram_rdata;
    cmd.fx.tx_kind = TXK_PDELAY_REQ;
    cmd.fx.cnt_msg_type = rx.msg_type;
    cmd.fx.new_rate_q = job.rate_q;
    cmd.fx.new_flag = job.flag;

    case (job.op)
      OP_INIT: begin
        cmd.ram_en = 1'b1;
        cmd.ram_we = 1'b1;
        cmd.ram_word = (job.step == 0) ? W_STAT : W_TICK;
        cmd.fx.finish = job.step == 1;
        cmd.fx.init_done = cmd.fx.finish;
      end

      OP_TICK: begin
        cmd.ram_en   = 1'b1;
        cmd.ram_word = W_TICK;
        if (job.step == 1) begin
          cmd.ram_we = 1'b1;
          cmd.ram_wdata = tick_next;
          cmd.fx.finish = 1'b1;
          cmd.fx.set_xstate = 1'b1;
          cmd.fx.new_xstate = tick_send ? X_WAIT_T1 : X_IDLE;
          cmd.fx.tx_load = tick_send;
          cmd.fx.toggle_parity = cmd.fx.tx_load;
          if (tick_lost_over || tick_stop) begin
            cmd.fx.set_as_capable = 1'b1;
            cmd.fx.new_as_capable = 1'b0;
            cmd.fx.clear_window   = 1'b1;
          end
          cmd.fx.stop_pulse = tick_stop;
          cmd.fx.cnt_push = job.state inside {X_WAIT_T1, X_WAIT_RESP, X_WAIT_FUP, X_LOST};
          cmd.fx.cnt_msg_type = MSG_PDELAY_RESP;
          cmd.fx.cnt_reason = RSN_PDELAY_LOST;
        end
      end

      OP_RPT_REQ: begin
        if (rpt.ref_id[4] != job.parity || rpt.ref_id[3:0] != job.port || job.state != X_WAIT_T1) begin
          cmd.fx.finish = 1'b1;
          cmd.fx.consume_rpt = 1'b1;
        end else if (rpt.dropped) begin
          cmd.fx.finish = 1'b1;
          cmd.fx.consume_rpt = 1'b1;
          cmd.fx.set_xstate = 1'b1;
          cmd.fx.new_xstate = X_LOST;
        end else begin
          case (job.step)
            0: begin
              cmd.ram_en   = 1'b1;
              cmd.ram_word = W_STAT;
            end
            1: begin
              stat_word_t stat_next;
              stat_next = stat_rdv;
              stat_next.sequence_id = rpt.sequence_id;
              cmd.ram_en = 1'b1;
              cmd.ram_we = 1'b1;
              cmd.ram_word = W_STAT;
              cmd.ram_wdata = stat_next;
            end
            default: begin
              cmd.gate = alu_start_ok;
              cmd.fx.alu_load = 1'b1;
              cmd.fx.alu_op = ALU_CONV;
              cmd.fx.a_kind = AK_ZERO;
              cmd.fx.b_kind = BK_DUR;
              cmd.fx.a = RAM_W'(rpt.tx_ts);
              cmd.fx.b = sign_extend32(job.egress_latency);
              cmd.fx.step = S_T1;
              cmd.fx.set_xstate = 1'b1;
              cmd.fx.new_xstate = X_WAIT_RESP;
              cmd.fx.finish = 1'b1;
              cmd.fx.consume_rpt = 1'b1;
            end
          endcase
        end
      end

      OP_RPT_RESP: begin
        if (!job.waiting) begin
          cmd.fx.finish = 1'b1;
          cmd.fx.consume_rpt = 1'b1;
        end else begin
          case (job.step)
            0: begin
              cmd.ram_en   = 1'b1;
              cmd.ram_word = W_RQ_PN;
            end
            1: begin
              cmd.gate = alu_start_ok && tx_free;
              cmd.ram_en = 1'b1;
              cmd.ram_word = W_RQ_CLK;
            end
            default: begin
              cmd.fx.finish = 1'b1;
              cmd.fx.consume_rpt = 1'b1;
              // The report of a replaced Pdelay_Resp has an older sequenceId and is ignored
              if (request_held.sequence_id == rpt.sequence_id) begin
                cmd.fx.set_waiting = 1'b1;
                cmd.fx.new_waiting = 1'b0;

                cmd.fx.alu_load = !rpt.dropped;
                cmd.fx.alu_op = ALU_CONV;
                cmd.fx.a_kind = AK_ZERO;
                cmd.fx.b_kind = BK_DUR;
                cmd.fx.a = RAM_W'(rpt.tx_ts);
                cmd.fx.b = sign_extend32(job.egress_latency);
                cmd.fx.step = S_RESP;
                cmd.fx.tx_load = !rpt.dropped;
                cmd.fx.tx_reserve = !rpt.dropped;
                cmd.fx.tx_kind = TXK_PDELAY_RESP_FUP;
                cmd.fx.tx_body.requesting_port_id.clock_identity = ram_rdata;
                cmd.fx.tx_body.requesting_port_id.port_number = request_held.requester_port;
                cmd.fx.tx_body.sequence_id = rpt.sequence_id;
              end
            end
          endcase
        end
      end

      // The request is taken in the step that answers it, because the receive
      // dispatch may withdraw its offer before then. The requester's
      // clockIdentity is written afterwards from the held Pdelay_Resp body.
      OP_RX_REQ: begin
        case (job.step)
          0: begin
            request_word_t request_next;
            request_next = '0;
            request_next.requester_port = rx.source_port_id.port_number;
            request_next.sequence_id = rx.sequence_id;
            cmd.needs_offer = 1'b1;
            cmd.gate = alu_start_ok && tx_free;
            cmd.ram_en = 1'b1;
            cmd.ram_we = 1'b1;
            cmd.ram_word = W_RQ_PN;
            cmd.ram_wdata = request_next;
            cmd.fx.alu_load = 1'b1;
            cmd.fx.alu_op = ALU_CONV;
            cmd.fx.a_kind = AK_ZERO;
            cmd.fx.b_kind = BK_DUR;
            cmd.fx.a = RAM_W'(rx.rx_ts);
            cmd.fx.b = sign_extend32(job.ingress_latency);
            cmd.fx.step = S_RESP;
            cmd.fx.tx_load = 1'b1;
            cmd.fx.tx_reserve = 1'b1;
            cmd.fx.tx_kind = TXK_PDELAY_RESP;
            cmd.fx.tx_body.requesting_port_id = rx.source_port_id;
            cmd.fx.tx_body.sequence_id = rx.sequence_id;
            cmd.fx.set_waiting = 1'b1;
            cmd.fx.new_waiting = 1'b1;
            cmd.fx.consume_rx = 1'b1;
          end
          default: begin
            cmd.ram_en = 1'b1;
            cmd.ram_we = 1'b1;
            cmd.ram_word = W_RQ_CLK;
            cmd.ram_wdata = held_requester_clock;
            cmd.fx.finish = 1'b1;
          end
        endcase
      end

      OP_RX_RESP: begin
        cmd.needs_offer = 1'b1;
        case (job.step)
          0: begin
            cmd.ram_en   = 1'b1;
            cmd.ram_word = W_STAT;
          end
          1: begin
            if (job.state == X_WAIT_RESP && requester_ok && resp_seq_ok) begin
              stat_word_t stat_next;
              stat_next = stat_rdv;
              stat_next.responder_port = rx.source_port_id.port_number;
              cmd.ram_en = 1'b1;
              cmd.ram_we = 1'b1;
              cmd.ram_word = W_STAT;
              cmd.ram_wdata = stat_next;
            end else begin
              cmd.fx.finish = 1'b1;
              cmd.fx.consume_rx = 1'b1;
              cmd.fx.cnt_push = 1'b1;
              cmd.fx.cnt_reason = RSN_PDELAY_MISMATCH;
              if (requester_ok && resp_seq_ok &&
                    job.state inside {X_WAIT_FUP, X_CALC, X_DONE, X_MULTI}) begin
                cmd.fx.cnt_reason = RSN_PDELAY_MULTIPLE;
                cmd.fx.set_xstate = 1'b1;
                cmd.fx.new_xstate = X_MULTI;
                cmd.fx.abort_port = job.state == X_CALC;
              end
            end
          end
          2: begin
            cmd.ram_en = 1'b1;
            cmd.ram_we = 1'b1;
            cmd.ram_word = W_RSP_CLK;
            cmd.ram_wdata = rx.source_port_id.clock_identity;
          end
          3: begin
            cmd.gate = alu_start_ok;
            cmd.fx.alu_load = 1'b1;
            cmd.fx.alu_op = ALU_CONV;
            cmd.fx.a_kind = AK_ZERO;
            cmd.fx.b_kind = BK_DUR;
            cmd.fx.a = RAM_W'(rx.rx_ts);
            cmd.fx.b = sign_extend32(job.ingress_latency);
            cmd.fx.step = S_T4;
          end
          default: begin
            cmd.gate = alu_start_ok;
            cmd.fx.alu_load = 1'b1;
            cmd.fx.alu_op = ALU_TSUM;
            cmd.fx.a_kind = AK_TIME;
            cmd.fx.b_kind = BK_DUR;
            cmd.fx.a = compact_ts80(rx_body.timestamp);
            cmd.fx.b = rx.correction;
            cmd.fx.step = S_T2C;
            cmd.fx.set_xstate = 1'b1;
            cmd.fx.new_xstate = X_WAIT_FUP;
            cmd.fx.finish = 1'b1;
            cmd.fx.consume_rx = 1'b1;
          end
        endcase
      end

      OP_RX_FUP: begin
        cmd.needs_offer = 1'b1;
        case (job.step)
          0: begin
            cmd.ram_en   = 1'b1;
            cmd.ram_word = W_STAT;
          end
          1: begin
            cmd.gate = alu_start_ok;
            cmd.ram_en = 1'b1;
            cmd.ram_word = W_RSP_CLK;
          end
          default: begin
            cmd.fx.finish = 1'b1;
            cmd.fx.consume_rx = 1'b1;
            if (job.state == X_WAIT_FUP && requester_ok && fup_seq_ok && fup_source_ok) begin
              cmd.fx.alu_load = 1'b1;
              cmd.fx.alu_op = ALU_TSUM;
              cmd.fx.a_kind = AK_TIME;
              cmd.fx.b_kind = BK_DUR;
              cmd.fx.a = compact_ts80(rx_body.timestamp);
              cmd.fx.b = rx.correction;
              cmd.fx.step = S_T3C;
              cmd.fx.set_xstate = 1'b1;
              cmd.fx.new_xstate = X_CALC;
            end else begin
              cmd.fx.cnt_push = 1'b1;
              cmd.fx.cnt_reason = (job.state == X_MULTI && requester_ok && fup_seq_ok) ?
                    RSN_PDELAY_MULTIPLE : RSN_PDELAY_MISMATCH;
            end
          end
        endcase
      end

      OP_RX_DISCARD: begin
        cmd.needs_offer = 1'b1;
        cmd.fx.finish = 1'b1;
        cmd.fx.consume_rx = 1'b1;
      end

      OP_RPT_DISCARD: begin
        cmd.fx.finish = 1'b1;
        cmd.fx.consume_rpt = 1'b1;
      end

      default: ;
    endcase
  end

endmodule
