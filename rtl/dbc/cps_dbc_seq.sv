// Context sequencer of the doorbell unit.
// Doorbells, error requests, deferred-ring appends and pops, and mailbox commands
// all run here one at a time, because they share context port 0, which allows one
// request in flight. A job locks its context, changes it and releases it, and may
// then queue a scheduler note, pulse an epoch note or hand a flush note to the
// completion unit.
module cps_dbc_seq
  import cps_pkg::*;
  import cps_dbc_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic [QpnW:0] qp_limit_i,

    // Doorbell queue
    input  logic      db_valid_i,
    output logic      db_ready_o,
    input  db_entry_t db_entry_i,

    // Error requests, already arbitrated
    input  logic        err_valid_i,
    output logic        err_ready_o,
    input  qp_err_req_t err_req_i,
    input  logic        err_send_side_i,

    // Deferred send ring
    input  logic       defer_valid_i,
    output logic       defer_ready_o,
    input  defer_req_t defer_req_i,
    input  logic       sch_dbc_room_i,
    input  logic       ring_full_i,
    input  logic       ring_pending_i,

    // Command mailbox
    input  logic               cmd_valid_i,
    output logic               cmd_ready_o,
    input  logic        [ 7:0] cmd_opcode_i,
    input  logic        [31:0] cmd_object_i,
    input  logic        [ 6:0] cmd_param_low_i,
    output logic               cmd_done_o,
    output cmd_status_e        cmd_status_o,

    // Context port 0
    output logic     dbc_ctx_req_valid_o,
    input  logic     dbc_ctx_req_ready_i,
    output ctx_req_t dbc_ctx_req_o,
    input  logic     ctx_dbc_rsp_valid_i,
    input  ctx_rsp_t ctx_dbc_rsp_i,

    // Host requests, through the host block
    output logic                         rd_issue_o,
    output logic                         rd_ring_o,
    output logic         [DmaRdLenW-1:0] rd_param_len_o,
    input  logic                         dma_rd_rsp_valid_i,
    input  dma_rd_rsp_t                  dma_rd_rsp_i,
    input  logic         [     QpnW-1:0] ring_qpn_i,
    output logic                         ring_pop_o,
    output logic                         wr_issue_o,
    output logic         [     QpnW-1:0] wr_qpn_o,
    input  logic                         ring_push_i,
    output logic                         inv_issue_o,
    input  logic                         mtt_dbc_inv_rsp_valid_i,
    input  mtt_inv_rsp_t                 mtt_dbc_inv_rsp_i,

    // Notes
    output logic        note_push_valid_o,
    input  logic        note_push_ready_i,
    output sq_note_t    note_push_o,
    output logic        dbc_epoch_note_valid_o,
    output epoch_note_t dbc_epoch_note_o,
    output logic        dbc_cqe_flush_valid_o,
    input  logic        cqe_dbc_flush_ready_i,
    output qp_flush_t   dbc_cqe_flush_o,

    // A destroyed SRQ
    output logic             srq_gone_valid_o,
    output logic [SrqnW-1:0] srq_gone_o,

    output logic db_drop_o,
    output logic busy_o
);

  localparam logic [DmaRdLenW-1:0] QpParamBytes = DmaRdLenW'(128);
  localparam logic [DmaRdLenW-1:0] ObjParamBytes = DmaRdLenW'(32);
  localparam logic [CtxBanks-1:0] BankCommon = 3'b001;
  localparam logic [CtxBanks-1:0] BankAll = 3'b111;

  // Job classes in arbitration order
  localparam int unsigned ClassErr = 0;
  localparam int unsigned ClassCmd = 1;
  localparam int unsigned ClassAppend = 2;
  localparam int unsigned ClassPop = 3;
  localparam int unsigned ClassDb = 4;
  localparam int unsigned Classes = 5;

  typedef enum logic [3:0] {
    StIdle,
    StStart,
    StCtx,
    StLocked,
    StRead,
    StModify,
    StWrite,
    StReleased,
    StNote,
    StInv,
    StDone
  } state_e;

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

  // Job
  state_e                     state_q;
  state_e                     state_d;
  job_e                       job_q;
  job_e                       job_d;
  logic        [    QpnW-1:0] num_q;
  logic        [    QpnW-1:0] num_d;
  logic        [RingIdxW-1:0] index_q;
  logic        [RingIdxW-1:0] index_d;
  logic                       send_side_q;
  logic                       send_side_d;
  logic                       job_en;
  cmd_status_e                status_q;
  cmd_status_e                status_d;

  // Working context line; it is also the write data of the context request
  logic        [CtxLineW-1:0] line_q;
  logic        [CtxLineW-1:0] line_d;
  logic                       line_en;
  qpc_t                       line_qp;

  assign line_qp = qpc_t'(line_q);

  // Context request
  logic                            ctx_valid_q;
  ctx_op_e                         ctx_op_q;
  ctx_kind_e                       ctx_kind_q;
  logic      [           QpnW-1:0] ctx_num_q;
  logic      [     CtxLineIdW-1:0] ctx_line_q;
  logic      [       CtxBanks-1:0] ctx_banks_q;
  logic                            ctx_issue;
  ctx_op_e                         ctx_op_d;
  ctx_kind_e                       ctx_kind_d;
  logic      [           QpnW-1:0] ctx_num_d;
  logic      [       CtxBanks-1:0] ctx_banks_d;
  logic                            ctx_line_en;
  logic                            rsp_bad_q;
  logic                            rd_failed_q;
  logic                            rd_failed_d;
  logic                            rsp_bad_d;

  // ModifyQp
  qp_state_e                       cur_state_q;
  qp_state_e                       cur_state_d;
  qp_state_e                       new_state_q;
  qp_state_e                       new_state_d;
  mod_sel_t                        sel_q;
  mod_sel_t                        sel_d;

  // Follow-up actions after a release
  logic                            epoch_pend_q;
  logic                            epoch_pend_d;
  logic                            note_pend_q;
  logic                            note_pend_d;
  sq_note_t                        note_q;
  sq_note_t                        note_d;
  logic                            flush_after_q;
  logic                            flush_after_d;

  // Flush note to the completion unit
  qp_err_e                         cause_q;
  logic      [         EpochW-1:0] old_epoch_q;
  logic                            flush_pend_q;
  logic                            flush_pend_d;
  qp_flush_t                       flush_note_q;
  qp_flush_t                       flush_note_d;
  logic                            flush_valid_q;

  // Arbitration of job classes
  logic      [        Classes-1:0] class_req;
  logic      [        Classes-1:0] class_gnt;
  logic      [$clog2(Classes)-1:0] class_idx;
  logic                            take;

  // A job that can end in a flush note waits while the last one is still with
  // the completion unit
  assign class_req[ClassErr] = err_valid_i && !flush_valid_q;
  assign class_req[ClassCmd] = cmd_valid_i && note_push_ready_i && !flush_valid_q;
  assign class_req[ClassAppend] = defer_valid_i && !ring_full_i;
  assign class_req[ClassPop] = ring_pending_i && sch_dbc_room_i && note_push_ready_i;
  assign class_req[ClassDb] = db_valid_i && ((db_entry_i.kind != DbSq) || note_push_ready_i) &&
      (!flush_valid_q || (db_entry_i.kind != DbSq && db_entry_i.kind != DbRq));

  // Jobs that can end in a note start only with a free note slot, so the
  // sequencer never waits on the scheduler and keeps taking its ring appends.
  cps_rr_arb #(
      .N(Classes)
  ) u_class_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    ((state_q == StIdle) ? class_req : '0),
      .gnt_o    (class_gnt),
      .gnt_idx_o(class_idx),
      .advance_i(take)
  );

  assign take          = |class_gnt;
  assign err_ready_o   = class_gnt[ClassErr];
  assign cmd_ready_o   = class_gnt[ClassCmd];
  assign defer_ready_o = class_gnt[ClassAppend];
  assign db_ready_o    = class_gnt[ClassDb];

  // Edit of a locked line
  logic      [CtxLineW-1:0] edit_line;
  logic                     edit_write;
  logic      [CtxBanks-1:0] edit_banks;
  logic                     edit_drop;
  logic                     edit_note;
  sq_note_t                 edit_note_data;
  logic                     edit_epoch;
  logic                     edit_flush;
  logic                     edit_flush_note;
  qp_flush_t                edit_flush_note_data;

  cps_dbc_edit u_edit (
      .job_i            (job_q),
      .kind_i           (ctx_kind_q),
      .line_i           (line_q),
      .num_i            (ctx_num_q),
      .index_i          (index_q),
      .send_side_i      (send_side_q),
      .line_o           (edit_line),
      .write_o          (edit_write),
      .banks_o          (edit_banks),
      .drop_o           (edit_drop),
      .note_o           (edit_note),
      .note_data_o      (edit_note_data),
      .epoch_o          (edit_epoch),
      .flush_o          (edit_flush),
      .flush_note_o     (edit_flush_note),
      .flush_note_data_o(edit_flush_note_data)
  );

  // Checks and host data used by several states
  logic                       num_out_of_range;
  logic                       object_out_of_range;
  logic                       object_wide;
  logic                       cmd_beat;
  logic                       is_doorbell;
  qpc_common_t                block_common;
  qpc_t                       create_block;
  qpc_t                       created_qp;
  srqc_t                      created_srq;
  logic        [CtxBankW-1:0] object_block;

  assign num_out_of_range = {1'b0, num_q} >= qp_limit_i;
  assign object_out_of_range = cmd_object_i >= 32'(qp_limit_i);
  assign object_wide = (cmd_object_i[31:QpnW] != '0);
  assign cmd_beat = dma_rd_rsp_valid_i && (dma_rd_rsp_i.client == DmaClientCmd);
  assign is_doorbell = (job_q == JobDbSq) || (job_q == JobDbRq) || (job_q == JobDbSrq) ||
      (job_q == JobDbCq) || (job_q == JobDbArm) || (job_q == JobDbSrqArm);
  assign block_common = qpc_common_t'(dma_rd_rsp_i.data[DataW-1:CtxBankW]);
  assign create_block = qpc_t'({dma_rd_rsp_i.data, line_q[CtxBankW-1:0]});
  assign created_qp = create_qp_context(create_block, old_epoch_q);
  assign object_block = cmd_param_low_i[5] ? dma_rd_rsp_i.data[DataW-1:CtxBankW] :
      dma_rd_rsp_i.data[CtxBankW-1:0];

  always_comb begin
    created_srq = srqc_t'(object_block);
    created_srq.valid = 1'b1;
  end

  // Next state
  always_comb begin
    qpc_t qp_next;

    state_d = state_q;
    job_d = job_q;
    num_d = num_q;
    index_d = index_q;
    send_side_d = send_side_q;
    job_en = 1'b0;
    status_d = status_q;
    rd_failed_d = rd_failed_q;
    line_d = line_q;
    line_en = 1'b0;
    ctx_issue = 1'b0;
    ctx_op_d = ctx_op_q;
    ctx_kind_d = ctx_kind_q;
    ctx_num_d = ctx_num_q;
    ctx_banks_d = ctx_banks_q;
    ctx_line_en = 1'b0;
    rsp_bad_d = rsp_bad_q;
    cur_state_d = cur_state_q;
    new_state_d = new_state_q;
    sel_d = sel_q;
    epoch_pend_d = epoch_pend_q;
    note_pend_d = note_pend_q;
    note_d = note_q;
    flush_after_d = flush_after_q;
    flush_pend_d = flush_pend_q;
    flush_note_d = flush_note_q;
    rd_issue_o = 1'b0;
    rd_ring_o = 1'b0;
    rd_param_len_o = QpParamBytes;
    wr_issue_o = 1'b0;
    inv_issue_o = 1'b0;
    ring_pop_o = 1'b0;
    db_drop_o = 1'b0;
    cmd_done_o = 1'b0;
    qp_next = line_qp;

    case (state_q)
      StIdle: begin
        if (take) begin
          job_en = 1'b1;
          state_d = StStart;
          status_d = CmdStOk;
          send_side_d = 1'b0;
          epoch_pend_d = 1'b0;
          note_pend_d = 1'b0;
          flush_after_d = 1'b0;
          flush_pend_d = 1'b0;
          index_d = '0;
          num_d = '0;
          case (32'(class_idx))
            ClassErr: begin
              job_d = JobErr;
              num_d = err_req_i.qpn;
              send_side_d = err_send_side_i;
            end
            ClassCmd: begin
              job_d = command_job(cmd_opcode_i);
              num_d = cmd_object_i[QpnW-1:0];
            end
            ClassAppend: begin
              job_d = JobAppend;
              num_d = defer_req_i.qpn;
            end
            ClassPop: job_d = JobPop;
            default: begin
              job_d   = doorbell_job(db_entry_i.kind);
              num_d   = db_entry_i.num;
              index_d = db_entry_i.index;
            end
          endcase
        end
      end

      // Range checks, then the first request of the job
      StStart: begin
        ctx_num_d = num_q;
        ctx_banks_d = '0;
        ctx_op_d = CtxOpLock;
        ctx_kind_d = CtxKindQp;
        state_d = StCtx;
        case (job_q)
          JobDbSq, JobDbRq: begin
            if (num_out_of_range) begin
              db_drop_o = 1'b1;
              state_d   = StDone;
            end else begin
              ctx_issue = 1'b1;
            end
          end
          JobDbSrq, JobDbCq, JobDbArm, JobDbSrqArm: begin
            ctx_issue  = 1'b1;
            ctx_kind_d = (job_q == JobDbSrq || job_q == JobDbSrqArm) ? CtxKindSrq : CtxKindCq;
          end
          JobErr, JobAppend: begin
            ctx_issue = !num_out_of_range;
            if (num_out_of_range) state_d = StDone;
          end
          JobPop: begin
            rd_issue_o = 1'b1;
            rd_ring_o  = 1'b1;
            state_d    = StRead;
          end
          JobCreateQp, JobModifyQp, JobDestroyQp: begin
            if (object_out_of_range) begin
              status_d = CmdStBadObject;
              state_d  = StDone;
            end else if ((job_q != JobDestroyQp) && (cmd_param_low_i != '0)) begin
              status_d = CmdStBadParam;
              state_d  = StDone;
            end else begin
              ctx_issue = 1'b1;
            end
          end
          JobCreateCq, JobCreateSrq: begin
            rd_param_len_o = ObjParamBytes;
            if (object_wide) begin
              status_d = CmdStBadObject;
              state_d  = StDone;
            end else if (cmd_param_low_i[4:0] != '0) begin
              status_d = CmdStBadParam;
              state_d  = StDone;
            end else begin
              rd_issue_o = 1'b1;
              state_d = StRead;
            end
          end
          JobDestroyCq, JobDestroySrq, JobFlushAh: begin
            if (object_wide) begin
              status_d = CmdStBadObject;
              state_d  = StDone;
            end else begin
              ctx_issue = 1'b1;
              if (job_q == JobDestroyCq) begin
                ctx_op_d   = CtxOpFlush;
                ctx_kind_d = CtxKindCq;
              end else if (job_q == JobDestroySrq) begin
                ctx_kind_d = CtxKindSrq;
              end else begin
                ctx_op_d   = CtxOpFlush;
                ctx_kind_d = CtxKindAh;
              end
            end
          end
          JobDeregMr: begin
            inv_issue_o = 1'b1;
            state_d = StInv;
          end
          JobNop: state_d = StDone;
          default: begin
            status_d = CmdStBadOpcode;
            state_d  = StDone;
          end
        endcase
      end

      // One context request and its response
      StCtx: begin
        if (ctx_dbc_rsp_valid_i) begin
          case (ctx_op_q)
            CtxOpLock: begin
              line_d = ctx_dbc_rsp_i.rdata;
              line_en = 1'b1;
              ctx_line_en = 1'b1;
              rsp_bad_d = (ctx_dbc_rsp_i.status == CtxRspBadNum);
              state_d = StLocked;
            end
            CtxOpWriteUnlock, CtxOpUnlock: state_d = StReleased;
            CtxOpCreate: begin
              if (ctx_dbc_rsp_i.status == CtxRspBadNum) status_d = CmdStBadObject;
              state_d = StDone;
            end
            default: state_d = StDone;
          endcase
        end
      end

      // Line held: apply the edit, or go on to the ring write or the parameter read
      StLocked: begin
        ctx_banks_d = edit_banks;
        if (rsp_bad_q) begin
          db_drop_o = is_doorbell;
          if (job_q >= JobNop) status_d = CmdStBadObject;
          state_d = StDone;
        end else if ((job_q == JobAppend) && !line_qp.common.in_defer_ring) begin
          wr_issue_o = 1'b1;
          state_d = StWrite;
        end else if ((job_q == JobModifyQp) || (job_q == JobCreateQp)) begin
          cur_state_d = line_qp.common.state;
          rd_issue_o = 1'b1;
          state_d = StRead;
        end else begin
          ctx_issue = 1'b1;
          ctx_op_d = edit_write ? CtxOpWriteUnlock : CtxOpUnlock;
          line_d = edit_line;
          line_en = 1'b1;
          db_drop_o = edit_drop;
          note_pend_d = edit_note;
          note_d = edit_note_data;
          epoch_pend_d = edit_epoch;
          flush_after_d = edit_flush;
          flush_pend_d = edit_flush_note;
          if (edit_flush_note) begin
            flush_note_d = edit_flush_note_data;
            flush_note_d.cause = edit_flush_note_data.fatal ? cause_q : ErrNone;
          end
          state_d = StCtx;
        end
      end

      // Parameter block or ring entry from host memory. A failed read is
      // marked on its last beat, and nothing of it is used: a ring entry is
      // dropped and a command ends with a host error.
      StRead: begin
        if (cmd_beat) begin
          rd_failed_d = dma_rd_rsp_i.error;
          case (job_q)
            JobPop: begin
              if (dma_rd_rsp_i.last) begin
                ring_pop_o = 1'b1;
                ctx_num_d = ring_qpn_i;
                ctx_kind_d = CtxKindQp;
                ctx_op_d = CtxOpLock;
                ctx_banks_d = '0;
                if ({1'b0, ring_qpn_i} >= qp_limit_i) begin
                  state_d = StDone;
                end else begin
                  ctx_issue = 1'b1;
                  state_d   = StCtx;
                end
              end
            end
            JobCreateQp: begin
              line_en = 1'b1;
              if (!dma_rd_rsp_i.beat[0]) begin
                line_d[CtxBankW-1:0] = dma_rd_rsp_i.data[DataW-1:CtxBankW];
              end else begin
                line_d = created_qp;
              end
              // A refused block releases the old context unchanged
              if (dma_rd_rsp_i.last) begin
                ctx_issue = 1'b1;
                state_d   = StCtx;
                if (!qp_params_ok(created_qp.common)) begin
                  status_d = CmdStBadParam;
                  ctx_op_d = CtxOpUnlock;
                  ctx_banks_d = '0;
                end else begin
                  ctx_op_d = CtxOpWriteUnlock;
                  ctx_banks_d = BankAll;
                end
              end
            end
            JobModifyQp: begin
              line_en = 1'b1;
              if (!dma_rd_rsp_i.beat[0]) begin
                sel_d = dma_rd_rsp_i.data[ModGroups-1:0];
                new_state_d = dma_rd_rsp_i.data[ModState] ? block_common.state : cur_state_q;
                qp_next.common =
                    merge_common(line_qp.common, block_common, dma_rd_rsp_i.data[ModGroups-1:0]);
              end else begin
                qp_next.req =
                    merge_req(line_qp.req, qpc_req_t'(dma_rd_rsp_i.data[CtxBankW-1:0]), sel_q);
                qp_next.resp = merge_resp(line_qp.resp,
                                          qpc_resp_t'(dma_rd_rsp_i.data[DataW-1:CtxBankW]), sel_q);
              end
              line_d = qp_next;
              if (dma_rd_rsp_i.last) state_d = StModify;
            end
            default: begin
              // CreateCq and CreateSrq
              line_en = 1'b1;
              line_d = {
                {(CtxLineW - CtxBankW) {1'b0}},
                (job_q == JobCreateSrq) ? CtxBankW'(created_srq) : object_block
              };
              if (dma_rd_rsp_i.last) begin
                ctx_issue = 1'b1;
                ctx_op_d = CtxOpCreate;
                ctx_kind_d = (job_q == JobCreateSrq) ? CtxKindSrq : CtxKindCq;
                ctx_num_d = num_q;
                ctx_banks_d = BankCommon;
                state_d = StCtx;
              end
            end
          endcase
          if (dma_rd_rsp_i.last && dma_rd_rsp_i.error && job_q != JobModifyQp) begin
            ctx_issue = 1'b0;
            state_d   = StDone;
            if (job_q != JobPop) begin
              status_d = CmdStHostError;
            end
          end
        end
      end

      // ModifyQp checks; a refused command releases the line unchanged
      StModify: begin
        ctx_issue = 1'b1;
        ctx_op_d = CtxOpUnlock;
        ctx_banks_d = '0;
        state_d = StCtx;
        if (rd_failed_q) begin
          status_d = CmdStHostError;
        end else if (!qp_transition_ok(cur_state_q, new_state_q)) begin
          status_d = CmdStBadState;
        end else if (!qp_params_ok(line_qp.common)) begin
          status_d = CmdStBadParam;
        end else begin
          qp_next.common.state = new_state_q;
          if (epoch_bump(cur_state_q, new_state_q)) begin
            qp_next.common.epoch = line_qp.common.epoch + 1'b1;
            epoch_pend_d = 1'b1;
          end
          // Entering SQD from RTS always tells the scheduler, which raises the
          // drained event once the send queue has stopped
          note_pend_d = ((new_state_q == QpsRts) && (cur_state_q != QpsRts) &&
                         (line_qp.req.sq_pi != line_qp.req.sq_ci)) ||
              ((new_state_q == QpsSqd) && (cur_state_q == QpsRts));
          note_d = '{
              qpn: num_q,
              sq_pi: line_qp.req.sq_pi,
              from_ring: 1'b0,
              drain: (new_state_q == QpsSqd)
          };
          if ((new_state_q == QpsErr) && (cur_state_q != QpsErr) && (cur_state_q != QpsReset)) begin
            flush_pend_d = 1'b1;
            flush_note_d = flush_note(line_qp, num_q, 1'b1);
            qp_next = flush_indices(qp_next, 1'b1);
          end
          line_d = qp_next;
          line_en = 1'b1;
          ctx_op_d = CtxOpWriteUnlock;
          ctx_banks_d = BankAll;
        end
      end

      // Ring entry out, then the flag set under the same lock
      StWrite: begin
        if (ring_push_i) begin
          qp_next.common.in_defer_ring = 1'b1;
          line_d = qp_next;
          line_en = 1'b1;
          ctx_issue = 1'b1;
          ctx_op_d = CtxOpWriteUnlock;
          ctx_banks_d = BankCommon;
          state_d = StCtx;
        end
      end

      StReleased: begin
        epoch_pend_d = 1'b0;
        if (flush_after_q) begin
          flush_after_d = 1'b0;
          ctx_issue = 1'b1;
          ctx_op_d = CtxOpFlush;
          ctx_banks_d = '0;
          state_d = StCtx;
        end else begin
          state_d = note_pend_q ? StNote : StDone;
        end
      end

      StNote: begin
        if (note_push_ready_i) begin
          note_pend_d = 1'b0;
          state_d = StDone;
        end
      end

      StInv: begin
        if (mtt_dbc_inv_rsp_valid_i) begin
          status_d = mtt_dbc_inv_rsp_i.ok ? CmdStOk : CmdStBadObject;
          state_d  = StDone;
        end
      end

      default: begin
        cmd_done_o = (job_q >= JobNop);
        state_d = StIdle;
      end
    endcase
  end

  // Sequencer flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      status_q <= CmdStIdle;
      rd_failed_q <= 1'b0;
      rsp_bad_q <= 1'b0;
      epoch_pend_q <= 1'b0;
      note_pend_q <= 1'b0;
      flush_after_q <= 1'b0;
      flush_pend_q <= 1'b0;
      cur_state_q <= QpsReset;
      new_state_q <= QpsReset;
      sel_q <= '0;
      note_q <= '0;
    end else begin
      state_q <= state_d;
      status_q <= status_d;
      rd_failed_q <= rd_failed_d;
      rsp_bad_q <= rsp_bad_d;
      epoch_pend_q <= epoch_pend_d;
      note_pend_q <= note_pend_d;
      flush_after_q <= flush_after_d;
      flush_pend_q <= flush_pend_d;
      cur_state_q <= cur_state_d;
      new_state_q <= new_state_d;
      sel_q <= sel_d;
      note_q <= note_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= JobNop;
      num_q <= '0;
      index_q <= '0;
      send_side_q <= 1'b0;
      cause_q <= ErrNone;
    end else if (job_en) begin
      job_q <= job_d;
      num_q <= num_d;
      index_q <= index_d;
      send_side_q <= send_side_d;
      cause_q <= err_req_i.cause;
    end
  end

  // Flush note: handed over once the line is written back, so the flush CQEs
  // follow every completion that was posted under the QP's lock before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
    end else if (state_q == StReleased && flush_pend_q) begin
      flush_valid_q <= 1'b1;
    end else if (cqe_dbc_flush_ready_i) begin
      flush_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_note_q <= '0;
    end else if (state_q == StLocked || state_q == StModify) begin
      flush_note_q <= flush_note_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_epoch_q <= '0;
    end else if (state_q == StLocked) begin
      old_epoch_q <= line_qp.common.epoch;
    end
  end

  assign dbc_cqe_flush_valid_o = flush_valid_q;
  assign dbc_cqe_flush_o = flush_note_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else if (line_en) begin
      line_q <= line_d;
    end
  end

  // Context request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
    end else if (ctx_issue || dbc_ctx_req_ready_i) begin
      ctx_valid_q <= ctx_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_op_q <= CtxOpLock;
      ctx_kind_q <= CtxKindQp;
      ctx_num_q <= '0;
      ctx_banks_q <= '0;
    end else if (ctx_issue) begin
      ctx_op_q <= ctx_op_d;
      ctx_kind_q <= ctx_kind_d;
      ctx_num_q <= ctx_num_d;
      ctx_banks_q <= ctx_banks_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_line_q <= '0;
    end else if (ctx_line_en) begin
      ctx_line_q <= ctx_dbc_rsp_i.line;
    end
  end

  assign dbc_ctx_req_valid_o = ctx_valid_q;
  always_comb begin
    dbc_ctx_req_o.op       = ctx_op_q;
    dbc_ctx_req_o.kind     = ctx_kind_q;
    dbc_ctx_req_o.num      = ctx_num_q;
    dbc_ctx_req_o.line     = ctx_line_q;
    dbc_ctx_req_o.wr_banks = ctx_banks_q;
    dbc_ctx_req_o.wdata    = line_q;
  end

  // Notes and status
  assign wr_qpn_o = ctx_num_q;
  assign note_push_valid_o = (state_q == StNote);
  assign note_push_o = note_q;
  assign dbc_epoch_note_valid_o = (state_q == StReleased) && epoch_pend_q;
  assign dbc_epoch_note_o = '{qpn: ctx_num_q, epoch: line_qp.common.epoch};
  assign srq_gone_valid_o = (state_q == StReleased) && flush_after_q && (job_q == JobDestroySrq);
  assign srq_gone_o = SrqnW'(ctx_num_q);
  assign cmd_status_o = status_q;
  assign busy_o = (state_q != StIdle);

  // Response fields this client does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rsp = ^{dma_rd_rsp_i.cookie, dma_rd_rsp_i.ticket_valid, dma_rd_rsp_i.ticket,
                        dma_rd_rsp_i.beat[5:1]};

endmodule
