// Responder decision logic for the packet under the QP lock.
// Classification takes the packet and the locked context and settles the
// cases that need nothing more (duplicates, out-of-sequence packets, opcode
// and length faults). The final decision adds the queue state, the receive
// WQE and the key check, and gives the new context and the work for the
// later stages. Everything here is combinational on the lock stage's
// registers.
module cps_rsp_decide
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter int unsigned RESP_RESOURCES = 16
) (
    // Packet and locked state
    input  rsp_desc_t                    desc,
    input  qpc_t                         qpc_i,
    input  srqc_t                        srqc_i,
    input  rwqe_t                        wqe_i,
    input  mtt_rsp_t                     mtt_i,
    // Classification
    output outcome_e                     cls_outcome_o,
    output logic                         cls_decided_o,
    output logic                         claims_o,
    output logic                         needs_wqe_o,
    output logic                         abandon_o,
    output logic                         abandon_flush_o,
    output logic                         is_rc_o,
    output logic       [   RingIdxW-1:0] rq_ci_o,
    output logic                         rq_empty_o,
    // Registered classification
    input  outcome_e                     outcome_i,
    input  logic                         decided_i,
    input  logic                         claims_i,
    input  logic                         needs_wqe_i,
    input  logic                         abandon_i,
    input  logic                         abandon_flush_i,
    input  logic       [   RingIdxW-1:0] rq_ci_i,
    // Pending invalidations: the key is being invalidated for this QP, whether
    // another invalidation or a CQE set aside may be handed off, and whether
    // this QP's CQEs are set aside behind one
    input  logic                         key_blocked_i,
    input  logic                         inv_room_i,
    input  logic                         cqe_room_i,
    input  logic                         side_hit_i,
    // WQE and key check
    output rwqe_key_t                    wqe_key_o,
    output ring_loc_t                    wqe_loc_o,
    output mtt_req_t                     mtt_req_o,
    output logic                         read_check_o,
    // Decision
    output qpc_t                         next_qpc_o,
    output logic       [   CtxBanks-1:0] next_banks_o,
    output srqc_t                        next_srqc_o,
    output logic                         srq_claim_o,
    output logic                         srq_limit_o,
    output place_job_t                   next_place_o,
    output logic                         next_ack_o,
    output ack_job_t                     next_ack_job_o,
    output logic       [NumCounters-1:0] next_cnt_o
);

  localparam logic [PsnW-1:0] PsnOne = PsnW'(1);
  localparam logic [MsgLenW-2:0] RemainMax = '1;

  logic abandon_send;

  // ---------------------------------------------------------------------------
  // Opcode decode
  // ---------------------------------------------------------------------------
  logic [4:0] op;
  logic send_first, send_middle, send_last, send_only;
  logic write_first, write_middle, write_last, write_only;
  logic is_send, is_write, is_read, is_atomic, rd_atomic, starts, ends, known_op, misaligned;
  logic has_imm, has_inv, claims, needs_wqe;

  assign op = desc.opcode[4:0];
  assign send_first = (op == OpSendFirst);
  assign send_middle = (op == OpSendMiddle);
  assign send_last = (op == OpSendLast) || (op == OpSendLastImm) || (op == OpSendLastInv);
  assign send_only = (op == OpSendOnly) || (op == OpSendOnlyImm) || (op == OpSendOnlyInv);
  assign write_first = (op == OpWriteFirst);
  assign write_middle = (op == OpWriteMiddle);
  assign write_last = (op == OpWriteLast) || (op == OpWriteLastImm);
  assign write_only = (op == OpWriteOnly) || (op == OpWriteOnlyImm);
  assign is_send = send_first || send_middle || send_last || send_only;
  assign is_write = write_first || write_middle || write_last || write_only;
  assign is_read = (op == OpReadRequest);
  assign is_atomic = (op == OpCompareSwap) || (op == OpFetchAdd);
  assign rd_atomic = is_read || is_atomic;
  assign misaligned = is_atomic && desc.va[2:0] != '0;
  assign known_op = is_send || is_write || rd_atomic;
  assign starts = send_first || send_only || write_first || write_only || rd_atomic;
  assign ends = send_last || send_only || write_last || write_only || rd_atomic;
  assign has_imm = (op == OpSendLastImm) || (op == OpSendOnlyImm) || (op == OpWriteLastImm) ||
      (op == OpWriteOnlyImm);
  assign has_inv = (op == OpSendLastInv) || (op == OpSendOnlyInv);
  assign claims = send_first || send_only || (op == OpWriteLastImm) || (op == OpWriteOnlyImm);
  assign needs_wqe = send_first || send_only;

  // ---------------------------------------------------------------------------
  // Classification against the locked context
  // ---------------------------------------------------------------------------
  logic psn_equal, psn_after;
  // The duplicate test is "not equal and not after", which also takes the
  // PSN exactly half the space behind, so the signed distance and the strict
  // before flag are left unused.
  /* verilator lint_off UNUSEDSIGNAL */  // see above
  logic signed [PsnW-1:0] psn_diff;
  logic psn_before;
  /* verilator lint_on UNUSEDSIGNAL */
  logic state_ok;
  logic [PktLenW-1:0] mtu;
  logic len_ok, write_len_ok, send_room_ok;
  logic is_rc, is_uc, is_ud;
  logic uc_in_seq, uc_abandon;
  logic [1:0] kind_now;
  logic seq_ok;
  outcome_e cls_outcome;
  logic cls_decided;

  cps_psn_cmp u_psn_cmp (
      .psn_a_i     (desc.psn),
      .psn_b_i     (qpc_i.resp.epsn),
      .diff_o      (psn_diff),
      .equal_o     (psn_equal),
      .a_before_b_o(psn_before),
      .a_after_b_o (psn_after)
  );

  assign is_rc = (qpc_i.common.svc == SvcRc);
  assign is_uc = (qpc_i.common.svc == SvcUc);
  assign is_ud = (qpc_i.common.svc == SvcUd);
  assign state_ok = (qpc_i.common.state == QpsRtr) || (qpc_i.common.state == QpsRts) ||
      (qpc_i.common.state == QpsSqd) || (qpc_i.common.state == QpsSqe);
  assign mtu = mtu_bytes(qpc_i.common.mtu);

  assign len_ok = (send_first || send_middle || write_first || write_middle) ?
      (desc.pay_len == mtu) : (desc.pay_len <= mtu);

  always_comb begin
    write_len_ok = 1'b1;
    if (write_first) begin
      write_len_ok = (desc.dma_len > 32'(desc.pay_len));
    end else if (write_only) begin
      write_len_ok = (desc.dma_len == 32'(desc.pay_len));
    end else if (write_middle) begin
      write_len_ok = (qpc_i.resp.place_remain > (MsgLenW - 1)'(desc.pay_len));
    end else if (write_last) begin
      write_len_ok = (qpc_i.resp.place_remain == (MsgLenW - 1)'(desc.pay_len));
    end
  end

  assign send_room_ok = ((MsgLenW - 1)'(desc.pay_len) <= qpc_i.resp.place_remain);

  // Responder resources. A READ covers one PSN per MTU of its length.
  localparam logic [4:0] ResDefault = 5'(RESP_RESOURCES);
  localparam logic [3:0] ResLastSlot = 4'(RESP_RESOURCES - 1);

  logic [4:0] res_depth;
  logic res_full;
  logic read_len_ok;
  /* verilator lint_off UNUSEDSIGNAL */  // Only the bits above the smallest MTU count PSNs
  logic [31:0] read_len_less_one;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PsnW-1:0] read_span;
  logic [PsnW-1:0] request_span;
  logic pending;

  assign res_depth = (qpc_i.common.resp_depth == '0 || qpc_i.common.resp_depth > ResDefault) ?
      ResDefault : qpc_i.common.resp_depth;
  assign res_full = qpc_i.common.resp_res_used >= res_depth;
  assign read_len_ok = !is_read || !desc.dma_len[31];
  assign read_len_less_one = desc.dma_len - 1'b1;
  assign pending = qpc_i.common.resp_res_used != '0;

  always_comb begin
    unique case (qpc_i.common.mtu)
      3'd1: read_span = PsnW'(read_len_less_one[30:8]);
      3'd2: read_span = PsnW'(read_len_less_one[30:9]);
      3'd3: read_span = PsnW'(read_len_less_one[30:10]);
      3'd4: read_span = PsnW'(read_len_less_one[30:11]);
      default: read_span = PsnW'(read_len_less_one[30:12]);
    endcase
    if (desc.dma_len == '0) begin
      read_span = '0;
    end
  end

  assign request_span = is_read ? read_span + PsnOne : PsnOne;

  // A UC packet out of sequence, or of a bad length, drops the message in
  // progress, which gives back the receive WQE of a SEND
  assign uc_in_seq = psn_equal && known_op && len_ok && write_len_ok &&
      (starts ? (qpc_i.resp.place_kind == PlaceIdle) :
       is_send ? (qpc_i.resp.place_kind == PlaceSend) : (qpc_i.resp.place_kind == PlaceWrite));
  assign uc_abandon = is_uc && !uc_in_seq && (qpc_i.resp.place_kind != PlaceIdle);
  assign kind_now = uc_abandon ? PlaceIdle : qpc_i.resp.place_kind;
  assign seq_ok = known_op && (starts ? (kind_now == PlaceIdle) :
      is_send ? (kind_now == PlaceSend) : (kind_now == PlaceWrite));

  assign cls_outcome_o = cls_outcome;
  assign cls_decided_o = cls_decided;
  assign claims_o = claims;
  assign needs_wqe_o = needs_wqe;
  assign abandon_o = uc_abandon;
  assign abandon_flush_o = abandon_send && qpc_i.common.use_srq;
  assign is_rc_o = is_rc;

  always_comb begin
    cls_outcome = OutAccept;
    cls_decided = 1'b0;
    if (!state_ok) begin
      cls_outcome = OutDrop;
      cls_decided = 1'b1;
    end else if (is_rc) begin
      if (!psn_equal && !psn_after) begin
        cls_outcome = rd_atomic ? OutReadDup : OutDuplicate;
        cls_decided = 1'b1;
      end else if (psn_after) begin
        cls_outcome = (qpc_i.resp.nak_suppress || qpc_i.resp.rnr_suppress) ? OutDrop : OutSeqNak;
        cls_decided = 1'b1;
      end else if (qpc_i.resp.err_cause != ErrNone) begin
        // An error NAK of the lock stage is on its way, so a copy of its
        // request must not find the receive queue it emptied and draw an RNR NAK
        cls_outcome = OutDrop;
        cls_decided = 1'b1;
      end else if (!seq_ok || !len_ok || !write_len_ok || !read_len_ok || misaligned ||
                   (rd_atomic && res_full)) begin
        cls_outcome = OutInvalid;
        cls_decided = 1'b1;
      end else if (rd_atomic) begin
        cls_outcome = OutRead;
        cls_decided = 1'b1;
      end else if ((send_middle || send_last) && !send_room_ok) begin
        cls_outcome = OutLength;
        cls_decided = 1'b1;
      end
    end else if (is_uc) begin
      if (uc_abandon && qpc_i.resp.place_kind == PlaceSend && qpc_i.common.use_srq) begin
        cls_outcome = OutDrop;
        cls_decided = 1'b1;
      end else if (!seq_ok || !len_ok || !write_len_ok) begin
        cls_outcome = OutDrop;
        cls_decided = 1'b1;
      end else if ((send_middle || send_last) && !send_room_ok) begin
        cls_outcome = OutLength;
        cls_decided = 1'b1;
      end
    end else begin
      if (!send_only || desc.pay_len > mtu) begin
        cls_outcome = OutDrop;
        cls_decided = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue state and WQE source
  // ---------------------------------------------------------------------------
  logic [RingIdxW-1:0] claim_index;
  rwqe_key_t wqe_key;
  ring_loc_t wqe_loc;

  // The WQE of an abandoned UC SEND on an RQ goes back to the ring
  assign abandon_send = uc_abandon && (qpc_i.resp.place_kind == PlaceSend);
  assign rq_ci_o = (abandon_send && !qpc_i.common.use_srq) ? qpc_i.common.rq_ci - 1'b1 :
      qpc_i.common.rq_ci;
  assign rq_empty_o = (qpc_i.common.rq_pi == rq_ci_o);
  assign claim_index = qpc_i.common.use_srq ? srqc_i.ci : rq_ci_i;

  always_comb begin
    wqe_key = '0;
    wqe_loc = '0;
    wqe_key.index = claim_index;
    if (qpc_i.common.use_srq) begin
      wqe_key.ring.srq = 1'b1;
      wqe_key.ring.num = qpc_i.common.srqn;
      wqe_loc.base     = srqc_i.base;
      wqe_loc.log_size = srqc_i.log_size;
      wqe_loc.pi       = srqc_i.pi;
    end else begin
      wqe_key.ring.num   = desc.qpn;
      wqe_key.ring.epoch = qpc_i.common.epoch;
      wqe_loc.base       = qpc_i.common.rq_base;
      wqe_loc.log_size   = qpc_i.common.rq_log_size;
      wqe_loc.pi         = qpc_i.common.rq_pi;
    end
  end

  assign wqe_key_o = wqe_key;
  assign wqe_loc_o = wqe_loc;

  // ---------------------------------------------------------------------------
  // Key check
  // ---------------------------------------------------------------------------
  // Bytes placed: a UD GRH goes ahead of the payload
  logic [PktLenW-1:0] place_len;

  assign place_len = desc.pay_len + (desc.grh_place ? PktLenW'(GrhBytes) : '0);

  logic [63:0] place_va;
  logic [KeyW-1:0] place_key;
  logic read_check;

  // A READ or atomic has its key checked over its whole range before it counts
  assign read_check   = is_atomic || (is_read && desc.dma_len != '0);
  assign read_check_o = read_check;

  always_comb begin
    if (send_first || send_only) begin
      place_va  = wqe_i.laddr;
      place_key = wqe_i.lkey;
    end else if (write_first || write_only || rd_atomic) begin
      place_va  = desc.va;
      place_key = desc.rkey;
    end else begin
      place_va  = qpc_i.resp.place_va;
      place_key = qpc_i.resp.place_key;
    end
  end

  always_comb begin
    mtt_req_o        = '0;
    mtt_req_o.key    = place_key;
    mtt_req_o.va     = place_va;
    mtt_req_o.len    = place_len;
    mtt_req_o.pd     = qpc_i.common.pd;
    mtt_req_o.remote = is_write || rd_atomic;
    mtt_req_o.need   = '0;
    mtt_req_o.check  = rd_atomic;
    if (is_read) begin
      mtt_req_o.len = desc.dma_len[PktLenW-1:0];
      mtt_req_o.len_high = desc.dma_len[MsgLenW-1:PktLenW];
      mtt_req_o.need.remote_read = 1'b1;
    end else if (is_atomic) begin
      mtt_req_o.len = PktLenW'(AtomicW / 8);
      mtt_req_o.need.remote_atomic = 1'b1;
    end else if (is_write) begin
      mtt_req_o.need.remote_write = 1'b1;
    end else begin
      mtt_req_o.need.local_write = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision: new context and the work for the later stages
  // ---------------------------------------------------------------------------
  logic wqe_long;
  logic mtt_ok;
  outcome_e final_outcome;
  logic claimed;
  qpc_t next_qpc;
  logic next_write_resp;
  logic next_write_common;
  place_job_t next_place;
  logic next_ack;
  ack_job_t next_ack_job;
  logic [NumCounters-1:0] next_cnt;
  logic [MsgLenW-1:0] total_len;
  logic [MsgLenW-2:0] start_room;
  srqc_t next_srqc;

  assign wqe_long = (wqe_i.length > 32'(place_len)) || (wqe_i.length == 32'(place_len));
  assign mtt_ok = (mtt_i.status == KeyOk);
  assign total_len = (starts ? '0 : MsgLenW'(qpc_i.resp.recv_bytes)) + MsgLenW'(place_len);

  always_comb begin
    if (is_send) begin
      start_room = wqe_i.length[MsgLenW-1] ? RemainMax : wqe_i.length[MsgLenW-2:0];
    end else begin
      start_room = desc.dma_len[MsgLenW-1] ? RemainMax : desc.dma_len[MsgLenW-2:0];
    end
  end

  // Outcome of the later checks
  outcome_e checked_outcome;
  logic makes_cqe;
  logic refuse;

  always_comb begin
    checked_outcome = outcome_i;
    if (!decided_i) begin
      if (needs_wqe_i && wqe_i.failed) begin
        checked_outcome = OutProtection;
      end else if (needs_wqe_i && !wqe_long) begin
        checked_outcome = OutLength;
      end else if (place_len != '0 && (!mtt_ok || key_blocked_i)) begin
        if (is_send) begin
          checked_outcome = OutProtection;
        end else begin
          checked_outcome = is_rc ? OutAccess : OutDrop;
        end
      end
    end else if (outcome_i == OutRead && (key_blocked_i || (read_check && !mtt_ok))) begin
      checked_outcome = OutAccess;
    end
  end

  // A packet that would add an invalidation or a CQE set aside beyond the room
  // is refused with no state change: an RNR NAK on RC, a silent drop on UC and
  // UD. CQEs of other QPs never wait for an invalidation.
  assign makes_cqe = ((checked_outcome == OutAccept) && ends && (is_send || has_imm)) ||
      (checked_outcome == OutLength) || (checked_outcome == OutProtection) || abandon_flush_i;
  assign refuse = state_ok && ((makes_cqe && (side_hit_i || has_inv) && !cqe_room_i) ||
      ((checked_outcome == OutAccept) && has_inv && !inv_room_i));
  assign final_outcome = !refuse ? checked_outcome : is_rc ? OutRnrNak : OutHold;

  assign claimed = claims_i &&
      (final_outcome == OutAccept || final_outcome == OutLength || final_outcome == OutProtection);

  // Cause of an error outcome
  qp_err_e place_cause;

  always_comb begin
    unique case (final_outcome)
      OutLength: place_cause = ErrLocalLen;
      OutProtection: place_cause = wqe_i.failed ? ErrLocalOp : ErrLocalProt;
      OutAccess: place_cause = ErrRespAccess;
      default: place_cause = ErrRespInvalid;
    endcase
  end

  // An armed SRQ that falls below its limit with this claim raises its event
  // once and disarms
  logic srq_low;

  assign srq_low = (srqc_i.limit != '0) && (RingIdxW'(srqc_i.pi - srqc_i.ci - 1'b1) < srqc_i.limit);

  always_comb begin
    next_srqc    = srqc_i;
    next_srqc.ci = srqc_i.ci + RingIdxW'(claimed);
    if (claimed && srq_low) begin
      next_srqc.limit = '0;
    end
  end

  assign next_qpc_o = next_qpc;
  assign next_banks_o = {next_write_resp, 1'b0, next_write_common};
  assign next_srqc_o = next_srqc;
  assign srq_claim_o = claimed && qpc_i.common.use_srq;
  assign srq_limit_o = claimed && qpc_i.common.use_srq && srq_low;
  assign next_place_o = next_place;
  assign next_ack_o = next_ack;
  assign next_ack_job_o = next_ack_job;
  assign next_cnt_o = next_cnt;

  always_comb begin
    next_qpc          = qpc_i;
    next_write_resp   = 1'b0;
    next_write_common = 1'b0;

    // Sequence state
    if (is_rc && state_ok) begin
      unique case (final_outcome)
        OutAccept: begin
          next_qpc.resp.epsn         = qpc_i.resp.epsn + PsnOne;
          next_qpc.resp.nak_suppress = 1'b0;
          next_qpc.resp.rnr_suppress = 1'b0;
          next_write_resp            = 1'b1;
        end
        OutSeqNak: begin
          next_qpc.resp.nak_suppress = 1'b1;
          next_write_resp            = 1'b1;
        end
        OutRnrNak: begin
          next_qpc.resp.nak_suppress = 1'b0;
          next_qpc.resp.rnr_suppress = 1'b1;
          next_write_resp            = 1'b1;
        end
        OutRead: begin
          next_qpc.resp.epsn = qpc_i.resp.epsn + request_span;
          next_qpc.resp.msn = qpc_i.resp.msn + MsnW'(1);
          next_qpc.resp.nak_suppress = 1'b0;
          next_qpc.resp.rnr_suppress = 1'b0;
          next_qpc.common.resp_res_used = qpc_i.common.resp_res_used + 1'b1;
          next_qpc.common.resp_res_tail = (qpc_i.common.resp_res_tail == ResLastSlot) ? '0 :
              qpc_i.common.resp_res_tail + 1'b1;
          next_write_resp = 1'b1;
          next_write_common = 1'b1;
        end
        // An invalid request or access error leaves place_kind alone, because
        // the flush completes the receive WQE that a SEND in progress claimed
        OutInvalid, OutAccess: begin
          next_qpc.resp.nak_suppress = 1'b1;
          next_qpc.resp.err_cause    = place_cause;
          next_write_resp            = 1'b1;
        end
        OutLength, OutProtection: begin
          next_qpc.resp.nak_suppress = 1'b1;
          next_qpc.resp.err_cause    = place_cause;
          next_qpc.resp.place_kind   = PlaceIdle;
          next_qpc.resp.recv_bytes   = '0;
          next_write_resp            = 1'b1;
        end
        default: ;
      endcase
    end else if (is_uc && state_ok && final_outcome != OutHold) begin
      next_qpc.resp.epsn = desc.psn + PsnOne;
      next_write_resp    = 1'b1;
      if (abandon_i || final_outcome != OutAccept) begin
        next_qpc.resp.place_kind = PlaceIdle;
        next_qpc.resp.recv_bytes = '0;
      end
    end

    // Placement state of the message
    if (final_outcome == OutAccept && !is_ud) begin
      if (starts && !ends) begin
        next_qpc.resp.place_kind   = is_send ? PlaceSend : PlaceWrite;
        next_qpc.resp.place_va     = place_va + 64'(desc.pay_len);
        next_qpc.resp.place_key    = place_key;
        next_qpc.resp.place_remain = start_room - (MsgLenW - 1)'(desc.pay_len);
        next_qpc.resp.recv_bytes   = (MsgLenW - 1)'(desc.pay_len);
        if (is_send) begin
          next_qpc.resp.qkey = QkeyW'(claim_index);
        end
      end else if (!starts && !ends) begin
        next_qpc.resp.place_va     = qpc_i.resp.place_va + 64'(desc.pay_len);
        next_qpc.resp.place_remain = qpc_i.resp.place_remain - (MsgLenW - 1)'(desc.pay_len);
        next_qpc.resp.recv_bytes   = qpc_i.resp.recv_bytes + (MsgLenW - 1)'(desc.pay_len);
      end else if (!starts && ends) begin
        next_qpc.resp.place_kind = PlaceIdle;
        next_qpc.resp.recv_bytes = '0;
      end
      if (ends) begin
        next_qpc.resp.msn = qpc_i.resp.msn + MsnW'(1);
      end
    end

    // Receive queue
    if (abandon_i && !qpc_i.common.use_srq && qpc_i.resp.place_kind == PlaceSend &&
        final_outcome != OutHold) begin
      next_qpc.common.rq_ci = rq_ci_i;
      next_write_common     = 1'b1;
    end
    if (claimed && !qpc_i.common.use_srq) begin
      next_qpc.common.rq_ci = rq_ci_i + 1'b1;
      next_write_common     = 1'b1;
    end
  end

  // Placement job, completion and error request
  always_comb begin
    next_place = '0;
    next_place.pkt = desc.pkt;
    next_place.word = desc.word;
    next_place.pay_off = desc.pay_off;
    next_place.grh = desc.grh_place;
    if (final_outcome == OutAccept && place_len != '0) begin
      next_place.seg0_addr = mtt_i.seg0_addr;
      next_place.seg0_len  = mtt_i.seg0_len;
      next_place.seg1_addr = mtt_i.seg1_addr;
      next_place.seg1_len  = mtt_i.seg1_len;
    end

    next_place.cqe.cqn = qpc_i.common.recv_cqn;
    next_place.cqe.qpn = desc.qpn;
    next_place.cqe.wqe_idx = (send_middle || send_last) ? qpc_i.resp.qkey[RingIdxW-1:0] : claim_index;
    next_place.cqe.opcode = is_write ? CqeOpRecvWriteImm : CqeOpRecv;
    next_place.cqe.status = StSuccess;
    next_place.cqe.byte_len = total_len;
    next_place.cqe.imm_inv = desc.imm_ieth;
    next_place.cqe.imm_valid = has_imm;
    next_place.cqe.inv_valid = has_inv;
    next_place.cqe.is_recv = 1'b1;
    next_place.cqe.solicited = desc.se;
    next_place.cqe.grh = desc.grh_place;
    next_place.cqe.src_qp = is_ud ? desc.src_qp : qpc_i.common.remote_qpn;
    next_place.cqe.slid = desc.slid;
    next_place.cqe.sl = desc.sl;
    next_place.cqe.pkey_index = qpc_i.common.pkey_index;
    next_place.err.qpn = desc.qpn;
    next_place.err.cause = place_cause;
    next_place.cqe_side = side_hit_i;

    unique case (final_outcome)
      OutAccept: begin
        next_place.cqe_valid = ends && (is_send || has_imm);
        next_place.inv_wait  = has_inv;
        next_place.msg_end   = ends;
      end
      OutLength: begin
        next_place.cqe_valid    = 1'b1;
        next_place.cqe.status   = StLocLenErr;
        next_place.cqe.opcode   = CqeOpRecv;
        next_place.cqe.imm_valid = 1'b0;
        next_place.cqe.inv_valid = 1'b0;
        next_place.err_valid    = !is_ud;
      end
      // A receive WQE whose read failed takes this path with its own status
      OutProtection: begin
        next_place.cqe_valid    = 1'b1;
        next_place.cqe.status   = wqe_i.failed ? StLocQpOpErr : StLocProtErr;
        next_place.cqe.opcode   = CqeOpRecv;
        next_place.cqe.imm_valid = 1'b0;
        next_place.cqe.inv_valid = 1'b0;
        next_place.err_valid    = 1'b1;
      end
      default: ;
    endcase

    // An RC error NAK goes through the read responder, whose retire note posts
    // the error once the NAK has started. Posted here, the move to ERR would
    // drop the NAK from the ACK queue.
    if (is_rc) begin
      next_place.err_valid = 1'b0;
    end

    // The claimed SRQ WQE of an abandoned UC message is not returned
    if (abandon_flush_i && final_outcome != OutHold) begin
      next_place.cqe_valid     = 1'b1;
      next_place.cqe.status    = StWrFlushErr;
      next_place.cqe.opcode    = CqeOpRecv;
      next_place.cqe.wqe_idx   = qpc_i.resp.qkey[RingIdxW-1:0];
      next_place.cqe.byte_len  = '0;
      next_place.cqe.imm_valid = 1'b0;
      next_place.cqe.inv_valid = 1'b0;
    end
  end

  // ACK or NAK, RC only
  always_comb begin
    next_ack = 1'b0;
    next_ack_job = '0;
    next_ack_job.qpn = desc.qpn;
    next_ack_job.epoch = qpc_i.common.epoch;
    next_ack_job.ahn = qpc_i.common.ahn;
    next_ack_job.dest_qp = qpc_i.common.remote_qpn;
    next_ack_job.pkey_index = qpc_i.common.pkey_index;
    next_ack_job.aeth.syndrome = {AethAck, CreditInvalid};
    next_ack_job.aeth.msn = qpc_i.resp.msn;
    next_ack_job.psn = desc.psn;
    next_ack_job.to_rdr = pending;
    next_ack_job.opcode = OpAcknowledge;
    next_ack_job.duplicate = 1'b1;
    next_ack_job.resource_slot = qpc_i.common.resp_res_tail;
    next_ack_job.mtu = qpc_i.common.mtu;
    next_ack_job.pd = qpc_i.common.pd;
    next_ack_job.eth.va = desc.va;
    next_ack_job.eth.rkey = desc.rkey;
    next_ack_job.eth.swap_add = {desc.dma_len, desc.imm_ieth};
    next_ack_job.eth.compare = desc.compare;
    next_ack_job.dma_len = desc.dma_len;
    next_cnt = '0;
    if (is_rc && state_ok) begin
      unique case (final_outcome)
        OutAccept: begin
          next_ack = desc.ack_req;
          next_ack_job.aeth.msn = next_qpc.resp.msn;
        end
        OutDuplicate: begin
          next_ack = 1'b1;
          next_ack_job.psn = qpc_i.resp.epsn - PsnOne;
          next_cnt[CntDupRequests] = 1'b1;
        end
        OutRead: begin
          next_ack = 1'b1;
          next_ack_job.to_rdr = 1'b1;
          next_ack_job.opcode = op;
          next_ack_job.duplicate = 1'b0;
          next_ack_job.aeth.msn = next_qpc.resp.msn;
        end
        OutReadDup: begin
          next_ack = 1'b1;
          next_ack_job.to_rdr = 1'b1;
          next_ack_job.opcode = op;
          next_cnt[CntDupRequests] = 1'b1;
        end
        OutSeqNak: begin
          next_ack = 1'b1;
          next_ack_job.aeth.syndrome = {AethNak, NakPsnSeqError};
          next_ack_job.psn = qpc_i.resp.epsn;
          next_cnt[CntSeqNaks] = 1'b1;
        end
        OutRnrNak: begin
          next_ack = 1'b1;
          next_ack_job.aeth.syndrome = {AethRnrNak, qpc_i.common.min_rnr_timer};
          next_cnt[CntRnrNaks] = 1'b1;
        end
        OutInvalid, OutLength: begin
          next_ack = 1'b1;
          next_ack_job.to_rdr = 1'b1;
          next_ack_job.aeth.syndrome = {AethNak, NakInvalidRequest};
        end
        OutAccess: begin
          next_ack = 1'b1;
          next_ack_job.to_rdr = 1'b1;
          next_ack_job.aeth.syndrome = {AethNak, NakRemoteAccess};
        end
        OutProtection: begin
          next_ack = 1'b1;
          next_ack_job.to_rdr = 1'b1;
          next_ack_job.aeth.syndrome = {AethNak, NakRemoteOperational};
        end
        default: ;
      endcase
    end
  end

endmodule
