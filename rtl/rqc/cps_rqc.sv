// Requester completion and recovery.
// Responses, scheduler completions, timer checks and held error NAKs enter
// through the intake and each goes to one of two lanes, which lock the QP on
// their own context client. A shared stage decides the outcome and retires
// WQEs through the scheduler, and the lane writes the context back and posts
// the error, counts and buffer free. Send CQEs leave from a queue after the
// unlock. READ response payload goes to host memory through the responder's
// placement module. The timer wheel turns the tick that the scheduler sees.
module cps_rqc
  import cps_pkg::*;
  import cps_rqc_pkg::*;
  import cps_rsp_pkg::place_job_t;
#(
    parameter int unsigned CTX_ENTRIES = 256
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // Only the tick and the lead are used here
    input cfg_t dbc_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Receive parser
    input  logic                          rxp_rqc_desc_valid_i,
    output logic                          rxp_rqc_desc_ready_o,
    input  rx_desc_t                      rxp_rqc_desc_i,
    output logic                          rqc_rxp_free_valid_o,
    output logic          [RxPktIdxW-1:0] rqc_rxp_free_pkt_o,
    output logic                          rqc_rxp_rd_valid_o,
    input  logic                          rqc_rxp_rd_ready_i,
    input  logic          [    DataW-1:0] rxp_rqc_rd_data_i,
    output rxbuf_rd_req_t                 rqc_rxp_rd_o,

    // Context clients, one per lane
    output logic     rqc_ctx_req_valid_o,
    input  logic     rqc_ctx_req_ready_i,
    output ctx_req_t rqc_ctx_req_o,
    input  logic     ctx_rqc_rsp_valid_i,
    input  ctx_rsp_t ctx_rqc_rsp_i,
    output logic     rqc_ctx_lane1_req_valid_o,
    input  logic     rqc_ctx_lane1_req_ready_i,
    output ctx_req_t rqc_ctx_lane1_req_o,
    input  logic     ctx_rqc_lane1_rsp_valid_i,
    input  ctx_rsp_t ctx_rqc_lane1_rsp_i,

    // Scheduler
    output logic                           rqc_sch_retire_valid_o,
    input  logic                           rqc_sch_retire_ready_i,
    output sch_retire_req_t                rqc_sch_retire_o,
    input  logic                           sch_rqc_rec_valid_i,
    output logic                           sch_rqc_rec_ready_o,
    input  sch_retire_rec_t                sch_rqc_rec_i,
    input  sch_retire_stop_t               sch_rqc_stop_i,
    input  logic                           sch_rqc_cpl_valid_i,
    output logic                           sch_rqc_cpl_ready_o,
    input  sch_cpl_req_t                   sch_rqc_cpl_i,
    output logic             [ActIdxW-1:0] rqc_sch_psn_idx_o,
    input  logic             [   PsnW-1:0] sch_rqc_next_psn_i,
    input  logic                           sch_rqc_retx_i,
    input  logic             [   PsnW-1:0] sch_rqc_retx_end_i,
    input  logic                           sch_rqc_resume_i,
    output logic                           rqc_epoch_note_valid_o,
    output epoch_note_t                    rqc_epoch_note_o,
    input  logic                           sch_rqc_park_valid_i,
    input  logic             [ActIdxW-1:0] sch_rqc_park_idx_i,
    input  logic                           sch_rqc_nak_valid_i,
    input  logic             [ActIdxW-1:0] sch_rqc_nak_idx_i,
    input  logic             [   QpnW-1:0] sch_rqc_nak_qpn_i,
    output logic                           rqc_sch_wake_valid_o,
    output logic             [   QpnW-1:0] rqc_sch_wake_qpn_o,
    output logic                           rqc_sch_wake_held_o,
    output logic             [ActIdxW-1:0] rqc_sch_wake_idx_o,
    input  logic                           sch_rqc_sent_valid_i,
    input  sch_sent_note_t                 sch_rqc_sent_i,
    output logic             [  TimeW-1:0] rqc_sch_tick_o,

    // Packet builder
    input  logic          txb_rqc_err_valid_i,
    output logic          txb_rqc_err_ready_o,
    input  txb_host_err_t txb_rqc_err_i,

    // Completions and errors
    output logic                           rqc_cqe_req_valid_o,
    input  logic                           rqc_cqe_req_ready_i,
    output cqe_req_t                       rqc_cqe_req_o,
    output logic        [RqcCqeCountW-1:0] rqc_cqe_queued_o,
    output logic                           rqc_dbc_err_valid_o,
    input  logic                           rqc_dbc_err_ready_i,
    output qp_err_req_t                    rqc_dbc_err_o,

    // Translation of the local buffer, and its host writes
    output logic                          rqc_mtt_req_valid_o,
    input  logic                          rqc_mtt_req_ready_i,
    output mtt_req_t                      rqc_mtt_req_o,
    input  logic                          mtt_rqc_rsp_valid_i,
    output logic                          mtt_rqc_rsp_ready_o,
    input  mtt_rsp_t                      mtt_rqc_rsp_i,
    output logic                          rqc_mtt_keep_o,
    output logic                          rqc_mtt_used_o,
    output logic                          rqc_dma_wr_req_valid_o,
    input  logic                          rqc_dma_wr_req_ready_i,
    output dma_wr_req_t                   rqc_dma_wr_req_o,
    output logic                          rqc_dma_wr_beat_valid_o,
    input  logic                          rqc_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  rqc_dma_wr_beat_o,
    input  logic                          dma_rqc_wr_done_i,
    input  logic                          dma_rqc_wr_done_error_i,
    input  logic         [DmaCookieW-1:0] dma_rqc_wr_done_cookie_i,

    output logic [NumCounters-1:0] rqc_cnt_inc_o
);

  localparam int unsigned ActEntries = CTX_ENTRIES / 4;

  // ---------------------------------------------------------------------------
  // Timer wheel
  // ---------------------------------------------------------------------------
  logic       [     TimeW-1:0] tick;
  logic       [     TimeW-1:0] horizon;
  logic                        wheel_cmd_valid;
  wheel_cmd_t                  wheel_cmd;
  logic                        check_valid;
  logic                        check_ready;
  rqc_ev_t                     check_ev;
  logic       [ActEntries-1:0] check_withdrawn;
  logic                        exec_withdrawn;

  cps_rqc_wheel #(
      .ActEntries(ActEntries)
  ) u_wheel (
      .clk                 (clk),
      .rst_n               (rst_n),
      .timer_tick_i        (dbc_cfg_i.timer_tick),
      .recovery_lead_i     (dbc_cfg_i.recovery_lead),
      .sch_rqc_sent_valid_i(sch_rqc_sent_valid_i),
      .sch_rqc_sent_i      (sch_rqc_sent_i),
      .cmd_valid_i         (wheel_cmd_valid),
      .cmd_i               (wheel_cmd),
      .sch_rqc_park_valid_i(sch_rqc_park_valid_i),
      .sch_rqc_park_idx_i  (sch_rqc_park_idx_i),
      .sch_rqc_nak_valid_i (sch_rqc_nak_valid_i),
      .sch_rqc_nak_idx_i   (sch_rqc_nak_idx_i),
      .sch_rqc_nak_qpn_i   (sch_rqc_nak_qpn_i),
      .tick_o              (tick),
      .horizon_o           (horizon),
      .check_valid_o       (check_valid),
      .check_ready_i       (check_ready),
      .check_o             (check_ev),
      .withdrawn_o         (check_withdrawn)
  );

  // The decision's PSN index is the QP's entry, so it also picks the check's bit
  assign exec_withdrawn = check_withdrawn[$clog2(ActEntries)'(rqc_sch_psn_idx_o)];

  // Entries whose last walked event rewound onto an unanswered READ or atomic
  // at una_psn, until they send again. A new QP's first packet clears it too.
  logic [ActEntries-1:0] landed_q;
  logic                  landed_upd;
  logic                  landed;
  logic                  exec_landed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else begin
      if (sch_rqc_sent_valid_i) begin
        landed_q[$clog2(ActEntries)'(sch_rqc_sent_i.act_idx)] <= 1'b0;
      end
      if (landed_upd) begin
        landed_q[$clog2(ActEntries)'(rqc_sch_psn_idx_o)] <= landed;
      end
    end
  end

  assign exec_landed = landed_q[$clog2(ActEntries)'(rqc_sch_psn_idx_o)];

  assign rqc_sch_tick_o = tick;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  logic    [Lanes-1:0]           lane_idle;
  logic    [Lanes-1:0]           lane_open;
  logic    [Lanes-1:0]           lane_linger;
  logic    [Lanes-1:0]           lane_chain;
  logic    [Lanes-1:0]           lane_chain_avail;
  logic    [Lanes-1:0][QpnW-1:0] lane_qpn;
  logic    [Lanes-1:0]           lane_take;
  rqc_ev_t                       intake_ev;
  logic                          cqe_room;

  cps_rqc_intake u_intake (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rxp_rqc_desc_valid_i(rxp_rqc_desc_valid_i),
      .rxp_rqc_desc_ready_o(rxp_rqc_desc_ready_o),
      .rxp_rqc_desc_i      (rxp_rqc_desc_i),
      .sch_rqc_cpl_valid_i (sch_rqc_cpl_valid_i),
      .sch_rqc_cpl_ready_o (sch_rqc_cpl_ready_o),
      .sch_rqc_cpl_i       (sch_rqc_cpl_i),
      .wheel_check_valid_i (check_valid),
      .wheel_check_ready_o (check_ready),
      .wheel_check_i       (check_ev),
      .txb_rqc_err_valid_i (txb_rqc_err_valid_i),
      .txb_rqc_err_ready_o (txb_rqc_err_ready_o),
      .txb_rqc_err_i       (txb_rqc_err_i),
      .room_i              (cqe_room),
      .lane_idle_i         (lane_idle),
      .lane_qpn_i          (lane_qpn),
      .lane_chain_i        (lane_chain),
      .lane_chain_avail_o  (lane_chain_avail),
      .lane_take_o         (lane_take),
      .ev_o                (intake_ev)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic         [   Lanes-1:0] lane_ctx_req_valid;
  logic         [   Lanes-1:0] lane_ctx_req_ready;
  ctx_req_t     [   Lanes-1:0] lane_ctx_req;
  logic         [   Lanes-1:0] lane_ctx_rsp_valid;
  ctx_rsp_t     [   Lanes-1:0] lane_ctx_rsp;
  logic         [   Lanes-1:0] lane_exec_req;
  logic         [   Lanes-1:0] lane_exec_grant;
  rqc_ev_t      [   Lanes-1:0] lane_ev;
  qpc_common_t  [   Lanes-1:0] lane_common;
  qpc_req_t     [   Lanes-1:0] lane_bank;
  logic         [   Lanes-1:0] lane_post_req;
  logic         [   Lanes-1:0] lane_post_grant;
  lane_done_t   [   Lanes-1:0] lane_post;

  logic                        dec_upd;
  qpc_req_t                    dec_bank;
  logic         [  EpochW-1:0] dec_epoch;
  logic                        sq_ci_upd;
  logic         [RingIdxW-1:0] sq_ci;
  logic                        exec_done;
  lane_done_t                  exec_result;
  logic                        exec_hold;
  hold_note_t                  exec_note;
  logic         [   Lanes-1:0] lane_hold;
  hold_note_t   [   Lanes-1:0] lane_note;
  logic                        settled;
  logic                        atomic_idle;

  logic                        place_valid;
  logic                        place_ready;
  place_job_t                  place_job;
  logic                        atomic_req_valid;
  dma_wr_req_t                 atomic_req;
  logic                        atomic_beat_valid;
  dma_wr_beat_t                atomic_beat;
  logic                        wr_settled;
  logic                        wr_failed;
  logic         [    QpnW-1:0] wr_failed_qpn;
  logic                        cqe_push_valid;
  logic                        cqe_push_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // A send CQE fills only the fields the queue keeps
  cqe_req_t                    cqe_push;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        wr_failed_clear;
  logic                        wr_atomic_clear;
  logic                        atomic_fail_q;

  assign rqc_ctx_req_valid_o       = lane_ctx_req_valid[0];
  assign rqc_ctx_req_o             = lane_ctx_req[0];
  assign rqc_ctx_lane1_req_valid_o = lane_ctx_req_valid[1];
  assign rqc_ctx_lane1_req_o       = lane_ctx_req[1];
  assign lane_ctx_req_ready        = {rqc_ctx_lane1_req_ready_i, rqc_ctx_req_ready_i};
  assign lane_ctx_rsp_valid        = {ctx_rqc_lane1_rsp_valid_i, ctx_rqc_rsp_valid_i};
  assign lane_ctx_rsp              = {ctx_rqc_lane1_rsp_i, ctx_rqc_rsp_i};

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    cps_rqc_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .take_i         (lane_take[lane]),
        .ev_i           (intake_ev),
        .chain_avail_i  (lane_chain_avail[lane]),
        .idle_o         (lane_idle[lane]),
        .open_o         (lane_open[lane]),
        .linger_o       (lane_linger[lane]),
        .qpn_o          (lane_qpn[lane]),
        .ctx_req_valid_o(lane_ctx_req_valid[lane]),
        .ctx_req_ready_i(lane_ctx_req_ready[lane]),
        .ctx_req_o      (lane_ctx_req[lane]),
        .ctx_rsp_valid_i(lane_ctx_rsp_valid[lane]),
        .ctx_rsp_i      (lane_ctx_rsp[lane]),
        .exec_req_o     (lane_exec_req[lane]),
        .exec_grant_i   (lane_exec_grant[lane]),
        .ev_o           (lane_ev[lane]),
        .common_o       (lane_common[lane]),
        .req_bank_o     (lane_bank[lane]),
        .dec_upd_i      (dec_upd),
        .dec_req_bank_i (dec_bank),
        .dec_epoch_i    (dec_epoch),
        .sq_ci_upd_i    (sq_ci_upd),
        .sq_ci_i        (sq_ci),
        .exec_done_i    (exec_done),
        .exec_result_i  (exec_result),
        .exec_hold_i    (exec_hold),
        .exec_note_i    (exec_note),
        .settled_i      (settled),
        .hold_o         (lane_hold[lane]),
        .note_o         (lane_note[lane]),
        .post_req_o     (lane_post_req[lane]),
        .post_grant_i   (lane_post_grant[lane]),
        .post_o         (lane_post[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Decision and retirement
  // ---------------------------------------------------------------------------
  cps_rqc_exec u_exec (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lane_req_i            (lane_exec_req),
      .lane_ev_i             (lane_ev),
      .lane_common_i         (lane_common),
      .lane_req_bank_i       (lane_bank),
      .lane_hold_i           (lane_hold),
      .lane_note_i           (lane_note),
      .lane_done_i           (lane_post),
      .lane_grant_o          (lane_exec_grant),
      .dec_upd_o             (dec_upd),
      .dec_req_bank_o        (dec_bank),
      .dec_epoch_o           (dec_epoch),
      .sq_ci_upd_o           (sq_ci_upd),
      .sq_ci_o               (sq_ci),
      .done_o                (exec_done),
      .result_o              (exec_result),
      .hold_o                (exec_hold),
      .note_o                (exec_note),
      .tick_i                (tick),
      .horizon_i             (horizon),
      .check_withdrawn_i     (exec_withdrawn),
      .landed_i              (exec_landed),
      .landed_upd_o          (landed_upd),
      .landed_o              (landed),
      .wheel_cmd_valid_o     (wheel_cmd_valid),
      .wheel_cmd_o           (wheel_cmd),
      .rqc_sch_retire_valid_o(rqc_sch_retire_valid_o),
      .rqc_sch_retire_ready_i(rqc_sch_retire_ready_i),
      .rqc_sch_retire_o      (rqc_sch_retire_o),
      .sch_rqc_rec_valid_i   (sch_rqc_rec_valid_i),
      .sch_rqc_rec_ready_o   (sch_rqc_rec_ready_o),
      .sch_rqc_rec_i         (sch_rqc_rec_i),
      .sch_rqc_stop_i        (sch_rqc_stop_i),
      .rqc_sch_psn_idx_o     (rqc_sch_psn_idx_o),
      .sch_rqc_next_psn_i    (sch_rqc_next_psn_i),
      .sch_rqc_retx_i        (sch_rqc_retx_i),
      .sch_rqc_retx_end_i    (sch_rqc_retx_end_i),
      .sch_rqc_resume_i      (sch_rqc_resume_i),
      .rqc_epoch_note_valid_o(rqc_epoch_note_valid_o),
      .rqc_epoch_note_o      (rqc_epoch_note_o),
      .rqc_sch_wake_valid_o  (rqc_sch_wake_valid_o),
      .rqc_sch_wake_qpn_o    (rqc_sch_wake_qpn_o),
      .rqc_sch_wake_held_o   (rqc_sch_wake_held_o),
      .rqc_sch_wake_idx_o    (rqc_sch_wake_idx_o),
      .cqe_push_valid_o      (cqe_push_valid),
      .cqe_push_ready_i      (cqe_push_ready),
      .cqe_push_o            (cqe_push),
      .mtt_req_valid_o       (rqc_mtt_req_valid_o),
      .mtt_req_ready_i       (rqc_mtt_req_ready_i),
      .mtt_req_o             (rqc_mtt_req_o),
      .mtt_rsp_valid_i       (mtt_rqc_rsp_valid_i),
      .mtt_rsp_ready_o       (mtt_rqc_rsp_ready_o),
      .mtt_rsp_i             (mtt_rqc_rsp_i),
      .mtt_keep_o            (rqc_mtt_keep_o),
      .place_valid_o         (place_valid),
      .place_ready_i         (place_ready),
      .place_job_o           (place_job),
      .atomic_req_valid_o    (atomic_req_valid),
      .atomic_req_ready_i    (rqc_dma_wr_req_ready_i),
      .atomic_req_o          (atomic_req),
      .atomic_beat_valid_o   (atomic_beat_valid),
      .atomic_beat_ready_i   (rqc_dma_wr_beat_ready_i),
      .atomic_beat_o         (atomic_beat),
      .atomic_idle_o         (atomic_idle),
      .wr_failed_i           (wr_failed),
      .wr_failed_qpn_i       (wr_failed_qpn),
      .wr_atomic_failed_i    (atomic_fail_q),
      .wr_failed_clear_o     (wr_failed_clear),
      .wr_atomic_clear_o     (wr_atomic_clear)
  );

  // ---------------------------------------------------------------------------
  // Send CQEs
  // ---------------------------------------------------------------------------
  // CQEs wait here and go to the completion unit after the unlock, because a
  // lane that waited for that unit with its lock held could close a loop
  // through the command unit. An event goes to a lane only while the queue has
  // room for every CQE it can retire, beside what the other lane has reserved,
  // so the decision stage never waits for the queue either.
  localparam int unsigned EventCqes = SentWqeLimit;
  localparam int unsigned ReserveW = $clog2(EventCqes + 1);

  typedef struct packed {
    logic [CqnW-1:0]     cqn;
    logic [QpnW-1:0]     qpn;
    logic [RingIdxW-1:0] wqe_idx;
    logic [2:0]          opcode;
    logic [3:0]          status;
    logic [MsgLenW-1:0]  byte_len;
  } send_cqe_t;

  logic      [       Lanes-1:0][ReserveW-1:0] reserve_q;
  logic      [       Lanes-1:0][ReserveW-1:0] reserve_d;
  logic                                       cqe_pushed;
  logic                                       cqe_popped;
  send_cqe_t                                  cqe_in;
  send_cqe_t                                  cqe_out;
  logic      [RqcCqeCountW-1:0]               cqe_count;
  logic      [RqcCqeCountW-1:0]               cqe_count_d;
  logic                                       cqe_room_q;

  assign cqe_pushed  = cqe_push_valid & cqe_push_ready;
  assign cqe_popped  = rqc_cqe_req_valid_o & rqc_cqe_req_ready_i;
  assign cqe_count_d = cqe_count + RqcCqeCountW'(cqe_pushed) - RqcCqeCountW'(cqe_popped);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      reserve_d[lane] = reserve_q[lane];
      if (lane_take[lane]) begin
        reserve_d[lane] = ReserveW'(EventCqes);
      end else if (!lane_open[lane]) begin
        reserve_d[lane] = '0;
      end else if (cqe_pushed && lane_exec_grant[lane] && reserve_q[lane] != '0) begin
        reserve_d[lane] = reserve_q[lane] - 1'b1;
      end
    end
  end

  // The room flag is judged from the next count and reservations, so that the
  // intake's dispatch and the lock it offers start from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q  <= '0;
      cqe_room_q <= 1'b1;
    end else begin
      reserve_q <= reserve_d;
      cqe_room_q <= (32'(cqe_count_d) + 32'(reserve_d[0]) + 32'(reserve_d[1]) + EventCqes) <=
          RqcCqeSlots;
    end
  end

  assign cqe_room = cqe_room_q;

  always_comb begin
    cqe_in          = '0;
    cqe_in.cqn      = cqe_push.cqn;
    cqe_in.qpn      = cqe_push.qpn;
    cqe_in.wqe_idx  = cqe_push.wqe_idx;
    cqe_in.opcode   = cqe_push.opcode[2:0];
    cqe_in.status   = cqe_push.status[3:0];
    cqe_in.byte_len = cqe_push.byte_len;
  end

  cps_fifo #(
      .Width($bits(send_cqe_t)),
      .Depth(RqcCqeSlots)
  ) u_cqe_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(cqe_push_valid),
      .push_ready_o(cqe_push_ready),
      .push_data_i (cqe_in),
      .pop_valid_o (rqc_cqe_req_valid_o),
      .pop_ready_i (rqc_cqe_req_ready_i),
      .pop_data_o  (cqe_out),
      .count_o     (cqe_count)
  );

  always_comb begin
    rqc_cqe_req_o          = '0;
    rqc_cqe_req_o.cqn      = cqe_out.cqn;
    rqc_cqe_req_o.qpn      = cqe_out.qpn;
    rqc_cqe_req_o.wqe_idx  = cqe_out.wqe_idx;
    rqc_cqe_req_o.opcode   = cqe_op_e'(8'(cqe_out.opcode));
    rqc_cqe_req_o.status   = cqe_status_e'(8'(cqe_out.status));
    rqc_cqe_req_o.byte_len = cqe_out.byte_len;
  end

  assign rqc_cqe_queued_o = cqe_count;

  // ---------------------------------------------------------------------------
  // READ response placement
  // ---------------------------------------------------------------------------
  // The atomic write waits for the placement to be idle, and no job starts
  // while it waits, so the two never hold the DMA port together.
  logic                         place_free_valid;
  logic         [RxPktIdxW-1:0] place_free_pkt;
  logic                         place_wr_req_valid;
  dma_wr_req_t                  place_wr_req;
  logic                         place_wr_beat_valid;
  dma_wr_beat_t                 place_wr_beat;
  logic                         place_mtt_used;

  logic                         place_fail_valid;
  logic                         place_fail_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // every failure is a failed write, only its QPN matters
  qp_err_req_t                  place_fail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         place_done;
  logic                         place_fail_pending;

  /* verilator lint_off PINCONNECTEMPTY */
  // Jobs carry no CQE, error or invalidation, only their QPN. A failed write
  // comes back from the error queue with that QPN.
  cps_rsp_place #(
      .Receive(1'b0)
  ) u_place (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_valid_i             (place_valid),
      .job_ready_o             (place_ready),
      .job_i                   (place_job),
      .rsp_rxp_rd_valid_o      (rqc_rxp_rd_valid_o),
      .rsp_rxp_rd_ready_i      (rqc_rxp_rd_ready_i),
      .rsp_rxp_rd_o            (rqc_rxp_rd_o),
      .rxp_rsp_rd_data_i       (rxp_rqc_rd_data_i),
      .rsp_rxp_free_valid_o    (place_free_valid),
      .rsp_rxp_free_pkt_o      (place_free_pkt),
      .rsp_dma_wr_req_valid_o  (place_wr_req_valid),
      .rsp_dma_wr_req_ready_i  (rqc_dma_wr_req_ready_i),
      .rsp_dma_wr_req_o        (place_wr_req),
      .rsp_dma_wr_beat_valid_o (place_wr_beat_valid),
      .rsp_dma_wr_beat_ready_i (rqc_dma_wr_beat_ready_i),
      .rsp_dma_wr_beat_o       (place_wr_beat),
      .dma_rsp_wr_done_i       (place_done),
      .dma_rsp_wr_done_error_i (dma_rqc_wr_done_error_i),
      .dma_rsp_wr_done_cookie_i(dma_rqc_wr_done_cookie_i),
      .note_valid_i            (1'b0),
      .note_qpn_i              ('0),
      .cqe_valid_o             (),
      .cqe_ready_i             (1'b1),
      .cqe_o                   (),
      .err_valid_o             (place_fail_valid),
      .err_ready_i             (place_fail_ready),
      .err_o                   (place_fail),
      .job_done_o              (),
      .cqe_count_o             (),
      .side_taken_o            (),
      .ordered_i               (1'b0),
      .rsp_cqe_failed_o        (),
      .fail_pending_o          (place_fail_pending),
      .rsp_mtt_used_o          (place_mtt_used),
      .mtt_rsp_inv_rsp_valid_i (1'b0),
      .mtt_rsp_inv_rsp_i       ('0),
      .inv_taken_o             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The cookie's top bit tells the atomic's write from the placement's
  localparam int unsigned AtomicCookieBit = DmaCookieW - 1;

  always_comb begin
    rqc_dma_wr_req_o = place_wr_req;
    rqc_dma_wr_req_o.cookie[AtomicCookieBit] = 1'b0;
    if (atomic_req_valid) begin
      rqc_dma_wr_req_o = atomic_req;
      rqc_dma_wr_req_o.cookie[AtomicCookieBit] = 1'b1;
    end
  end

  // Placement and the atomic write never offer a request together
  assign rqc_mtt_used_o          = place_mtt_used | (atomic_req_valid & rqc_dma_wr_req_ready_i);

  assign rqc_dma_wr_req_valid_o  = place_wr_req_valid | atomic_req_valid;
  assign rqc_dma_wr_beat_valid_o = place_wr_beat_valid | atomic_beat_valid;
  assign rqc_dma_wr_beat_o       = atomic_beat_valid ? atomic_beat : place_wr_beat;
  assign place_done              = dma_rqc_wr_done_i & ~dma_rqc_wr_done_cookie_i[AtomicCookieBit];

  // ---------------------------------------------------------------------------
  // Write answers
  // ---------------------------------------------------------------------------
  // A lane retires a READ or atomic only once every write handed to the DMA
  // is answered. A failed placement write passes through
  // the placement's error queue before it reaches fail_valid_q, so the writes
  // are settled only once placement has no failure on the way, or once a
  // failure is already held: a second one of the same job waits behind it and
  // changes nothing.
  localparam int unsigned WritesOpenW = 6;

  logic [WritesOpenW-1:0] writes_open_q;
  logic                   wr_issue;
  logic                   fail_valid_q;
  logic [       QpnW-1:0] fail_qpn_q;

  assign wr_issue = rqc_dma_wr_req_valid_o & rqc_dma_wr_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open_q <= '0;
    end else begin
      writes_open_q <= writes_open_q + WritesOpenW'(wr_issue) - WritesOpenW'(dma_rqc_wr_done_i);
    end
  end

  // One placement failure is kept at a time, and the queue holds the next
  assign place_fail_ready = ~fail_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid_q  <= 1'b0;
      fail_qpn_q    <= '0;
      atomic_fail_q <= 1'b0;
    end else begin
      if (place_fail_valid && place_fail_ready) begin
        fail_valid_q <= 1'b1;
        fail_qpn_q   <= place_fail.qpn;
      end else if (wr_failed_clear) begin
        fail_valid_q <= 1'b0;
      end
      if (dma_rqc_wr_done_i && dma_rqc_wr_done_error_i &&
          dma_rqc_wr_done_cookie_i[AtomicCookieBit]) begin
        atomic_fail_q <= 1'b1;
      end else if (wr_atomic_clear) begin
        atomic_fail_q <= 1'b0;
      end
    end
  end

  assign wr_settled = (writes_open_q == '0) & (~place_fail_pending | fail_valid_q) & ~wr_issue;

  // Registered for the waiting lane, so that the stage's grant and the
  // scheduler's PSN index stay off the DMA's ready. No write can start while
  // a lane waits, so the flag is still true a cycle later.
  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= wr_settled & place_ready & atomic_idle;
    end
  end

  assign settled       = settled_q;
  assign wr_failed     = fail_valid_q;
  assign wr_failed_qpn = fail_qpn_q;

  // ---------------------------------------------------------------------------
  // Post: errors after the unlock, buffer frees and counts
  // ---------------------------------------------------------------------------
  logic                          err_valid_q;
  qp_err_req_t                   err_q;
  logic                          free_valid_q;
  logic        [  RxPktIdxW-1:0] free_pkt_q;
  logic        [NumCounters-1:0] cnt_q;
  logic                          err_free;
  logic        [      Lanes-1:0] post_ok;

  assign err_free = ~err_valid_q | rqc_dbc_err_ready_i;

  // A buffer free of the post waits while the placement frees a packet
  logic free_wait;

  assign free_wait = free_valid_q & place_free_valid;

  always_comb begin
    post_ok         = lane_post_req & ~({Lanes{~err_free}} &{lane_post[1].err, lane_post[0].err}) &
        {Lanes{~free_wait}};
    lane_post_grant = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (post_ok[lane]) begin
        lane_post_grant       = '0;
        lane_post_grant[lane] = 1'b1;
      end
    end
  end

  // A lingering lane takes its QP's next event with its post
  assign lane_chain = lane_linger & lane_post_grant;

  logic       post_fire;
  /* verilator lint_off UNUSEDSIGNAL */ // Only the outcome, the QPN and the buffer slot matter here
  lane_done_t post_sel;
  rqc_ev_t    post_ev;
  /* verilator lint_on UNUSEDSIGNAL */

  assign post_fire = |lane_post_grant;
  assign post_sel  = lane_post_grant[1] ? lane_post[1] : lane_post[0];
  assign post_ev   = lane_post_grant[1] ? lane_ev[1] : lane_ev[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q  <= 1'b0;
      free_valid_q <= 1'b0;
      cnt_q        <= '0;
    end else begin
      if (post_fire && post_sel.err) begin
        err_valid_q <= 1'b1;
      end else if (rqc_dbc_err_ready_i) begin
        err_valid_q <= 1'b0;
      end
      if (!free_wait) begin
        free_valid_q <= post_fire & post_ev.from_rx & ~post_sel.placed;
      end
      cnt_q <= post_fire ? post_sel.counts : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (post_fire && post_sel.err) begin
      err_q.qpn      <= post_ev.qpn;
      err_q.cause    <= post_sel.cause;
      err_q.msg_open <= 1'b0;
    end
    if (post_fire && !free_wait) begin
      free_pkt_q <= post_ev.pkt;
    end
  end

  assign rqc_dbc_err_valid_o  = err_valid_q;
  assign rqc_dbc_err_o        = err_q;
  assign rqc_rxp_free_valid_o = free_valid_q | place_free_valid;
  assign rqc_rxp_free_pkt_o   = place_free_valid ? place_free_pkt : free_pkt_q;
  assign rqc_cnt_inc_o        = cnt_q;

endmodule
