// BMCA sequencer. It owns the vector RAM and does one job at a time: an
// Announce from dispatch, an ageing of received information, a domain update
// or the preparation of one Announce or Signaling request. A domain update reads
// the domain's port vectors one per cycle, then reads each port again to write
// back its info state, while wc_bmca_update keeps the best vector and the roles.
module wc_bmca_seq
  import wc_pkg::*;
  import wc_bmca_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type rx_msg_t = wc_rx_msg_t,
    parameter type tx_req_t = wc_tx_req_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Waiver: the identity, domain and priority fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_regs_t                                    regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [      ND-1:0][    NP-1:0] capable,
    input  logic             [      ND-1:0][    NP-1:0] signal_ok,
    input  logic             [      ND-1:0]             external,
    input  logic             [      ND-1:0]             forget,
    input  logic             [      ND-1:0]             ext_slave_valid,
    input  logic             [      ND-1:0][PORT_W-1:0] ext_slave,
    input  wc_role_vec_t                                port_role,
    input  logic             [      ND-1:0]             path_wait,
    input  logic             [      ND-1:0]             update_request,
    input  logic             [      ND-1:0]             sync_timeout,
    // Announce from dispatch; the Announce view of the body and the header
    // fields that the vectors need are read
    input  logic                                        rx_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_msg_t                                     rx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                        rx_ready,
    // timer events and restarts
    input  logic                                        tmr_valid,
    // Waiver: stop is unused in events
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_tmr_evt_t                                 tmr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                        restart_valid,
    output wc_tmr_evt_t                                 restart,
    input  logic                                        restart_ready,
    // requests to wc_msg
    output logic                                        tx_valid,
    output tx_req_t                                     tx,
    input  logic                                        tx_ready,
    input  logic                                        tx_retry,
    input  logic             [      NP-1:0]             tx_room,
    // results
    output logic                                        role_commit,
    output logic             [DOMAIN_W-1:0]             role_domain,
    output logic             [      NP-1:0][       1:0] role_value,
    output logic             [      ND-1:0]             slave_valid,
    output logic             [      ND-1:0][PORT_W-1:0] slave_port,
    output logic             [      ND-1:0]             gm_change,
    output logic                                        slave_event,
    output logic             [DOMAIN_W-1:0]             slave_event_domain,
    output logic                                        slave_event_self,
    output logic                                        refresh_valid,
    output wc_bmca_refresh_t                            refresh,
    output logic                                        init_done,
    output logic                                        evt_valid,
    output cnt_evt_t                                    evt,
    input  logic                                        evt_ready
);

  typedef enum logic [3:0] {
    S_INIT,
    S_IDLE,
    S_RX_ENTRY,
    S_RX_MASTER,
    S_RX_DECIDE,
    S_AGE,
    S_SYNC_AGE,
    S_SELECT,
    S_RECORD,
    S_ROLE_READ,
    S_ROLE_WRITE,
    S_END,
    S_TX_SEQ,
    S_TX_SLAVE,
    S_TX_BODY,
    S_TX_UNDO
  } state_e;

  // Vector RAM
  logic                  ram_en;
  logic                  ram_we;
  logic [VEC_ADDR_W-1:0] ram_addr;
  logic [         255:0] ram_wdata;
  logic [         255:0] ram_rdata;

  wc_ram_sp #(
      .WORDS(VEC_WORDS),
      .WIDTH(256)
  ) u_vectors (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  wc_bmca_entry_t entry;
  assign entry = wc_bmca_entry_t'(ram_rdata);

  // Job state
  state_e                  state;
  logic   [VEC_ADDR_W-1:0] init_addr;
  logic   [  DOMAIN_W-1:0] job_domain;
  logic   [    PORT_W-1:0] job_port;
  logic   [    PORT_W-1:0] sweep;
  logic                    job_signaling;

  // Update queued by the job in progress
  logic                    requeue;

  // A request handed back by the message engine is asked for again, and its
  // sequenceId is taken back first so that the frame keeps it
  logic                    retry_take;
  logic                    undo_pending;
  logic   [    PORT_W-1:0] held_port;
  logic   [  DOMAIN_W-1:0] held_domain;
  logic                    held_signaling;

  assign retry_take  = tx_valid && tx_ready && tx_retry;

  // Roles of an update, handed over in the cycle after its end
  assign role_domain = job_domain;

  // Received Announce, its checks and its comparison
  // Waiver: only the path-trace fields of the body are read here
  /* verilator lint_off UNUSEDSIGNAL */
  wc_body_announce_t body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              rx_is_announce;
  wc_bmca_entry_t    rx_entry;
  wc_cnt_reason_e    rx_reason;
  logic              rx_superior;
  logic              rx_repeated;
  logic              rx_slave;

  assign body = wc_body_announce_t'(rx.body);
  assign rx_is_announce = rx.msg_type == MSG_ANNOUNCE;

  wc_bmca_announce #(
      .CFG     (CFG),
      .rx_msg_t(rx_msg_t)
  ) u_announce (
      .clk        (clk),
      .rst_n      (rst_n),
      .regs       (regs),
      .rx         (rx),
      .entry      (entry),
      .capable    (capable),
      .slave_valid(slave_valid),
      .slave_port (slave_port),
      .domain     (job_domain),
      .port       (job_port),
      .entry_step (state == S_RX_ENTRY),
      .master_step(state == S_RX_MASTER),
      .rx_entry   (rx_entry),
      .rx_reason  (rx_reason),
      .rx_superior(rx_superior),
      .rx_repeated(rx_repeated),
      .rx_slave   (rx_slave)
  );

  // Work selection in the idle state
  logic                pick_age;
  logic                pick_announce;
  logic                pick_signaling;
  logic [DOMAIN_W-1:0] pick_domain;
  logic [  PORT_W-1:0] pick_port;
  logic                pick_update;
  logic [DOMAIN_W-1:0] update_domain;
  logic                pick_sync_age;
  logic [DOMAIN_W-1:0] sync_age_domain;

  logic [DOMAIN_W-1:0] age_domain;
  logic [  PORT_W-1:0] age_port;
  logic                work_idle;

  assign work_idle = state == S_IDLE && !(rx_valid && rx_is_announce) && !undo_pending;

  wc_bmca_work #(
      .CFG(CFG)
  ) u_work (
      .clk            (clk),
      .rst_n          (rst_n),
      .tmr_valid      (tmr_valid),
      .tmr            (tmr),
      .sync_timeout   (sync_timeout),
      .update_request (update_request),
      .external       (external),
      .init_end       (state == S_INIT && init_addr == VEC_ADDR_W'(VEC_WORDS - 1)),
      .idle           (work_idle),
      .evt_free       (!evt_valid),
      .tx_free        (!tx_valid && !undo_pending),
      .tx_room        (tx_room),
      .retry          (retry_take),
      .retry_domain   (held_domain),
      .retry_port     (held_port),
      .retry_signaling(held_signaling),
      .requeue        (requeue),
      .requeue_domain (job_domain),
      .pick_sync_age  (pick_sync_age),
      .sync_age_domain(sync_age_domain),
      .pick_age       (pick_age),
      .age_domain     (age_domain),
      .age_port       (age_port),
      .pick_update    (pick_update),
      .update_domain  (update_domain),
      .pick_signaling (pick_signaling),
      .pick_announce  (pick_announce),
      .pick_domain    (pick_domain),
      .pick_port      (pick_port)
  );

  // Paths that hold off Announces, a domain changing mode included
  logic [ND-1:0] domain_wait;
  assign domain_wait = path_wait | forget;

  // A picked request that no longer applies is dropped without a frame. Both
  // reads are guarded by the port range.
  logic announce_applies;
  logic signaling_applies;
  assign announce_applies = 32'(pick_port) < NP &&
      (port_role[pick_domain][pick_port] == ROLE_MASTER && !domain_wait[pick_domain]);
  assign signaling_applies = 32'(pick_port) < NP && signal_ok[pick_domain][pick_port];

  // Slave of a domain in either mode
  logic [ND-1:0]             has_slave;
  logic [ND-1:0][PORT_W-1:0] slave_of;

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      has_slave[d] = external[d] ? ext_slave_valid[d] : slave_valid[d];
      slave_of[d]  = external[d] ? ext_slave[d] : slave_port[d];
    end
  end

  // Role update of a domain
  logic                 update_start;
  logic          [63:0] gm_identity;
  wc_bmca_info_e        sweep_info;

  assign update_start = state == S_IDLE && !(rx_valid && rx_is_announce) && !undo_pending &&
      !pick_sync_age && !pick_age && pick_update;

  wc_bmca_update #(
      .CFG(CFG)
  ) u_update (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs              (regs),
      .capable           (capable),
      .forget            (forget),
      .entry             (entry),
      .record            (ram_rdata[63:0]),
      .domain            (job_domain),
      .sweep             (sweep),
      .start             (update_start),
      .start_domain      (update_domain),
      .select            (state == S_SELECT),
      .record_read       (state == S_RECORD),
      .role_write        (state == S_ROLE_WRITE),
      .finish            (state == S_END),
      .gm_identity       (gm_identity),
      .sweep_info        (sweep_info),
      .role_commit       (role_commit),
      .role_value        (role_value),
      .slave_valid       (slave_valid),
      .slave_port        (slave_port),
      .gm_change         (gm_change),
      .slave_event       (slave_event),
      .slave_event_domain(slave_event_domain),
      .slave_event_self  (slave_event_self)
  );

  // Outcome of an Announce in the decide state
  logic rx_resources;
  assign rx_resources = !evt_valid && (!restart_valid || !(rx_superior || rx_repeated));

  // Direct outcomes in the idle state: discards and external configuration
  logic idle_rx;
  logic idle_rx_discard;
  logic idle_rx_external;
  assign idle_rx = state == S_IDLE && rx_valid && rx_is_announce && !evt_valid;
  assign idle_rx_discard = idle_rx && rx_reason != RSN_NONE;
  assign idle_rx_external = idle_rx && rx_reason == RSN_NONE && external[rx.domain];

  logic decide_take;
  assign decide_take = state == S_RX_DECIDE && rx_valid && rx_resources;

  always_comb begin
    rx_ready = idle_rx_discard || idle_rx_external || decide_take;
  end

  // RAM access
  logic [DOMAIN_W-1:0] rx_domain;
  logic [  PORT_W-1:0] rx_port;
  assign rx_domain = rx.domain;
  assign rx_port   = rx.port;

  logic [255:0] seq_word;
  logic [ 15:0] seq_value;

  always_comb begin
    seq_value = ram_rdata[16*job_port+:16];
    seq_word = ram_rdata;
    seq_word[16*job_port+:16] = seq_value + ((state == S_TX_UNDO) ? 16'hFFFF : 16'd1);
  end

  logic ext_store;
  assign ext_store = idle_rx_external && ext_slave_valid[rx_domain] &&
      ext_slave[rx_domain] == rx_port;

  always_comb begin
    wc_bmca_entry_t write_entry;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    write_entry = entry;
    unique case (state)
      S_INIT: begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = init_addr;
      end
      S_IDLE: begin
        if (ext_store) begin
          ram_en = 1'b1;
          ram_we = 1'b1;
          ram_addr = vec_addr(rx_domain, 4'(rx_port));
          ram_wdata = rx_entry;
        end else if (rx_valid && rx_is_announce) begin
          ram_en   = !evt_valid && rx_reason == RSN_NONE && !external[rx_domain];
          ram_addr = vec_addr(rx_domain, 4'(rx_port));
        end else if (undo_pending) begin
          ram_en   = 1'b1;
          ram_addr = vec_addr(held_domain, held_signaling ? VEC_SEQ_SIGNALING : VEC_SEQ_ANNOUNCE);
        end else if (pick_sync_age) begin
          ram_en   = slave_valid[sync_age_domain];
          ram_addr = vec_addr(sync_age_domain, 4'(slave_port[sync_age_domain]));
        end else if (pick_age) begin
          ram_en   = !evt_valid;
          ram_addr = vec_addr(age_domain, 4'(age_port));
        end else if (pick_update) begin
          ram_en   = 1'b1;
          ram_addr = vec_addr(update_domain, 4'd0);
        end else if (!tx_valid && (pick_announce && announce_applies)) begin
          ram_en   = 1'b1;
          ram_addr = vec_addr(pick_domain, VEC_SEQ_ANNOUNCE);
        end else if (!tx_valid && (pick_signaling && signaling_applies)) begin
          ram_en   = 1'b1;
          ram_addr = vec_addr(pick_domain, VEC_SEQ_SIGNALING);
        end
      end
      S_RX_ENTRY: begin
        ram_en   = entry.info != INFO_RECEIVED && slave_valid[job_domain];
        ram_addr = vec_addr(job_domain, 4'(slave_port[job_domain]));
      end
      S_RX_DECIDE: begin
        ram_en = decide_take && rx_superior;
        ram_we = 1'b1;
        ram_addr = vec_addr(job_domain, 4'(job_port));
        ram_wdata = rx_entry;
      end
      S_AGE, S_SYNC_AGE: begin
        write_entry.info = INFO_AGED;
        ram_en = entry.info == INFO_RECEIVED && !external[job_domain];
        ram_we = 1'b1;
        ram_addr = vec_addr(job_domain, 4'(job_port));
        ram_wdata = write_entry;
      end
      S_SELECT: begin
        ram_en = 1'b1;
        ram_addr = (32'(sweep) < NP) ? vec_addr(job_domain, 4'(sweep)) :
            vec_addr(job_domain, VEC_GM_RECORD);
      end
      S_RECORD: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = vec_addr(job_domain, VEC_GM_RECORD);
        ram_wdata = 256'(gm_identity);
      end
      S_ROLE_READ: begin
        ram_en   = 1'b1;
        ram_addr = vec_addr(job_domain, 4'(sweep));
      end
      S_ROLE_WRITE: begin
        write_entry.info = sweep_info;
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = vec_addr(job_domain, 4'(sweep));
        ram_wdata = write_entry;
      end
      S_TX_SEQ: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = vec_addr(job_domain, job_signaling ? VEC_SEQ_SIGNALING : VEC_SEQ_ANNOUNCE);
        ram_wdata = seq_word;
      end
      S_TX_SLAVE: begin
        ram_en   = 1'b1;
        ram_addr = vec_addr(job_domain, 4'(slave_of[job_domain]));
      end
      S_TX_UNDO: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = vec_addr(job_domain, job_signaling ? VEC_SEQ_SIGNALING : VEC_SEQ_ANNOUNCE);
        ram_wdata = seq_word;
      end
      default: ;
    endcase
  end

  // Request to the message engine
  logic tx_start;
  logic tx_start_complete;
  logic tx_take_slave;
  logic tx_drop;

  assign tx_start = state == S_TX_SEQ;
  assign tx_start_complete = job_signaling || !has_slave[job_domain];
  assign tx_take_slave = state == S_TX_BODY;

  // The slave port can change while an Announce is prepared. If the path then
  // waits, the request is not raised and its sequenceId is taken back.
  assign tx_drop = !job_signaling && domain_wait[job_domain] &&
      ((tx_start && tx_start_complete) || tx_take_slave);

  wc_bmca_request #(
      .tx_req_t(tx_req_t)
  ) u_request (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs          (regs),
      .start         (tx_start),
      .start_complete(tx_start_complete && !tx_drop),
      .port          (job_port),
      .domain        (job_domain),
      .signaling     (job_signaling),
      .sequence_id   (seq_value),
      .take_slave    (tx_take_slave && !tx_drop),
      .slave_entry   (entry),
      .tx_valid      (tx_valid),
      .tx            (tx),
      .tx_ready      (tx_ready),
      .held_port     (held_port),
      .held_domain   (held_domain),
      .held_signaling(held_signaling)
  );

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_INIT;
      init_addr <= '0;
      init_done <= 1'b0;
      job_domain <= '0;
      job_port <= '0;
      job_signaling <= 1'b0;
      sweep <= '0;
      refresh_valid <= 1'b0;
      refresh <= '0;
      restart_valid <= 1'b0;
      restart <= '0;
      evt_valid <= 1'b0;
      evt <= '0;
      undo_pending <= 1'b0;
    end else begin
      refresh_valid <= 1'b0;
      if (restart_valid && restart_ready) restart_valid <= 1'b0;
      if (evt_valid && evt_ready) evt_valid <= 1'b0;
      if (retry_take || tx_drop) undo_pending <= 1'b1;

      unique case (state)
        S_INIT: begin
          init_addr <= init_addr + 1'b1;
          if (init_addr == VEC_ADDR_W'(VEC_WORDS - 1)) begin
            state <= S_IDLE;
            init_done <= 1'b1;
          end
        end

        S_IDLE: begin
          if (idle_rx_discard || idle_rx_external) begin
            evt_valid <= idle_rx_discard;
            evt.port <= rx_port;
            evt.msg_type <= MSG_ANNOUNCE;
            evt.kind <= CNT_DISCARD;
            evt.reason <= rx_reason;
            if (ext_store) begin
              refresh_valid <= 1'b1;
              refresh <= '{
                  domain: rx_domain,
                  port: rx_port,
                  entries: body.path_entries,
                  overflow: body.path_overflow
              };
            end
          end else if (ram_en && rx_valid && rx_is_announce) begin
            state <= S_RX_ENTRY;
            job_domain <= rx_domain;
            job_port <= rx_port;
          end else if (!(rx_valid && rx_is_announce) && undo_pending) begin
            state <= S_TX_UNDO;
            job_domain <= held_domain;
            job_port <= held_port;
            job_signaling <= held_signaling;
          end else if (!(rx_valid && rx_is_announce) && pick_sync_age) begin
            job_domain <= sync_age_domain;
            job_port   <= slave_port[sync_age_domain];
            if (slave_valid[sync_age_domain]) state <= S_SYNC_AGE;
          end else if (!(rx_valid && rx_is_announce) && pick_age) begin
            job_domain <= age_domain;
            job_port   <= age_port;
            if (!evt_valid) state <= S_AGE;
          end else if (update_start) begin
            state <= S_SELECT;
            job_domain <= update_domain;
            sweep <= PORT_W'(1);
          end else if (!(rx_valid && rx_is_announce) && !tx_valid &&
                       (pick_announce || pick_signaling)) begin
            job_domain <= pick_domain;
            job_port <= pick_port;
            job_signaling <= pick_signaling;
            if (pick_signaling ? signaling_applies : announce_applies) state <= S_TX_SEQ;
          end
        end

        S_RX_ENTRY: begin
          if (entry.info != INFO_RECEIVED && slave_valid[job_domain]) state <= S_RX_MASTER;
          else state <= S_RX_DECIDE;
          if (!rx_valid) state <= S_IDLE;
        end

        S_RX_MASTER: state <= rx_valid ? S_RX_DECIDE : S_IDLE;

        S_RX_DECIDE: begin
          if (!rx_valid) begin
            state <= S_IDLE;
          end else if (rx_resources) begin
            state <= S_IDLE;
            if (rx_superior || rx_repeated) begin
              restart_valid  <= 1'b1;
              restart.kind   <= TMR_ANNOUNCE_RX_TIMEOUT;
              restart.port   <= job_port;
              restart.domain <= job_domain;
              restart.stop   <= 1'b0;
              if (rx_slave) begin
                refresh_valid <= 1'b1;
                refresh <= '{
                    domain: job_domain,
                    port: job_port,
                    entries: body.path_entries,
                    overflow: body.path_overflow
                };
              end
            end
          end
        end

        S_AGE: begin
          state <= S_IDLE;
          if (entry.info == INFO_RECEIVED && !external[job_domain]) begin
            evt_valid <= 1'b1;
            evt.port <= job_port;
            evt.msg_type <= MSG_ANNOUNCE;
            evt.kind <= CNT_DISCARD;
            evt.reason <= RSN_ANNOUNCE_TIMEOUT;
          end
        end

        S_SYNC_AGE: state <= S_IDLE;

        S_SELECT: begin
          if (32'(sweep) == NP) begin
            state <= S_RECORD;
          end else begin
            sweep <= sweep + 1'b1;
          end
        end

        S_RECORD: begin
          state <= S_ROLE_READ;
          sweep <= '0;
        end

        S_ROLE_READ: state <= S_ROLE_WRITE;

        S_ROLE_WRITE: begin
          if (32'(sweep) == NP - 1) begin
            state <= S_END;
          end else begin
            sweep <= sweep + 1'b1;
            state <= S_ROLE_READ;
          end
        end

        S_END: state <= S_IDLE;

        S_TX_SEQ: state <= tx_start_complete ? S_IDLE : S_TX_SLAVE;

        S_TX_SLAVE: state <= S_TX_BODY;

        S_TX_BODY: state <= S_IDLE;

        S_TX_UNDO: begin
          state <= S_IDLE;
          undo_pending <= 1'b0;
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // Information that ages or improves queues an update
  assign requeue = ((state == S_AGE || state == S_SYNC_AGE) && entry.info == INFO_RECEIVED &&
                    !external[job_domain]) || (decide_take && rx_superior);

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_pick_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_announce || pick_signaling |-> 32'(pick_port) < NP);
  a_restart_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_valid && !restart_ready |=> restart_valid && $stable(
      restart
  ));
  a_evt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));
  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ready |-> rx_valid && rx_is_announce);
  a_dropped_not_raised :
  assert property (@(posedge clk) disable iff (!rst_n) tx_drop |=> !tx_valid && undo_pending);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
