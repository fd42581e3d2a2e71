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
    output logic               cmd_again_o,
    output cmd_status_e        cmd_status_o,
    output logic        [ 3:0] cmd_result_o,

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
    input  logic         [     QpnW-1:0] ring_index_i,
    input  logic                         ring_lost_valid_i,
    input  logic         [     QpnW-1:0] ring_lost_index_i,
    input  logic         [     QpnW-1:0] ring_lost_qpn_i,
    output logic                         ring_lost_pop_o,
    input  logic                         ring_room_i,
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

  // Job
  state_e                     state_q;
  state_e                     state_d;
  job_e                       job_q;
  logic        [    QpnW-1:0] num_q;
  logic        [RingIdxW-1:0] index_q;
  logic                       send_side_q;
  qp_err_e                    cause_q;
  logic                       msg_open_q;
  logic                       take;
  cmd_status_e                status_q;
  cmd_status_e                status_d;

  // Working context line; it is also the write data of the context request
  logic        [CtxLineW-1:0] line_q;
  logic        [CtxLineW-1:0] line_d;
  logic                       line_en;
  qpc_t                       line_qp;

  assign line_qp = qpc_t'(line_q);

  // Context request
  ctx_op_e                  ctx_op_q;
  ctx_kind_e                ctx_kind_q;
  logic      [    QpnW-1:0] ctx_num_q;
  logic      [CtxBanks-1:0] ctx_banks_q;
  logic                     ctx_issue;
  ctx_op_e                  ctx_op_d;
  ctx_kind_e                ctx_kind_d;
  logic      [    QpnW-1:0] ctx_num_d;
  logic      [CtxBanks-1:0] ctx_banks_d;
  logic                     ctx_line_en;
  logic                     rsp_bad_q;
  logic                     rd_failed_q;
  logic                     rd_failed_d;
  logic                     rsp_bad_d;

  // ModifyQp
  qp_state_e                cur_state_q;
  qp_state_e                cur_state_d;
  qp_state_e                new_state_q;
  qp_state_e                new_state_d;
  mod_sel_t                 sel_q;
  mod_sel_t                 sel_d;

  // Banks written back after a ring append
  logic      [CtxBanks-1:0] write_banks_q;
  logic      [CtxBanks-1:0] write_banks_d;

  // Follow-up actions after a release
  logic                     epoch_pend_q;
  logic                     epoch_pend_d;
  logic                     note_pend_q;
  logic                     note_pend_d;
  sq_note_t                 note_q;
  sq_note_t                 note_d;
  logic                     flush_after_q;
  logic                     flush_after_d;
  logic                     retry_q;
  logic                     retry_d;
  logic                     again_q;
  logic                     again_d;
  logic                     park;
  logic                     park_valid;
  logic                     owe;
  logic                     owed_valid;

  // Flush note to the completion unit
  logic      [  EpochW-1:0] old_epoch_q;
  logic                     flush_pend_q;
  logic                     flush_pend_d;
  qp_flush_t                flush_note_d;
  logic                     flush_valid_q;

  cps_dbc_take u_take (
      .clk              (clk),
      .rst_n            (rst_n),
      .idle_i           (state_q == StIdle),
      .err_valid_i      (err_valid_i),
      .err_ready_o      (err_ready_o),
      .err_req_i        (err_req_i),
      .err_send_side_i  (err_send_side_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_opcode_i     (cmd_opcode_i),
      .cmd_num_i        (cmd_object_i[QpnW-1:0]),
      .defer_valid_i    (defer_valid_i),
      .defer_ready_o    (defer_ready_o),
      .defer_req_i      (defer_req_i),
      .ring_full_i      (ring_full_i),
      .ring_pending_i   (ring_pending_i),
      .sch_dbc_room_i   (sch_dbc_room_i),
      .db_valid_i       (db_valid_i),
      .db_ready_o       (db_ready_o),
      .db_entry_i       (db_entry_i),
      .note_push_ready_i(note_push_ready_i),
      .flush_busy_i     (flush_valid_q),
      .lost_valid_i     (ring_lost_valid_i),
      .lost_index_i     (ring_lost_index_i),
      .lost_qpn_i       (ring_lost_qpn_i),
      .lost_pop_o       (ring_lost_pop_o),
      .ring_room_i      (ring_room_i),
      .park_i           (park),
      .park_valid_o     (park_valid),
      .owe_i            (owe),
      .owe_num_i        (ctx_num_q),
      .owed_valid_o     (owed_valid),
      .take_o           (take),
      .job_o            (job_q),
      .num_o            (num_q),
      .index_o          (index_q),
      .send_side_o      (send_side_q),
      .cause_o          (cause_q),
      .msg_open_o       (msg_open_q)
  );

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
  logic                     edit_append;
  logic                     edit_again;

  cps_dbc_edit u_edit (
      .job_i            (job_q),
      .kind_i           (ctx_kind_q),
      .line_i           (line_q),
      .num_i            (ctx_num_q),
      .index_i          (index_q),
      .send_side_i      (send_side_q),
      .cause_i          (cause_q),
      .msg_open_i       (msg_open_q),
      .note_busy_i      (flush_valid_q),
      .line_o           (edit_line),
      .write_o          (edit_write),
      .banks_o          (edit_banks),
      .drop_o           (edit_drop),
      .note_o           (edit_note),
      .note_data_o      (edit_note_data),
      .epoch_o          (edit_epoch),
      .flush_o          (edit_flush),
      .flush_note_o     (edit_flush_note),
      .flush_note_data_o(edit_flush_note_data),
      .append_o         (edit_append),
      .again_o          (edit_again)
  );

  // Parameter blocks
  logic        [CtxLineW-1:0] load_line;
  mod_sel_t                   load_sel;
  qp_state_e                  load_new_state;
  logic                       load_params_ok;
  cmd_status_e                modify_status;
  logic        [CtxLineW-1:0] modify_line;
  logic                       modify_epoch;
  logic                       modify_note;
  sq_note_t                   modify_note_data;
  logic                       modify_flush;
  qp_flush_t                  modify_flush_data;
  logic                       modify_append;

  cps_dbc_load u_load (
      .job_i              (job_q),
      .first_beat_i       (!dma_rd_rsp_i.beat[0]),
      .data_i             (dma_rd_rsp_i.data),
      .line_i             (line_q),
      .sel_i              (sel_q),
      .cur_state_i        (cur_state_q),
      .old_epoch_i        (old_epoch_q),
      .object_high_i      (cmd_param_low_i[5]),
      .read_failed_i      (rd_failed_q),
      .next_state_i       (new_state_q),
      .num_i              (num_q),
      .note_busy_i        (flush_valid_q),
      .line_o             (load_line),
      .sel_o              (load_sel),
      .new_state_o        (load_new_state),
      .params_ok_o        (load_params_ok),
      .modify_status_o    (modify_status),
      .modify_line_o      (modify_line),
      .modify_epoch_o     (modify_epoch),
      .modify_note_o      (modify_note),
      .modify_note_data_o (modify_note_data),
      .modify_flush_o     (modify_flush),
      .modify_flush_data_o(modify_flush_data),
      .modify_append_o    (modify_append)
  );

  // First step of a job
  logic        start_ctx;
  ctx_op_e     start_op;
  ctx_kind_e   start_kind;
  logic        start_read;
  logic        start_ring;
  logic        start_object_len;
  logic        start_inv;
  logic        start_drop;
  cmd_status_e start_status;

  cps_dbc_start u_start (
      .job_i          (job_q),
      .num_i          (num_q),
      .qp_limit_i     (qp_limit_i),
      .cmd_object_i   (cmd_object_i),
      .cmd_param_low_i(cmd_param_low_i),
      .ctx_o          (start_ctx),
      .ctx_op_o       (start_op),
      .ctx_kind_o     (start_kind),
      .read_o         (start_read),
      .ring_o         (start_ring),
      .object_len_o   (start_object_len),
      .inv_o          (start_inv),
      .drop_o         (start_drop),
      .status_o       (start_status)
  );

  logic cmd_beat;
  logic is_doorbell;
  logic ring_blocked;

  assign ring_blocked = ring_full_i || !ring_room_i;

  // A lost ring entry has no QP, so its note names the ring index instead
  function automatic qp_flush_t ring_error_note(logic [QpnW-1:0] index);
    qp_flush_t note;
    note = '0;
    note.qpn = index;
    note.fatal = 1'b1;
    note.cause = ErrHostBus;
    note.ring_error = 1'b1;
    return note;
  endfunction

  assign cmd_beat = dma_rd_rsp_valid_i && (dma_rd_rsp_i.client == DmaClientCmd);
  assign is_doorbell = (job_q == JobDbSq) || (job_q == JobDbRq) || (job_q == JobDbSrq) ||
      (job_q == JobDbCq) || (job_q == JobDbArm) || (job_q == JobDbSrqArm);

  // Next state
  always_comb begin
    qpc_t qp_next;

    state_d = state_q;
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
    retry_d = retry_q;
    again_d = again_q;
    park = 1'b0;
    owe = 1'b0;
    flush_pend_d = flush_pend_q;
    flush_note_d = dbc_cqe_flush_o;
    write_banks_d = write_banks_q;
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
          state_d = StStart;
          status_d = CmdStOk;
          epoch_pend_d = 1'b0;
          note_pend_d = 1'b0;
          flush_after_d = 1'b0;
          flush_pend_d = 1'b0;
          retry_d = 1'b0;
          again_d = 1'b0;
        end
      end

      // Range checks, then the first request of the job
      StStart: begin
        ctx_num_d = num_q;
        ctx_banks_d = '0;
        ctx_op_d = start_op;
        ctx_kind_d = start_kind;
        ctx_issue = start_ctx;
        rd_issue_o = start_read;
        rd_ring_o = start_ring;
        rd_param_len_o = start_object_len ? ObjParamBytes : QpParamBytes;
        inv_issue_o = start_inv;
        db_drop_o = start_drop;
        status_d = start_status;
        if (job_q == JobRingLost) begin
          flush_note_d = ring_error_note(QpnW'(index_q));
          flush_pend_d = 1'b1;
          state_d = start_ctx ? StCtx : StReleased;
        end else if (start_ctx) begin
          state_d = StCtx;
        end else if (start_read) begin
          state_d = StRead;
        end else if (start_inv) begin
          state_d = StInv;
        end else begin
          state_d = StDone;
        end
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
          state_d = (job_q == JobRingLost) ? StReleased : StDone;
        end else if ((job_q == JobAppend) && !line_qp.common.in_defer_ring) begin
          wr_issue_o = 1'b1;
          write_banks_d = BankCommon;
          state_d = StWrite;
        end else if ((job_q == JobRingLost) || (job_q == JobRequeueQp)) begin
          // A QP whose ring entry was lost still has its flag set, so it is
          // appended again, and the flush it owes stays in its context
          ctx_issue = 1'b1;
          ctx_op_d = CtxOpUnlock;
          ctx_banks_d = '0;
          state_d = StCtx;
          if (line_qp.common.in_defer_ring && ring_blocked) begin
            retry_d = 1'b1;
          end else if (line_qp.common.in_defer_ring) begin
            ctx_issue = 1'b0;
            wr_issue_o = 1'b1;
            write_banks_d = BankCommon;
            state_d = StWrite;
          end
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
          again_d = edit_again;
          flush_pend_d = edit_flush_note;
          if (edit_flush_note) flush_note_d = edit_flush_note_data;
          if (edit_append && ring_blocked) begin
            // A full ring holds stale entries of re-created QPs, and four ring writes in
            // flight leave no room to report a failed one. The QP owes its flush at once
            // all the same, and joins the owed range for its append.
            owe = 1'b1;
            state_d = StCtx;
          end else if (edit_append) begin
            ctx_issue = 1'b0;
            wr_issue_o = 1'b1;
            write_banks_d = edit_banks | BankCommon;
            state_d = StWrite;
          end else begin
            state_d = StCtx;
          end
        end
      end

      // Parameter block or ring entry from host memory. A failed read is
      // marked on its last beat, and nothing of it is used. A command ends
      // with a host error, and a lost ring entry is reported by its index.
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
              line_d  = load_line;
              // A refused block releases the old context unchanged
              if (dma_rd_rsp_i.last) begin
                ctx_issue = 1'b1;
                state_d   = StCtx;
                if (!load_params_ok) begin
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
              line_d  = load_line;
              if (!dma_rd_rsp_i.beat[0]) begin
                sel_d = load_sel;
                new_state_d = load_new_state;
              end
              if (dma_rd_rsp_i.last) state_d = StModify;
            end
            default: begin
              // CreateCq and CreateSrq
              line_en = 1'b1;
              line_d  = load_line;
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
            if (job_q == JobPop) begin
              flush_note_d = ring_error_note(ring_index_i);
              flush_pend_d = 1'b1;
              state_d = StReleased;
            end else begin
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
        status_d = modify_status;
        if (modify_status == CmdStOk) begin
          line_d = modify_line;
          line_en = 1'b1;
          ctx_op_d = CtxOpWriteUnlock;
          ctx_banks_d = BankAll;
          epoch_pend_d = modify_epoch;
          note_pend_d = modify_note;
          note_d = modify_note_data;
          flush_pend_d = modify_flush;
          if (modify_flush) flush_note_d = modify_flush_data;
          if (modify_append && ring_blocked) begin
            owe = 1'b1;
          end else if (modify_append) begin
            ctx_issue = 1'b0;
            wr_issue_o = 1'b1;
            write_banks_d = BankAll;
            state_d = StWrite;
          end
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
          ctx_banks_d = write_banks_q;
          state_d = StCtx;
        end
      end

      // A job that must run again is parked, and the sequencer takes other jobs
      // meanwhile. Only a REQUEUE_QP gets here, because a lost ring write's job
      // always finds room, and the mailbox holds one command at a time, so the
      // register is always free.
      StReleased: begin
        epoch_pend_d = 1'b0;
        if (retry_q) begin
          park = 1'b1;
          retry_d = 1'b0;
          state_d = StIdle;
        end else if (flush_after_q) begin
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

      // A command that must run again goes back to the mailbox unfinished, so the
      // jobs queued behind it are taken before its next turn
      default: begin
        cmd_done_o = (job_q >= JobNop) && !again_q;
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
      retry_q <= 1'b0;
      again_q <= 1'b0;
      flush_pend_q <= 1'b0;
      cur_state_q <= QpsReset;
      new_state_q <= QpsReset;
      sel_q <= '0;
      note_q <= '0;
      write_banks_q <= '0;
    end else begin
      state_q <= state_d;
      status_q <= status_d;
      rd_failed_q <= rd_failed_d;
      rsp_bad_q <= rsp_bad_d;
      epoch_pend_q <= epoch_pend_d;
      note_pend_q <= note_pend_d;
      flush_after_q <= flush_after_d;
      retry_q <= retry_d;
      again_q <= again_d;
      flush_pend_q <= flush_pend_d;
      cur_state_q <= cur_state_d;
      new_state_q <= new_state_d;
      sel_q <= sel_d;
      note_q <= note_d;
      write_banks_q <= write_banks_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_epoch_q <= '0;
    end else if (state_q == StLocked) begin
      old_epoch_q <= line_qp.common.epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else if (line_en) begin
      line_q <= line_d;
    end
  end

  logic flush_load;

  assign flush_load = (state_q == StStart) || (state_q == StLocked) || (state_q == StModify) ||
      (state_q == StRead);

  cps_dbc_port u_port (
      .clk                  (clk),
      .rst_n                (rst_n),
      .issue_i              (ctx_issue),
      .op_i                 (ctx_op_d),
      .kind_i               (ctx_kind_d),
      .num_i                (ctx_num_d),
      .banks_i              (ctx_banks_d),
      .wdata_i              (line_q),
      .line_en_i            (ctx_line_en),
      .op_o                 (ctx_op_q),
      .kind_o               (ctx_kind_q),
      .num_o                (ctx_num_q),
      .banks_o              (ctx_banks_q),
      .dbc_ctx_req_valid_o  (dbc_ctx_req_valid_o),
      .dbc_ctx_req_ready_i  (dbc_ctx_req_ready_i),
      .dbc_ctx_req_o        (dbc_ctx_req_o),
      .ctx_dbc_rsp_i        (ctx_dbc_rsp_i),
      .flush_load_i         (flush_load),
      .flush_note_i         (flush_note_d),
      .flush_hand_i         (state_q == StReleased && flush_pend_q),
      .flush_busy_o         (flush_valid_q),
      .dbc_cqe_flush_valid_o(dbc_cqe_flush_valid_o),
      .cqe_dbc_flush_ready_i(cqe_dbc_flush_ready_i),
      .dbc_cqe_flush_o      (dbc_cqe_flush_o)
  );

  // Notes and status
  assign wr_qpn_o = ctx_num_q;
  assign note_push_valid_o = (state_q == StNote);
  assign note_push_o = note_q;
  assign dbc_epoch_note_valid_o = (state_q == StReleased) && epoch_pend_q;
  assign dbc_epoch_note_o = '{qpn: ctx_num_q, epoch: line_qp.common.epoch};
  assign srq_gone_valid_o = (state_q == StReleased) && flush_after_q && (job_q == JobDestroySrq);
  assign srq_gone_o = SrqnW'(ctx_num_q);
  assign cmd_status_o = status_q;
  assign cmd_again_o = (state_q == StDone) && again_q;

  // QUERY_QP result: the state and the owed-flush mark of the locked line
  logic [3:0] result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (state_q == StLocked && job_q == JobQueryQp && !rsp_bad_q) begin
      result_q <= {line_qp.common.flush_owed, line_qp.common.state};
    end
  end

  assign cmd_result_o = result_q;
  assign busy_o = (state_q != StIdle) || park_valid || owed_valid;

  /* verilator lint_off UNUSEDSIGNAL */  // response fields this client does not use
  logic unused_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rsp = ^{dma_rd_rsp_i.cookie, dma_rd_rsp_i.ticket_valid, dma_rd_rsp_i.ticket,
                        dma_rd_rsp_i.beat[5:1]};

endmodule
