// Context request and flush note registers of the command sequencer
module cps_dbc_port
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Context request from the sequencer
    input  logic                     issue_i,
    input  ctx_op_e                  op_i,
    input  ctx_kind_e                kind_i,
    input  logic      [    QpnW-1:0] num_i,
    input  logic      [CtxBanks-1:0] banks_i,
    input  logic      [CtxLineW-1:0] wdata_i,
    input  logic                     line_en_i,
    output ctx_op_e                  op_o,
    output ctx_kind_e                kind_o,
    output logic      [    QpnW-1:0] num_o,
    output logic      [CtxBanks-1:0] banks_o,

    // Context port 0
    output logic     dbc_ctx_req_valid_o,
    input  logic     dbc_ctx_req_ready_i,
    output ctx_req_t dbc_ctx_req_o,
    input  ctx_rsp_t ctx_dbc_rsp_i,

    // Flush note: loaded while the line is held, handed over after the release
    input  logic      flush_load_i,
    input  qp_flush_t flush_note_i,
    input  logic      flush_hand_i,
    output logic      flush_busy_o,

    output logic      dbc_cqe_flush_valid_o,
    input  logic      cqe_dbc_flush_ready_i,
    output qp_flush_t dbc_cqe_flush_o
);

  logic                       valid_q;
  ctx_op_e                    op_q;
  ctx_kind_e                  kind_q;
  logic      [      QpnW-1:0] num_q;
  logic      [  CtxBanks-1:0] banks_q;
  logic      [CtxLineIdW-1:0] line_q;
  logic                       flush_valid_q;
  qp_flush_t                  flush_note_q;

  // Context request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (issue_i || dbc_ctx_req_ready_i) begin
      valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= CtxOpLock;
      kind_q <= CtxKindQp;
      num_q <= '0;
      banks_q <= '0;
    end else if (issue_i) begin
      op_q <= op_i;
      kind_q <= kind_i;
      num_q <= num_i;
      banks_q <= banks_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else if (line_en_i) begin
      line_q <= ctx_dbc_rsp_i.line;
    end
  end

  assign op_o = op_q;
  assign kind_o = kind_q;
  assign num_o = num_q;
  assign banks_o = banks_q;
  assign dbc_ctx_req_valid_o = valid_q;

  always_comb begin
    dbc_ctx_req_o.op       = op_q;
    dbc_ctx_req_o.kind     = kind_q;
    dbc_ctx_req_o.num      = num_q;
    dbc_ctx_req_o.line     = line_q;
    dbc_ctx_req_o.wr_banks = banks_q;
    dbc_ctx_req_o.wdata    = wdata_i;
  end

  // Flush note: handed over once the line is written back, so the flush CQEs
  // follow every completion that was posted under the QP's lock before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
    end else if (flush_hand_i) begin
      flush_valid_q <= 1'b1;
    end else if (cqe_dbc_flush_ready_i) begin
      flush_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_note_q <= '0;
    end else if (flush_load_i) begin
      flush_note_q <= flush_note_i;
    end
  end

  assign flush_busy_o = flush_valid_q;
  assign dbc_cqe_flush_valid_o = flush_valid_q;
  assign dbc_cqe_flush_o = flush_note_q;

  /* verilator lint_off UNUSEDSIGNAL */  // response fields this block does not use
  logic unused_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rsp = ^{ctx_dbc_rsp_i.status, ctx_dbc_rsp_i.rdata};

endmodule
