// Command parameter blocks: the working line after each beat of CREATE_QP, MODIFY_QP,
// CREATE_CQ and CREATE_SRQ, and the checks and state change that end MODIFY_QP
module cps_dbc_load
  import cps_pkg::*;
  import cps_dbc_pkg::*;
(
    input job_e                     job_i,
    input logic                     first_beat_i,
    input logic      [   DataW-1:0] data_i,
    input logic      [CtxLineW-1:0] line_i,
    input mod_sel_t                 sel_i,
    input qp_state_e                cur_state_i,
    input logic      [  EpochW-1:0] old_epoch_i,
    input logic                     object_high_i,
    input logic                     read_failed_i,
    input qp_state_e                next_state_i,
    input logic      [    QpnW-1:0] num_i,
    input logic                     note_busy_i,

    output logic      [CtxLineW-1:0] line_o,
    output mod_sel_t                 sel_o,
    output qp_state_e                new_state_o,
    output logic                     params_ok_o,

    // MODIFY_QP outcome
    output cmd_status_e                modify_status_o,
    output logic        [CtxLineW-1:0] modify_line_o,
    output logic                       modify_epoch_o,
    output logic                       modify_note_o,
    output sq_note_t                   modify_note_data_o,
    output logic                       modify_flush_o,
    output qp_flush_t                  modify_flush_data_o,
    output logic                       modify_append_o
);

  qpc_t                       line_qp;
  qpc_common_t                block_common;
  qpc_t                       create_block;
  qpc_t                       created_qp;
  srqc_t                      created_srq;
  logic        [CtxBankW-1:0] object_block;

  assign line_qp = qpc_t'(line_i);
  assign block_common = qpc_common_t'(data_i[DataW-1:CtxBankW]);
  assign create_block = qpc_t'({data_i, line_i[CtxBankW-1:0]});
  assign created_qp = create_qp_context(create_block, old_epoch_i);
  assign object_block = object_high_i ? data_i[DataW-1:CtxBankW] : data_i[CtxBankW-1:0];
  assign params_ok_o = qp_params_ok(created_qp.common);
  assign sel_o = data_i[ModGroups-1:0];
  assign new_state_o = data_i[ModState] ? block_common.state : cur_state_i;

  always_comb begin
    created_srq = srqc_t'(object_block);
    created_srq.valid = 1'b1;
  end

  always_comb begin
    qpc_t qp_next;

    qp_next = line_qp;
    case (job_i)
      // The first beat holds the common bank in its upper half
      JobCreateQp: begin
        if (first_beat_i) begin
          line_o = line_i;
          line_o[CtxBankW-1:0] = data_i[DataW-1:CtxBankW];
        end else begin
          line_o = created_qp;
        end
      end

      // The first beat holds the mask and the common bank, the second the other two banks
      JobModifyQp: begin
        if (first_beat_i) begin
          qp_next.common = merge_common(line_qp.common, block_common, sel_o);
        end else begin
          qp_next.req  = merge_req(line_qp.req, qpc_req_t'(data_i[CtxBankW-1:0]), sel_i);
          qp_next.resp = merge_resp(line_qp.resp, qpc_resp_t'(data_i[DataW-1:CtxBankW]), sel_i);
        end
        line_o = qp_next;
      end

      // CreateCq and CreateSrq
      default: begin
        line_o = {
          {(CtxLineW - CtxBankW) {1'b0}},
          (job_i == JobCreateSrq) ? CtxBankW'(created_srq) : object_block
        };
      end
    endcase
  end

  // The transition is checked before the parameters
  always_comb begin
    qpc_t qp_next;

    qp_next = line_qp;
    modify_status_o = CmdStOk;
    modify_epoch_o = 1'b0;
    modify_flush_o = 1'b0;
    modify_flush_data_o = flush_note(line_qp, num_i, 1'b1);
    modify_append_o = 1'b0;

    // Entering SQD from RTS always tells the scheduler, which raises the
    // drained event once the send queue has stopped
    modify_note_o = ((next_state_i == QpsRts) && (cur_state_i != QpsRts) &&
                     (line_qp.req.sq_pi != line_qp.req.sq_ci)) ||
        ((next_state_i == QpsSqd) && (cur_state_i == QpsRts));
    modify_note_data_o = '{
        qpn: num_i,
        sq_pi: line_qp.req.sq_pi,
        from_ring: 1'b0,
        drain: (next_state_i == QpsSqd)
    };

    if (read_failed_i) begin
      modify_status_o = CmdStHostError;
    end else if (!qp_transition_ok(cur_state_i, next_state_i)) begin
      modify_status_o = CmdStBadState;
    end else if (line_qp.common.flush_owed && (next_state_i != QpsErr) &&
                 (next_state_i != QpsReset)) begin
      // The owed flush must be handed over before the send queue restarts
      modify_status_o = CmdStBadState;
    end else if (!qp_params_ok(line_qp.common)) begin
      modify_status_o = CmdStBadParam;
    end

    qp_next.common.state = next_state_i;
    if (epoch_bump(cur_state_i, next_state_i)) begin
      qp_next.common.epoch = line_qp.common.epoch + 1'b1;
      modify_epoch_o = 1'b1;
    end
    // A reset also clears the ring flag, so a QP whose ring entry was lost can
    // be queued again. An entry it still has is then stale and is discarded.
    if (next_state_i == QpsReset) begin
      qp_next.common.flush_owed    = 1'b0;
      qp_next.common.flush_cause   = ErrNone;
      qp_next.common.flush_claim   = 1'b0;
      qp_next.common.flush_failed  = 1'b0;
      qp_next.common.in_defer_ring = 1'b0;
      // A reset also drops an error NAK that requester completion holds
      qp_next.req.send_offset[1:0] = '0;
    end
    if ((next_state_i == QpsErr) && (cur_state_i != QpsErr) && (cur_state_i != QpsReset) &&
        !line_qp.common.flush_owed) begin
      if (note_busy_i) begin
        qp_next.common.flush_owed = 1'b1;
        qp_next.common.flush_cause = ErrNone;
        qp_next.common.flush_claim = send_claim_held(line_qp);
        modify_append_o = !line_qp.common.in_defer_ring;
      end else begin
        modify_flush_o = 1'b1;
        qp_next = flush_indices(qp_next, 1'b1);
      end
    end
    modify_line_o = qp_next;
  end

endmodule
