// Doorbell and command unit: local types, modify masks and QP state rules
package cps_dbc_pkg;

  import cps_pkg::*;

  // Doorbell queue entry
  typedef enum logic [2:0] {
    DbSq    = 3'd0,
    DbRq    = 3'd1,
    DbSrq   = 3'd2,
    DbCq    = 3'd3,
    DbCqArm = 3'd4,
    DbSrqArm = 3'd5
  } db_kind_e;

  typedef struct packed {
    db_kind_e kind;
    logic [RingIdxW-1:0] index;
    logic [QpnW-1:0] num;
  } db_entry_t;

  // Sequencer jobs
  typedef enum logic [4:0] {
    JobDbSq,
    JobDbRq,
    JobDbSrq,
    JobDbCq,
    JobDbArm,
    JobDbSrqArm,
    JobErr,
    JobAppend,
    JobPop,
    JobRingLost,
    JobOwedAppend,
    JobNop,
    JobBadOpcode,
    JobCreateQp,
    JobModifyQp,
    JobDestroyQp,
    JobCreateCq,
    JobDestroyCq,
    JobCreateSrq,
    JobDestroySrq,
    JobFlushAh,
    JobDeregMr,
    JobQueryQp,
    JobRequeueQp
  } job_e;

  // ModifyQp mask bits, counted from bit 0 of the parameter block's mask field
  localparam int unsigned ModState = 0;
  localparam int unsigned ModSvc = 1;
  localparam int unsigned ModMtu = 2;
  localparam int unsigned ModPkeyIndex = 3;
  localparam int unsigned ModRemoteQpn = 4;
  localparam int unsigned ModAhn = 5;
  localparam int unsigned ModPd = 6;
  localparam int unsigned ModRqRing = 7;
  localparam int unsigned ModRqIndex = 8;
  localparam int unsigned ModCqs = 9;
  localparam int unsigned ModSigAll = 10;
  localparam int unsigned ModMinRnrTimer = 11;
  localparam int unsigned ModSqRing = 12;
  localparam int unsigned ModSqIndex = 13;
  localparam int unsigned ModSqPsn = 14;
  localparam int unsigned ModMaxRdAtomic = 15;
  localparam int unsigned ModRetry = 16;
  localparam int unsigned ModRnrRetry = 17;
  localparam int unsigned ModTimeout = 18;
  localparam int unsigned ModRqPsn = 19;
  localparam int unsigned ModMsn = 20;
  localparam int unsigned ModQkey = 21;
  localparam int unsigned ModRespDepth = 22;
  localparam int unsigned ModGroups = 23;

  typedef logic [ModGroups-1:0] mod_sel_t;

  // Index moves forward in ring order (by 1 to 2^15 - 1)
  function automatic logic index_ahead(logic [RingIdxW-1:0] new_index,
                                       logic [RingIdxW-1:0] old_index);
    logic [RingIdxW-1:0] distance;
    distance = new_index - old_index;
    return (distance != '0) && !distance[RingIdxW-1];
  endfunction

  // Legal QP state transitions of ModifyQp
  function automatic logic qp_transition_ok(qp_state_e cur_state, qp_state_e new_state);
    logic ok;
    case (new_state)
      QpsReset, QpsErr: ok = 1'b1;
      QpsInit: ok = (cur_state == QpsReset) || (cur_state == QpsInit);
      QpsRtr: ok = (cur_state == QpsInit);
      QpsRts:
      ok = (cur_state == QpsRtr) || (cur_state == QpsRts) || (cur_state == QpsSqd) ||
          (cur_state == QpsSqe);
      QpsSqd: ok = (cur_state == QpsRts) || (cur_state == QpsSqd);
      default: ok = 1'b0;
    endcase
    return ok;
  endfunction

  // Entering RESET, SQE or ERR stales the QP's queued work
  function automatic logic epoch_bump(qp_state_e cur_state, qp_state_e new_state);
    return (new_state != cur_state) &&
        ((new_state == QpsReset) || (new_state == QpsSqe) || (new_state == QpsErr));
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the checks and merges below look at some fields of a bank only
  function automatic logic qp_params_ok(qpc_common_t common);
    return (common.svc inside {SvcRc, SvcUc, SvcUd}) && (common.mtu >= 3'd1) &&
        (common.mtu <= 3'd5);
  endfunction

  // Field merges of ModifyQp. State and epoch are handled by the sequencer.
  function automatic qpc_common_t merge_common(qpc_common_t old_bank, qpc_common_t block,
                                               mod_sel_t sel);
    qpc_common_t bank;
    bank = old_bank;
    if (sel[ModSvc]) bank.svc = block.svc;
    if (sel[ModMtu]) bank.mtu = block.mtu;
    if (sel[ModPkeyIndex]) bank.pkey_index = block.pkey_index;
    if (sel[ModRemoteQpn]) bank.remote_qpn = block.remote_qpn;
    if (sel[ModAhn]) bank.ahn = block.ahn;
    if (sel[ModPd]) bank.pd = block.pd;
    if (sel[ModRqRing]) begin
      bank.rq_base = block.rq_base;
      bank.rq_log_size = block.rq_log_size;
      bank.use_srq = block.use_srq;
      bank.srqn = block.srqn;
    end
    if (sel[ModRqIndex]) begin
      bank.rq_pi = block.rq_pi;
      bank.rq_ci = block.rq_ci;
    end
    if (sel[ModCqs]) begin
      bank.recv_cqn = block.recv_cqn;
      bank.send_cqn = block.send_cqn;
    end
    if (sel[ModSigAll]) bank.sig_all = block.sig_all;
    if (sel[ModMinRnrTimer]) bank.min_rnr_timer = block.min_rnr_timer;
    if (sel[ModRespDepth]) bank.resp_depth = block.resp_depth;
    return bank;
  endfunction

  function automatic qpc_req_t merge_req(qpc_req_t old_bank, qpc_req_t block, mod_sel_t sel);
    qpc_req_t bank;
    bank = old_bank;
    if (sel[ModSqRing]) begin
      bank.sq_base = block.sq_base;
      bank.sq_log_size = block.sq_log_size;
    end
    if (sel[ModSqIndex]) begin
      bank.sq_pi = block.sq_pi;
      bank.sq_ci = block.sq_ci;
      bank.send_idx = block.send_idx;
      bank.send_offset = block.send_offset;
    end
    if (sel[ModSqPsn]) begin
      bank.next_psn = block.next_psn;
      bank.una_psn  = block.next_psn;
    end
    if (sel[ModMaxRdAtomic]) bank.max_rd_atomic = block.max_rd_atomic;
    if (sel[ModRetry]) begin
      bank.retry_init = block.retry_init;
      bank.retry_left = block.retry_init;
    end
    if (sel[ModRnrRetry]) begin
      bank.rnr_retry_init = block.rnr_retry_init;
      bank.rnr_retry_left = block.rnr_retry_init;
    end
    if (sel[ModTimeout]) bank.timeout = block.timeout;
    return bank;
  endfunction

  function automatic qpc_resp_t merge_resp(qpc_resp_t old_bank, qpc_resp_t block, mod_sel_t sel);
    qpc_resp_t bank;
    bank = old_bank;
    if (sel[ModRqPsn]) bank.epsn = block.epsn;
    if (sel[ModMsn]) bank.msn = block.msn;
    if (sel[ModQkey]) bank.qkey = block.qkey;
    return bank;
  endfunction

  // A SEND whose last packet has not come holds the receive WQE it claimed.
  // Once in ERR the flag is stale, so a doorbell then flushes only what it
  // posts. An owed flush keeps the claim as it was when the QP entered ERR.
  function automatic logic send_claim_held(qpc_t qpc);
    return qpc.common.state != QpsErr && qpc.common.svc != SvcUd &&
        qpc.resp.place_kind == PlaceSend;
  endfunction

  function automatic logic flush_claims(qpc_t qpc);
    return qpc.common.flush_owed ? qpc.common.flush_claim : send_claim_held(qpc);
  endfunction

  // Entering ERR flushes both queues (an SRQ is left alone and its QP gets the
  // last-WQE-reached event instead), entering SQE the send queue only. The
  // consumer indices jump to the producer indices, and the completion unit
  // writes the flush-error CQEs for the skipped range.
  function automatic qp_flush_t flush_note(qpc_t qpc, logic [QpnW-1:0] qpn, logic both_queues);
    qp_flush_t note;
    note = '0;
    note.qpn = qpn;
    note.sq_from = qpc.req.sq_ci;
    note.sq_to = qpc.req.sq_pi;
    note.send_cqn = qpc.common.send_cqn;
    note.recv_cqn = qpc.common.recv_cqn;
    if (both_queues && !qpc.common.use_srq) begin
      note.rq_from = qpc.common.rq_ci;
      note.rq_to   = qpc.common.rq_pi;
    end
    note.last_wqe = both_queues && qpc.common.use_srq;
    // A SEND whose last packet has not come holds the receive WQE it claimed,
    // which is flushed ahead of the posted ones
    if (both_queues && flush_claims(qpc)) begin
      note.rq_from = qpc.resp.qkey[RingIdxW-1:0];
      if (qpc.common.use_srq) begin
        note.rq_to = qpc.resp.qkey[RingIdxW-1:0] + 1'b1;
      end
    end
    return note;
  endfunction

  function automatic qpc_t flush_indices(qpc_t qpc, logic both_queues);
    qpc_t next;
    next = qpc;
    next.req.sq_ci = qpc.req.sq_pi;
    if (both_queues && !qpc.common.use_srq) begin
      next.common.rq_ci = qpc.common.rq_pi;
    end
    return next;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // CreateQp takes the block whole but clears the engine's own state. The
  // epoch goes on from the QP's previous context, so that nothing left over
  // from a destroyed QP of the same number matches the new one.
  function automatic qpc_t create_qp_context(qpc_t block, logic [EpochW-1:0] old_epoch);
    qpc_t qpc;
    qpc = block;
    qpc.common.state = QpsReset;
    qpc.common.epoch = old_epoch + 1'b1;
    qpc.common.rq_ci = '0;
    qpc.common.in_defer_ring = 1'b0;
    qpc.common.resp_res_used = '0;
    qpc.common.resp_res_tail = '0;
    qpc.common.flush_cause = ErrNone;
    qpc.common.flush_owed = 1'b0;
    qpc.common.flush_claim = 1'b0;
    qpc.common.flush_failed = 1'b0;

    qpc.req.sq_ci = '0;
    qpc.req.una_psn = block.req.next_psn;
    qpc.req.send_idx = '0;
    qpc.req.send_offset = '0;
    qpc.req.active = 1'b0;
    qpc.req.act_idx = '0;
    qpc.req.retry_left = block.req.retry_init;
    qpc.req.rnr_retry_left = block.req.rnr_retry_init;
    qpc.req.rnr_wait = 1'b0;
    qpc.req.timer_armed = 1'b0;
    qpc.req.expiry_tick = '0;
    qpc.req.implicit_nak = 1'b0;
    qpc.req.timer_park = 1'b0;
    qpc.req.park_started = '0;

    qpc.resp.msn = '0;
    qpc.resp.place_va = '0;
    qpc.resp.place_key = '0;
    qpc.resp.place_remain = '0;
    qpc.resp.recv_bytes = '0;
    qpc.resp.place_kind = PlaceIdle;
    qpc.resp.rnr_suppress = 1'b0;
    qpc.resp.nak_suppress = 1'b0;
    qpc.resp.owed_ack = 1'b0;
    qpc.resp.err_cause = ErrNone;
    return qpc;
  endfunction

  // Sequencer job of a mailbox opcode and of a doorbell
  function automatic job_e command_job(logic [7:0] opcode);
    job_e job;
    case (opcode)
      CmdNop: job = JobNop;
      CmdCreateQp: job = JobCreateQp;
      CmdModifyQp: job = JobModifyQp;
      CmdDestroyQp: job = JobDestroyQp;
      CmdCreateCq: job = JobCreateCq;
      CmdDestroyCq: job = JobDestroyCq;
      CmdCreateSrq: job = JobCreateSrq;
      CmdDestroySrq: job = JobDestroySrq;
      CmdCreateAh, CmdDestroyAh: job = JobFlushAh;
      CmdDeregMr: job = JobDeregMr;
      CmdQueryQp: job = JobQueryQp;
      CmdRequeueQp: job = JobRequeueQp;
      default: job = JobBadOpcode;
    endcase
    return job;
  endfunction

  function automatic job_e doorbell_job(db_kind_e kind);
    job_e job;
    case (kind)
      DbSq: job = JobDbSq;
      DbRq: job = JobDbRq;
      DbSrq: job = JobDbSrq;
      DbCq: job = JobDbCq;
      DbSrqArm: job = JobDbSrqArm;
      default: job = JobDbArm;
    endcase
    return job;
  endfunction

endpackage
