// Retire walker of the send scheduler.
// It answers a retire request by walking the QP's WQE list from its head,
// one record per sent WQE whose last PSN the acknowledgement covers, and
// frees each store entry as it goes. A READ or atomic stops the walk unless
// the request answers it. Every walk leaves a note of the WQE it stopped at,
// with its fields read from the store when the request peeks. The same
// walker completes a WQE that failed its checks once it reaches the head,
// and empties the list of an entry that is leaving the active table. A
// go-back-N request retires up to the rewound PSN first, so the head then
// holds that PSN, and the rewind is applied to the table once no packet of
// the entry is being cut. An error NAK past the send point comes ahead: every
// WQE that starts before its PSN counts as sent, and one never cut gets its
// last PSN from its length, read from the store before it is judged. A step
// that reads a WQE which has not landed yet waits for it without claiming the
// store, and the entry is not picked meanwhile.
module cps_sch_walk
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries = 64,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1
) (
    input logic clk,
    input logic rst_n,

    // Retire requests and records
    input  logic             rqc_sch_retire_valid_i,
    output logic             rqc_sch_retire_ready_o,
    input  sch_retire_req_t  rqc_sch_retire_i,
    output logic             sch_rqc_rec_valid_o,
    input  logic             sch_rqc_rec_ready_i,
    output sch_retire_rec_t  sch_rqc_rec_o,
    output sch_retire_stop_t sch_rqc_stop_o,

    // Error completions
    output logic         cpl_valid_o,
    input  logic         cpl_ready_i,
    output sch_cpl_req_t cpl_o,

    // Table
    input  logic        [ActEntries-1:0] drain_want_i,
    input  logic        [ActEntries-1:0] err_want_i,
    output logic        [   EntIdxW-1:0] walk_idx_o,
    input  logic                         walk_valid_i,
    input  logic        [      QpnW-1:0] walk_qpn_i,
    input  logic                         walk_active_i,
    input  logic        [  WqeListW-1:0] walk_list_len_i,
    input  logic        [      PsnW-1:0] walk_head_first_i,
    input  mtu_code_t                    walk_mtu_i,
    input  logic                         walk_quiet_i,
    input  logic        [     TimeW-1:0] tick_i,
    output logic                         rewind_valid_o,
    output sch_rewind_t                  rewind_o,
    input  logic        [ StoreIdxW-1:0] walk_head_i,
    input  logic        [  RingIdxW-1:0] walk_retire_idx_i,
    input  logic                         walk_head_sent_i,
    input  logic                         walk_head_landed_i,
    input  logic                         walk_head_started_i,
    input  logic                         walk_head_rdat_i,
    input  logic                         walk_head_cut_i,
    input  logic                         walk_head_err_i,
    input  logic        [      PsnW-1:0] walk_head_last_psn_i,
    input  logic                         walk_next_sent_i,
    input  logic                         walk_next_rdat_i,
    input  logic                         walk_next_cut_i,
    input  logic                         walk_next_err_i,
    input  logic        [      PsnW-1:0] walk_next_last_psn_i,
    input  cqe_status_e                  walk_err_status_i,
    output logic                         walk_una_valid_o,
    output logic        [      PsnW-1:0] walk_una_o,
    output logic                         walk_halt_valid_o,
    output logic                         walk_halt_ahead_o,
    output logic                         walk_free_valid_o,
    input  logic                         walk_free_ready_i,
    output logic                         walk_free_retired_o,
    output logic                         walk_free_err_o,
    output logic                         walk_free_unsent_o,
    output logic                         walk_free_sized_o,
    output logic        [      PsnW-1:0] walk_free_last_psn_o,
    output logic                         ahead_end_valid_o,
    output logic        [   EntIdxW-1:0] ahead_end_idx_o,
    output logic                         ahead_end_gap_o,

    // WQE store read and pick hold
    output logic                 walk_claim_o,
    output logic                 walk_hold_o,
    output logic                 store_rd_en_o,
    output logic [StoreIdxW-1:0] store_rd_addr_o,
    input  logic [    DataW-1:0] store_rd_data_i
);

  typedef enum logic [3:0] {
    WalkIdle   = 4'd0,
    WalkScan   = 4'd1,
    WalkClaim  = 4'd2,
    WalkRead   = 4'd3,
    WalkData   = 4'd4,
    WalkHold   = 4'd5,
    WalkEmpty  = 4'd6,
    WalkDrain  = 4'd7,
    WalkDelta  = 4'd8,
    WalkRewind = 4'd9,
    WalkSize   = 4'd10,
    WalkCount  = 4'd11,
    WalkSum    = 4'd12,
    WalkWait   = 4'd13
  } walk_state_e;

  localparam int unsigned RecDepth = 4;
  localparam int unsigned RecCountW = $clog2(RecDepth + 1);

  typedef enum logic [1:0] {
    StepRetire = 2'd0,
    StepFail   = 2'd1,
    StepError  = 2'd2,
    StepPeek   = 2'd3
  } walk_step_e;

  walk_state_e                   state_q;
  walk_step_e                    step_q;
  /* verilator lint_off UNUSEDSIGNAL */  // The NAK code goes to requester completion, not here
  sch_retire_req_t               req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          req_nak_q;
  logic                          req_fail_q;
  logic                          req_retire_q;
  logic                          req_rewind_q;
  logic                          req_ahead_q;
  logic            [   PsnW-1:0] delta_q;
  logic                          rewind_go_q;
  logic            [EntIdxW-1:0] idx_q;
  logic                          last_q;
  logic                          alive_q;
  /* verilator lint_off UNUSEDSIGNAL */  // A record carries three fields of the WQE
  send_wqe_t                     wqe;
  /* verilator lint_on UNUSEDSIGNAL */
  wqe_op_e                       hold_opcode_q;
  logic                          hold_signaled_q;
  logic            [MsgLenW-1:0] hold_len_q;

  // Last PSN of a head that was never cut, from its length
  logic                          sized_q;
  logic            [   PsnW-1:0] size_count_q;
  logic            [   PsnW-1:0] size_last_q;
  logic                          size_rdat_q;
  logic                          size_none_q;
  logic            [   PsnW-1:0] head_last;
  logic                          head_rdat;
  logic                          head_spans;

  logic                          err_any;
  logic            [EntIdxW-1:0] err_idx;
  logic                          drain_any;
  logic            [EntIdxW-1:0] drain_idx;

  always_comb begin
    err_any   = 1'b0;
    err_idx   = '0;
    drain_any = 1'b0;
    drain_idx = '0;
    for (int e = ActEntries - 1; e >= 0; e--) begin
      if (err_want_i[e]) begin
        err_any = 1'b1;
        err_idx = EntIdxW'(e);
      end
      if (drain_want_i[e]) begin
        drain_any = 1'b1;
        drain_idx = EntIdxW'(e);
      end
    end
  end

  assign walk_idx_o = idx_q;

  assign head_last  = sized_q ? size_last_q : walk_head_last_psn_i;
  assign head_rdat  = sized_q ? size_rdat_q : walk_head_rdat_i;
  // A local invalidate takes no PSN, so it never counts as sent
  assign head_spans = sized_q ? ~size_none_q : walk_head_cut_i;

  // PSN coverage of the head and the one behind it
  logic            head_equal;
  logic            head_before;
  logic            first_before;
  logic            first_equal;
  logic            cand_equal;
  logic            req_resume_before;
  logic            req_resume_equal;
  logic            cand_beyond_q;
  logic            resume_before;
  logic [PsnW-1:0] cand_first;
  logic            cand_before;
  logic            cand_resume_before;
  logic            next_equal;
  logic            next_before;

  // The WQE behind the head is judged in the read cycle from a copy taken
  // in the scan cycle, which keeps the two list lookups and the PSN compare
  // in separate cycles.
  logic            next_live_q;
  logic            next_sent_q;
  logic            next_rdat_q;
  logic            next_cut_q;
  logic            next_err_q;
  logic [PsnW-1:0] next_last_psn_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the order of the two PSNs is needed
  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_head_cmp (
      .psn_a_i     (head_last),
      .psn_b_i     (req_q.psn),
      .diff_o      (),
      .equal_o     (head_equal),
      .a_before_b_o(head_before),
      .a_after_b_o ()
  );

  // An unanswered READ or atomic at the head that starts before the PSN
  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_first_cmp (
      .psn_a_i     (walk_head_first_i),
      .psn_b_i     (req_q.psn),
      .diff_o      (),
      .equal_o     (first_equal),
      .a_before_b_o(first_before),
      .a_after_b_o ()
  );

  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_resume_cmp (
      .psn_a_i     (req_q.resume_psn),
      .psn_b_i     (walk_head_first_i),
      .diff_o      (),
      .equal_o     (),
      .a_before_b_o(resume_before),
      .a_after_b_o ()
  );

  // The same for the WQE behind the head, whose first PSN follows the head's
  // last. It is judged only in the read cycle, which always follows a scan, so
  // the sum is registered in the scan cycle, off the lookups' path.
  always_ff @(posedge clk) begin
    if (state_q == WalkScan) begin
      cand_first <= head_last + 1'b1;
    end
  end

  // The resume PSN of the request against its PSN, for a peek
  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_req_resume_cmp (
      .psn_a_i     (req_q.resume_psn),
      .psn_b_i     (req_q.psn),
      .diff_o      (),
      .equal_o     (req_resume_equal),
      .a_before_b_o(req_resume_before),
      .a_after_b_o ()
  );

  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_cand_cmp (
      .psn_a_i     (cand_first),
      .psn_b_i     (req_q.psn),
      .diff_o      (),
      .equal_o     (cand_equal),
      .a_before_b_o(cand_before),
      .a_after_b_o ()
  );

  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_cand_resume_cmp (
      .psn_a_i     (req_q.resume_psn),
      .psn_b_i     (cand_first),
      .diff_o      (),
      .equal_o     (),
      .a_before_b_o(cand_resume_before),
      .a_after_b_o ()
  );

  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_next_cmp (
      .psn_a_i     (next_last_psn_q),
      .psn_b_i     (req_q.psn),
      .diff_o      (),
      .equal_o     (next_equal),
      .a_before_b_o(next_before),
      .a_after_b_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic                             hit;
  logic                             head_sent_ok;
  logic                             next_sent_ok;
  logic                             unsent_q;
  logic                             head_open;
  logic                             head_gap;
  logic                             head_beyond;
  logic             [     PsnW-1:0] head_resume;
  logic             [     PsnW-1:0] rewind_psn;
  logic             [     PsnW-1:0] rewind_psn_q;
  logic                             peek_now;
  logic                             peek_after;
  logic                             cand_open_q;
  logic                             cand_gap_q;
  logic             [     PsnW-1:0] cand_first_q;
  logic             [     PsnW-1:0] cand_rewind;
  logic             [     PsnW-1:0] cand_resume_q;
  logic                             stop_push;
  sch_retire_stop_t                 stop_q;
  logic                             head_done;
  logic                             next_done;
  logic                             head_fail;
  logic                             head_started;
  logic                             size_need;
  logic                             land_wait;
  logic                             free_wait;
  logic                             ahead_go_q;
  logic                             rec_room;
  logic                             rec_push;
  logic                             free_fire;
  logic                             step_fire;
  logic                             emitting;
  sch_retire_rec_t                  rec;
  logic             [RecCountW-1:0] rec_count;
  wqe_op_e                          out_opcode;
  logic                             out_signaled;
  logic             [  MsgLenW-1:0] out_len;

  assign hit = walk_valid_i & walk_active_i & (walk_qpn_i == req_q.qpn) &
      (32'(req_q.act_idx) < ActEntries) &
      ((req_q.kind == AckKindAck) | (req_q.kind == AckKindNak) | req_q.rewind);

  // A NAK acknowledges only the PSNs before its own, and a timeout none. A
  // READ or atomic is retired only by a request that answers it. One that a
  // rewind made unsent again still owes its responses, so it stays open once
  // it has been cut. Otherwise an ACK beyond it that comes before the resend
  // would move una_psn past it.
  assign head_open = (walk_list_len_i != '0) &
      (walk_head_sent_i | walk_head_cut_i | (req_ahead_q & head_spans & first_before)) & head_rdat;
  // A rewind may also retire WQEs that an earlier rewind made unsent again.
  // Every WQE that starts before the PSN of a NAK the range took was sent
  // once, and only such a WQE can end before that PSN. One still being cut
  // for the first time has no last PSN yet and is never retired this way.
  assign head_sent_ok = walk_head_sent_i | (req_rewind_q & first_before & walk_head_cut_i) |
      (req_ahead_q & first_before & head_spans);
  assign next_sent_ok = next_sent_q | (req_rewind_q & cand_before & next_cut_q);
  assign head_done = req_retire_q & (walk_list_len_i != '0) & head_sent_ok &
      (~head_rdat | req_q.answer) & ~walk_head_err_i &
      (head_before | (head_equal & ~req_nak_q));
  assign next_done = next_live_q & next_sent_ok & ~next_rdat_q & ~next_err_q &
      (next_before | (next_equal & ~req_nak_q));

  // A READ or atomic left unanswered ahead of the PSN is not failed by the
  // NAK. Requester completion takes it as an implicit NAK instead.
  assign head_gap = head_open & first_before;
  // Ahead, the WQE that holds the PSN fails whether or not it was sent
  assign head_started = walk_head_started_i |
      (req_ahead_q & (first_before | first_equal) & head_spans);
  assign head_fail = (walk_list_len_i != '0) & head_started & ~head_done &
      ~(head_gap & ~req_q.exhausted);

  // An ahead walk reads a head that was never cut before it judges it, and
  // frees an unsent one only once no packet of the entry is being cut
  assign size_need = req_ahead_q & (walk_list_len_i != '0) & ~walk_head_cut_i & ~sized_q;
  assign free_wait = ~walk_head_sent_i & (head_done | (req_ahead_q & head_fail)) & ~walk_quiet_i;

  // The store slot of a head that has not landed still holds the WQE of its
  // previous user, so a step that reads it waits for the landing
  assign land_wait = ~walk_head_landed_i & (size_need | head_done | (req_fail_q & head_fail));

  // A rewind past an unanswered READ or atomic goes back to its resume point
  assign head_resume = resume_before ? walk_head_first_i : req_q.resume_psn;
  assign rewind_psn = ~head_gap ? req_q.psn : head_resume;
  assign peek_now = req_q.peek & hit & head_open;
  assign peek_after = req_q.peek & cand_open_q & (step_q == StepRetire);

  // The request's PSN lies beyond a READ or atomic with the given order of
  // its first PSN. A peek compares the resume PSN, which is the later of the
  // request's and the first PSN.
  function automatic logic beyond(logic wqe_first_before, logic wqe_first_equal,
                                  logic resume_before_first);
    logic result;
    if (req_q.peek) begin
      result = resume_before_first ? (wqe_first_before | wqe_first_equal) :
          (req_resume_before | req_resume_equal);
    end else if (req_q.kind == AckKindAck) begin
      result = wqe_first_before | wqe_first_equal;
    end else begin
      result = wqe_first_before;
    end
    return result;
  endfunction

  assign head_beyond = head_open & beyond(first_before, first_equal, resume_before);

  // Stop note of a walk that ends with a retirement, judged in the read cycle
  logic cand_rdat;
  logic cand_stop_gap;

  assign cand_rdat = next_live_q & (next_sent_q | next_cut_q) & next_rdat_q;

  always_ff @(posedge clk) begin
    if (state_q == WalkRead) begin
      cand_open_q <= cand_rdat;
      cand_gap_q <= cand_rdat & cand_before;
      cand_first_q <= cand_first;
      cand_beyond_q <= beyond(cand_before, cand_equal, cand_resume_before);
      cand_resume_q <= cand_resume_before ? cand_first : req_q.resume_psn;
    end
  end

  // The request stays put from the read cycle to the end of the walk
  assign cand_rewind = cand_gap_q ? cand_resume_q : req_q.psn;

  // One record at most is in flight between the room check and its push
  assign rec_room = (32'(rec_count) < RecDepth);

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign rqc_sch_retire_ready_o = alive_q & (state_q == WalkIdle);

  // A rewind follows the records only when the request hit its entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewind_go_q <= 1'b0;
    end else if (state_q == WalkIdle) begin
      rewind_go_q <= 1'b0;
    end else if (state_q == WalkScan && hit) begin
      rewind_go_q <= req_rewind_q;
    end
  end

  assign emitting = (state_q == WalkData) | (state_q == WalkHold);

  // The sized last PSN belongs to the head until the head is freed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sized_q <= 1'b0;
    end else if (state_q == WalkIdle || free_fire) begin
      sized_q <= 1'b0;
    end else if (state_q == WalkSum) begin
      sized_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_go_q <= 1'b0;
    end else if (state_q == WalkIdle) begin
      ahead_go_q <= 1'b0;
    end else if (state_q == WalkScan && hit) begin
      ahead_go_q <= req_ahead_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WalkIdle;
    end else begin
      case (state_q)
        WalkIdle: begin
          if (rqc_sch_retire_valid_i && alive_q) begin
            state_q <= WalkScan;
          end else if (err_any) begin
            state_q <= WalkClaim;
          end else if (drain_any) begin
            state_q <= WalkDrain;
          end
        end
        // An unsent WQE is freed only once no packet of the entry is being cut
        WalkScan: begin
          if (!hit) begin
            state_q <= WalkEmpty;
          end else if (land_wait) begin
            state_q <= WalkWait;
          end else if (size_need) begin
            state_q <= WalkSize;
          end else if (rec_room && !free_wait) begin
            state_q <= (head_done || (req_fail_q && head_fail)) ? WalkRead : WalkEmpty;
          end
        end
        WalkClaim: begin
          state_q <= WalkRead;
        end
        WalkRead: begin
          state_q <= WalkData;
        end
        WalkData, WalkHold: begin
          if (step_q == StepPeek) begin
            state_q <= rec_room ? WalkIdle : WalkHold;
          end else if (step_fire) begin
            if (!last_q) begin
              state_q <= WalkScan;
            end else if (peek_after) begin
              state_q <= WalkClaim;
            end else begin
              state_q <= rewind_go_q ? WalkDelta : WalkIdle;
            end
          end else begin
            state_q <= WalkHold;
          end
        end
        WalkEmpty: begin
          if (rec_room) begin
            state_q <= peek_now ? WalkClaim : (rewind_go_q ? WalkDelta : WalkIdle);
          end
        end
        WalkDelta: begin
          state_q <= WalkRewind;
        end
        WalkSize: begin
          state_q <= WalkCount;
        end
        WalkCount: begin
          state_q <= WalkSum;
        end
        WalkSum: begin
          state_q <= WalkScan;
        end
        WalkRewind: begin
          if (walk_quiet_i) begin
            state_q <= WalkIdle;
          end
        end
        WalkWait: begin
          if (walk_head_landed_i || walk_list_len_i == '0) begin
            state_q <= WalkScan;
          end
        end
        WalkDrain: begin
          if (walk_list_len_i == '0 || (walk_list_len_i == WqeListW'(1) && free_fire)) begin
            state_q <= WalkIdle;
          end
        end
        default: begin
          state_q <= WalkIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WalkIdle) begin
      if (rqc_sch_retire_valid_i && alive_q) begin
        req_q <= rqc_sch_retire_i;
        req_nak_q <= (rqc_sch_retire_i.kind == AckKindNak) | (rqc_sch_retire_i.kind == AckKindRnr);
        req_fail_q <= (rqc_sch_retire_i.kind == AckKindNak) & ~rqc_sch_retire_i.rewind;
        req_retire_q <= (rqc_sch_retire_i.kind != AckKindTimeout);
        req_rewind_q <= rqc_sch_retire_i.rewind;
        req_ahead_q <= rqc_sch_retire_i.ahead;
        idx_q <= EntIdxW'(rqc_sch_retire_i.act_idx);
      end else if (err_any) begin
        idx_q  <= err_idx;
        step_q <= StepError;
        last_q <= 1'b1;
      end else if (drain_any) begin
        idx_q <= drain_idx;
      end
    end

    if (state_q == WalkScan) begin
      unsent_q <= ~walk_head_sent_i;
    end

    if (state_q == WalkScan && hit && !land_wait && !size_need && rec_room && !free_wait) begin
      if (head_done) begin
        step_q <= StepRetire;
        last_q <= ~req_fail_q;
      end else begin
        step_q <= StepFail;
        last_q <= 1'b1;
      end
    end

    if (state_q == WalkScan) begin
      next_live_q     <= (walk_list_len_i > WqeListW'(1));
      next_sent_q     <= walk_next_sent_i;
      next_rdat_q     <= walk_next_rdat_i;
      next_cut_q      <= walk_next_cut_i;
      next_err_q      <= walk_next_err_i;
      next_last_psn_q <= walk_next_last_psn_i;
    end

    if (state_q == WalkRead && step_q == StepRetire && next_done) begin
      last_q <= 1'b0;
    end

    if ((state_q == WalkEmpty && rec_room && peek_now) ||
        (emitting && step_fire && last_q && peek_after)) begin
      step_q <= StepPeek;
      last_q <= 1'b1;
    end

    // The head now holds the rewound PSN
    if (state_q == WalkEmpty) begin
      rewind_psn_q <= rewind_psn;
    end else if (emitting && step_fire && last_q) begin
      rewind_psn_q <= cand_rewind;
    end
    if (state_q == WalkDelta) begin
      delta_q <= rewind_psn_q - walk_head_first_i;
    end

    if (state_q == WalkCount) begin
      size_count_q <= wqe_psn_count(wqe.opcode, wqe.length, walk_mtu_i);
      size_rdat_q  <= (wqe.opcode == WqeRead) | (wqe.opcode == WqeCmpSwap) |
          (wqe.opcode == WqeFetchAdd);
    end
    if (state_q == WalkSum) begin
      size_last_q <= walk_head_first_i + size_count_q - 1'b1;
      size_none_q <= (size_count_q == '0);
    end

    if (state_q == WalkData) begin
      hold_opcode_q   <= wqe.opcode;
      hold_signaled_q <= wqe.signaled;
      hold_len_q      <= wqe.length;
    end
  end

  // The scan cycle always claims the store read port for the next cycle, so
  // the claim is a plain state decode.
  // The claim also keeps the segmenter off the entry while a rewind waits
  assign walk_claim_o = (state_q == WalkScan) | (state_q == WalkClaim) |
      (state_q == WalkDelta) | (state_q == WalkRewind);
  assign store_rd_en_o = (state_q == WalkRead) | (state_q == WalkSize);
  assign store_rd_addr_o = walk_head_i;
  assign wqe = send_wqe_t'(store_rd_data_i);

  // The segmenter would otherwise cut a WQE of the entry as soon as it lands,
  // or between the steps of an ahead walk, which counts it as sent
  assign walk_hold_o = (state_q == WalkWait) | ahead_go_q;

  // A walk that stops at an open READ or atomic leaves una_psn at its resume
  // PSN, as requester completion does. Past it, the PSN window of a READ that
  // a rewind left unsent counts as full, and the READ is never cut again.
  assign cand_stop_gap = cand_open_q & (step_q == StepRetire) & cand_beyond_q;
  assign walk_una_valid_o = ((state_q == WalkScan) & hit & req_retire_q) |
      (emitting & step_fire & last_q & cand_stop_gap);
  assign walk_una_o = (state_q != WalkScan) ? cand_resume_q :
      ((head_beyond & ~head_done) ? head_resume : (req_nak_q ? req_q.psn : req_q.psn + 1'b1));

  // Head free, record or completion
  always_comb begin
    walk_free_valid_o   = 1'b0;
    walk_free_retired_o = 1'b0;
    walk_free_err_o     = 1'b0;
    walk_free_unsent_o  = 1'b0;
    if (emitting && step_q != StepPeek) begin
      walk_free_valid_o   = (step_q != StepError) | cpl_ready_i;
      walk_free_retired_o = (step_q == StepRetire);
      walk_free_err_o     = (step_q != StepRetire);
      walk_free_unsent_o  = ((step_q == StepRetire) | (req_ahead_q & (step_q == StepFail))) &
          unsent_q;
    end else if (state_q == WalkDrain) begin
      walk_free_valid_o = (walk_list_len_i != '0);
    end
  end

  assign free_fire = walk_free_valid_o & walk_free_ready_i;
  assign walk_free_sized_o = sized_q;
  assign walk_free_last_psn_o = size_last_q;
  assign step_fire = emitting & free_fire;
  assign stop_push         = ((state_q == WalkEmpty) & rec_room & ~peek_now) |
      (emitting & (step_q == StepPeek) & rec_room);

  // The last retirement ends the walk, unless a peek follows it
  assign walk_halt_valid_o = step_fire & (step_q != StepRetire);
  assign walk_halt_ahead_o = req_ahead_q;

  assign out_opcode = (state_q == WalkHold) ? hold_opcode_q : wqe.opcode;
  assign out_signaled = (state_q == WalkHold) ? hold_signaled_q : wqe.signaled;
  assign out_len = (state_q == WalkHold) ? hold_len_q : wqe.length;

  // Records
  always_comb begin
    rec      = '0;
    rec_push = 1'b0;
    if (emitting && step_q != StepError && step_q != StepPeek) begin
      rec_push     = step_fire;
      rec.qpn      = walk_qpn_i;
      rec.sq_idx   = walk_retire_idx_i;
      rec.opcode   = out_opcode;
      rec.signaled = out_signaled;
      rec.byte_len = out_len;
      rec.failed   = (step_q == StepFail);
      rec.last     = last_q & ~peek_after;
    end else if (stop_push) begin
      rec_push  = 1'b1;
      rec.qpn   = req_q.qpn;
      rec.empty = 1'b1;
      rec.last  = 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Room is judged from the count
  cps_fifo #(
      .Width($bits(sch_retire_rec_t)),
      .Depth(RecDepth)
  ) u_rec_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(rec_push),
      .push_ready_o(),
      .push_data_i (rec),
      .pop_valid_o (sch_rqc_rec_valid_o),
      .pop_ready_i (sch_rqc_rec_ready_i),
      .pop_data_o  (sch_rqc_rec_o),
      .count_o     (rec_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Stop note, held until the next walk ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= '0;
    end else begin
      if (state_q == WalkEmpty && rec_room) begin
        stop_q.rdat       <= hit & head_open;
        stop_q.gap        <= hit & head_beyond;
        stop_q.implicit   <= rewind_go_q & head_gap;
        stop_q.first_psn  <= walk_head_first_i;
        stop_q.last_psn   <= head_last;
        stop_q.resume_psn <= head_resume;
        stop_q.rewind_psn <= rewind_psn;
      end else if (emitting && step_q != StepError && step_fire && last_q) begin
        stop_q.rdat       <= cand_open_q & (step_q == StepRetire);
        stop_q.gap        <= cand_stop_gap;
        stop_q.implicit   <= rewind_go_q & cand_gap_q;
        stop_q.first_psn  <= cand_first_q;
        stop_q.last_psn   <= next_last_psn_q;
        stop_q.resume_psn <= cand_resume_q;
        stop_q.rewind_psn <= cand_rewind;
      end
      if (state_q == WalkData && step_q == StepPeek) begin
        stop_q.opcode <= wqe.opcode;
        stop_q.laddr  <= wqe.laddr;
        stop_q.lkey   <= wqe.lkey;
        stop_q.length <= wqe.length;
      end
    end
  end

  assign sch_rqc_stop_o = stop_q;

  // End of an ahead walk that neither failed a WQE nor retired up to one,
  // and whether it stopped at an unanswered READ or atomic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_end_valid_o <= 1'b0;
    end else begin
      ahead_end_valid_o <= stop_push & ahead_go_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stop_push) begin
      ahead_end_idx_o <= idx_q;
      ahead_end_gap_o <= (state_q == WalkEmpty) & head_beyond;
    end
  end

  // Error completion of the head WQE
  always_comb begin
    cpl_valid_o    = emitting & (step_q == StepError) & walk_free_ready_i;
    cpl_o          = '0;
    cpl_o.qpn      = walk_qpn_i;
    cpl_o.sq_idx   = walk_retire_idx_i;
    cpl_o.opcode   = out_opcode;
    cpl_o.signaled = out_signaled;
    cpl_o.byte_len = out_len;
    cpl_o.status   = walk_err_status_i;
  end

  // ---------------------------------------------------------------------------
  // Rewind
  // ---------------------------------------------------------------------------
  // An RNR wait that has already expired is not held at all. A wait that
  // requester completion lets park always gives up the entry, and its exit
  // finds the QP a wake list slot or a place in the deferred ring.
  logic [TimeW-1:0] wake_distance;
  logic             wake_later;
  logic             rnr_wait;

  assign wake_distance  = req_q.wake_tick - tick_i;
  assign wake_later     = (wake_distance != '0) & ~wake_distance[TimeW-1];
  assign rnr_wait       = (req_q.kind == AckKindRnr) & wake_later;

  assign rewind_valid_o = (state_q == WalkRewind) & walk_quiet_i;

  always_comb begin
    rewind_o             = '0;
    rewind_o.send_offset = (MsgLenW - 1)'(delta_q) << mtu_shift(walk_mtu_i);
    rewind_o.psn         = rewind_psn_q;
    rewind_o.park        = rnr_wait & req_q.park;
    rewind_o.hold        = rnr_wait & ~req_q.park;
    rewind_o.wake_tick   = req_q.wake_tick;
  end

endmodule
