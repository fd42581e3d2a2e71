// Decision and retirement stage of requester completion.
// It serves the lanes one event at a time: in the grant cycle it asks the
// scheduler for the QP's next PSN, registers the answer, then decides the outcome (range
// check, retry counts, rewind, RNR wait, timer) and hands the lane its new
// requester bank, then it sends the retire request and turns the records into
// CQEs. Lock and write-back stay in the lanes, so they overlap this stage.
module cps_rqc_exec
  import cps_pkg::*;
  import cps_rqc_pkg::*;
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
    output logic                          rqc_sch_retire_valid_o,
    input  logic                          rqc_sch_retire_ready_i,
    output sch_retire_req_t               rqc_sch_retire_o,
    input  logic                          sch_rqc_rec_valid_i,
    output logic                          sch_rqc_rec_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The QPN of a record is the granted lane's
    input  sch_retire_rec_t               sch_rqc_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [ActIdxW-1:0] rqc_sch_psn_idx_o,
    input  logic            [   PsnW-1:0] sch_rqc_next_psn_i,
    output logic                          rqc_epoch_note_valid_o,
    output epoch_note_t                   rqc_epoch_note_o,

    // Completions
    output logic     rqc_cqe_req_valid_o,
    input  logic     rqc_cqe_req_ready_i,
    output cqe_req_t rqc_cqe_req_o
);

  typedef enum logic [2:0] {
    ExecIdle    = 3'd0,
    ExecPsn     = 3'd1,
    ExecDecide  = 3'd2,
    ExecRetire  = 3'd3,
    ExecRecords = 3'd4,
    ExecCpl     = 3'd5
  } exec_state_e;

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

    dec_retire_req = '0;
    dec_retire_req.act_idx = bank.act_idx;
    dec_retire_req.qpn = ev.qpn;
    dec_retire_req.psn = ev.psn;
    dec_retire_req.code = ev.code;
    dec_retire_req.epoch = next_epoch;

    progress = (ev.kind == EvAck) ? (ack_offset != '0) : ((ev.kind != EvHost) & (nak_offset != '0));
    retry_left = progress ? bank.retry_init : bank.retry_left;
    rnr_left = progress ? bank.rnr_retry_init : bank.rnr_retry_left;
    rnr_unlimited = (bank.rnr_retry_init == 3'd7);
    seq_error = (ev.kind == EvNak) & (ev.code == NakPsnSeqError);
    taken         = state_ok & ((ev.kind == EvAck) ? ack_in : nak_in) &
        ~(seq_error & rnr_armed & (nak_offset == '0));

    case (ev.kind)
      EvAck, EvNak, EvRnr, EvHost: begin
        if (!taken && ev.kind == EvHost) begin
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

      EvTimer: begin
        if (state_ok && bank.active && bank.act_idx == ev.act_idx && timeout_log2 != '0 &&
            span != '0 && !rnr_armed && (ev.exact || bank.timer_armed)) begin
          dec_write = 1'b1;
          // A finished RNR wait gives up expiry_tick to the timer
          dec_bank.rnr_wait = 1'b0;
          if (tick_after(timer_expiry, horizon_i)) begin
            dec_bank.timer_armed = 1'b1;
            dec_bank.expiry_tick = timer_expiry;
            dec_wheel_op = WheelRehome;
          end else begin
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
        if (common.state != QpsReset && common.state != QpsErr) begin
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
  // Sequencing
  // ---------------------------------------------------------------------------
  logic            cqe_valid_q;
  cqe_req_t        cqe_q;
  logic            cqe_free;
  logic            rec_take;
  logic            rec_post;
  logic            cpl_post;
  logic            cpl_done;
  cqe_req_t        cqe_next;
  sch_retire_req_t retire_q;
  logic            fail_q;
  cqe_status_e     fail_status_q;
  lane_done_t      result_q;
  logic            note_valid_q;
  epoch_note_t     note_q;
  logic            decide_done;

  assign cqe_free = ~cqe_valid_q | rqc_cqe_req_ready_i;
  assign decide_done = (state_q == ExecDecide) & ~dec_retire & (~dec_cpl | cqe_free);

  assign rec_take = (state_q == ExecRecords) & sch_rqc_rec_valid_i & cqe_free;
  assign rec_post    = rec_take & ~sch_rqc_rec_i.empty &
      (sch_rqc_rec_i.signaled | common.sig_all | (fail_q & sch_rqc_rec_i.last));
  assign sch_rqc_rec_ready_o = rec_take;

  // A completion's CQE goes out from the decision cycle when the slot is free
  assign cpl_done = ((state_q == ExecCpl) | ((state_q == ExecDecide) & dec_cpl & ~dec_retire)) &
      cqe_free;
  assign cpl_post = cpl_done & ((ev.status != StSuccess) | ev.signaled | common.sig_all);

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
          if (rec_take && sch_rqc_rec_i.last) begin
            state_q <= ExecIdle;
            grant_q <= '0;
          end
        end
        ExecCpl: begin
          if (cpl_done) begin
            state_q <= ExecIdle;
            grant_q <= '0;
          end
        end
        default: begin
          state_q <= ExecIdle;
          grant_q <= '0;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ExecDecide) begin
      retire_q              <= dec_retire_req;
      fail_q                <= dec_fail;
      fail_status_q         <= dec_fail_status;
      result_q.write_req    <= dec_write;
      result_q.write_common <= dec_common;
      result_q.err          <= dec_err;
      result_q.cause        <= dec_cause;
      result_q.counts       <= dec_counts;
    end
  end

  // Epoch note, with the retire request's first cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid_q <= 1'b0;
    end else begin
      note_valid_q <= (state_q == ExecDecide) & dec_retire & dec_retire_req.rewind;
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

  // Timer-wheel command
  logic       wheel_valid_q;
  wheel_cmd_t wheel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wheel_valid_q <= 1'b0;
    end else begin
      wheel_valid_q <= (state_q == ExecDecide) & (dec_wheel_op != WheelNone);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ExecDecide) begin
      wheel_q.op      <= dec_wheel_op;
      wheel_q.act_idx <= (ev.kind == EvTimer) ? ev.act_idx : bank.act_idx;
      wheel_q.timeout <= bank.timeout;
      wheel_q.expiry  <= dec_wheel_expiry;
    end
  end

  assign wheel_cmd_valid_o = wheel_valid_q;
  assign wheel_cmd_o       = wheel_q;

  // Lane updates
  assign lane_grant_o      = grant_q;
  assign dec_upd_o         = (state_q == ExecDecide);
  assign dec_req_bank_o    = dec_bank;
  assign dec_epoch_o       = dec_common ? next_epoch : common.epoch;
  assign sq_ci_upd_o       = rec_take & ~sch_rqc_rec_i.empty;
  assign sq_ci_o           = sch_rqc_rec_i.sq_idx + 1'b1;
  assign done_o            = decide_done | (rec_take & sch_rqc_rec_i.last) | cpl_done;

  always_comb begin
    result_o = result_q;
    if (state_q == ExecDecide) begin
      result_o.write_req    = dec_write;
      result_o.write_common = dec_common;
      result_o.err          = dec_err;
      result_o.cause        = dec_cause;
      result_o.counts       = dec_counts;
    end
  end

  // Retire request
  assign rqc_sch_retire_valid_o = (state_q == ExecRetire);
  assign rqc_sch_retire_o       = retire_q;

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
