// Decision and retirement stage of requester completion.
// It serves the lanes one event at a time: in the grant cycle it asks the
// scheduler for the QP's next PSN, registers the answer, then decides the outcome (range
// check, retry counts, rewind, RNR wait, timer) and hands the lane its new
// requester bank, then it sends the retire request and turns the records into
// CQEs. Lock and write-back stay in the lanes, so they overlap this stage.
// Where the walk stopped at an unanswered READ or atomic, the stop stage
// takes the event as an implicit NAK and sends a second request that rewinds
// to it. A READ response or atomic ACK first retires the WQEs before it and
// peeks at its WQE, is then checked and placed, and its last response
// retires the WQE with a third request.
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
    output logic        [   Lanes-1:0] lane_grant_o,
    output logic                       dec_upd_o,
    output qpc_req_t                   dec_req_bank_o,
    output logic        [  EpochW-1:0] dec_epoch_o,
    output logic                       sq_ci_upd_o,
    output logic        [RingIdxW-1:0] sq_ci_o,
    output logic                       done_o,
    output lane_done_t                 result_o,

    // Ticks
    input  logic       [TickW-1:0] tick_i,
    input  logic       [TickW-1:0] horizon_i,
    output logic                   wheel_cmd_valid_o,
    output wheel_cmd_t             wheel_cmd_o,

    // Scheduler
    output logic                           rqc_sch_retire_valid_o,
    input  logic                           rqc_sch_retire_ready_i,
    output sch_retire_req_t                rqc_sch_retire_o,
    input  logic                           sch_rqc_rec_valid_i,
    output logic                           sch_rqc_rec_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The QPN of a record is the granted lane's
    input  sch_retire_rec_t                sch_rqc_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sch_retire_stop_t               sch_rqc_stop_i,
    output logic             [ActIdxW-1:0] rqc_sch_psn_idx_o,
    input  logic             [   PsnW-1:0] sch_rqc_next_psn_i,
    output logic                           rqc_epoch_note_valid_o,
    output epoch_note_t                    rqc_epoch_note_o,
    output logic                           rqc_sch_wake_valid_o,
    output logic             [   QpnW-1:0] rqc_sch_wake_qpn_o,

    // Completions
    output logic     rqc_cqe_req_valid_o,
    input  logic     rqc_cqe_req_ready_i,
    output cqe_req_t rqc_cqe_req_o,

    // Response placement
    output logic         mtt_req_valid_o,
    input  logic         mtt_req_ready_i,
    output mtt_req_t     mtt_req_o,
    input  logic         mtt_rsp_valid_i,
    output logic         mtt_rsp_ready_o,
    input  mtt_rsp_t     mtt_rsp_i,
    output logic         place_valid_o,
    input  logic         place_ready_i,
    output place_job_t   place_job_o,
    output logic         atomic_req_valid_o,
    input  logic         atomic_req_ready_i,
    output dma_wr_req_t  atomic_req_o,
    output logic         atomic_beat_valid_o,
    input  logic         atomic_beat_ready_i,
    output dma_wr_beat_t atomic_beat_o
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
    ExecDrain   = 4'd10,
    ExecAtomic  = 4'd11,
    ExecBeat    = 4'd12,
    ExecDone    = 4'd13
  } exec_state_e;

  // Which walk the records belong to
  typedef enum logic [1:0] {
    WalkFirst  = 2'd0,
    WalkRewind = 2'd1,
    WalkAnswer = 2'd2
  } walk_phase_e;

  exec_state_e                state_q;
  logic        [   Lanes-1:0] grant_q;
  logic        [   Lanes-1:0] pick;
  logic        [LaneIdxW-1:0] pick_idx;
  logic        [LaneIdxW-1:0] cur_idx;

  // Lowest requesting lane
  always_comb begin
    pick     = '0;
    pick_idx = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (lane_req_i[lane]) begin
        pick       = '0;
        pick[lane] = 1'b1;
        pick_idx   = LaneIdxW'(lane);
      end
    end
  end

  assign cur_idx = (grant_q[Lanes-1]) ? LaneIdxW'(Lanes - 1) : '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only a few common fields and the event fields of the granted kind are used
  rqc_ev_t     ev;
  qpc_common_t common;
  /* verilator lint_on UNUSEDSIGNAL */
  qpc_req_t    bank;

  assign ev = lane_ev_i[cur_idx];
  assign common = lane_common_i[cur_idx];
  assign bank = lane_req_bank_i[cur_idx];

  // The scheduler's next PSN comes a cycle after its index
  assign rqc_sch_psn_idx_o = (state_q == ExecIdle) ? lane_req_bank_i[pick_idx].act_idx :
      bank.act_idx;

  // The answer is registered, so that the decision starts from a flop
  logic [PsnW-1:0] sch_next_psn_q;

  always_ff @(posedge clk) begin
    if (state_q == ExecPsn) begin
      sch_next_psn_q <= sch_rqc_next_psn_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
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

  function automatic qp_err_e local_cause(cqe_status_e status);
    qp_err_e result;
    case (status)
      StLocLenErr:  result = ErrLocalLen;
      StLocProtErr: result = ErrLocalProt;
      default:      result = ErrLocalOp;
    endcase
    return result;
  endfunction

  // Tick a lies after tick b, across the wrap
  function automatic logic tick_after(logic [TickW-1:0] a, logic [TickW-1:0] b);
    logic [TickW-1:0] distance;
    distance = a - b;
    return ~distance[TickW-1] & (distance != '0);
  endfunction

  logic [  PsnW-1:0] next_psn;
  logic [  PsnW-1:0] span;
  logic [  PsnW-1:0] ack_offset;
  logic [  PsnW-1:0] nak_offset;
  logic              state_ok;
  logic              ack_in;
  logic              nak_in;
  logic              rnr_armed;
  logic [       3:0] timeout_log2;
  logic [ TickW-1:0] timeout_span;
  logic [ TickW-1:0] restart_expiry;
  logic [ TickW-1:0] exact_expiry;
  logic [ TickW-1:0] timer_expiry;
  logic [ TickW-1:0] wake_tick;
  logic [EpochW-1:0] next_epoch;
  logic [ TickW-1:0] park_expiry;
  logic              park_ok;
  logic              park_answered;

  assign next_psn = bank.active ? sch_next_psn_q : bank.una_psn;
  assign span = next_psn - bank.una_psn;
  assign ack_offset = ev.psn - bank.una_psn + 1'b1;
  assign nak_offset = ev.psn - bank.una_psn;
  assign ack_in = (ack_offset <= span);
  assign nak_in = (nak_offset < span);
  assign state_ok = (common.svc == SvcRc) & ((common.state == QpsRts) | (common.state == QpsSqd));
  assign rnr_armed = bank.rnr_wait & tick_after(bank.expiry_tick, tick_i);

  assign timeout_log2 = timeout_code(bank.timeout);
  assign timeout_span = TickW'(1) << timeout_log2;
  assign restart_expiry = tick_i + timeout_span + 1'b1;
  // A bucket set by a send sits at most 31 ticks ahead
  assign exact_expiry   = (timeout_span > TickW'(TimerBuckets - 2)) ?
      ev.tick + timeout_span - TickW'(TimerBuckets - 2) : ev.tick;
  assign timer_expiry = ev.exact ? exact_expiry : bank.expiry_tick;
  assign wake_tick = tick_i + ev.delay;
  assign next_epoch = common.epoch + 1'b1;

  // A park takes the timeout early and holds the retransmission until the
  // expiry. The later of the bucket's and the context's expiry is used, because
  // a restart by an ACK after the check left the wheel moves only the context.
  logic park_late;
  logic park_room_context;
  logic park_room_wheel;

  assign park_late = bank.timer_armed & tick_after(bank.expiry_tick, timer_expiry);
  assign park_expiry = park_late ? bank.expiry_tick : timer_expiry;
  assign park_room_context = tick_after(bank.expiry_tick, horizon_i + 1'b1);
  assign park_room_wheel = tick_after(timer_expiry, horizon_i + 1'b1);
  assign park_ok = (bank.retry_left != '0) & (park_late ? park_room_context : park_room_wheel);

  // An ACK or NAK at or after una_psn for a QP parked on its timer shows that
  // the peer is alive, so the QP is woken at once and sends again from una_psn
  assign park_answered = ~bank.active & bank.timer_park & ~nak_offset[PsnW-1];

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
  logic            [      TickW-1:0] dec_wheel_expiry;
  logic                              dec_wake;

  always_comb begin
    logic       progress;
    logic [2:0] retry_left;
    logic [2:0] rnr_left;
    logic       rnr_unlimited;
    logic       taken;
    logic       seq_error;

    dec_bank = bank;
    dec_write = 1'b0;
    dec_common = 1'b0;
    dec_retire = 1'b0;
    dec_cpl = 1'b0;
    dec_fail = 1'b0;
    dec_fail_status = StSuccess;
    dec_err = 1'b0;
    dec_cause = ErrRemoteNak;
    dec_counts = '0;
    dec_wheel_op = WheelNone;
    dec_wheel_expiry = timer_expiry;
    dec_wake = 1'b0;

    dec_retire_req = '0;
    dec_retire_req.act_idx = bank.act_idx;
    dec_retire_req.qpn = ev.qpn;
    dec_retire_req.psn = ev.psn;
    dec_retire_req.code = ev.code;
    dec_retire_req.epoch = next_epoch;
    dec_retire_req.resume_psn = bank.una_psn;

    progress = (ev.kind == EvAck) ? (ack_offset != '0) : ((ev.kind != EvHost) & (nak_offset != '0));
    retry_left = progress ? bank.retry_init : bank.retry_left;
    rnr_left = progress ? bank.rnr_retry_init : bank.rnr_retry_left;
    rnr_unlimited = (bank.rnr_retry_init == 3'd7);
    seq_error = (ev.kind == EvNak) & (ev.code == NakPsnSeqError);
    taken         = state_ok & ((ev.kind == EvAck) ? ack_in : nak_in) &
        ~(seq_error & rnr_armed & (nak_offset == '0));

    case (ev.kind)
      EvAck, EvNak, EvRnr, EvHost: begin
        if (state_ok && park_answered && ev.kind != EvHost) begin
          dec_write = 1'b1;
          dec_wake = 1'b1;
          dec_bank.timer_park = 1'b0;
          dec_bank.expiry_tick = tick_i;
          dec_bank.retry_left = retry_left;
          dec_bank.rnr_retry_left = rnr_left;
          dec_counts[CntAckDrops] = 1'b1;
        end else if (!taken && ev.kind == EvHost) begin
          // Not an outstanding packet of an RC QP in RTS or SQD: the QP still
          // goes to ERR, without a CQE
          dec_err   = (common.state != QpsReset) & (common.state != QpsErr);
          dec_cause = ErrLocalOp;
        end else if (!taken) begin
          dec_counts[CntAckDrops] = 1'b1;
        end else begin
          dec_write = 1'b1;
          dec_bank.una_psn = (ev.kind == EvAck) ? ev.psn + 1'b1 : ev.psn;
          // The peer has acknowledged nothing new, so a failed payload read
          // completes the oldest unacknowledged WQE in error and the flush on
          // entering ERR takes the rest, in SQ order
          if (ev.kind == EvHost) begin
            dec_bank.una_psn   = bank.una_psn;
            dec_retire_req.psn = bank.una_psn;
          end
          dec_bank.retry_left = retry_left;
          dec_bank.rnr_retry_left = rnr_left;
          if (progress) begin
            dec_bank.rnr_wait = 1'b0;
          end
          dec_retire = progress;
          dec_retire_req.kind = AckKindAck;

          // Every NAK stops the timer
          if (ev.kind != EvAck) begin
            dec_retire = 1'b1;
            dec_retire_req.kind = AckKindNak;
            dec_bank.timer_armed = 1'b0;
            dec_wheel_op = WheelStop;
          end else if (next_psn == dec_bank.una_psn) begin
            dec_bank.timer_armed = 1'b0;
            dec_wheel_op = WheelStop;
          end else if (progress) begin
            dec_bank.timer_armed = (timeout_log2 != '0);
            dec_bank.expiry_tick = restart_expiry;
            dec_wheel_op = WheelRestart;
          end

          if (seq_error) begin
            if (retry_left == '0) begin
              dec_fail        = 1'b1;
              dec_fail_status = StRetryExcErr;
              dec_cause       = ErrRetryExc;
            end else begin
              dec_bank.retry_left = retry_left - 1'b1;
              dec_retire_req.rewind = 1'b1;
              dec_counts[CntRewinds] = 1'b1;
            end
          end else if (ev.kind == EvNak || ev.kind == EvHost) begin
            dec_fail        = 1'b1;
            dec_fail_status = ev.status;
            dec_cause       = (ev.kind == EvHost) ? ErrLocalOp : ErrRemoteNak;
          end else if (ev.kind == EvRnr) begin
            if (!rnr_unlimited && rnr_left == '0) begin
              dec_fail        = 1'b1;
              dec_fail_status = StRnrRetryExcErr;
              dec_cause       = ErrRnrRetryExc;
            end else begin
              dec_bank.rnr_retry_left = rnr_unlimited ? rnr_left : rnr_left - 1'b1;
              dec_bank.rnr_wait = 1'b1;
              dec_bank.expiry_tick = wake_tick;
              dec_retire_req.kind = AckKindRnr;
              dec_retire_req.rewind = 1'b1;
              dec_retire_req.park = 1'b1;
              dec_retire_req.wake_tick = wake_tick;
              dec_counts[CntRnrWaits] = 1'b1;
            end
          end
        end
      end

      // The WQEs before the response are retired and its own is peeked at.
      // The rest is decided once the walk has stopped.
      EvResp: begin
        if (!(state_ok && nak_in)) begin
          dec_counts[CntAckDrops] = 1'b1;
        end else begin
          dec_retire          = 1'b1;
          dec_retire_req.kind = AckKindAck;
          dec_retire_req.psn  = ev.psn - 1'b1;
          dec_retire_req.peek = 1'b1;
        end
      end

      EvTimer: begin
        if (state_ok && bank.active && bank.act_idx == ev.act_idx && timeout_log2 != '0 &&
            span != '0 && !rnr_armed && (ev.exact || bank.timer_armed)) begin
          if (ev.park) begin
            if (park_ok) begin
              dec_write = 1'b1;
              dec_bank.retry_left = bank.retry_left - 1'b1;
              dec_bank.rnr_wait = 1'b1;
              dec_bank.timer_park = 1'b1;
              dec_bank.timer_armed = 1'b0;
              dec_bank.expiry_tick = park_expiry;
              dec_wheel_op = WheelStop;
              dec_retire = 1'b1;
              dec_retire_req.psn = bank.una_psn;
              dec_retire_req.kind = AckKindRnr;
              dec_retire_req.rewind = 1'b1;
              dec_retire_req.park = 1'b1;
              dec_retire_req.wake_tick = park_expiry;
              dec_counts[CntTimeouts] = 1'b1;
              dec_counts[CntRewinds] = 1'b1;
            end
          end else if (tick_after(timer_expiry, horizon_i)) begin
            dec_write = 1'b1;
            // A finished RNR wait gives up expiry_tick to the timer
            dec_bank.rnr_wait = 1'b0;
            dec_bank.timer_armed = 1'b1;
            dec_bank.expiry_tick = timer_expiry;
            dec_wheel_op = WheelRehome;
          end else begin
            dec_write = 1'b1;
            dec_bank.rnr_wait = 1'b0;
            dec_bank.timer_armed = 1'b0;
            dec_wheel_op = WheelStop;
            dec_retire = 1'b1;
            dec_retire_req.psn = bank.una_psn;
            if (bank.retry_left == '0) begin
              dec_fail = 1'b1;
              dec_fail_status = StRetryExcErr;
              dec_cause = ErrRetryExc;
              dec_retire_req.kind = AckKindNak;
            end else begin
              dec_bank.retry_left = bank.retry_left - 1'b1;
              dec_retire_req.kind = AckKindTimeout;
              dec_retire_req.rewind = 1'b1;
              dec_counts[CntTimeouts] = 1'b1;
              dec_counts[CntRewinds] = 1'b1;
            end
          end
        end
      end

      EvCpl: begin
        // The flush of a QP that left for SQE or ERR has completed its WQEs
        if (common.state != QpsReset && common.state != QpsErr && common.state != QpsSqe) begin
          dec_write = 1'b1;
          dec_cpl = 1'b1;
          dec_bank.sq_ci = ev.sq_idx + 1'b1;
          dec_err = (ev.status != StSuccess);
          dec_cause = local_cause(ev.status);
        end
      end

      default: begin
        dec_write = 1'b0;
      end
    endcase

    // An exhausted count completes the WQE at the PSN through an error retire
    if (dec_fail) begin
      dec_err = 1'b1;
      dec_retire_req.exhausted = (dec_fail_status == StRetryExcErr) |
          (dec_fail_status == StRnrRetryExcErr);
      dec_retire_req.kind = AckKindNak;
      if (ev.kind != EvNak || seq_error) begin
        dec_retire_req.code = NakRemoteOperational;
      end
    end

    if (dec_retire_req.rewind) begin
      dec_common = 1'b1;
    end

    // A QP without an active entry has no timer to touch
    if (ev.kind != EvTimer && !bank.active) begin
      dec_wheel_op = WheelNone;
    end
  end

  // ---------------------------------------------------------------------------
  // Stop: implicit NAK, response checks and placement
  // ---------------------------------------------------------------------------
  // Registered at the decision, for the stop cycle
  walk_phase_e                 phase_q;
  logic             [PsnW-1:0] una_before_q;
  logic                        first_rewound_q;
  logic                        exhausted_q;
  logic                        rnr_wait_before_q;
  logic             [     2:0] retry_before_q;
  logic             [     2:0] rnr_retry_before_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The stop note's fields are used by kind
  sch_retire_stop_t            stop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [PsnW-1:0] resume_psn;
  logic                        gap;
  logic                        repeat_gap;
  logic                        resp_op_ok;
  logic                        resp_pos_ok;

  assign stop = sch_rqc_stop_i;

  // The oldest response PSN the READ or atomic still owes
  assign resume_psn = stop.resume_psn;

  // The walker has judged whether the event lies beyond the READ or atomic.
  // A timeout or an exhausted retry count is never an implicit NAK, and
  // neither is a failed payload read, whose error must stand.
  assign gap = stop.gap & (ev.kind != EvTimer) & (ev.kind != EvHost) & ~exhausted_q;
  // One implicit NAK per gap: nothing has moved since the last one
  assign repeat_gap = bank.implicit_nak & (resume_psn == una_before_q);

  assign resp_op_ok = ev.resp_atomic ? ((stop.opcode == WqeCmpSwap) | (stop.opcode == WqeFetchAdd)) :
      (stop.opcode == WqeRead);
  assign resp_pos_ok = ev.resp_last == (stop.last_psn == ev.psn);

  typedef enum logic [2:0] {
    StopFinish = 3'd0,
    StopRewind = 3'd1,
    StopPlace  = 3'd2
  } stop_next_e;

  qpc_req_t                     stop_bank;
  logic                         stop_common;
  logic                         stop_err_clear;
  logic       [NumCounters-1:0] stop_counts;
  stop_next_e                   stop_next;
  wheel_op_e                    stop_wheel_op;
  logic       [      TickW-1:0] stop_wheel_expiry;
  logic       [       PsnW-1:0] response_una;
  logic       [       PsnW-1:0] response_span;

  assign response_una  = ev.psn + 1'b1;
  assign response_span = next_psn - response_una;

  always_comb begin
    stop_bank         = bank;
    stop_common       = 1'b0;
    stop_err_clear    = 1'b0;
    stop_counts       = '0;
    stop_next         = StopFinish;
    stop_wheel_op     = WheelNone;
    stop_wheel_expiry = restart_expiry;

    if (phase_q == WalkFirst && first_rewound_q) begin
      // The walker has already moved a rewind back to the READ or atomic
      if (stop.implicit) begin
        stop_bank.una_psn      = stop.rewind_psn;
        stop_bank.implicit_nak = 1'b1;
      end
    end else if (phase_q == WalkFirst && gap) begin
      // Progress is only what the WQEs before the READ or atomic give
      if (resume_psn != una_before_q) begin
        stop_bank.retry_left     = bank.retry_init;
        stop_bank.rnr_retry_left = bank.rnr_retry_init;
        stop_bank.rnr_wait       = 1'b0;
      end else begin
        stop_bank.retry_left     = retry_before_q;
        stop_bank.rnr_retry_left = rnr_retry_before_q;
        stop_bank.rnr_wait       = rnr_wait_before_q;
      end
      if (repeat_gap) begin
        stop_bank.una_psn = una_before_q;
        stop_err_clear    = 1'b1;
        stop_counts[CntAckDrops] = 1'b1;
      end else begin
        stop_bank.una_psn       = resume_psn;
        stop_bank.implicit_nak  = 1'b1;
        stop_bank.timer_armed   = 1'b0;
        stop_wheel_op           = WheelStop;
        stop_common             = 1'b1;
        stop_err_clear          = 1'b1;
        stop_counts[CntRewinds] = 1'b1;
        stop_next               = StopRewind;
      end
    end else if (phase_q == WalkFirst && ev.kind == EvResp) begin
      if (!stop.rdat || !resp_op_ok || !resp_pos_ok) begin
        stop_counts[CntAckDrops] = 1'b1;
      end else begin
        // In order: the response makes progress like an ACK at its PSN
        stop_bank.una_psn = response_una;
        stop_bank.implicit_nak = 1'b0;
        stop_bank.retry_left = bank.retry_init;
        stop_bank.rnr_retry_left = bank.rnr_retry_init;
        stop_bank.rnr_wait = 1'b0;
        if (response_span == '0) begin
          stop_bank.timer_armed = 1'b0;
          stop_wheel_op = WheelStop;
        end else begin
          stop_bank.timer_armed = (timeout_log2 != '0);
          stop_bank.expiry_tick = restart_expiry;
          stop_wheel_op = WheelRestart;
        end
        stop_next = StopPlace;
      end
    end else if (phase_q == WalkFirst && bank.una_psn != una_before_q) begin
      stop_bank.implicit_nak = 1'b0;
    end

    if (!bank.active) begin
      stop_wheel_op = WheelNone;
    end

    // The last record retires a WQE in the same cycle
    if (!sch_rqc_rec_i.empty) begin
      stop_bank.sq_ci = sch_rqc_rec_i.sq_idx + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  logic                          cqe_valid_q;
  cqe_req_t                      cqe_q;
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
  logic            [MsgLenW-1:0] offset_q;
  logic            [MsgLenW-1:0] length_q;
  logic            [       63:0] laddr_q;
  logic            [       63:0] va_q;
  logic                          len_bad;
  /* verilator lint_off UNUSEDSIGNAL */
  // The status is judged before the answer is kept
  mtt_rsp_t                      mtt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          local_fail;
  cqe_status_e                   local_status;

  assign cqe_free = ~cqe_valid_q | rqc_cqe_req_ready_i;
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

  // A response that fails its local checks completes its WQE with the error
  // Response longer than its WQE
  assign len_bad = ~ev.resp_atomic & ((33'(offset_q) + 33'(ev.pay_len)) > 33'(length_q));

  assign local_fail = ((state_q == ExecAddr) & len_bad) |
      ((state_q == ExecMttWait) & mtt_rsp_valid_i &
       ((mtt_rsp_i.status != KeyOk) | (ev.resp_atomic & (mtt_rsp_i.seg1_len != '0))));
  assign local_status = (state_q == ExecAddr) ? StLocLenErr : StLocProtErr;

  logic place_more;
  assign place_more = ev.resp_atomic | (ev.pay_len != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ExecIdle;
      grant_q <= '0;
    end else begin
      case (state_q)
        ExecIdle: begin
          if (|lane_req_i) begin
            state_q <= ExecPsn;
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
            state_q <= ExecDrain;
          end else if (place_more) begin
            state_q <= ExecMtt;
          end else begin
            state_q <= ev.resp_last ? ExecDrain : ExecDone;
          end
        end
        ExecMtt: begin
          if (mtt_req_ready_i) begin
            state_q <= ExecMttWait;
          end
        end
        ExecMttWait: begin
          if (mtt_rsp_valid_i) begin
            if (local_fail) begin
              state_q <= ExecDrain;
            end else begin
              state_q <= ev.resp_atomic ? ExecAtomic : ExecPlace;
            end
          end
        end
        // A response that is not the last leaves its payload to the placement
        // and frees the stage. The last one waits until the placement is idle,
        // which is when every beat of the WQE has gone to the DMA, so the CQE
        // write is fenced behind them.
        ExecPlace: begin
          if (place_ready_i) begin
            state_q <= ev.resp_last ? ExecDrain : ExecDone;
          end
        end
        ExecDrain: begin
          if (place_ready_i) begin
            state_q <= (ev.resp_last || fail_q) ? ExecRetire : ExecDone;
          end
        end
        ExecAtomic: begin
          if (place_ready_i && atomic_req_ready_i) begin
            state_q <= ExecBeat;
          end
        end
        ExecBeat: begin
          if (atomic_beat_ready_i) begin
            state_q <= ExecRetire;
          end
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
    end

    // An implicit NAK rewinds to the READ or atomic with a second walk
    if (stop_take && phase_q == WalkFirst && stop_next == StopRewind) begin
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
    if (stop_take && phase_q == WalkFirst) begin
      result_q.write_req    <= 1'b1;
      result_q.write_common <= result_q.write_common | stop_common;
      result_q.counts       <= result_q.counts | stop_counts;
      if (stop_err_clear) begin
        result_q.err <= 1'b0;
      end
      offset_q <= MsgLenW'(ev.psn - stop.first_psn) << mtu_shift(common.mtu);
      laddr_q  <= stop.laddr;
      length_q <= stop.length;
    end

    // The last response retires its WQE, and a local error fails it
    if (state_q == ExecAddr) begin
      va_q <= laddr_q + 64'(offset_q);
    end
    if (state_q == ExecMttWait && mtt_rsp_valid_i) begin
      mtt_q <= mtt_rsp_i;
    end
    if (state_q == ExecPlace && place_ready_i) begin
      result_q.placed <= 1'b1;
    end
    if (state_q == ExecAddr) begin
      retire_q         <= '0;
      retire_q.act_idx <= bank.act_idx;
      retire_q.qpn     <= ev.qpn;
      retire_q.psn     <= ev.psn;
      retire_q.kind    <= AckKindAck;
      retire_q.answer  <= 1'b1;
      phase_q          <= WalkAnswer;
    end
    if (local_fail) begin
      retire_q         <= '0;
      retire_q.act_idx <= bank.act_idx;
      retire_q.qpn     <= ev.qpn;
      retire_q.psn     <= stop.first_psn;
      retire_q.kind    <= AckKindNak;
      retire_q.code    <= NakRemoteOperational;
      phase_q          <= WalkAnswer;
      fail_q           <= 1'b1;
      fail_status_q    <= local_status;
      result_q.err     <= 1'b1;
      result_q.cause   <= (local_status == StLocLenErr) ? ErrLocalLen : ErrLocalProt;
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

  assign rqc_epoch_note_valid_o = note_valid_q;
  assign rqc_epoch_note_o       = note_q;

  // Wake of a QP parked on its timer whose peer answered
  logic wake_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q <= 1'b0;
    end else begin
      wake_valid_q <= (state_q == ExecDecide) & dec_wake;
    end
  end

  assign rqc_sch_wake_valid_o = wake_valid_q;
  assign rqc_sch_wake_qpn_o   = note_q.qpn;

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
  assign done_o = decide_done | stop_done | cpl_done | (state_q == ExecDone);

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
  assign rqc_sch_retire_valid_o = (state_q == ExecRetire);
  assign rqc_sch_retire_o       = retire_q;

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

  always_comb begin
    place_valid_o         = (state_q == ExecPlace);
    place_job_o           = '0;
    place_job_o.pkt       = ev.pkt;
    place_job_o.word      = ev.word;
    place_job_o.pay_off   = ev.pay_off;
    place_job_o.seg0_addr = mtt_q.seg0_addr;
    place_job_o.seg0_len  = mtt_q.seg0_len;
    place_job_o.seg1_addr = mtt_q.seg1_addr;
    place_job_o.seg1_len  = mtt_q.seg1_len;
  end

  always_comb begin
    // The atomic write waits for an earlier response's placement to end
    atomic_req_valid_o  = (state_q == ExecAtomic) & place_ready_i;
    atomic_req_o        = '0;
    atomic_req_o.addr   = mtt_q.seg0_addr;
    atomic_req_o.len    = DmaRdLenW'(AtomicW / 8);
    atomic_beat_valid_o = (state_q == ExecBeat);
    atomic_beat_o       = '0;
    atomic_beat_o.data  = DataW'(ev.atomic_orig);
    atomic_beat_o.last  = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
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
      cqe_next.status   = (fail_q && sch_rqc_rec_i.last) ? fail_status_q : StSuccess;
      cqe_next.byte_len = sch_rqc_rec_i.byte_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_valid_q <= 1'b0;
    end else if (rec_post || cpl_post) begin
      cqe_valid_q <= 1'b1;
    end else if (rqc_cqe_req_ready_i) begin
      cqe_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_post || cpl_post) begin
      cqe_q <= cqe_next;
    end
  end

  assign rqc_cqe_req_valid_o = cqe_valid_q;
  assign rqc_cqe_req_o       = cqe_q;

endmodule
