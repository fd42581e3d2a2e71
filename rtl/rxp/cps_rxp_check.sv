// QP checks. Parsed headers wait in a FIFO and take turns on the context
// port: one peek per packet, answered with the QP's three banks, against
// which the state, service, P_Key and (on UD) Q_Key are checked. Packets
// already marked for dropping skip the peek.
module cps_rxp_check
  import cps_pkg::*;
  import cps_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PkeyEntries-1:0][PkeyW-1:0] dbc_pkey_table_i,

    input logic     hdr_valid_i,
    input rxp_hdr_t hdr_i,

    // Context port 5
    output logic     rxp_ctx_req_valid_o,
    input  logic     rxp_ctx_req_ready_i,
    output ctx_req_t rxp_ctx_req_o,
    input  logic     ctx_rxp_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // A peek names no line
    input  ctx_rsp_t ctx_rxp_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic         checked_valid_o,
    input  logic         checked_ready_i,
    output rxp_checked_t checked_o
);

  typedef enum logic [1:0] {
    StIdle,
    StRequest,
    StWait,
    StCheck
  } check_state_e;

  // Header queue. The inflight limit keeps it from overflowing.
  logic                                 head_valid;
  logic                                 head_pop;
  rxp_hdr_t                             head;
  /* verilator lint_off UNUSEDSIGNAL */  // high by the inflight limit, checked
  logic                                 hdr_room;
  logic     [$clog2(InflightMax+1)-1:0] hdr_count;
  logic     [                      1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cps_fifo #(
      .Width($bits(rxp_hdr_t)),
      .Depth(InflightMax)
  ) u_hdr_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(hdr_valid_i),
      .push_ready_o(hdr_room),
      .push_data_i (hdr_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (hdr_count)
  );

  // Peek sequence
  check_state_e                   state_q;
  ctx_rsp_status_e                rsp_status_q;
  qp_state_e                      rsp_state_q;
  svc_e                           rsp_svc_q;
  logic            [PkeyIdxW-1:0] rsp_pkey_index_q;
  logic            [   QkeyW-1:0] rsp_qkey_q;
  logic                           skip_peek;
  logic                           out_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // Only the fields the checks need
  qpc_common_t                    rsp_common;
  qpc_resp_t                      rsp_resp;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_common = ctx_rxp_rsp_i.rdata[CtxBankW-1:0];
  assign rsp_resp   = ctx_rxp_rsp_i.rdata[CtxLineW-1-:CtxBankW];
  assign skip_peek  = head.drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
    end else begin
      case (state_q)
        StIdle: begin
          if (head_valid && !skip_peek) begin
            state_q <= StRequest;
          end
        end
        StRequest: begin
          if (rxp_ctx_req_ready_i) begin
            state_q <= StWait;
          end
        end
        StWait: begin
          if (ctx_rxp_rsp_valid_i) begin
            state_q <= StCheck;
          end
        end
        StCheck: begin
          if (out_ready) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StWait && ctx_rxp_rsp_valid_i) begin
      rsp_status_q     <= ctx_rxp_rsp_i.status;
      rsp_state_q      <= rsp_common.state;
      rsp_svc_q        <= rsp_common.svc;
      rsp_pkey_index_q <= rsp_common.pkey_index;
      rsp_qkey_q       <= rsp_resp.qkey;
    end
  end

  assign rxp_ctx_req_valid_o = (state_q == StRequest);

  always_comb begin
    rxp_ctx_req_o      = '0;
    rxp_ctx_req_o.op   = CtxOpPeek;
    rxp_ctx_req_o.kind = CtxKindQp;
    rxp_ctx_req_o.num  = head.bth.dest_qp[QpnW-1:0];
  end

  // Checks against the context
  logic [PkeyW-1:0] qp_pkey;
  logic [      2:0] qp_transport;
  logic             state_ok;
  logic             service_ok;
  logic             pkey_ok;
  logic             qkey_ok;
  logic [QkeyW-1:0] head_qkey;

  assign qp_pkey   = dbc_pkey_table_i[rsp_pkey_index_q];
  assign head_qkey = head.ext[ExtW-1-:QkeyW];

  always_comb begin
    case (rsp_svc_q)
      SvcRc:   qp_transport = TransRc;
      SvcUc:   qp_transport = TransUc;
      SvcUd:   qp_transport = TransUd;
      default: qp_transport = TransRd;
    endcase
  end

  always_comb begin
    case (rsp_state_q)
      QpsRtr: state_ok = !head.response;
      QpsRts, QpsSqd, QpsSqe: state_ok = 1'b1;
      default: state_ok = 1'b0;
    endcase
  end

  // A transport of RD never matches, since no QP has that service
  assign service_ok = qp_transport != TransRd && opcode_transport(head.bth.opcode) == qp_transport;

  // Low 15 bits equal, not the invalid key, and not both limited members
  assign pkey_ok = qp_pkey[PkeyW-2:0] == head.bth.pkey[PkeyW-2:0] && qp_pkey[PkeyW-2:0] != '0
      && (qp_pkey[PkeyW-1] || head.bth.pkey[PkeyW-1]);

  assign qkey_ok = qp_transport != TransUd || head_qkey == rsp_qkey_q;

  // Result
  logic         out_valid;
  rxp_checked_t out_entry;

  always_comb begin
    out_entry            = '0;
    out_entry.hdr        = head;
    out_entry.pkey_index = rsp_pkey_index_q;
    out_valid            = 1'b0;
    if (state_q == StIdle && head_valid && skip_peek) begin
      out_valid            = 1'b1;
      out_entry.pkey_index = '0;
    end else if (state_q == StCheck) begin
      out_valid = 1'b1;
      out_entry.hdr.drop = 1'b1;
      if (rsp_status_q == CtxRspBadNum) begin
        out_entry.hdr.reason = CntDropDestQp;
      end else if (!state_ok) begin
        out_entry.hdr.reason = CntDropQpState;
      end else if (!service_ok) begin
        out_entry.hdr.reason = CntDropOpcode;
      end else if (!pkey_ok) begin
        out_entry.hdr.reason = CntDropPkey;
      end else if (!qkey_ok) begin
        out_entry.hdr.reason = CntDropQkey;
      end else begin
        out_entry.hdr.drop = 1'b0;
      end
    end
  end

  // Output queue
  logic out_room;

  cps_fifo #(
      .Width($bits(rxp_checked_t)),
      .Depth(2)
  ) u_out_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(out_valid),
      .push_ready_o(out_room),
      .push_data_i (out_entry),
      .pop_valid_o (checked_valid_o),
      .pop_ready_i (checked_ready_i),
      .pop_data_o  (checked_o),
      .count_o     (out_count)
  );

  assign out_ready = out_room;
  assign head_pop  = out_valid & out_room;

endmodule
