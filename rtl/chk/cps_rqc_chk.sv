// Checker for requester completion
module cps_rqc_chk
  import cps_pkg::*;
  import cps_sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            rxp_rqc_desc_ready_o,
    input logic            rqc_rxp_free_valid_o,
    input logic            rqc_ctx_req_valid_o,
    input logic            rqc_ctx_req_ready_i,
    input ctx_req_t        rqc_ctx_req_o,
    input logic            ctx_rqc_rsp_valid_i,
    input logic            rqc_sch_retire_valid_o,
    input logic            rqc_sch_retire_ready_i,
    input sch_retire_req_t rqc_sch_retire_o,
    input logic            sch_rqc_rec_valid_i,
    input logic            sch_rqc_rec_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the last flag ends a walk
    input sch_retire_rec_t sch_rqc_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            sch_rqc_cpl_ready_o,
    input logic            rqc_cqe_req_valid_o,
    input logic            rqc_cqe_req_ready_i,
    input cqe_req_t        rqc_cqe_req_o,
    input logic            rqc_dbc_err_valid_o,
    input logic            rqc_dbc_err_ready_i,
    input qp_err_req_t     rqc_dbc_err_o,
    input logic            rqc_epoch_note_valid_o,
    input logic            rqc_rxp_rd_valid_o
);

  outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(rxp_rqc_desc_ready_o | rqc_rxp_free_valid_o |
      rqc_ctx_req_valid_o | rqc_sch_retire_valid_o | sch_rqc_rec_ready_o | sch_rqc_cpl_ready_o |
      rqc_cqe_req_valid_o | rqc_dbc_err_valid_o | rqc_epoch_note_valid_o | rqc_rxp_rd_valid_o));

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Held offers
  ctx_held :
  assert property (rqc_ctx_req_valid_o && !rqc_ctx_req_ready_i |=> rqc_ctx_req_valid_o && $stable(
      rqc_ctx_req_o
  ));
  retire_held :
  assert property (rqc_sch_retire_valid_o && !rqc_sch_retire_ready_i |=>
      rqc_sch_retire_valid_o && $stable(
      rqc_sch_retire_o
  ));
  cqe_held :
  assert property (rqc_cqe_req_valid_o && !rqc_cqe_req_ready_i |=> rqc_cqe_req_valid_o && $stable(
      rqc_cqe_req_o
  ));
  err_held :
  assert property (rqc_dbc_err_valid_o && !rqc_dbc_err_ready_i |=> rqc_dbc_err_valid_o && $stable(
      rqc_dbc_err_o
  ));

  // Lock discipline on context port 3: one request at a time, and every
  // retire or CQE request is made while the QP line is held.
  logic outstanding_q;
  logic held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      held_q        <= 1'b0;
    end else begin
      if (rqc_ctx_req_valid_o && rqc_ctx_req_ready_i) begin
        outstanding_q <= 1'b1;
      end else if (ctx_rqc_rsp_valid_i) begin
        outstanding_q <= 1'b0;
      end
      if (rqc_ctx_req_valid_o && rqc_ctx_req_ready_i) begin
        held_q <= (rqc_ctx_req_o.op == CtxOpLock);
      end
    end
  end

  one_outstanding :
  assert property (outstanding_q |-> !rqc_ctx_req_valid_o);
  rsp_expected :
  assert property (ctx_rqc_rsp_valid_i |-> outstanding_q);
  ctx_ops :
  assert property (rqc_ctx_req_valid_o |-> rqc_ctx_req_o.kind == CtxKindQp &&
      rqc_ctx_req_o.op inside {CtxOpLock, CtxOpWriteUnlock, CtxOpUnlock});
  lock_only_when_free :
  assert property (rqc_ctx_req_valid_o && rqc_ctx_req_o.op == CtxOpLock |-> !held_q);
  release_only_when_held :
  assert property (rqc_ctx_req_valid_o && rqc_ctx_req_o.op != CtxOpLock |-> held_q);
  retire_under_lock :
  assert property (rqc_sch_retire_valid_o |-> held_q && !outstanding_q);
  records_under_lock :
  assert property (sch_rqc_rec_ready_o |-> held_q);
  retire_kind :
  assert property (rqc_sch_retire_valid_o |->
      rqc_sch_retire_o.kind inside {AckKindAck, AckKindNak});
  error_after_release :
  assert property (rqc_dbc_err_valid_o |-> !held_q);

  // Records arrive only for an accepted retire request
  logic walking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
    end else if (rqc_sch_retire_valid_o && rqc_sch_retire_ready_i) begin
      walking_q <= 1'b1;
    end else if (sch_rqc_rec_valid_i && sch_rqc_rec_ready_o && sch_rqc_rec_i.last) begin
      walking_q <= 1'b0;
    end
  end

  no_stray_take :
  assert property (sch_rqc_rec_ready_o |-> walking_q);

  // Recovery is not built yet
  no_epoch_note :
  assert property (!rqc_epoch_note_valid_o);

endmodule

bind cps_rqc cps_rqc_chk u_rqc_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rxp_rqc_desc_ready_o  (rxp_rqc_desc_ready_o),
    .rqc_rxp_free_valid_o  (rqc_rxp_free_valid_o),
    .rqc_ctx_req_valid_o   (rqc_ctx_req_valid_o),
    .rqc_ctx_req_ready_i   (rqc_ctx_req_ready_i),
    .rqc_ctx_req_o         (rqc_ctx_req_o),
    .ctx_rqc_rsp_valid_i   (ctx_rqc_rsp_valid_i),
    .rqc_sch_retire_valid_o(rqc_sch_retire_valid_o),
    .rqc_sch_retire_ready_i(rqc_sch_retire_ready_i),
    .rqc_sch_retire_o      (rqc_sch_retire_o),
    .sch_rqc_rec_valid_i   (sch_rqc_rec_valid_i),
    .sch_rqc_rec_ready_o   (sch_rqc_rec_ready_o),
    .sch_rqc_rec_i         (sch_rqc_rec_i),
    .sch_rqc_cpl_ready_o   (sch_rqc_cpl_ready_o),
    .rqc_cqe_req_valid_o   (rqc_cqe_req_valid_o),
    .rqc_cqe_req_ready_i   (rqc_cqe_req_ready_i),
    .rqc_cqe_req_o         (rqc_cqe_req_o),
    .rqc_dbc_err_valid_o   (rqc_dbc_err_valid_o),
    .rqc_dbc_err_ready_i   (rqc_dbc_err_ready_i),
    .rqc_dbc_err_o         (rqc_dbc_err_o),
    .rqc_epoch_note_valid_o(rqc_epoch_note_valid_o),
    .rqc_rxp_rd_valid_o    (rqc_rxp_rd_valid_o)
);
