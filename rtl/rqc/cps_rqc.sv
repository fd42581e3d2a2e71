// Requester completion.
// Responses from the receive parser are handled one at a time under the QP
// lock: an ACK in the outstanding PSN range asks the scheduler to retire the
// WQEs it covers, posts a CQE for each signaled one and moves una_psn and
// sq_ci. Completions the scheduler raises itself (UC and UD sends, local
// errors) take the same path, so every CQE of a QP leaves in SQ order.
module cps_rqc
  import cps_pkg::*;
  import cps_sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Receive parser
    input  logic                          rxp_rqc_desc_valid_i,
    output logic                          rxp_rqc_desc_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // An acknowledgement needs its BTH, AETH, QPN and buffer slot only
    input  rx_desc_t                      rxp_rqc_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          rqc_rxp_free_valid_o,
    output logic          [RxPktIdxW-1:0] rqc_rxp_free_pkt_o,
    output logic                          rqc_rxp_rd_valid_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read response placement comes with the READ and atomic work
    input  logic                          rqc_rxp_rd_ready_i,
    input  logic          [    DataW-1:0] rxp_rqc_rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rxbuf_rd_req_t                 rqc_rxp_rd_o,

    // Context port
    output logic     rqc_ctx_req_valid_o,
    input  logic     rqc_ctx_req_ready_i,
    output ctx_req_t rqc_ctx_req_o,
    input  logic     ctx_rqc_rsp_valid_i,
    input  ctx_rsp_t ctx_rqc_rsp_i,

    // Scheduler
    output logic                          rqc_sch_retire_valid_o,
    input  logic                          rqc_sch_retire_ready_i,
    output sch_retire_req_t               rqc_sch_retire_o,
    input  logic                          sch_rqc_rec_valid_i,
    output logic                          sch_rqc_rec_ready_o,
    input  sch_retire_rec_t               sch_rqc_rec_i,
    input  logic                          sch_rqc_cpl_valid_i,
    output logic                          sch_rqc_cpl_ready_o,
    input  sch_cpl_req_t                  sch_rqc_cpl_i,
    output logic            [ActIdxW-1:0] rqc_sch_psn_idx_o,
    input  logic            [   PsnW-1:0] sch_rqc_next_psn_i,
    output logic                          rqc_epoch_note_valid_o,
    output epoch_note_t                   rqc_epoch_note_o,

    // Completions and errors
    output logic        rqc_cqe_req_valid_o,
    input  logic        rqc_cqe_req_ready_i,
    output cqe_req_t    rqc_cqe_req_o,
    output logic        rqc_dbc_err_valid_o,
    input  logic        rqc_dbc_err_ready_i,
    output qp_err_req_t rqc_dbc_err_o,

    output logic [NumCounters-1:0] rqc_cnt_inc_o
);

  localparam logic [CtxBanks-1:0] ReqBank = 3'b010;

  typedef enum logic [3:0] {
    RqIdle      = 4'd0,
    RqLockReq   = 4'd1,
    RqLockWait  = 4'd2,
    RqPsnWait   = 4'd3,
    RqRetire    = 4'd4,
    RqRecords   = 4'd5,
    RqCpl       = 4'd6,
    RqWriteReq  = 4'd7,
    RqUnlockReq = 4'd8,
    RqCtxWait   = 4'd9,
    RqErr       = 4'd10,
    RqFinish    = 4'd11
  } rq_state_e;

  rq_state_e                     state_q;
  logic                          alive_q;

  // Work in hand
  logic                          from_cpl_q;
  logic         [ RxPktIdxW-1:0] pkt_q;
  logic         [      QpnW-1:0] qpn_q;
  logic         [      PsnW-1:0] psn_q;
  ack_kind_e                     kind_q;
  logic         [           4:0] code_q;
  cqe_status_e                   nak_status_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The QPN sits in qpn_q, and only a few common fields matter here
  sch_cpl_req_t                  cpl_q;
  qpc_common_t                   common_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [CtxLineIdW-1:0] line_q;
  qpc_req_t                      req_bank_q;
  logic                          err_pend_q;
  qp_err_e                       err_cause_q;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  logic                          desc_is_ack;
  logic         [           2:0] desc_kind;
  logic         [           4:0] desc_code;
  logic                          desc_lock;
  logic                          take_desc;
  logic                          take_cpl;
  logic                          prefer_cpl_q;
  cqe_status_e                   desc_status;

  assign desc_is_ack = (opcode_transport(
      rxp_rqc_desc_i.bth.opcode
  ) == TransRc) & (rxp_rqc_desc_i.bth.opcode[4:0] == OpAcknowledge);
  assign desc_kind = rxp_rqc_desc_i.aeth.syndrome[7:5];
  assign desc_code = rxp_rqc_desc_i.aeth.syndrome[4:0];

  // Remote error NAKs and their completion status
  always_comb begin
    desc_status = StRemOpErr;
    case (desc_code)
      NakInvalidRequest:    desc_status = StRemInvReqErr;
      NakRemoteAccess:      desc_status = StRemAccessErr;
      NakRemoteOperational: desc_status = StRemOpErr;
      NakInvalidRdRequest:  desc_status = StRemInvReqErr;
      default:              desc_status = StRemOpErr;
    endcase
  end

  assign desc_lock = desc_is_ack & ((desc_kind == AethAck) |
      ((desc_kind == AethNak) & (desc_code >= NakInvalidRequest) &
       (desc_code <= NakInvalidRdRequest)));

  assign take_desc = alive_q & (state_q == RqIdle) & rxp_rqc_desc_valid_i &
      (~sch_rqc_cpl_valid_i | ~prefer_cpl_q);
  assign take_cpl = alive_q & (state_q == RqIdle) & sch_rqc_cpl_valid_i & ~take_desc;

  assign rxp_rqc_desc_ready_o = take_desc;
  assign sch_rqc_cpl_ready_o = take_cpl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q      <= 1'b0;
      prefer_cpl_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (take_desc) begin
        prefer_cpl_q <= 1'b1;
      end else if (take_cpl) begin
        prefer_cpl_q <= 1'b0;
      end
    end
  end

  // The NAK counters count NAKs that the responder sends, so a received
  // sequence-error or RNR NAK counts nothing here
  assign rqc_cnt_inc_o = '0;

  // ---------------------------------------------------------------------------
  // Context checks
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // The responder bank is not ours
  qpc_t            rsp_qpc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            rsp_ok;
  logic            rsp_state_ok;
  logic            psn_low_before;
  logic            psn_high_after;
  logic            psn_in_range;
  logic [PsnW-1:0] psn_low;
  logic [PsnW-1:0] psn_high;

  assign rsp_qpc = qpc_t'(ctx_rqc_rsp_i.rdata);
  assign rsp_ok  = (ctx_rqc_rsp_i.status == CtxRspOk);

  always_comb begin
    if (from_cpl_q) begin
      rsp_state_ok = (rsp_qpc.common.state != QpsReset) & (rsp_qpc.common.state != QpsErr);
    end else begin
      rsp_state_ok = ((rsp_qpc.common.state == QpsRts) | (rsp_qpc.common.state == QpsSqd)) &
          rsp_qpc.req.active;
    end
  end

  // An ACK may repeat the last acknowledged PSN; a NAK names an unacknowledged one
  assign psn_low  = (kind_q == AckKindNak) ? req_bank_q.una_psn : req_bank_q.una_psn - 1'b1;
  assign psn_high = sch_rqc_next_psn_i - 1'b1;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the order of the two PSNs is needed
  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_low_cmp (
      .psn_a_i     (psn_q),
      .psn_b_i     (psn_low),
      .diff_o      (),
      .equal_o     (),
      .a_before_b_o(psn_low_before),
      .a_after_b_o ()
  );

  cps_psn_cmp #(
      .PSN_W(PsnW)
  ) u_high_cmp (
      .psn_a_i     (psn_q),
      .psn_b_i     (psn_high),
      .diff_o      (),
      .equal_o     (),
      .a_before_b_o(),
      .a_after_b_o (psn_high_after)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign psn_in_range = ~psn_low_before & ~psn_high_after;
  assign rqc_sch_psn_idx_o = req_bank_q.act_idx;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  logic     cqe_valid_q;
  cqe_req_t cqe_q;
  logic     cqe_free;
  logic     rec_take;
  logic     rec_post;
  logic     rec_failed;
  logic     cpl_post;
  cqe_req_t cqe_next;

  function automatic cqe_op_e cqe_opcode(wqe_op_e op);
    cqe_op_e result;
    case (op)
      WqeWrite, WqeWriteImm: result = CqeOpWrite;
      WqeRead:               result = CqeOpRead;
      WqeCmpSwap:            result = CqeOpCmpSwap;
      WqeFetchAdd:           result = CqeOpFetchAdd;
      WqeLocalInv:           result = CqeOpLocalInv;
      default:               result = CqeOpSend;
    endcase
    return result;
  endfunction

  function automatic qp_err_e local_cause(cqe_status_e status);
    qp_err_e result;
    case (status)
      StLocLenErr:  result = ErrLocalLen;
      StLocProtErr: result = ErrLocalProt;
      default:      result = ErrLocalOp;
    endcase
    return result;
  endfunction

  assign cqe_free = ~cqe_valid_q | rqc_cqe_req_ready_i;

  // The last record of a remote-error NAK is the WQE that failed
  assign rec_take = (state_q == RqRecords) & sch_rqc_rec_valid_i & cqe_free;
  assign rec_failed = (kind_q == AckKindNak) & sch_rqc_rec_i.last & ~sch_rqc_rec_i.empty;
  assign rec_post   = rec_take & ~sch_rqc_rec_i.empty &
      (sch_rqc_rec_i.signaled | common_q.sig_all | rec_failed);
  assign sch_rqc_rec_ready_o = rec_take;

  assign cpl_post = (state_q == RqCpl) & cqe_free &
      ((cpl_q.status != StSuccess) | cpl_q.signaled | common_q.sig_all);

  always_comb begin
    cqe_next     = '0;
    cqe_next.cqn = common_q.send_cqn;
    cqe_next.qpn = qpn_q;
    if (state_q == RqCpl) begin
      cqe_next.wqe_idx  = cpl_q.sq_idx;
      cqe_next.opcode   = cqe_opcode(cpl_q.opcode);
      cqe_next.status   = cpl_q.status;
      cqe_next.byte_len = cpl_q.byte_len;
    end else begin
      cqe_next.wqe_idx  = sch_rqc_rec_i.sq_idx;
      cqe_next.opcode   = cqe_opcode(sch_rqc_rec_i.opcode);
      cqe_next.status   = rec_failed ? nak_status_q : StSuccess;
      cqe_next.byte_len = sch_rqc_rec_i.byte_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_valid_q <= 1'b0;
    end else if (rec_post || cpl_post) begin
      cqe_valid_q <= 1'b1;
    end else if (rqc_cqe_req_ready_i) begin
      cqe_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_post || cpl_post) begin
      cqe_q <= cqe_next;
    end
  end

  assign rqc_cqe_req_valid_o = cqe_valid_q;
  assign rqc_cqe_req_o       = cqe_q;

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  logic ctx_fire;

  assign ctx_fire = rqc_ctx_req_valid_o & rqc_ctx_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RqIdle;
    end else begin
      case (state_q)
        RqIdle: begin
          if (take_desc) begin
            state_q <= desc_lock ? RqLockReq : RqFinish;
          end else if (take_cpl) begin
            state_q <= RqLockReq;
          end
        end
        RqLockReq: begin
          if (ctx_fire) begin
            state_q <= RqLockWait;
          end
        end
        RqLockWait: begin
          if (ctx_rqc_rsp_valid_i) begin
            if (!rsp_ok) begin
              state_q <= RqFinish;
            end else if (!rsp_state_ok) begin
              state_q <= RqUnlockReq;
            end else begin
              state_q <= from_cpl_q ? RqCpl : RqPsnWait;
            end
          end
        end
        RqPsnWait: begin
          state_q <= RqRetire;
        end
        RqRetire: begin
          if (!psn_in_range) begin
            state_q <= RqUnlockReq;
          end else if (rqc_sch_retire_ready_i) begin
            state_q <= RqRecords;
          end
        end
        RqRecords: begin
          if (rec_take && sch_rqc_rec_i.last) begin
            state_q <= RqWriteReq;
          end
        end
        RqCpl: begin
          if (cqe_free) begin
            state_q <= RqWriteReq;
          end
        end
        RqWriteReq, RqUnlockReq: begin
          if (ctx_fire) begin
            state_q <= RqCtxWait;
          end
        end
        RqCtxWait: begin
          if (ctx_rqc_rsp_valid_i) begin
            state_q <= err_pend_q ? RqErr : RqFinish;
          end
        end
        RqErr: begin
          if (rqc_dbc_err_ready_i) begin
            state_q <= RqFinish;
          end
        end
        RqFinish: begin
          state_q <= RqIdle;
        end
        default: begin
          state_q <= RqIdle;
        end
      endcase
    end
  end

  // Work registers
  always_ff @(posedge clk) begin
    if (take_desc) begin
      from_cpl_q   <= 1'b0;
      pkt_q        <= rxp_rqc_desc_i.pkt;
      qpn_q        <= rxp_rqc_desc_i.qpn;
      psn_q        <= rxp_rqc_desc_i.bth.psn;
      kind_q       <= (desc_kind == AethAck) ? AckKindAck : AckKindNak;
      code_q       <= desc_code;
      nak_status_q <= desc_status;
    end else if (take_cpl) begin
      from_cpl_q <= 1'b1;
      qpn_q      <= sch_rqc_cpl_i.qpn;
      cpl_q      <= sch_rqc_cpl_i;
    end

    if (state_q == RqLockWait && ctx_rqc_rsp_valid_i) begin
      line_q     <= ctx_rqc_rsp_i.line;
      common_q   <= rsp_qpc.common;
      req_bank_q <= rsp_qpc.req;
    end

    // New consumer index and acknowledged PSN
    if (rec_take && !sch_rqc_rec_i.empty) begin
      req_bank_q.sq_ci <= sch_rqc_rec_i.sq_idx + 1'b1;
    end
    if (state_q == RqRetire && psn_in_range && rqc_sch_retire_ready_i) begin
      req_bank_q.una_psn <= (kind_q == AckKindNak) ? psn_q : psn_q + 1'b1;
    end
    if (state_q == RqCpl && cqe_free) begin
      req_bank_q.sq_ci <= cpl_q.sq_idx + 1'b1;
    end
  end

  // Error requests follow the context write, so the flush starts at the new sq_ci
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pend_q <= 1'b0;
    end else if (state_q == RqIdle) begin
      err_pend_q <= 1'b0;
    end else if (state_q == RqRetire && psn_in_range && rqc_sch_retire_ready_i) begin
      err_pend_q <= (kind_q == AckKindNak);
    end else if (state_q == RqCpl && cqe_free) begin
      err_pend_q <= (cpl_q.status != StSuccess);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == RqRetire) begin
      err_cause_q <= ErrRemoteNak;
    end else if (state_q == RqCpl) begin
      err_cause_q <= local_cause(cpl_q.status);
    end
  end

  // ---------------------------------------------------------------------------
  // Port drives
  // ---------------------------------------------------------------------------
  always_comb begin
    rqc_ctx_req_valid_o = 1'b0;
    rqc_ctx_req_o       = '0;
    rqc_ctx_req_o.kind  = CtxKindQp;
    rqc_ctx_req_o.num   = qpn_q;
    rqc_ctx_req_o.line  = line_q;
    rqc_ctx_req_o.wdata = {CtxBankW'(0), req_bank_q, CtxBankW'(0)};
    case (state_q)
      RqLockReq: begin
        rqc_ctx_req_valid_o = 1'b1;
        rqc_ctx_req_o.op    = CtxOpLock;
      end
      RqWriteReq: begin
        rqc_ctx_req_valid_o    = 1'b1;
        rqc_ctx_req_o.op       = CtxOpWriteUnlock;
        rqc_ctx_req_o.wr_banks = ReqBank;
      end
      RqUnlockReq: begin
        rqc_ctx_req_valid_o = 1'b1;
        rqc_ctx_req_o.op    = CtxOpUnlock;
      end
      default: begin
        rqc_ctx_req_valid_o = 1'b0;
      end
    endcase
  end

  always_comb begin
    rqc_sch_retire_valid_o   = (state_q == RqRetire) & psn_in_range;
    rqc_sch_retire_o         = '0;
    rqc_sch_retire_o.act_idx = req_bank_q.act_idx;
    rqc_sch_retire_o.qpn     = qpn_q;
    rqc_sch_retire_o.psn     = psn_q;
    rqc_sch_retire_o.kind    = kind_q;
    rqc_sch_retire_o.code    = code_q;
  end

  assign rqc_dbc_err_valid_o    = (state_q == RqErr);
  assign rqc_dbc_err_o.qpn      = qpn_q;
  assign rqc_dbc_err_o.cause    = err_cause_q;

  assign rqc_rxp_free_valid_o   = (state_q == RqFinish) & ~from_cpl_q;
  assign rqc_rxp_free_pkt_o     = pkt_q;

  // Rewind, timers and read response placement come with recovery
  assign rqc_epoch_note_valid_o = 1'b0;
  assign rqc_epoch_note_o       = '0;
  assign rqc_rxp_rd_valid_o     = 1'b0;
  assign rqc_rxp_rd_o           = '0;

endmodule
