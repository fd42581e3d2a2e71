// Responder lock stage: one request packet at a time under its QP lock.
// We lock the QP, classify the packet against the expected PSN and the
// message in progress, then collect only what the outcome needs: the SRQ
// lock, the receive WQE and the key check, all of which wait on host memory
// at worst. The new context is written back with the unlock, and the
// placement, completion and ACK work goes to the later stages, whose room
// was checked before the lock was taken. The key check of a SEND or WRITE
// that starts a message is usually asked for from the intake, and it is used
// when the locked context gives the same request. A new READ or atomic is
// counted only once its R_Key has passed a key check alone, asked for early
// in the same way, so one that fails is refused with the MSN it found, as a
// WRITE is. Retire notes of the read responder take the same path ahead of
// packets: they lock the QP to give back its responder resource and post any
// error that waited for them.
// A SEND with Invalidate queues its invalidation at the hand-off and never
// waits for the translation unit.
module cps_rsp_ctl
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter int unsigned RESP_RESOURCES = 16,
    parameter int unsigned SlotW          = 5
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Head packet
    input  logic                           head_valid_i,
    input  rsp_desc_t                      head_desc_i,
    input  logic                           head_wqe_valid_i,
    input  rwqe_key_t                      head_wqe_key_i,
    input  rwqe_t                          head_wqe_i,
    input  logic         [      SlotW-1:0] head_slot_i,
    input  logic                           head_walked_i,
    output logic                           head_pop_o,
    output logic                           head_pop_soon_o,
    output logic                           head_srq_done_o,
    // Retire notes
    input  logic                           retire_valid_i,
    input  retire_note_t                   retire_i,
    output logic                           retire_pop_o,
    // Atomics open per QP
    input  logic                           atomic_room_i,
    input  logic                           atomic_open_i,
    input  logic         [   HoldIdxW-1:0] atomic_idx_i,
    input  logic         [ HoldCountW-1:0] atomic_target_i,
    output logic                           atomic_new_o,
    // Context port
    output logic                           ctl_ctx_req_valid_o,
    input  logic                           ctl_ctx_req_ready_i,
    output ctx_req_t                       ctl_ctx_req_o,
    input  logic                           ctl_ctx_rsp_valid_i,
    input  ctx_rsp_t                       ctl_ctx_rsp_i,
    output logic                           ctl_idle_o,
    // SRQ state after a claim
    output logic                           srq_note_valid_o,
    output logic         [      SrqnW-1:0] srq_note_num_o,
    output srqc_t                          srq_note_ctx_o,
    output logic                           srq_limit_valid_o,
    // Receive WQE
    output logic                           wqe_req_valid_o,
    output rwqe_key_t                      wqe_req_key_o,
    output ring_loc_t                      wqe_req_loc_o,
    input  logic                           wqe_rsp_valid_i,
    input  rwqe_t                          wqe_rsp_data_i,
    // Early key checks of the intake
    input  logic                           early_valid_i,
    output logic                           early_ready_o,
    input  mtt_req_t                       early_req_i,
    input  logic         [      SlotW-1:0] early_slot_i,
    input  logic         [       QpnW-1:0] early_qpn_i,
    // Invalidations accepted by the translation unit
    input  logic                           inv_accept_valid_i,
    input  logic         [       KeyW-1:0] inv_accept_key_i,
    input  logic         [       QpnW-1:0] inv_accept_qpn_i,
    // Key checks
    output logic                           rsp_mtt_req_valid_o,
    input  logic                           rsp_mtt_req_ready_i,
    output mtt_req_t                       rsp_mtt_req_o,
    input  logic                           mtt_rsp_rsp_valid_i,
    output logic                           mtt_rsp_rsp_ready_o,
    input  mtt_rsp_t                       mtt_rsp_rsp_i,
    output logic         [            1:0] rsp_mtt_drop_o,
    output logic                           rsp_mtt_keep_o,
    output logic                           rsp_mtt_active_o,
    output logic                           rsp_mtt_settle_o,
    input  logic                           mtt_rsp_inv_accept_i,
    input  logic         [    KeyIdxW-1:0] mtt_rsp_inv_idx_i,
    // Invalidations by SENDs with Invalidate
    input  logic                           inv_room_i,
    input  logic                           cqe_room_i,
    input  logic                           side_hit_i,
    output logic                           inv_push_valid_o,
    output mtt_inv_req_t                   inv_push_o,
    output logic         [       QpnW-1:0] inv_check_qpn_o,
    output logic         [       KeyW-1:0] inv_check_key_o,
    input  logic                           inv_check_hit_i,
    // Later stages
    input  logic                           place_room_i,
    output logic                           place_job_valid_o,
    output place_job_t                     place_job_o,
    input  logic                           ack_room_i,
    output logic                           ack_job_valid_o,
    output ack_job_t                       ack_job_o,
    output logic         [NumCounters-1:0] cnt_inc_o
);

  typedef enum logic [3:0] {
    CtIdle,
    CtLock,
    CtLockWait,
    CtClassify,
    CtSrqLock,
    CtSrqWait,
    CtWqe,
    CtWqeWait,
    CtMtt,
    CtMttWait,
    CtDecide,
    CtSrqWrite,
    CtSrqWriteWait,
    CtQpWrite,
    CtQpWriteWait,
    CtFinish
  } ctl_state_e;

  ctl_state_e state_q;
  rsp_desc_t desc;

  // Locked state
  qpc_t qpc_q;
  logic [CtxLineIdW-1:0] qp_line_q;
  srqc_t srqc_q;
  logic [CtxLineIdW-1:0] srq_line_q;
  logic srq_locked_q;
  rwqe_t wqe_q;
  mtt_rsp_t mtt_q;

  // Classification
  outcome_e outcome_q;
  logic decided_q;
  logic claims_q;
  logic needs_wqe_q;
  logic abandon_q;
  logic abandon_flush_q;
  logic [RingIdxW-1:0] rq_ci_q;

  // Decision
  qpc_t new_qpc_q;
  logic [CtxBanks-1:0] wr_banks_q;
  srqc_t new_srqc_q;
  logic srq_claim_q;
  logic srq_limit_q;
  place_job_t place_job_q;
  logic ack_valid_q;
  ack_job_t ack_job_q;
  logic [NumCounters-1:0] cnt_q;

  // Key checks
  logic own_q;
  logic stale_q;
  logic early_have;
  logic early_usable;
  logic early_drop;
  logic own_valid;
  logic own_ready;
  logic select_answered;
  logic select_stale;
  mtt_req_t select_req;
  logic [QpnW-1:0] select_qpn;
  mtt_rsp_t select_rsp;
  logic check_take;
  logic hand_off;
  logic key_blocked_q;
  logic pay_nonzero;
  logic read_check;

  assign desc = head_desc_i;

  // ---------------------------------------------------------------------------
  // Decision logic
  // ---------------------------------------------------------------------------
  outcome_e cls_outcome;
  logic cls_decided;
  logic claims;
  logic needs_wqe;
  logic abandon;
  logic abandon_flush;
  logic is_rc;
  logic [RingIdxW-1:0] rq_ci_now;
  logic rq_empty_now;
  rwqe_key_t wqe_key;
  ring_loc_t wqe_loc;
  mtt_req_t mtt_need;
  qpc_t next_qpc;
  logic [CtxBanks-1:0] next_banks;
  srqc_t next_srqc;
  logic srq_claim;
  logic srq_limit;
  place_job_t next_place;
  logic next_ack;
  ack_job_t next_ack_job;
  logic [NumCounters-1:0] next_cnt;

  cps_rsp_decide #(
      .RESP_RESOURCES(RESP_RESOURCES)
  ) u_decide (
      .desc           (desc),
      .qpc_i          (qpc_q),
      .srqc_i         (srqc_q),
      .wqe_i          (wqe_q),
      .mtt_i          (mtt_q),
      .cls_outcome_o  (cls_outcome),
      .cls_decided_o  (cls_decided),
      .claims_o       (claims),
      .needs_wqe_o    (needs_wqe),
      .abandon_o      (abandon),
      .abandon_flush_o(abandon_flush),
      .is_rc_o        (is_rc),
      .rq_ci_o        (rq_ci_now),
      .rq_empty_o     (rq_empty_now),
      .outcome_i      (outcome_q),
      .decided_i      (decided_q),
      .claims_i       (claims_q),
      .needs_wqe_i    (needs_wqe_q),
      .abandon_i      (abandon_q),
      .abandon_flush_i(abandon_flush_q),
      .rq_ci_i        (rq_ci_q),
      .key_blocked_i  (key_blocked_q || stale_q),
      .inv_room_i     (inv_room_i),
      .cqe_room_i     (cqe_room_i),
      .side_hit_i     (side_hit_i),
      .wqe_key_o      (wqe_key),
      .wqe_loc_o      (wqe_loc),
      .mtt_req_o      (mtt_need),
      .read_check_o   (read_check),
      .next_qpc_o     (next_qpc),
      .next_banks_o   (next_banks),
      .next_srqc_o    (next_srqc),
      .srq_claim_o    (srq_claim),
      .srq_limit_o    (srq_limit),
      .next_place_o   (next_place),
      .next_ack_o     (next_ack),
      .next_ack_job_o (next_ack_job),
      .next_cnt_o     (next_cnt)
  );

  // ---------------------------------------------------------------------------
  // Retire notes
  // ---------------------------------------------------------------------------
  logic retire_q;
  retire_note_t note_q;
  qpc_t retire_qpc;
  place_job_t retire_place;
  logic [QpnW-1:0] lock_qpn;
  logic start_retire;

  assign lock_qpn = retire_q ? note_q.qpn : desc.qpn;

  always_comb begin
    retire_qpc = qpc_q;
    if (!note_q.duplicate && qpc_q.common.resp_res_used != '0) begin
      retire_qpc.common.resp_res_used = qpc_q.common.resp_res_used - 1'b1;
    end
    if (note_q.error) begin
      retire_qpc.resp.err_cause = ErrNone;
    end
  end

  always_comb begin
    retire_place = '0;
    retire_place.no_pkt = 1'b1;
    retire_place.err.qpn = note_q.qpn;
    retire_place.err_valid = note_q.error;
    unique case (note_q.nak_code)
      NakRemoteAccess: retire_place.err.cause = ErrRespAccess;
      NakRemoteOperational: retire_place.err.cause = ErrLocalProt;
      default: retire_place.err.cause = ErrRespInvalid;
    endcase
    // A NAK of the lock stage left its own cause in the context
    if (qpc_q.resp.err_cause != ErrNone) begin
      retire_place.err.cause = qp_err_e'(qpc_q.resp.err_cause);
    end
  end

  // ---------------------------------------------------------------------------
  // Receive WQE: the head's landed WQE when the key matches, else a request
  // ---------------------------------------------------------------------------
  logic wqe_at_head;
  logic wqe_fits;
  logic [PktLenW-1:0] place_len;

  // A UD GRH goes into the receive buffer ahead of the payload
  assign place_len = desc.pay_len + (desc.grh_place ? PktLenW'(GrhBytes) : '0);

  assign wqe_at_head = head_wqe_valid_i && (head_wqe_key_i == wqe_key);
  assign wqe_fits = (head_wqe_i.length >= 32'(place_len));
  assign wqe_req_valid_o = (state_q == CtWqe) && !wqe_at_head;
  assign wqe_req_key_o = wqe_key;
  assign wqe_req_loc_o = wqe_loc;

  // A packet waits unlocked until the walker has passed it and its early
  // check is answered, so that the context port stays open for the peeks
  // that let the walker run ahead
  logic early_answered;
  logic head_checked;

  assign head_checked = head_walked_i && (!early_have || early_answered);

  // The next packet starts as soon as the previous unlock is answered, and a
  // retire note goes first
  logic start;
  logic free_to_start;
  logic begin_any;

  assign free_to_start = place_room_i &&
      ((state_q == CtIdle) || (state_q == CtQpWriteWait && ctl_ctx_rsp_valid_i));
  assign start_retire = retire_valid_i && free_to_start;
  // A head atomic starts only when it could be counted
  logic head_atomic;

  assign head_atomic = (desc.opcode[4:0] == OpCompareSwap) || (desc.opcode[4:0] == OpFetchAdd);
  assign start = !retire_valid_i && head_valid_i && ack_room_i && free_to_start &&
      (atomic_room_i || !head_atomic) && head_checked;
  assign begin_any = start || start_retire;
  assign retire_pop_o = start_retire;

  // ---------------------------------------------------------------------------
  // Key checks. An early check of the head is used when the locked context
  // asks for the same lookup, and otherwise dropped for one of our own.
  // ---------------------------------------------------------------------------
  assign early_usable = early_have && !own_q && (select_req == mtt_need) &&
      (select_qpn == desc.qpn);
  assign own_valid = (state_q == CtMtt) && !early_usable;
  assign check_take = select_answered &&
      ((state_q == CtMttWait) || ((state_q == CtMtt) && early_usable));
  assign early_drop = early_have &&
      (((state_q == CtMtt) && !early_usable && !own_q) || (hand_off && !retire_q));

  // A packet that places nothing gives back its own answer
  logic taken_segments;

  assign taken_segments = (mtt_q.status == KeyOk) && (mtt_q.seg0_len != '0);

  cps_rsp_keychk #(
      .SlotW(SlotW)
  ) u_keychk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .early_valid_i       (early_valid_i),
      .early_ready_o       (early_ready_o),
      .early_req_i         (early_req_i),
      .early_slot_i        (early_slot_i),
      .early_qpn_i         (early_qpn_i),
      .head_slot_i         (head_slot_i),
      .head_qpn_i          (desc.qpn),
      .early_have_o        (early_have),
      .early_answered_o    (early_answered),
      .early_drop_i        (early_drop),
      .own_valid_i         (own_valid),
      .own_ready_o         (own_ready),
      .own_req_i           (mtt_need),
      .select_own_i        (own_q),
      .select_answered_o   (select_answered),
      .select_stale_o      (select_stale),
      .select_req_o        (select_req),
      .select_qpn_o        (select_qpn),
      .select_rsp_o        (select_rsp),
      .take_i              (check_take),
      .unplaced_i          (hand_off && taken_segments && (place_job_q.seg0_len == '0)),
      .inv_valid_i         (inv_accept_valid_i),
      .inv_key_i           (inv_accept_key_i),
      .inv_qpn_i           (inv_accept_qpn_i),
      .rsp_mtt_req_valid_o (rsp_mtt_req_valid_o),
      .rsp_mtt_req_ready_i (rsp_mtt_req_ready_i),
      .rsp_mtt_req_o       (rsp_mtt_req_o),
      .mtt_rsp_rsp_valid_i (mtt_rsp_rsp_valid_i),
      .mtt_rsp_rsp_ready_o (mtt_rsp_rsp_ready_o),
      .mtt_rsp_rsp_i       (mtt_rsp_rsp_i),
      .rsp_mtt_drop_o      (rsp_mtt_drop_o),
      .rsp_mtt_keep_o      (rsp_mtt_keep_o),
      .rsp_mtt_active_o    (rsp_mtt_active_o),
      .rsp_mtt_settle_o    (rsp_mtt_settle_o),
      .mtt_rsp_inv_accept_i(mtt_rsp_inv_accept_i),
      .mtt_rsp_inv_idx_i   (mtt_rsp_inv_idx_i)
  );

  // ---------------------------------------------------------------------------
  // Context port requests
  // ---------------------------------------------------------------------------
  always_comb begin
    ctl_ctx_req_o = '0;
    ctl_ctx_req_valid_o = 1'b0;
    unique case (state_q)
      CtLock: begin
        ctl_ctx_req_valid_o = 1'b1;
        ctl_ctx_req_o.op    = CtxOpLock;
        ctl_ctx_req_o.kind  = CtxKindQp;
        ctl_ctx_req_o.num   = lock_qpn;
      end
      CtSrqLock: begin
        ctl_ctx_req_valid_o = 1'b1;
        ctl_ctx_req_o.op    = CtxOpLock;
        ctl_ctx_req_o.kind  = CtxKindSrq;
        ctl_ctx_req_o.num   = qpc_q.common.srqn;
      end
      CtSrqWrite: begin
        ctl_ctx_req_valid_o    = 1'b1;
        ctl_ctx_req_o.op       = srq_claim_q ? CtxOpWriteUnlock : CtxOpUnlock;
        ctl_ctx_req_o.kind     = CtxKindSrq;
        ctl_ctx_req_o.num      = qpc_q.common.srqn;
        ctl_ctx_req_o.line     = srq_line_q;
        ctl_ctx_req_o.wr_banks = CtxBanks'(1);
        ctl_ctx_req_o.wdata    = CtxLineW'(new_srqc_q);
      end
      CtQpWrite: begin
        ctl_ctx_req_valid_o    = 1'b1;
        ctl_ctx_req_o.op       = (wr_banks_q != '0) ? CtxOpWriteUnlock : CtxOpUnlock;
        ctl_ctx_req_o.kind     = CtxKindQp;
        ctl_ctx_req_o.num      = lock_qpn;
        ctl_ctx_req_o.line     = qp_line_q;
        ctl_ctx_req_o.wr_banks = wr_banks_q;
        ctl_ctx_req_o.wdata    = new_qpc_q;
      end
      default: ;
    endcase
  end

  assign ctl_idle_o = (state_q == CtIdle) || (state_q == CtLock);

  // ---------------------------------------------------------------------------
  // Hand-off as the unlock is taken. The context port answers in order, so no
  // peek can see the context before this write, and the next head is loaded
  // while the unlock is answered.
  // ---------------------------------------------------------------------------
  assign hand_off   = (state_q == CtFinish) || ((state_q == CtQpWrite) && ctl_ctx_req_ready_i);
  place_job_t drop_place;

  always_comb begin
    drop_place         = '0;
    drop_place.pkt     = desc.pkt;
    drop_place.word    = desc.word;
    drop_place.pay_off = desc.pay_off;
  end

  assign head_pop_o = hand_off && !retire_q;
  assign head_pop_soon_o = (state_q == CtQpWrite) || (state_q == CtFinish);
  assign place_job_valid_o = hand_off && (!retire_q || place_job_q.err_valid);
  assign place_job_o = place_job_q;
  assign ack_job_valid_o = hand_off && ack_valid_q && !retire_q;
  assign atomic_new_o = ack_job_valid_o && ack_job_q.to_rdr && !ack_job_q.duplicate &&
      (ack_job_q.opcode == OpCompareSwap || ack_job_q.opcode == OpFetchAdd);
  assign ack_job_o = ack_job_q;
  // Counter pulses leave from a flop, so they do not follow the port ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc_o <= '0;
    end else begin
      cnt_inc_o <= hand_off ? cnt_q : '0;
    end
  end

  assign srq_note_valid_o = (state_q == CtSrqWriteWait) && ctl_ctx_rsp_valid_i && new_srqc_q.valid;
  assign srq_note_num_o = qpc_q.common.srqn;
  assign srq_note_ctx_o = new_srqc_q;
  assign head_srq_done_o = (state_q == CtSrqWriteWait) && ctl_ctx_rsp_valid_i;
  assign srq_limit_valid_o = (state_q == CtSrqWriteWait) && ctl_ctx_rsp_valid_i && srq_limit_q;

  // ---------------------------------------------------------------------------
  // Invalidation named by the IETH. It is queued at the hand-off, and until the
  // translation unit accepts it, a later packet of the QP whose key names the
  // same region takes the key as invalid. The key checked is the one of the
  // key check request, or the R_Key of a READ or atomic, both held in
  // registers well before the decision.
  // ---------------------------------------------------------------------------
  assign inv_push_valid_o = hand_off && !retire_q && place_job_q.inv_wait;
  assign inv_push_o.key = desc.imm_ieth;
  assign inv_push_o.pd = qpc_q.common.pd;
  assign inv_push_o.check_pd = 1'b1;
  assign inv_check_qpn_o = desc.qpn;
  assign inv_check_key_o     = (head_atomic || desc.opcode[4:0] == OpReadRequest) ? desc.rkey :
      select_req.key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_blocked_q <= 1'b0;
    end else begin
      key_blocked_q <= inv_check_hit_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Retire mode of the job in the lock stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
    end else if (begin_any) begin
      retire_q <= start_retire;
    end
  end

  always_ff @(posedge clk) begin
    if (start_retire) begin
      note_q <= retire_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic  lock_bad;
  logic  srq_lock_bad;
  srqc_t lock_srqc;

  assign lock_bad = (ctl_ctx_rsp_i.status != CtxRspOk);
  assign lock_srqc = srqc_t'(ctl_ctx_rsp_i.rdata[CtxBankW-1:0]);
  assign srq_lock_bad = (ctl_ctx_rsp_i.status != CtxRspOk) || !lock_srqc.valid;
  assign pay_nonzero = (place_len != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= CtIdle;
      qpc_q           <= '0;
      srqc_q          <= '0;
      wqe_q           <= '0;
      mtt_q           <= '0;
      new_qpc_q       <= '0;
      new_srqc_q      <= '0;
      qp_line_q       <= '0;
      srq_line_q      <= '0;
      srq_locked_q    <= 1'b0;
      outcome_q       <= OutDrop;
      decided_q       <= 1'b0;
      claims_q        <= 1'b0;
      needs_wqe_q     <= 1'b0;
      abandon_q       <= 1'b0;
      abandon_flush_q <= 1'b0;
      rq_ci_q         <= '0;
      wr_banks_q      <= '0;
      srq_claim_q     <= 1'b0;
      srq_limit_q     <= 1'b0;
      place_job_q     <= '0;
      ack_job_q       <= '0;
      ack_valid_q     <= 1'b0;
      cnt_q           <= '0;
      own_q           <= 1'b0;
      stale_q         <= 1'b0;
    end else begin
      unique case (state_q)
        CtIdle: begin
          if (begin_any) begin
            state_q      <= CtLock;
            own_q        <= 1'b0;
            stale_q      <= 1'b0;
            mtt_q.status <= KeyErrState;
          end
        end

        CtLock: begin
          if (ctl_ctx_req_ready_i) begin
            state_q <= CtLockWait;
          end
        end

        CtLockWait: begin
          if (ctl_ctx_rsp_valid_i) begin
            qpc_q        <= qpc_t'(ctl_ctx_rsp_i.rdata);
            qp_line_q    <= ctl_ctx_rsp_i.line;
            srq_locked_q <= 1'b0;
            if (lock_bad) begin
              // No line is held, so the packet is only freed
              place_job_q <= retire_q ? retire_place : drop_place;
              ack_valid_q <= 1'b0;
              cnt_q       <= '0;
              state_q     <= CtFinish;
            end else begin
              state_q <= retire_q ? CtDecide : CtClassify;
            end
          end
        end

        CtClassify: begin
          outcome_q       <= cls_outcome;
          decided_q       <= cls_decided;
          claims_q        <= claims && !cls_decided;
          needs_wqe_q     <= needs_wqe && !cls_decided;
          abandon_q       <= abandon;
          abandon_flush_q <= abandon_flush;
          rq_ci_q         <= rq_ci_now;
          if (cls_decided) begin
            state_q <= (cls_outcome == OutRead && read_check) ? CtMtt : CtDecide;
          end else if (claims && qpc_q.common.use_srq) begin
            state_q <= CtSrqLock;
          end else if (claims && rq_empty_now) begin
            outcome_q <= is_rc ? OutRnrNak : OutDrop;
            decided_q <= 1'b1;
            state_q   <= CtDecide;
          end else if (needs_wqe) begin
            state_q <= CtWqe;
          end else if (pay_nonzero) begin
            state_q <= CtMtt;
          end else begin
            state_q <= CtDecide;
          end
        end

        CtSrqLock: begin
          if (ctl_ctx_req_ready_i) begin
            state_q <= CtSrqWait;
          end
        end

        CtSrqWait: begin
          if (ctl_ctx_rsp_valid_i) begin
            srq_line_q   <= ctl_ctx_rsp_i.line;
            srqc_q       <= lock_srqc;
            srq_locked_q <= (ctl_ctx_rsp_i.status == CtxRspOk);
            if (srq_lock_bad) begin
              outcome_q <= is_rc ? OutInvalid : OutDrop;
              decided_q <= 1'b1;
              state_q   <= CtDecide;
            end else if (lock_srqc.pi == lock_srqc.ci) begin
              outcome_q <= is_rc ? OutRnrNak : OutDrop;
              decided_q <= 1'b1;
              state_q   <= CtDecide;
            end else if (needs_wqe_q) begin
              state_q <= CtWqe;
            end else begin
              state_q <= pay_nonzero ? CtMtt : CtDecide;
            end
          end
        end

        CtWqe: begin
          if (wqe_at_head) begin
            wqe_q   <= head_wqe_i;
            state_q <= (wqe_fits && pay_nonzero) ? CtMtt : CtDecide;
          end else begin
            state_q <= CtWqeWait;
          end
        end

        CtWqeWait: begin
          if (wqe_rsp_valid_i) begin
            wqe_q <= wqe_rsp_data_i;
            if (wqe_rsp_data_i.length < 32'(place_len)) begin
              state_q <= CtDecide;
            end else begin
              state_q <= pay_nonzero ? CtMtt : CtDecide;
            end
          end
        end

        CtMtt: begin
          if (check_take) begin
            mtt_q   <= select_rsp;
            stale_q <= select_stale;
            state_q <= CtDecide;
          end else if (early_usable) begin
            state_q <= CtMttWait;
          end else if (own_ready) begin
            own_q   <= 1'b1;
            state_q <= CtMttWait;
          end
        end

        CtMttWait: begin
          if (check_take) begin
            mtt_q   <= select_rsp;
            stale_q <= select_stale;
            state_q <= CtDecide;
          end
        end

        CtDecide: begin
          new_qpc_q <= retire_q ? retire_qpc : next_qpc;
          wr_banks_q <= retire_q ? {note_q.error, 1'b0, !note_q.duplicate} : next_banks;
          srq_claim_q <= srq_claim;
          srq_limit_q <= srq_limit;
          new_srqc_q <= next_srqc;
          place_job_q <= retire_q ? retire_place : next_place;
          // SENDs and WRITEs behind an open atomic of the QP wait for its write
          place_job_q.atomic_wait <= !retire_q && atomic_open_i && !head_atomic &&
              (desc.opcode[4:0] != OpReadRequest);
          place_job_q.atomic_idx <= atomic_idx_i;
          place_job_q.atomic_target <= atomic_target_i;
          ack_job_q <= next_ack_job;
          ack_valid_q <= next_ack && !retire_q;
          cnt_q <= retire_q ? '0 : next_cnt;
          state_q <= srq_locked_q ? CtSrqWrite : CtQpWrite;
        end

        CtSrqWrite: begin
          if (ctl_ctx_req_ready_i) begin
            state_q <= CtSrqWriteWait;
          end
        end

        CtSrqWriteWait: begin
          if (ctl_ctx_rsp_valid_i) begin
            srq_locked_q <= 1'b0;
            state_q      <= CtQpWrite;
          end
        end

        CtQpWrite: begin
          if (ctl_ctx_req_ready_i) begin
            state_q <= CtQpWriteWait;
          end
        end

        // A packet starts with a failed key check, so one that reaches the
        // decision without its own answer is never placed
        CtQpWriteWait: begin
          if (ctl_ctx_rsp_valid_i) begin
            state_q      <= begin_any ? CtLock : CtIdle;
            own_q        <= 1'b0;
            stale_q      <= 1'b0;
            mtt_q.status <= KeyErrState;
          end
        end

        CtFinish: begin
          state_q <= CtIdle;
        end

        default: state_q <= CtIdle;
      endcase
    end
  end

endmodule
