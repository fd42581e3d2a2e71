// Stop stage of requester completion: what the event means once the
// scheduler's walk has stopped at a WQE. An event beyond an unanswered READ or
// atomic is an implicit NAK, taken once per gap, except an error NAK inside a
// READ's own responses, which fails that READ. An error NAK whose walk finds
// no WQE is held in the context. A READ response or atomic ACK that answers
// its WQE in order goes on to placement. It is combinational.
module cps_rqc_stop
  import cps_pkg::*;
  import cps_rqc_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // kind, PSN, flags, stop fields by kind, record place
    input rqc_ev_t          ev_i,
    input sch_retire_stop_t stop_i,
    input sch_retire_rec_t  rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input qpc_req_t         bank_i,

    // Registered at the decision
    input walk_phase_e            phase_i,
    input logic        [PsnW-1:0] una_before_i,
    input logic                   first_rewound_i,
    input logic                   exhausted_i,
    input logic                   rnr_wait_before_i,
    input logic        [     2:0] retry_before_i,
    input logic        [     2:0] rnr_retry_before_i,
    input logic                   settle_i,
    input logic                   retired_i,
    input logic                   hold_ok_i,
    input logic        [     1:0] held_class_i,
    input logic        [PsnW-1:0] held_psn_i,

    input logic [ PsnW-1:0] next_psn_i,
    input logic [ PsnW-1:0] sch_next_psn_i,
    input logic [      4:0] timeout_log2_i,
    input logic [TimeW-1:0] restart_expiry_i,
    input logic [TimeW-1:0] tick_i,

    output logic       [       PsnW-1:0] resume_psn_o,
    output qpc_req_t                     stop_req_bank_o,
    output logic                         stop_common_o,
    output logic                         stop_err_clear_o,
    output logic       [NumCounters-1:0] stop_counts_o,
    output stop_next_e                   stop_next_o,
    output logic                         stop_rewind_load_o,
    output logic                         stop_landed_o,
    output logic                         stop_wake_o,
    output wheel_op_e                    stop_wheel_op_o,
    output logic       [      TimeW-1:0] stop_wheel_expiry_o
);

  logic [PsnW-1:0] live_next_psn;
  logic            gap;
  logic            repeat_gap;
  logic            last_before_psn;
  logic            cut_read;
  logic            resp_op_ok;
  logic            resp_pos_ok;

  // The index has pointed at this QP since the grant, so the scheduler's answer is current
  assign live_next_psn = bank_i.active ? sch_next_psn_i : bank_i.una_psn;

  // The oldest response PSN the READ or atomic still owes
  assign resume_psn_o = stop_i.resume_psn;

  // The walker has judged whether the event lies beyond the READ or atomic.
  // A timeout or an exhausted retry count is never an implicit NAK, and
  // neither is a failed payload read, whose error must stand.
  assign gap = stop_i.gap & (ev_i.kind != EvTimer) & (ev_i.kind != EvHost) & ~exhausted_i;
  // One implicit NAK per gap: nothing has moved since the last one. A held
  // error NAK beyond the READ or atomic rewinds to it all the same, because
  // the entry it comes from has sent nothing since its admission.
  assign repeat_gap = bank_i.implicit_nak & (resume_psn_o == una_before_i) & (ev_i.kind != EvHeld);

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the order of the two PSNs is needed
  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_last_cmp (
      .psn_a_i     (stop_i.last_psn),
      .psn_b_i     (ev_i.psn),
      .diff_o      (),
      .equal_o     (),
      .a_before_b_o(last_before_psn),
      .a_after_b_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A responder that fails a READ part way sends its error NAK in place of
  // the response it could not send. So an error NAK after the READ's first
  // PSN and up to its last fails the READ instead of asking for it again.
  assign cut_read = gap & (((ev_i.kind == EvNak) & (ev_i.code != NakPsnSeqError)) |
      (ev_i.kind == EvHeld)) & ~last_before_psn;

  // The rewind request may be loaded without the READ compare, because a
  // failing READ sends its own request instead
  assign stop_rewind_load_o = gap & ~first_rewound_i & ~repeat_gap;

  // A rewind of the decision that the walker did not move lands on a READ or
  // atomic that starts at its PSN
  assign stop_landed_o = (phase_i == WalkFirst) & first_rewound_i & stop_i.rdat & ~stop_i.implicit;

  // An error NAK is taken up to the highest PSN sent, so a walk that finds
  // neither the WQE at its PSN nor a READ or atomic before it met a list
  // emptied for the exit. The NAK is held until the QP is admitted again and
  // its WQEs are back in the list.
  logic miss;

  assign miss = hold_ok_i & rec_i.empty & ~stop_i.gap;

  assign resp_op_ok = ev_i.resp_atomic ? ((stop_i.opcode == WqeCmpSwap) | (stop_i.opcode == WqeFetchAdd)) :
      (stop_i.opcode == WqeRead);
  assign resp_pos_ok = ev_i.resp_last == (stop_i.last_psn == ev_i.psn);

  logic [PsnW-1:0] response_una;
  logic [PsnW-1:0] response_span;

  assign response_una  = ev_i.psn + 1'b1;
  assign response_span = next_psn_i - response_una;

  always_comb begin
    stop_req_bank_o     = bank_i;
    stop_common_o       = 1'b0;
    stop_err_clear_o    = 1'b0;
    stop_counts_o       = '0;
    stop_next_o         = StopFinish;
    stop_wake_o         = 1'b0;
    stop_wheel_op_o     = WheelNone;
    stop_wheel_expiry_o = restart_expiry_i;

    if (phase_i == WalkFirst && first_rewound_i) begin
      // The walker has already moved a rewind back to the READ or atomic
      if (stop_i.implicit) begin
        stop_req_bank_o.una_psn      = stop_i.rewind_psn;
        stop_req_bank_o.implicit_nak = 1'b1;
      end
      // An ACK past the send point rewinds for the implicit NAK alone, so its
      // count, timer stop and progress to the resume PSN are settled here
      if (stop_i.implicit && ev_i.kind == EvAck) begin
        if (resume_psn_o == una_before_i) begin
          stop_req_bank_o.retry_left     = retry_before_i;
          stop_req_bank_o.rnr_retry_left = rnr_retry_before_i;
          stop_req_bank_o.rnr_wait       = rnr_wait_before_i;
        end
        stop_req_bank_o.timer_armed = 1'b0;
        stop_wheel_op_o             = WheelStop;
        stop_counts_o[CntRewinds]   = 1'b1;
      end
    end else if (phase_i == WalkFirst && cut_read) begin
      if (bank_i.una_psn != una_before_i) begin
        stop_req_bank_o.implicit_nak = 1'b0;
      end
      stop_req_bank_o.timer_armed = 1'b0;
      stop_wheel_op_o             = WheelStop;
      stop_next_o                 = StopFail;
    end else if (phase_i == WalkFirst && gap) begin
      // Progress is only what the WQEs before the READ or atomic give
      if (resume_psn_o != una_before_i) begin
        stop_req_bank_o.retry_left     = bank_i.retry_init;
        stop_req_bank_o.rnr_retry_left = bank_i.rnr_retry_init;
        stop_req_bank_o.rnr_wait       = 1'b0;
      end else begin
        stop_req_bank_o.retry_left     = retry_before_i;
        stop_req_bank_o.rnr_retry_left = rnr_retry_before_i;
        stop_req_bank_o.rnr_wait       = rnr_wait_before_i;
      end
      if (repeat_gap) begin
        stop_req_bank_o.una_psn = una_before_i;
        stop_err_clear_o    = 1'b1;
        stop_counts_o[CntAckDrops] = 1'b1;
      end else begin
        stop_req_bank_o.una_psn      = resume_psn_o;
        stop_req_bank_o.implicit_nak = 1'b1;
        stop_req_bank_o.timer_armed  = 1'b0;
        stop_wheel_op_o              = WheelStop;
        stop_common_o                = 1'b1;
        stop_err_clear_o             = 1'b1;
        stop_counts_o[CntRewinds]    = 1'b1;
        stop_next_o                  = StopRewind;
      end
    end else if (phase_i == WalkFirst && miss) begin
      // A NAK held already keeps its place. An RNR wait ends at once, as for
      // a QP without an entry.
      stop_req_bank_o.una_psn        = una_before_i;
      stop_req_bank_o.retry_left     = retry_before_i;
      stop_req_bank_o.rnr_retry_left = rnr_retry_before_i;
      stop_req_bank_o.rnr_wait       = rnr_wait_before_i;
      if (held_class_i != '0) begin
        stop_req_bank_o.next_psn         = held_psn_i;
        stop_req_bank_o.send_offset[1:0] = held_class_i;
      end else begin
        stop_req_bank_o.next_psn         = ev_i.psn;
        stop_req_bank_o.send_offset[1:0] = nak_class(ev_i.status);
      end
      if (rnr_wait_before_i) begin
        stop_req_bank_o.expiry_tick = expiry_pack(tick_i, 1'b0);
        stop_wake_o                 = 1'b1;
      end
      stop_err_clear_o = 1'b1;
    end else if (phase_i == WalkFirst && ev_i.kind == EvResp) begin
      if (!stop_i.rdat || !resp_op_ok || !resp_pos_ok) begin
        stop_counts_o[CntAckDrops] = 1'b1;
        // The walk retires the WQEs ahead of the response before we see the WQE
        // it names. una_psn follows them, as for an ACK of the last one, so that
        // a later rewind never goes back into a retired WQE.
        if (retired_i) begin
          stop_req_bank_o.una_psn = stop_i.first_psn;
          stop_req_bank_o.implicit_nak = 1'b0;
          stop_req_bank_o.retry_left = bank_i.retry_init;
          stop_req_bank_o.rnr_retry_left = bank_i.rnr_retry_init;
          stop_req_bank_o.rnr_wait = 1'b0;
          if (live_next_psn == stop_i.first_psn) begin
            stop_req_bank_o.timer_armed = 1'b0;
            stop_wheel_op_o = WheelStop;
          end else begin
            stop_req_bank_o.timer_armed = (timeout_log2_i != '0);
            stop_req_bank_o.expiry_tick =
                expiry_pack(restart_expiry_i, expiry_coarse(timeout_log2_i));
            stop_wheel_op_o = WheelRestart;
          end
        end
      end else begin
        // In order: the response makes progress like an ACK at its PSN
        stop_req_bank_o.una_psn = response_una;
        stop_req_bank_o.implicit_nak = 1'b0;
        stop_req_bank_o.retry_left = bank_i.retry_init;
        stop_req_bank_o.rnr_retry_left = bank_i.rnr_retry_init;
        stop_req_bank_o.rnr_wait = 1'b0;
        if (response_span == '0) begin
          stop_req_bank_o.timer_armed = 1'b0;
          stop_wheel_op_o = WheelStop;
        end else begin
          stop_req_bank_o.timer_armed = (timeout_log2_i != '0);
          stop_req_bank_o.expiry_tick =
              expiry_pack(restart_expiry_i, expiry_coarse(timeout_log2_i));
          stop_wheel_op_o = WheelRestart;
        end
        stop_next_o = StopPlace;
      end
    end else if (phase_i == WalkFirst) begin
      if (bank_i.una_psn != una_before_i) begin
        stop_req_bank_o.implicit_nak = 1'b0;
      end

      // Timer of an ACK or NAK that was not an implicit NAK after all
      if (settle_i) begin
        if (ev_i.kind == EvNak || ev_i.kind == EvHeld || live_next_psn == bank_i.una_psn) begin
          stop_req_bank_o.timer_armed = 1'b0;
          stop_wheel_op_o = WheelStop;
        end else begin
          stop_req_bank_o.timer_armed = (timeout_log2_i != '0);
          stop_req_bank_o.expiry_tick =
              expiry_pack(restart_expiry_i, expiry_coarse(timeout_log2_i));
          stop_wheel_op_o = WheelRestart;
        end
      end
    end

    if (!bank_i.active) begin
      stop_wheel_op_o = WheelNone;
    end

    // The last record retires a WQE in the same cycle
    if (!rec_i.empty) begin
      stop_req_bank_o.sq_ci = rec_i.sq_idx + 1'b1;
    end
  end

endmodule
