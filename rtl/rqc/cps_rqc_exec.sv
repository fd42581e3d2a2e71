// Decision and retirement stage of requester completion.
// It serves the lanes one event at a time: in the grant cycle it asks the
// scheduler for the QP's next PSN and registers the answer, then the decision
// hands the lane its new requester bank, and we send the retire request and
// turn the records into CQEs. Lock and write-back stay in the lanes, so they
// overlap this stage. Where the walk stopped at an unanswered READ or atomic,
// the stop stage may send a second request that rewinds to it, or one that
// fails it after an error NAK inside its responses. A READ response or atomic
// ACK first retires the WQEs before it and peeks at its WQE, is then placed,
// and its last response retires the WQE with a third request once its writes
// are answered. That wait is the lane's, so the stage serves the other lane
// meanwhile, except for another READ response or atomic ACK, which would add
// writes to the wait.
module cps_rqc_exec
  import cps_pkg::*;
  import cps_rqc_pkg::*;
  import cps_rsp_pkg::place_job_t;
(
    input logic clk,
    input logic rst_n,

    // Lanes
    input  logic        [   Lanes-1:0] lane_req_i,
    input  rqc_ev_t     [   Lanes-1:0] lane_ev_i,
    input  qpc_common_t [   Lanes-1:0] lane_common_i,
    input  qpc_req_t    [   Lanes-1:0] lane_req_bank_i,
    input  logic        [   Lanes-1:0] lane_hold_i,
    input  hold_note_t  [   Lanes-1:0] lane_note_i,
    input  lane_done_t  [   Lanes-1:0] lane_done_i,
    output logic        [   Lanes-1:0] lane_grant_o,
    output logic                       dec_upd_o,
    output qpc_req_t                   dec_req_bank_o,
    output logic        [  EpochW-1:0] dec_epoch_o,
    output logic                       sq_ci_upd_o,
    output logic        [RingIdxW-1:0] sq_ci_o,
    output logic                       done_o,
    output lane_done_t                 result_o,
    output logic                       hold_o,
    output hold_note_t                 note_o,

    // Ticks
    input  logic       [TimeW-1:0] tick_i,
    input  logic       [TimeW-1:0] horizon_i,
    input  logic                   check_withdrawn_i,
    input  logic                   landed_i,
    output logic                   landed_upd_o,
    output logic                   landed_o,
    output logic                   wheel_cmd_valid_o,
    output wheel_cmd_t             wheel_cmd_o,

    // Scheduler
    output logic                           rqc_sch_retire_valid_o,
    input  logic                           rqc_sch_retire_ready_i,
    output sch_retire_req_t                rqc_sch_retire_o,
    input  logic                           sch_rqc_rec_valid_i,
    output logic                           sch_rqc_rec_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // The QPN of a record is the granted lane's
    input  sch_retire_rec_t                sch_rqc_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sch_retire_stop_t               sch_rqc_stop_i,
    output logic             [ActIdxW-1:0] rqc_sch_psn_idx_o,
    input  logic             [   PsnW-1:0] sch_rqc_next_psn_i,
    input  logic                           sch_rqc_retx_i,
    input  logic             [   PsnW-1:0] sch_rqc_retx_end_i,
    input  logic                           sch_rqc_resume_i,
    output logic                           rqc_epoch_note_valid_o,
    output epoch_note_t                    rqc_epoch_note_o,
    output logic                           rqc_sch_wake_valid_o,
    output logic             [   QpnW-1:0] rqc_sch_wake_qpn_o,
    output logic                           rqc_sch_wake_held_o,
    output logic             [ActIdxW-1:0] rqc_sch_wake_idx_o,

    // Completions, into the queue that posts them after the unlock
    output logic     cqe_push_valid_o,
    input  logic     cqe_push_ready_i,
    output cqe_req_t cqe_push_o,

    // Response placement
    output logic         mtt_req_valid_o,
    input  logic         mtt_req_ready_i,
    output mtt_req_t     mtt_req_o,
    input  logic         mtt_rsp_valid_i,
    output logic         mtt_rsp_ready_o,
    input  mtt_rsp_t     mtt_rsp_i,
    output logic         mtt_keep_o,
    output logic         place_valid_o,
    input  logic         place_ready_i,
    output place_job_t   place_job_o,
    output logic         atomic_req_valid_o,
    input  logic         atomic_req_ready_i,
    output dma_wr_req_t  atomic_req_o,
    output logic         atomic_beat_valid_o,
    input  logic         atomic_beat_ready_i,
    output dma_wr_beat_t atomic_beat_o,
    output logic         atomic_idle_o,

    // Write answers
    input  logic            wr_failed_i,
    input  logic [QpnW-1:0] wr_failed_qpn_i,
    input  logic            wr_atomic_failed_i,
    output logic            wr_failed_clear_o,
    output logic            wr_atomic_clear_o
);

  typedef enum logic [3:0] {
    ExecIdle    = 4'd0,
    ExecPsn     = 4'd1,
    ExecDecide  = 4'd2,
    ExecRetire  = 4'd3,
    ExecRecords = 4'd4,
    ExecCpl     = 4'd5,
    ExecAddr    = 4'd6,
    ExecMtt     = 4'd7,
    ExecMttWait = 4'd8,
    ExecPlace   = 4'd9,
    ExecHold    = 4'd10,
    ExecResume  = 4'd11,
    ExecDone    = 4'd12
  } exec_state_e;

  exec_state_e                state_q;
  logic        [   Lanes-1:0] grant_q;
  logic        [   Lanes-1:0] pick;
  logic        [LaneIdxW-1:0] pick_idx;
  logic        [LaneIdxW-1:0] cur_idx;

  // Lowest requesting lane. While one lane waits for its writes' answers, a
  // READ response or atomic ACK of the other lane waits too.
  logic        [   Lanes-1:0] eligible;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      eligible[lane] = lane_req_i[lane] &
          ~((lane_ev_i[lane].kind == EvResp) & (|(lane_hold_i & ~(Lanes'(1) << lane))));
    end
  end

  always_comb begin
    pick     = '0;
    pick_idx = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (eligible[lane]) begin
        pick       = '0;
        pick[lane] = 1'b1;
        pick_idx   = LaneIdxW'(lane);
      end
    end
  end

  assign cur_idx = (grant_q[Lanes-1]) ? LaneIdxW'(Lanes - 1) : '0;

  /* verilator lint_off UNUSEDSIGNAL */  // a few common fields, event fields by kind
  rqc_ev_t     ev;
  qpc_common_t common;
  /* verilator lint_on UNUSEDSIGNAL */
  qpc_req_t    bank;

  hold_note_t  note;
  lane_done_t  held_result;

  rqc_ev_t     lane_ev;

  assign lane_ev = lane_ev_i[cur_idx];

  assign common = lane_common_i[cur_idx];
  assign bank = lane_req_bank_i[cur_idx];
  assign note = lane_note_i[cur_idx];
  assign held_result = lane_done_i[cur_idx];

  // The scheduler's next PSN comes a cycle after its index. A lane's bank is
  // only loaded once it asks, so an idle stage with no request drives zero.
  always_comb begin
    rqc_sch_psn_idx_o = bank.act_idx;
    if (state_q == ExecIdle) begin
      rqc_sch_psn_idx_o = (|eligible) ? lane_req_bank_i[pick_idx].act_idx : '0;
    end
  end

  // The answer is registered, so that the decision starts from a flop. During
  // a retransmission the range sent ends at the PSN reached before the rewind.
  logic [PsnW-1:0] sch_next_psn_q;
  logic [PsnW-1:0] sch_sent_psn_q;
  logic [PsnW-1:0] sch_high_psn_q;
  logic            sch_retx_q;
  logic            sch_resume_q;
  logic            landed_q;
  logic [PsnW-1:0] retx_ahead;

  assign retx_ahead = sch_rqc_retx_end_i - sch_rqc_next_psn_i;

  always_ff @(posedge clk) begin
    if (state_q == ExecPsn) begin
      sch_next_psn_q <= sch_rqc_next_psn_i;
      sch_sent_psn_q <= (sch_rqc_retx_i && !retx_ahead[PsnW-1]) ? sch_rqc_retx_end_i :
          sch_rqc_next_psn_i;
      // A readmitted entry's resume end is the highest PSN sent, for error NAKs
      sch_high_psn_q <= ((sch_rqc_retx_i || sch_rqc_resume_i) && !retx_ahead[PsnW-1]) ?
          sch_rqc_retx_end_i : sch_rqc_next_psn_i;
      sch_retx_q <= sch_rqc_retx_i;
      sch_resume_q <= sch_rqc_resume_i;
      landed_q <= landed_i;
    end
  end

  // A held event takes the error NAK that the context holds. Its PSN and
  // class are registered with the next PSN, because the decision clears the
  // class in the bank while the stop stage still reads the event.
  logic [     1:0] held_class_q;
  logic [PsnW-1:0] held_psn_q;

  always_ff @(posedge clk) begin
    if (state_q == ExecPsn) begin
      held_class_q <= bank.send_offset[1:0];
      held_psn_q   <= bank.next_psn;
    end
  end

  always_comb begin
    ev = lane_ev;
    if (lane_ev.kind == EvHeld) begin
      ev.psn    = held_psn_q;
      ev.code   = 5'(held_class_q);
      ev.status = nak_status(ev.code);
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  logic            [       PsnW-1:0] next_psn;
  logic            [            4:0] timeout_log2;
  logic            [      TimeW-1:0] restart_expiry;
  logic            [     EpochW-1:0] next_epoch;
  qpc_req_t                          dec_bank;
  logic                              dec_write;
  logic                              dec_common;
  logic                              dec_retire;
  logic                              dec_cpl;
  logic                              dec_fail;
  cqe_status_e                       dec_fail_status;
  logic                              dec_err;
  qp_err_e                           dec_cause;
  logic            [NumCounters-1:0] dec_counts;
  sch_retire_req_t                   dec_retire_req;
  wheel_op_e                         dec_wheel_op;
  logic                              dec_settle;
  logic            [      TimeW-1:0] dec_wheel_expiry;
  logic                              dec_wake;

  cps_rqc_decide u_decide (
      .ev_i              (ev),
      .common_i          (common),
      .bank_i            (bank),
      .sch_next_psn_i    (sch_next_psn_q),
      .sch_sent_psn_i    (sch_sent_psn_q),
      .sch_high_psn_i    (sch_high_psn_q),
      .sch_retx_i        (sch_retx_q),
      .sch_resume_i      (sch_resume_q),
      .tick_i            (tick_i),
      .horizon_i         (horizon_i),
      .check_withdrawn_i (check_withdrawn_i),
      .landed_i          (landed_q),
      .next_psn_o        (next_psn),
      .timeout_log2_o    (timeout_log2),
      .restart_expiry_o  (restart_expiry),
      .next_epoch_o      (next_epoch),
      .dec_req_bank_o    (dec_bank),
      .dec_write_o       (dec_write),
      .dec_common_o      (dec_common),
      .dec_retire_o      (dec_retire),
      .dec_cpl_o         (dec_cpl),
      .dec_fail_o        (dec_fail),
      .dec_fail_status_o (dec_fail_status),
      .dec_err_o         (dec_err),
      .dec_cause_o       (dec_cause),
      .dec_counts_o      (dec_counts),
      .dec_retire_req_o  (dec_retire_req),
      .dec_wheel_op_o    (dec_wheel_op),
      .dec_settle_o      (dec_settle),
      .dec_wheel_expiry_o(dec_wheel_expiry),
      .dec_wake_o        (dec_wake)
  );

  // ---------------------------------------------------------------------------
  // Stop
  // ---------------------------------------------------------------------------
  // Registered at the decision, for the stop cycle
  walk_phase_e                        phase_q;
  logic             [       PsnW-1:0] una_before_q;
  logic                               first_rewound_q;
  logic                               exhausted_q;
  logic                               rnr_wait_before_q;
  logic             [            2:0] retry_before_q;
  logic             [            2:0] rnr_retry_before_q;
  logic                               settle_q;
  logic                               retired_q;
  logic                               hold_ok_q;
  logic                               ahead_q;

  /* verilator lint_off UNUSEDSIGNAL */  // The stop note's fields are used by kind
  sch_retire_stop_t                   stop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [       PsnW-1:0] resume_psn;
  qpc_req_t                           stop_bank;
  logic                               stop_common;
  logic                               stop_err_clear;
  logic             [NumCounters-1:0] stop_counts;
  stop_next_e                         stop_next;
  logic                               stop_rewind_load;
  logic                               stop_landed;
  logic                               stop_wake;
  wheel_op_e                          stop_wheel_op;
  logic             [      TimeW-1:0] stop_wheel_expiry;

  assign stop = sch_rqc_stop_i;

  cps_rqc_stop u_stop (
      .ev_i               (ev),
      .stop_i             (stop),
      .rec_i              (sch_rqc_rec_i),
      .bank_i             (bank),
      .phase_i            (phase_q),
      .una_before_i       (una_before_q),
      .first_rewound_i    (first_rewound_q),
      .exhausted_i        (exhausted_q),
      .rnr_wait_before_i  (rnr_wait_before_q),
      .retry_before_i     (retry_before_q),
      .rnr_retry_before_i (rnr_retry_before_q),
      .settle_i           (settle_q),
      .retired_i          (retired_q | ~sch_rqc_rec_i.empty),
      .hold_ok_i          (hold_ok_q),
      .held_class_i       (held_class_q),
      .held_psn_i         (held_psn_q),
      .next_psn_i         (next_psn),
      .sch_next_psn_i     (sch_rqc_next_psn_i),
      .timeout_log2_i     (timeout_log2),
      .restart_expiry_i   (restart_expiry),
      .tick_i             (tick_i),
      .resume_psn_o       (resume_psn),
      .stop_req_bank_o    (stop_bank),
      .stop_common_o      (stop_common),
      .stop_err_clear_o   (stop_err_clear),
      .stop_counts_o      (stop_counts),
      .stop_next_o        (stop_next),
      .stop_rewind_load_o (stop_rewind_load),
      .stop_landed_o      (stop_landed),
      .stop_wake_o        (stop_wake),
      .stop_wheel_op_o    (stop_wheel_op),
      .stop_wheel_expiry_o(stop_wheel_expiry)
  );

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  logic                          cqe_free;
  logic                          rec_take;
  logic                          rec_post;
  logic                          cpl_post;
  logic                          cpl_done;
  logic                          stop_take;
  logic                          stop_done;
  cqe_req_t                      cqe_next;
  sch_retire_req_t               retire_q;
  logic                          fail_q;
  cqe_status_e                   fail_status_q;
  lane_done_t                    result_q;
  logic                          note_valid_q;
  epoch_note_t                   note_q;
  logic                          decide_done;

  // Placement state
  logic            [   PsnW-1:0] first_psn_q;
  logic            [MsgLenW-1:0] offset;
  logic            [MsgLenW-1:0] length_q;
  logic            [       63:0] laddr_q;
  logic            [       63:0] va_q;
  logic                          len_bad;
  /* verilator lint_off UNUSEDSIGNAL */  // The status is judged before the answer is kept
  mtt_rsp_t                      mtt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          local_fail;
  cqe_status_e                   local_status;

  assign cqe_free = cqe_push_ready_i;
  assign decide_done = (state_q == ExecDecide) & ~dec_retire & (~dec_cpl | cqe_free);

  assign rec_take = (state_q == ExecRecords) & sch_rqc_rec_valid_i & cqe_free;
  assign rec_post    = rec_take & ~sch_rqc_rec_i.empty &
      (sch_rqc_rec_i.signaled | common.sig_all | (fail_q & sch_rqc_rec_i.failed));
  assign sch_rqc_rec_ready_o = rec_take;

  // The last record ends the walk, and the stop note is read with it
  assign stop_take = rec_take & sch_rqc_rec_i.last;
  assign stop_done = stop_take & (phase_q != WalkFirst || stop_next == StopFinish);

  // A completion's CQE goes out from the decision cycle when the slot is free
  assign cpl_done = ((state_q == ExecCpl) | ((state_q == ExecDecide) & dec_cpl & ~dec_retire)) &
      cqe_free;
  assign cpl_post = cpl_done & ((ev.status != StSuccess) | ev.signaled | common.sig_all);

  // A response that fails its local checks completes its WQE with the error.
  // A First or Middle response carries one MTU, and a Last or Only response
  // ends the READ exactly.
  logic end_bad;
  logic mtu_bad;

  // The READ's first PSN is registered at the stop and the offset worked out
  // from it here, which keeps the subtraction and shift off the stop note's
  // input delay. Only READ responses and atomic ACKs are placed, so the
  // offset reads the lane's own event, never a held NAK.
  assign offset = MsgLenW'(lane_ev.psn - first_psn_q) << mtu_shift(common.mtu);
  assign end_bad = (33'(offset) + 33'(ev.pay_len)) != 33'(length_q);
  assign mtu_bad = (ev.pay_len != mtu_bytes(common.mtu));
  assign len_bad = ~ev.resp_atomic & (ev.resp_last ? end_bad : mtu_bad);

  // A write of this WQE that the host failed. The lane asks to resume only
  // once every write is answered.
  logic settle_done;
  logic write_failed;

  assign settle_done = (state_q == ExecResume);
  assign write_failed = (wr_failed_i & (wr_failed_qpn_i == ev.qpn)) | wr_atomic_failed_i;

  // The record of a QP found in RESET or ERR is stale, because the flush has
  // completed its WQEs
  assign wr_failed_clear_o = wr_failed_i & (wr_failed_qpn_i == ev.qpn) & (settle_done |
      ((state_q == ExecDecide) & ((common.state == QpsReset) | (common.state == QpsErr))));
  assign wr_atomic_clear_o = settle_done;

  assign local_fail = ((state_q == ExecAddr) & len_bad) |
      ((state_q == ExecMttWait) & mtt_rsp_valid_i &
       ((mtt_rsp_i.status != KeyOk) | (ev.resp_atomic & (mtt_rsp_i.seg1_len != '0))));
  assign local_status = (state_q == ExecAddr) ? StBadRespErr : StLocProtErr;

  logic place_more;
  assign place_more = ev.resp_atomic | (ev.pay_len != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ExecIdle;
      grant_q <= '0;
    end else begin
      case (state_q)
        ExecIdle: begin
          if (|eligible) begin
            state_q <= lane_hold_i[pick_idx] ? ExecResume : ExecPsn;
            grant_q <= pick;
          end
        end
        ExecPsn: begin
          state_q <= ExecDecide;
        end
        ExecDecide: begin
          if (dec_retire) begin
            state_q <= ExecRetire;
          end else if (dec_cpl && !cqe_free) begin
            state_q <= ExecCpl;
          end else begin
            state_q <= ExecIdle;
            grant_q <= '0;
          end
        end
        ExecRetire: begin
          if (rqc_sch_retire_ready_i) begin
            state_q <= ExecRecords;
          end
        end
        ExecRecords: begin
          if (stop_done) begin
            state_q <= ExecIdle;
            grant_q <= '0;
          end else if (stop_take) begin
            state_q <= (stop_next == StopPlace) ? ExecAddr : ExecRetire;
          end
        end
        ExecCpl: begin
          if (cpl_done) begin
            state_q <= ExecIdle;
            grant_q <= '0;
          end
        end
        ExecAddr: begin
          if (len_bad) begin
            state_q <= ExecHold;
          end else if (place_more) begin
            state_q <= ExecMtt;
          end else begin
            state_q <= ev.resp_last ? ExecHold : ExecDone;
          end
        end
        ExecMtt: begin
          if (mtt_req_ready_i) begin
            state_q <= ExecMttWait;
          end
        end
        ExecMttWait: begin
          if (mtt_rsp_valid_i) begin
            state_q <= (local_fail || ev.resp_atomic) ? ExecHold : ExecPlace;
          end
        end
        // A response that is not the last leaves its payload to the placement
        // and frees the stage. The last one, an atomic and a failed one hand
        // the lane a note and free the stage too. The lane waits until the
        // placement is idle and every write is answered, so the CQE write is
        // fenced behind them, and then resumes here to retire the WQE.
        ExecPlace: begin
          if (place_ready_i) begin
            state_q <= ev.resp_last ? ExecHold : ExecDone;
          end
        end
        ExecHold: begin
          state_q <= ExecIdle;
          grant_q <= '0;
        end
        ExecResume: begin
          state_q <= ExecRetire;
        end
        ExecDone: begin
          state_q <= ExecIdle;
          grant_q <= '0;
        end
        default: begin
          state_q <= ExecIdle;
          grant_q <= '0;
        end
      endcase
    end
  end

  // Retire requests, outcome and the walk phase
  always_ff @(posedge clk) begin
    if (state_q == ExecDecide) begin
      retire_q              <= dec_retire_req;
      fail_q                <= dec_fail;
      fail_status_q         <= dec_fail_status;
      result_q.placed       <= 1'b0;
      result_q.write_req    <= dec_write;
      result_q.write_common <= dec_common;
      result_q.err          <= dec_err;
      result_q.cause        <= dec_cause;
      result_q.counts       <= dec_counts;
      phase_q               <= WalkFirst;
      una_before_q          <= bank.una_psn;
      first_rewound_q       <= dec_retire_req.rewind;
      exhausted_q           <= dec_retire_req.exhausted;
      retry_before_q        <= bank.retry_left;
      rnr_retry_before_q    <= bank.rnr_retry_left;
      rnr_wait_before_q     <= bank.rnr_wait;
      settle_q              <= dec_retire & dec_settle;
      // Only an error NAK from the link is held when its walk finds nothing.
      // A held event that finds nothing moves the QP to ERR, so it never
      // comes round again.
      hold_ok_q             <= (ev.kind == EvNak) & (ev.code != NakPsnSeqError);
      ahead_q               <= dec_retire_req.ahead;
    end

    // An implicit NAK rewinds to the READ or atomic with a second walk
    if (stop_take && phase_q == WalkFirst && stop_rewind_load) begin
      retire_q            <= '0;
      retire_q.act_idx    <= bank.act_idx;
      retire_q.qpn        <= ev.qpn;
      retire_q.psn        <= resume_psn;
      retire_q.kind       <= AckKindNak;
      retire_q.code       <= NakPsnSeqError;
      retire_q.rewind     <= 1'b1;
      retire_q.epoch      <= next_epoch;
      retire_q.resume_psn <= resume_psn;
      phase_q             <= WalkRewind;
    end
    if (stop_take && phase_q == WalkFirst && stop_next == StopFail) begin
      phase_q <= WalkFail;
    end
    if (stop_take && phase_q == WalkFirst) begin
      result_q.write_req    <= 1'b1;
      result_q.write_common <= result_q.write_common | stop_common;
      result_q.counts       <= result_q.counts | stop_counts;
      if (stop_err_clear) begin
        result_q.err <= 1'b0;
      end
      first_psn_q <= stop.first_psn;
      laddr_q     <= stop.laddr;
      length_q    <= stop.length;
    end

    // The last response retires its WQE, and a local error fails it
    if (state_q == ExecAddr) begin
      va_q <= laddr_q + 64'(offset);
    end
    if (state_q == ExecMttWait && mtt_rsp_valid_i) begin
      mtt_q <= mtt_rsp_i;
    end
    if (state_q == ExecPlace && place_ready_i) begin
      result_q.placed <= 1'b1;
    end
    if (local_fail) begin
      fail_q         <= 1'b1;
      fail_status_q  <= local_status;
      result_q.err   <= 1'b1;
      result_q.cause <= (local_status == StBadRespErr) ? ErrLocalLen : ErrLocalProt;
    end

    // The last retirement, from the lane's note. A failure found before the
    // wait, or a failed write, fails the READ or atomic.
    if (state_q == ExecResume) begin
      phase_q          <= WalkAnswer;
      retire_q         <= '0;
      retire_q.act_idx <= bank.act_idx;
      retire_q.qpn     <= ev.qpn;
      retire_q.psn     <= ev.psn;
      retire_q.kind    <= AckKindAck;
      retire_q.answer  <= 1'b1;
      fail_q           <= note.fail;
      fail_status_q    <= note.status;
      result_q         <= held_result;
      if (note.fail || write_failed) begin
        retire_q.psn    <= note.first_psn;
        retire_q.kind   <= AckKindNak;
        retire_q.code   <= NakRemoteOperational;
        retire_q.answer <= 1'b0;
      end
      if (!note.fail && write_failed) begin
        fail_q         <= 1'b1;
        fail_status_q  <= StLocProtErr;
        result_q.err   <= 1'b1;
        result_q.cause <= ErrLocalProt;
      end
    end
  end

  assign hold_o           = (state_q == ExecHold);
  assign note_o.fail      = fail_q;
  assign note_o.status    = fail_status_q;
  assign note_o.first_psn = stop.first_psn;

  // The first walk has retired a WQE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= 1'b0;
    end else if (state_q == ExecDecide) begin
      retired_q <= 1'b0;
    end else if (rec_take && phase_q == WalkFirst && !sch_rqc_rec_i.empty) begin
      retired_q <= 1'b1;
    end
  end

  // Epoch note, with the first cycle of a rewind request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid_q <= 1'b0;
    end else begin
      note_valid_q <= ((state_q == ExecDecide) & dec_retire & dec_retire_req.rewind) |
          (stop_take & (phase_q == WalkFirst) & (stop_next == StopRewind));
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ExecDecide) begin
      note_q.qpn   <= ev.qpn;
      note_q.epoch <= next_epoch;
    end
  end

  // Each first walk leaves its verdict on the entry
  assign landed_upd_o = stop_take & (phase_q == WalkFirst);
  assign landed_o     = stop_landed;

  assign rqc_epoch_note_valid_o = note_valid_q;
  assign rqc_epoch_note_o       = note_q;

  // Wake of a QP parked on its timer whose peer answered, or of a QP that
  // holds an error NAK. One still in the table is named by its entry, which
  // the lane's lock keeps its own.
  logic               wake_valid_q;
  logic               wake_held_q;
  logic [ActIdxW-1:0] wake_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q <= 1'b0;
    end else begin
      wake_valid_q <= ((state_q == ExecDecide) & dec_wake) |
          (stop_take & (phase_q == WalkFirst) & stop_wake);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ExecDecide) begin
      wake_held_q <= bank.active;
      wake_idx_q  <= bank.act_idx;
    end
  end

  assign rqc_sch_wake_valid_o = wake_valid_q;
  assign rqc_sch_wake_qpn_o   = note_q.qpn;
  assign rqc_sch_wake_held_o  = wake_held_q;
  assign rqc_sch_wake_idx_o   = wake_idx_q;

  // Timer-wheel command
  logic       wheel_valid_q;
  wheel_cmd_t wheel_q;
  logic       stop_wheel;

  assign stop_wheel = stop_take & (phase_q == WalkFirst) & (stop_wheel_op != WheelNone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wheel_valid_q <= 1'b0;
    end else begin
      wheel_valid_q <= ((state_q == ExecDecide) & (dec_wheel_op != WheelNone)) | stop_wheel;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ExecDecide) begin
      wheel_q.op      <= dec_wheel_op;
      wheel_q.act_idx <= (ev.kind == EvTimer) ? ev.act_idx : bank.act_idx;
      wheel_q.timeout <= bank.timeout;
      wheel_q.expiry  <= dec_wheel_expiry;
    end else if (stop_wheel) begin
      wheel_q.op      <= stop_wheel_op;
      wheel_q.act_idx <= bank.act_idx;
      wheel_q.timeout <= bank.timeout;
      wheel_q.expiry  <= stop_wheel_expiry;
    end
  end

  assign wheel_cmd_valid_o = wheel_valid_q;
  assign wheel_cmd_o       = wheel_q;

  // Lane updates
  logic stop_upd;

  assign stop_upd = stop_take & (phase_q == WalkFirst);
  assign lane_grant_o = grant_q;
  assign dec_upd_o = (state_q == ExecDecide) | stop_upd;
  assign dec_req_bank_o = stop_upd ? stop_bank : dec_bank;
  assign dec_epoch_o       = stop_upd ? (stop_common ? next_epoch : common.epoch) :
      (dec_common ? next_epoch : common.epoch);
  assign sq_ci_upd_o = rec_take & ~sch_rqc_rec_i.empty;
  assign sq_ci_o = sch_rqc_rec_i.sq_idx + 1'b1;
  assign done_o = decide_done | stop_done | cpl_done | (state_q == ExecDone) |
      (state_q == ExecHold);

  always_comb begin
    result_o = result_q;
    if (state_q == ExecDecide) begin
      result_o.placed       = 1'b0;
      result_o.write_req    = dec_write;
      result_o.write_common = dec_common;
      result_o.err          = dec_err;
      result_o.cause        = dec_cause;
      result_o.counts       = dec_counts;
    end else if (stop_upd) begin
      result_o.write_req    = 1'b1;
      result_o.write_common = result_q.write_common | stop_common;
      result_o.counts       = result_q.counts | stop_counts;
      if (stop_err_clear) begin
        result_o.err = 1'b0;
      end
    end
  end

  // Retire request
  // An error NAK inside a READ fails it with a second walk, whose request is
  // built here from the event. That keeps the READ's PSN compare off the
  // enables of retire_q, which missed the clock at the slow corner. The
  // exhausted flag is what lets the walker fail an unanswered READ, and ahead
  // one that the entry has fetched again and never sent.
  sch_retire_req_t fail_req;

  always_comb begin
    fail_req           = '0;
    fail_req.act_idx   = bank.act_idx;
    fail_req.qpn       = ev.qpn;
    fail_req.psn       = ev.psn;
    fail_req.kind      = AckKindNak;
    fail_req.code      = ev.code;
    fail_req.exhausted = 1'b1;
    fail_req.ahead     = ahead_q;
  end

  assign rqc_sch_retire_valid_o = (state_q == ExecRetire);
  assign rqc_sch_retire_o       = (phase_q == WalkFail) ? fail_req : retire_q;

  // ---------------------------------------------------------------------------
  // Translation, placement and the atomic's original value
  // ---------------------------------------------------------------------------
  always_comb begin
    mtt_req_valid_o = (state_q == ExecMtt);
    mtt_rsp_ready_o = (state_q == ExecMttWait);
    mtt_req_o = '0;
    mtt_req_o.key = stop.lkey;
    mtt_req_o.va = va_q;
    mtt_req_o.len = ev.resp_atomic ? PktLenW'(AtomicW / 8) : ev.pay_len;
    mtt_req_o.pd = common.pd;
    mtt_req_o.need.local_write = 1'b1;
  end

  // An answer that passes its checks is kept until its write reaches the DMA
  assign mtt_keep_o = (state_q == ExecMttWait) & mtt_rsp_valid_i & ~local_fail;

  always_comb begin
    place_valid_o         = (state_q == ExecPlace);
    place_job_o           = '0;
    place_job_o.pkt       = ev.pkt;
    place_job_o.word      = ev.word;
    place_job_o.pay_off   = ev.pay_off;
    place_job_o.err.qpn   = ev.qpn;
    place_job_o.seg0_addr = mtt_q.seg0_addr;
    place_job_o.seg0_len  = mtt_q.seg0_len;
    place_job_o.seg1_addr = mtt_q.seg1_addr;
    place_job_o.seg1_len  = mtt_q.seg1_len;
  end

  // The atomic's write leaves from here while its lane waits. No other
  // translation or placement starts before that lane retires, so the address
  // stays in mtt_q and the value in the lane's event.
  logic                atomic_pend_q;
  logic                atomic_sent_q;
  logic [LaneIdxW-1:0] atomic_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atomic_pend_q <= 1'b0;
      atomic_sent_q <= 1'b0;
      atomic_lane_q <= '0;
    end else begin
      if (state_q == ExecMttWait && mtt_rsp_valid_i && ev.resp_atomic && !local_fail) begin
        atomic_pend_q <= 1'b1;
        atomic_lane_q <= cur_idx;
      end else if (atomic_beat_valid_o && atomic_beat_ready_i) begin
        atomic_pend_q <= 1'b0;
      end
      if (atomic_req_valid_o && atomic_req_ready_i) begin
        atomic_sent_q <= 1'b1;
      end else if (atomic_beat_valid_o && atomic_beat_ready_i) begin
        atomic_sent_q <= 1'b0;
      end
    end
  end

  always_comb begin
    // The atomic write waits for an earlier response's placement to end
    atomic_req_valid_o  = atomic_pend_q & ~atomic_sent_q & place_ready_i;
    atomic_req_o        = '0;
    atomic_req_o.addr   = mtt_q.seg0_addr;
    atomic_req_o.len    = DmaRdLenW'(AtomicW / 8);
    atomic_beat_valid_o = atomic_sent_q;
    atomic_beat_o       = '0;
    atomic_beat_o.data  = DataW'(lane_ev_i[atomic_lane_q].atomic_orig);
    atomic_beat_o.last  = 1'b1;
  end

  assign atomic_idle_o = ~atomic_pend_q;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  function automatic cqe_op_e cqe_opcode(wqe_op_e op);
    cqe_op_e result;
    case (op)
      WqeWrite, WqeWriteImm: result = CqeOpWrite;
      WqeRead:               result = CqeOpRead;
      WqeCmpSwap:            result = CqeOpCmpSwap;
      WqeFetchAdd:           result = CqeOpFetchAdd;
      WqeLocalInv:           result = CqeOpLocalInv;
      default:               result = CqeOpSend;
    endcase
    return result;
  endfunction

  always_comb begin
    cqe_next     = '0;
    cqe_next.cqn = common.send_cqn;
    cqe_next.qpn = ev.qpn;
    if (ev.kind == EvCpl) begin
      cqe_next.wqe_idx  = ev.sq_idx;
      cqe_next.opcode   = cqe_opcode(ev.opcode);
      cqe_next.status   = ev.status;
      cqe_next.byte_len = ev.byte_len;
    end else begin
      cqe_next.wqe_idx  = sch_rqc_rec_i.sq_idx;
      cqe_next.opcode   = cqe_opcode(sch_rqc_rec_i.opcode);
      cqe_next.status   = (fail_q && sch_rqc_rec_i.failed) ? fail_status_q : StSuccess;
      cqe_next.byte_len = sch_rqc_rec_i.byte_len;
    end
  end

  assign cqe_push_valid_o = rec_post | cpl_post;
  assign cqe_push_o       = cqe_next;

endmodule
