// Outcome of one requester completion event: the range check, retry counts,
// rewinds, RNR waits, timer checks, held error NAKs and scheduler
// completions, worked out from the locked QP's banks and the scheduler's next
// PSN. It is combinational, and the decision stage registers what it keeps.
module cps_rqc_decide
  import cps_pkg::*;
  import cps_rqc_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // a few common fields, event fields by kind
    input rqc_ev_t     ev_i,
    input qpc_common_t common_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input qpc_req_t    bank_i,

    input logic [ PsnW-1:0] sch_next_psn_i,
    input logic [ PsnW-1:0] sch_sent_psn_i,
    input logic [ PsnW-1:0] sch_high_psn_i,
    input logic             sch_retx_i,
    input logic             sch_resume_i,
    input logic [TimeW-1:0] tick_i,
    input logic [TimeW-1:0] horizon_i,
    input logic             check_withdrawn_i,
    input logic             landed_i,

    // Values the stop stage shares
    output logic [  PsnW-1:0] next_psn_o,
    output logic [       4:0] timeout_log2_o,
    output logic [ TimeW-1:0] restart_expiry_o,
    output logic [EpochW-1:0] next_epoch_o,

    output qpc_req_t                          dec_req_bank_o,
    output logic                              dec_write_o,
    output logic                              dec_common_o,
    output logic                              dec_retire_o,
    output logic                              dec_cpl_o,
    output logic                              dec_fail_o,
    output cqe_status_e                       dec_fail_status_o,
    output logic                              dec_err_o,
    output qp_err_e                           dec_cause_o,
    output logic            [NumCounters-1:0] dec_counts_o,
    output sch_retire_req_t                   dec_retire_req_o,
    output wheel_op_e                         dec_wheel_op_o,
    output logic                              dec_settle_o,
    output logic            [      TimeW-1:0] dec_wheel_expiry_o,
    output logic                              dec_wake_o
);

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
  function automatic logic tick_after(logic [TimeW-1:0] a, logic [TimeW-1:0] b);
    logic [TimeW-1:0] distance;
    distance = a - b;
    return ~distance[TimeW-1] & (distance != '0);
  endfunction

  logic [    PsnW-1:0] next_psn;
  logic [    PsnW-1:0] span;
  logic [    PsnW-1:0] live_next;
  logic [    PsnW-1:0] live_span;
  logic [    PsnW-1:0] ack_offset;
  logic [    PsnW-1:0] nak_offset;
  logic                state_ok;
  logic                ack_in;
  logic                nak_in;
  logic                nak_in_live;
  logic [    PsnW-1:0] high_span;
  logic                nak_in_high;
  logic [    PsnW-1:0] out_span;
  logic                nak_in_out;
  logic                seq_error;
  logic                err_nak;
  logic                nak_ahead;
  logic                held_own;
  logic                nak_hold;
  logic                range_in;
  logic                ack_ahead;
  logic                rnr_armed;
  logic [         4:0] timeout_log2;
  logic                coarse;
  logic [   TimeW-1:0] timeout_span;
  logic [   TimeW-1:0] restart_expiry;
  logic [   TimeW-1:0] exact_expiry;
  logic [   TimeW-1:0] bank_expiry;
  logic [   TimeW-1:0] timer_expiry;
  logic                timer_after_horizon;
  logic [   TimeW-1:0] wake_tick;
  logic [  EpochW-1:0] next_epoch;
  logic [RingIdxW-1:0] cpl_behind;
  logic                cpl_done;

  // The flag is per scheduler entry, so only an active QP's counts
  logic landed;

  assign landed = landed_i & bank_i.active;

  // ACKs, sequence-error NAKs and RNR NAKs are checked against everything
  // sent, which after a rewind reaches past the retransmission's send point.
  // READ responses and atomic ACKs, and ACKs and NAKs while a park is under
  // way, keep to what has been sent since the rewind.
  assign live_next = bank_i.active ? sch_next_psn_i : bank_i.una_psn;
  assign live_span = live_next - bank_i.una_psn;
  assign next_psn = (bank_i.active && !bank_i.rnr_wait && !bank_i.timer_park) ? sch_sent_psn_i :
      live_next;
  assign span = next_psn - bank_i.una_psn;
  assign ack_offset = ev_i.psn - bank_i.una_psn + 1'b1;
  assign nak_offset = ev_i.psn - bank_i.una_psn;
  assign ack_in = (ack_offset <= span);
  assign nak_in = (nak_offset < span);
  assign nak_in_live = (nak_offset < live_span);
  assign seq_error = (ev_i.kind == EvNak) & (ev_i.code == NakPsnSeqError);
  assign err_nak = (ev_i.kind == EvNak) & (ev_i.code != NakPsnSeqError);

  // Error NAKs are taken up to the highest PSN sent. Past the live send point
  // the walker counts the WQEs before the NAK as sent (ahead), whether a
  // rewind made them unsent or the entry has fetched them again and never cut
  // them.
  assign high_span = sch_high_psn_i - bank_i.una_psn;
  assign nak_in_high = bank_i.active & (nak_offset < high_span);
  assign nak_ahead = (ev_i.kind == EvHeld) | (err_nak & ~nak_in_live);

  // A QP out of the table has sent up to its resume point, and a
  // retransmission it left part way had reached act_idx PSNs beyond that. Its
  // error NAK is held in the context, and the entry it is admitted to next
  // raises the held event once it has fetched its WQEs.
  assign out_span = bank_i.next_psn - bank_i.una_psn + PsnW'(bank_i.act_idx);
  assign nak_in_out = (nak_offset < out_span);
  assign nak_hold = state_ok & err_nak & ~bank_i.active & nak_in_out &
      (bank_i.send_offset[1:0] == '0);

  // The held event must still find the QP on its entry, and a NAK in its bank
  assign held_own = bank_i.active & (bank_i.act_idx == ev_i.act_idx) & (ev_i.code != '0) &
      ~nak_offset[PsnW-1];

  always_comb begin
    case (ev_i.kind)
      EvAck:   range_in = ack_in;
      EvRnr:   range_in = nak_in;
      EvNak:   range_in = seq_error ? nak_in : nak_in_high;
      EvHeld:  range_in = held_own;
      default: range_in = nak_in_live;
    endcase
  end

  assign ack_ahead = (ack_offset > live_span);
  assign state_ok = (common_i.svc == SvcRc) & ((common_i.state == QpsRts) | (common_i.state == QpsSqd));
  assign rnr_armed = bank_i.rnr_wait & expiry_after(bank_i.expiry_tick, tick_i);

  assign timeout_log2 = bank_i.timeout;
  assign coarse = expiry_coarse(timeout_log2);
  assign timeout_span = TimeW'(1) << timeout_log2;
  assign restart_expiry = tick_i + timeout_span + 1'b1;
  // A bucket set by a send sits at most 31 ticks ahead
  assign exact_expiry   = (timeout_span > TimeW'(TimerBuckets - 2)) ?
      ev_i.tick + timeout_span - TimeW'(TimerBuckets - 2) : ev_i.tick;
  assign bank_expiry = expiry_unpack(bank_i.expiry_tick, tick_i);
  assign timer_expiry = ev_i.exact ? exact_expiry : bank_expiry;
  // The context's own expiry is compared in its packed form, off the unpack path
  assign timer_after_horizon = ev_i.exact ? tick_after(
      exact_expiry, horizon_i
  ) : expiry_after(
      bank_i.expiry_tick, horizon_i
  );
  assign wake_tick = tick_i + ev_i.delay;
  assign next_epoch = common_i.epoch + 1'b1;

  // A UC message whose packet before the last failed has completed at that
  // packet, so its own completion, or a second failure, finds sq_ci past it
  assign cpl_behind = bank_i.sq_ci - ev_i.sq_idx;
  assign cpl_done = (cpl_behind != '0) & ~cpl_behind[RingIdxW-1];

  // A park takes the timeout early and holds the retransmission until the
  // expiry. The later of the bucket's and the context's expiry is used, because
  // a restart by an ACK after the check left the wheel moves only the context.
  logic [  TimeW-1:0] park_expiry;
  logic [ExpiryW-1:0] park_expiry_packed;
  logic               park_ok;
  logic               park_answered;
  logic               park_late;
  logic               park_room_context;
  logic               park_room_wheel;

  assign park_late = bank_i.timer_armed & ev_i.exact & expiry_after(
      bank_i.expiry_tick, exact_expiry
  );
  assign park_expiry = park_late ? bank_expiry : timer_expiry;
  assign park_expiry_packed = (park_late | ~ev_i.exact) ? bank_i.expiry_tick : expiry_pack(
      exact_expiry, coarse
  );
  assign park_room_context = expiry_after(bank_i.expiry_tick, horizon_i + 1'b1);
  assign park_room_wheel = ev_i.exact ? tick_after(
      exact_expiry, horizon_i + 1'b1
  ) : park_room_context;
  assign park_ok = (bank_i.retry_left != '0) & (park_late ? park_room_context : park_room_wheel);

  // An ACK or NAK at or after una_psn for a QP parked on its timer shows that
  // the peer is alive, so the QP is woken at once and sends again from una_psn.
  // That holds while its entry is still leaving or waits in place too.
  assign park_answered = bank_i.timer_park & ~nak_offset[PsnW-1];

  always_comb begin
    logic       progress;
    logic [2:0] retry_left;
    logic [2:0] rnr_left;
    logic       rnr_unlimited;
    logic       taken;
    logic       repeat_ack;

    dec_req_bank_o = bank_i;
    dec_write_o = 1'b0;
    dec_common_o = 1'b0;
    dec_retire_o = 1'b0;
    dec_cpl_o = 1'b0;
    dec_fail_o = 1'b0;
    dec_fail_status_o = StSuccess;
    dec_err_o = 1'b0;
    dec_cause_o = ErrRemoteNak;
    dec_counts_o = '0;
    dec_wheel_op_o = WheelNone;
    dec_wheel_expiry_o = timer_expiry;
    dec_settle_o = 1'b0;
    dec_wake_o = 1'b0;

    dec_retire_req_o = '0;
    dec_retire_req_o.act_idx = bank_i.act_idx;
    dec_retire_req_o.qpn = ev_i.qpn;
    dec_retire_req_o.psn = ev_i.psn;
    dec_retire_req_o.code = ev_i.code;
    dec_retire_req_o.epoch = next_epoch;
    dec_retire_req_o.resume_psn = bank_i.una_psn;
    dec_retire_req_o.ahead = nak_ahead;

    progress = (ev_i.kind == EvAck) ? (ack_offset != '0) : ((ev_i.kind != EvHost) & (nak_offset != '0));
    retry_left = progress ? bank_i.retry_init : bank_i.retry_left;
    rnr_left = progress ? bank_i.rnr_retry_init : bank_i.rnr_retry_left;
    rnr_unlimited = (bank_i.rnr_retry_init == 3'd7);
    // While implicit_nak holds una_psn at the resume PSN of an unanswered READ
    // or atomic, an ACK with progress is that gap again. It is dropped here,
    // because a walk after the exit's drain no longer finds the WQE.
    repeat_ack = (ev_i.kind == EvAck) & progress & bank_i.implicit_nak;
    // A sequence-error NAK at the PSN of a rewind still in progress repeats
    // the loss that started it, for example a NAK the link duplicated
    taken = state_ok & range_in & ~(seq_error & rnr_armed & (nak_offset == '0)) &
        ~(seq_error & bank_i.active & (sch_retx_i | sch_resume_i) & (nak_offset == '0)) &
        ~repeat_ack;

    case (ev_i.kind)
      EvAck, EvNak, EvRnr, EvHost, EvHeld: begin
        if (state_ok && park_answered && !bank_i.active && ev_i.kind != EvHost &&
            ev_i.kind != EvHeld) begin
          dec_write_o = 1'b1;
          dec_wake_o = 1'b1;
          dec_req_bank_o.timer_park = 1'b0;
          dec_req_bank_o.expiry_tick = expiry_pack(tick_i, 1'b0);
          dec_req_bank_o.retry_left = retry_left;
          dec_req_bank_o.rnr_retry_left = rnr_left;
          dec_counts_o[CntAckDrops] = ~nak_hold;
        end else if (!taken && ev_i.kind == EvHost) begin
          // Not an outstanding packet of an RC QP in RTS or SQD: the QP still
          // goes to ERR, without a CQE
          dec_err_o   = (common_i.state != QpsReset) & (common_i.state != QpsErr);
          dec_cause_o = ErrLocalOp;
        end else if (!taken) begin
          dec_write_o = nak_hold;
          dec_counts_o[CntAckDrops] = ~nak_hold & (ev_i.kind != EvHeld);
          // The NAK ends an RNR wait at once, like an answer to a park
          if (nak_hold && bank_i.rnr_wait) begin
            dec_wake_o = 1'b1;
            dec_req_bank_o.expiry_tick = expiry_pack(tick_i, 1'b0);
          end
        end else begin
          dec_write_o = 1'b1;
          dec_req_bank_o.una_psn = (ev_i.kind == EvAck) ? ev_i.psn + 1'b1 : ev_i.psn;
          // A sequence-error or RNR NAK after an implicit NAK, or after a rewind
          // that landed on a READ or atomic, rewinds to that WQE at una_psn, which
          // a walk after the exit's drain cannot find. Past it, the NAK is the
          // implicit NAK.
          if ((seq_error || ev_i.kind == EvRnr) && (bank_i.implicit_nak || landed)) begin
            dec_req_bank_o.una_psn = bank_i.una_psn;
            dec_retire_req_o.psn   = bank_i.una_psn;
            if (progress) begin
              dec_req_bank_o.implicit_nak = 1'b1;
            end
          end
          // The peer has acknowledged nothing new, so a failed payload read
          // completes the oldest unacknowledged WQE in error and the flush on
          // entering ERR takes the rest, in SQ order
          if (ev_i.kind == EvHost) begin
            dec_req_bank_o.una_psn = bank_i.una_psn;
            dec_retire_req_o.psn   = bank_i.una_psn;
          end
          dec_req_bank_o.retry_left = retry_left;
          dec_req_bank_o.rnr_retry_left = rnr_left;
          if (progress) begin
            dec_req_bank_o.rnr_wait = 1'b0;
          end
          dec_retire_o = progress;
          dec_retire_req_o.kind = AckKindAck;

          if (ev_i.kind != EvAck) begin
            dec_retire_o = 1'b1;
            dec_retire_req_o.kind = AckKindNak;
          end

          // An ACK past the retransmission's send point retires through a
          // rewind to the PSN after it, which also moves the send point there.
          // The NAK form of the request covers the same WQEs.
          if (ev_i.kind == EvAck && ack_ahead) begin
            dec_retire_req_o.kind   = AckKindNak;
            dec_retire_req_o.code   = NakPsnSeqError;
            dec_retire_req_o.psn    = ev_i.psn + 1'b1;
            dec_retire_req_o.rewind = 1'b1;
          end

          // After a rewind that landed on a READ or atomic at una_psn, an ACK with
          // progress is an implicit NAK that rewinds there again, with the retry
          // counts kept. It is decided here, because a walk after the exit's
          // drain would no longer find the WQE.
          if (ev_i.kind == EvAck && landed && progress) begin
            dec_req_bank_o.una_psn        = bank_i.una_psn;
            dec_req_bank_o.retry_left     = bank_i.retry_left;
            dec_req_bank_o.rnr_retry_left = bank_i.rnr_retry_left;
            dec_req_bank_o.rnr_wait       = bank_i.rnr_wait;
            dec_req_bank_o.implicit_nak   = 1'b1;
            dec_req_bank_o.timer_armed    = 1'b0;
            dec_wheel_op_o                = WheelStop;
            dec_retire_req_o.kind         = AckKindNak;
            dec_retire_req_o.code         = NakPsnSeqError;
            dec_retire_req_o.psn          = bank_i.una_psn;
            dec_retire_req_o.rewind       = 1'b1;
            dec_counts_o[CntRewinds]      = 1'b1;
          end

          // An ACK or remote error NAK that walks can still turn out to be an
          // implicit NAK, and the NAK a repeat of one, which must leave the timer
          // running, so we settle its timer when the walk stops. Rewinds and
          // failed reads stop it here.
          dec_settle_o = (ev_i.kind == EvAck) ? (progress & ~landed) : (err_nak | (ev_i.kind == EvHeld));
          if (!dec_settle_o && (ev_i.kind != EvAck || next_psn == dec_req_bank_o.una_psn)) begin
            dec_req_bank_o.timer_armed = 1'b0;
            dec_wheel_op_o = WheelStop;
          end

          if (seq_error) begin
            if (retry_left == '0) begin
              dec_fail_o        = 1'b1;
              dec_fail_status_o = StRetryExcErr;
              dec_cause_o       = ErrRetryExc;
            end else begin
              dec_req_bank_o.retry_left = retry_left - 1'b1;
              dec_retire_req_o.rewind   = 1'b1;
              dec_counts_o[CntRewinds]  = 1'b1;
            end
          end else if (ev_i.kind == EvNak || ev_i.kind == EvHost || ev_i.kind == EvHeld) begin
            dec_fail_o        = 1'b1;
            dec_fail_status_o = ev_i.status;
            dec_cause_o       = (ev_i.kind == EvHost) ? ErrLocalOp : ErrRemoteNak;
          end else if (ev_i.kind == EvRnr) begin
            if (!rnr_unlimited && rnr_left == '0) begin
              dec_fail_o        = 1'b1;
              dec_fail_status_o = StRnrRetryExcErr;
              dec_cause_o       = ErrRnrRetryExc;
            end else begin
              dec_req_bank_o.rnr_retry_left = rnr_unlimited ? rnr_left : rnr_left - 1'b1;
              dec_req_bank_o.rnr_wait = 1'b1;
              dec_req_bank_o.expiry_tick = expiry_pack(wake_tick, 1'b0);
              dec_retire_req_o.kind = AckKindRnr;
              dec_retire_req_o.rewind = 1'b1;
              dec_retire_req_o.park = 1'b1;
              dec_retire_req_o.wake_tick = wake_tick;
              dec_counts_o[CntRnrWaits] = 1'b1;
            end
          end
        end
      end

      // The WQEs before the response are retired and its own is peeked at.
      // The rest is decided once the walk has stopped.
      EvResp: begin
        if (!(state_ok && nak_in_live)) begin
          dec_counts_o[CntAckDrops] = 1'b1;
        end else begin
          dec_retire_o          = 1'b1;
          dec_retire_req_o.kind = AckKindAck;
          dec_retire_req_o.psn  = ev_i.psn - 1'b1;
          dec_retire_req_o.peek = 1'b1;
        end
      end

      EvTimer: begin
        if (state_ok && bank_i.active && bank_i.act_idx == ev_i.act_idx && timeout_log2 != '0 &&
            live_span != '0 && !rnr_armed && !check_withdrawn_i && (ev_i.exact || bank_i.timer_armed)) begin
          if (ev_i.park) begin
            if (park_ok) begin
              dec_write_o = 1'b1;
              dec_req_bank_o.retry_left = bank_i.retry_left - 1'b1;
              dec_req_bank_o.rnr_wait = 1'b1;
              dec_req_bank_o.timer_park = 1'b1;
              dec_req_bank_o.timer_armed = 1'b0;
              dec_req_bank_o.expiry_tick = park_expiry_packed;
              dec_wheel_op_o = WheelStop;
              dec_retire_o = 1'b1;
              dec_retire_req_o.psn = bank_i.una_psn;
              dec_retire_req_o.kind = AckKindRnr;
              dec_retire_req_o.rewind = 1'b1;
              dec_retire_req_o.park = 1'b1;
              dec_retire_req_o.wake_tick = park_expiry;
              dec_counts_o[CntTimeouts] = 1'b1;
              dec_counts_o[CntRewinds] = 1'b1;
            end
          end else if (timer_after_horizon) begin
            dec_write_o = 1'b1;
            // A finished RNR wait gives up expiry_tick to the timer
            dec_req_bank_o.rnr_wait = 1'b0;
            dec_req_bank_o.timer_armed = 1'b1;
            dec_req_bank_o.expiry_tick = ev_i.exact ? expiry_pack(exact_expiry, coarse) :
                bank_i.expiry_tick;
            dec_wheel_op_o = WheelRehome;
          end else begin
            dec_write_o = 1'b1;
            dec_req_bank_o.rnr_wait = 1'b0;
            dec_req_bank_o.timer_armed = 1'b0;
            dec_wheel_op_o = WheelStop;
            dec_retire_o = 1'b1;
            dec_retire_req_o.psn = bank_i.una_psn;
            if (bank_i.retry_left == '0) begin
              dec_fail_o = 1'b1;
              dec_fail_status_o = StRetryExcErr;
              dec_cause_o = ErrRetryExc;
              dec_retire_req_o.kind = AckKindNak;
            end else begin
              dec_req_bank_o.retry_left = bank_i.retry_left - 1'b1;
              dec_retire_req_o.kind = AckKindTimeout;
              dec_retire_req_o.rewind = 1'b1;
              dec_counts_o[CntTimeouts] = 1'b1;
              dec_counts_o[CntRewinds] = 1'b1;
            end
          end
        end
      end

      EvCpl: begin
        // The flush of a QP that left for SQE or ERR has completed its WQEs
        if (common_i.state != QpsReset && common_i.state != QpsErr && common_i.state != QpsSqe &&
            !cpl_done) begin
          dec_write_o = 1'b1;
          dec_cpl_o = 1'b1;
          dec_req_bank_o.sq_ci = ev_i.sq_idx + 1'b1;
          dec_err_o = (ev_i.status != StSuccess);
          dec_cause_o = local_cause(ev_i.status);
        end
      end

      default: begin
        dec_write_o = 1'b0;
      end
    endcase

    // A park still in the table ends with its exit or hold, which read the
    // context and the wake. An answer that the range takes is applied as well.
    if (state_ok && park_answered && bank_i.active &&
        (ev_i.kind == EvAck || ev_i.kind == EvNak || ev_i.kind == EvRnr)) begin
      dec_write_o = 1'b1;
      dec_wake_o = 1'b1;
      dec_req_bank_o.timer_park = 1'b0;
      if (!taken) begin
        dec_req_bank_o.retry_left = retry_left;
        dec_req_bank_o.rnr_retry_left = rnr_left;
      end
      if (!(taken && ev_i.kind == EvRnr)) begin
        dec_req_bank_o.expiry_tick = expiry_pack(tick_i, 1'b0);
      end
    end

    // Held error NAK: its PSN in next_psn and its status in the low bits of
    // send_offset, which are always zero. The entry it is admitted to next
    // resumes nothing, so the resume point is not needed again.
    if (nak_hold) begin
      dec_req_bank_o.next_psn = ev_i.psn;
      dec_req_bank_o.send_offset[1:0] = nak_class(ev_i.status);
    end

    // An exhausted count completes the WQE at the PSN through an error retire
    if (dec_fail_o) begin
      dec_err_o = 1'b1;
      dec_retire_req_o.exhausted = (dec_fail_status_o == StRetryExcErr) |
          (dec_fail_status_o == StRnrRetryExcErr);
      dec_retire_req_o.kind = AckKindNak;
      if (!err_nak && ev_i.kind != EvHeld) begin
        dec_retire_req_o.code = NakRemoteOperational;
      end
    end

    if (dec_retire_req_o.rewind) begin
      dec_common_o = 1'b1;
    end

    // A QP on its way to ERR drops a held NAK, and the held event takes it.
    // next_psn goes back to una_psn, where a held QP's entry was admitted.
    if (dec_err_o) begin
      dec_req_bank_o.send_offset[1:0] = '0;
      if (bank_i.send_offset[1:0] != '0) begin
        dec_req_bank_o.next_psn = bank_i.una_psn;
      end
    end

    // A QP without an active entry has no timer to touch
    if (ev_i.kind != EvTimer && !bank_i.active) begin
      dec_wheel_op_o = WheelNone;
    end
  end

  assign next_psn_o       = next_psn;
  assign timeout_log2_o   = timeout_log2;
  assign restart_expiry_o = restart_expiry;
  assign next_epoch_o     = next_epoch;

endmodule
