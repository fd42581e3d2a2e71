// Context edit of a locked line: the change a doorbell, error request, ring pop or
// destroy makes, how the sequencer releases the line afterwards, and the flush
// that the completion unit is to run for it. While the flush note register is
// taken, a flush is owed instead: the context keeps its consumer indices and is
// marked, and the QP goes to the deferred ring, whose pop hands the note over.
module cps_dbc_edit
  import cps_pkg::*;
  import cps_dbc_pkg::*;
(
    input job_e                     job_i,
    input ctx_kind_e                kind_i,
    input logic      [CtxLineW-1:0] line_i,
    input logic      [    QpnW-1:0] num_i,
    input logic      [RingIdxW-1:0] index_i,
    input logic                     send_side_i,
    input qp_err_e                  cause_i,
    input logic                     msg_open_i,
    input logic                     note_busy_i,

    output logic      [CtxLineW-1:0] line_o,
    output logic                     write_o,
    output logic      [CtxBanks-1:0] banks_o,
    output logic                     drop_o,
    output logic                     note_o,
    output sq_note_t                 note_data_o,
    output logic                     epoch_o,
    output logic                     flush_o,
    output logic                     flush_note_o,
    output qp_flush_t                flush_note_data_o,
    output logic                     append_o,
    output logic                     again_o
);

  localparam logic [CtxBanks-1:0] BankCommon = 3'b001;
  localparam logic [CtxBanks-1:0] BankReq = 3'b010;
  localparam logic [CtxBanks-1:0] BankCommonReq = 3'b011;

  qpc_t      line_qp;
  cqc_t      line_cq;
  srqc_t     line_srq;
  qp_state_e pop_state;
  qp_state_e err_state;
  logic      owed;

  assign line_qp = qpc_t'(line_i);
  assign line_cq = cqc_t'(line_i[CtxBankW-1:0]);
  assign line_srq = srqc_t'(line_i[CtxBankW-1:0]);

  // UC and UD send-side errors stop only the send queue
  assign err_state = (send_side_i && (line_qp.common.svc != SvcRc)) ? QpsSqe : QpsErr;
  assign pop_state = line_qp.common.state;
  assign owed = line_qp.common.flush_owed;

  always_comb begin
    qpc_t  qp_next;
    cqc_t  cq_next;
    srqc_t srq_next;

    qp_next = line_qp;
    cq_next = line_cq;
    srq_next = line_srq;
    write_o = 1'b0;
    banks_o = BankCommon;
    drop_o = 1'b0;
    note_o = 1'b0;
    note_data_o = '{qpn: num_i, sq_pi: index_i, from_ring: 1'b0, drain: 1'b0};
    epoch_o = 1'b0;
    flush_o = 1'b0;
    flush_note_o = 1'b0;
    flush_note_data_o = flush_note(line_qp, num_i, 1'b0);
    append_o = 1'b0;
    again_o = 1'b0;

    case (job_i)
      // WQEs posted to a queue that is being flushed are flushed at once
      JobDbSq: begin
        banks_o = BankReq;
        if (line_qp.common.state == QpsReset) begin
          drop_o = 1'b1;
        end else if (index_ahead(index_i, line_qp.req.sq_pi)) begin
          qp_next.req.sq_pi = index_i;
          write_o = 1'b1;
          note_o = (line_qp.common.state == QpsRts);
          if (((line_qp.common.state == QpsErr) || (line_qp.common.state == QpsSqe)) && !owed) begin
            if (note_busy_i) begin
              qp_next.common.flush_owed = 1'b1;
              qp_next.common.flush_cause = ErrNone;
              qp_next.common.flush_claim = 1'b0;
              qp_next.common.flush_failed = 1'b0;
              append_o = !line_qp.common.in_defer_ring;
              banks_o = BankCommonReq;
            end else begin
              flush_note_o = 1'b1;
              flush_note_data_o = flush_note(qp_next, num_i, 1'b0);
              qp_next = flush_indices(qp_next, 1'b0);
            end
          end
        end
      end
      JobDbRq: begin
        if (line_qp.common.state == QpsReset) begin
          drop_o = 1'b1;
        end else if (index_ahead(index_i, line_qp.common.rq_pi)) begin
          qp_next.common.rq_pi = index_i;
          write_o = 1'b1;
          if ((line_qp.common.state == QpsErr) && !line_qp.common.use_srq && !owed) begin
            if (note_busy_i) begin
              qp_next.common.flush_owed = 1'b1;
              qp_next.common.flush_cause = ErrNone;
              qp_next.common.flush_claim = 1'b0;
              qp_next.common.flush_failed = 1'b0;
              append_o = !line_qp.common.in_defer_ring;
            end else begin
              flush_note_o = 1'b1;
              flush_note_data_o = flush_note(qp_next, num_i, 1'b1);
              flush_note_data_o.sq_from = '0;
              flush_note_data_o.sq_to = '0;
              flush_note_data_o.last_wqe = 1'b0;
              qp_next.common.rq_ci = index_i;
            end
          end
        end
      end
      JobDbSrq: begin
        if (!line_srq.valid) begin
          drop_o = 1'b1;
        end else if (index_ahead(index_i, line_srq.pi)) begin
          srq_next.pi = index_i;
          write_o = 1'b1;
        end
      end
      // The limit is armed as written, and 0 disarms it
      JobDbSrqArm: begin
        if (!line_srq.valid) begin
          drop_o = 1'b1;
        end else begin
          srq_next.limit = index_i;
          write_o = 1'b1;
        end
      end
      JobDbCq: begin
        if (index_ahead(index_i, line_cq.ci)) begin
          cq_next.ci = index_i;
          write_o = 1'b1;
        end
      end
      // An arm never weakens the one already set, and type 3 is ignored
      JobDbArm: begin
        if (index_i[1:0] == CqArmNone || index_i[1:0] == CqArmAny ||
            (index_i[1:0] == CqArmSolicited && line_cq.arm != CqArmAny)) begin
          cq_next.arm = index_i[1:0];
          write_o = 1'b1;
        end
      end
      JobErr: begin
        if ((line_qp.common.state != QpsReset) && (line_qp.common.state != QpsErr) &&
            (line_qp.common.state != err_state)) begin
          // An owed flush of an SQE is widened to both queues at its pop. The
          // claimed receive WQE and its failure are kept for the pop, because
          // the responder's claim in the context is stale once in ERR.
          if (owed) begin
            if (err_state == QpsErr) begin
              qp_next.common.flush_cause  = cause_i;
              qp_next.common.flush_claim  = send_claim_held(line_qp);
              qp_next.common.flush_failed = msg_open_i && send_claim_held(line_qp);
            end
          end else if (note_busy_i) begin
            qp_next.common.flush_owed = 1'b1;
            qp_next.common.flush_cause = (err_state == QpsErr) ? cause_i : ErrNone;
            qp_next.common.flush_claim = (err_state == QpsErr) && send_claim_held(line_qp);
            qp_next.common.flush_failed = msg_open_i && (err_state == QpsErr) &&
                send_claim_held(line_qp);
            append_o = !line_qp.common.in_defer_ring;
          end else begin
            qp_next = flush_indices(line_qp, err_state == QpsErr);
            flush_note_o = 1'b1;
            flush_note_data_o = flush_note(line_qp, num_i, err_state == QpsErr);
            flush_note_data_o.fatal = (err_state == QpsErr);
            flush_note_data_o.cause = (err_state == QpsErr) ? cause_i : ErrNone;
            flush_note_data_o.recv_failed = msg_open_i && (err_state == QpsErr) &&
                send_claim_held(line_qp);
          end
          qp_next.common.state = err_state;
          qp_next.common.epoch = line_qp.common.epoch + 1'b1;
          banks_o = BankCommonReq;
          write_o = 1'b1;
          epoch_o = 1'b1;
        end
      end
      JobPop: begin
        if (line_qp.common.in_defer_ring) begin
          qp_next.common.in_defer_ring = 1'b0;
          write_o = 1'b1;
          note_o = (line_qp.common.state == QpsRts);
          note_data_o = '{qpn: num_i, sq_pi: line_qp.req.sq_pi, from_ring: 1'b1, drain: 1'b0};
        end

        // Owed flush, dropped if the QP was reset since
        if (owed) begin
          qp_next.common.flush_owed = 1'b0;
          qp_next.common.flush_cause = ErrNone;
          qp_next.common.flush_claim = 1'b0;
          qp_next.common.flush_failed = 1'b0;
          write_o = 1'b1;
          banks_o = BankCommonReq;
          if ((pop_state == QpsErr) || (pop_state == QpsSqe)) begin
            qp_next = flush_indices(qp_next, pop_state == QpsErr);
            flush_note_o = 1'b1;
            flush_note_data_o = flush_note(line_qp, num_i, pop_state == QpsErr);
            flush_note_data_o.fatal = (pop_state == QpsErr) &&
                (line_qp.common.flush_cause != ErrNone);
            flush_note_data_o.cause =
                flush_note_data_o.fatal ? qp_err_e'(line_qp.common.flush_cause) : ErrNone;
            flush_note_data_o.recv_failed = flush_note_data_o.fatal && line_qp.common.flush_failed;
          end
        end
      end
      // A QP of the owed range that still lacks its entry
      JobOwedAppend: append_o = owed && !line_qp.common.in_defer_ring;
      // An active QP still holds its scheduler entry, whose exit writes the send
      // state into the line. The flush waits for that exit, and the command runs
      // again until the mark is clear.
      JobDestroyQp: begin
        flush_o = !line_qp.req.active;
        again_o = line_qp.req.active;
        if (line_qp.common.state != QpsReset) begin
          qp_next.common.state = QpsReset;
          qp_next.common.flush_owed = 1'b0;
          qp_next.common.flush_cause = ErrNone;
          qp_next.common.flush_claim = 1'b0;
          qp_next.common.flush_failed = 1'b0;
          qp_next.common.epoch = line_qp.common.epoch + 1'b1;
          write_o = 1'b1;
          epoch_o = 1'b1;
        end
      end
      JobDestroySrq: begin
        flush_o = 1'b1;
        srq_next.valid = 1'b0;
        write_o = 1'b1;
      end
      default: ;
    endcase

    if (kind_i == CtxKindQp) begin
      line_o = qp_next;
    end else if (kind_i == CtxKindCq) begin
      line_o = {{(CtxLineW - CtxBankW) {1'b0}}, CtxBankW'(cq_next)};
    end else begin
      line_o = {{(CtxLineW - CtxBankW) {1'b0}}, CtxBankW'(srq_next)};
    end
  end

endmodule
