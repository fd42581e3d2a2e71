// Responder ACK stage: looks up the QP's address handle and posts the ACK
// or NAK to the transmit ACK queue, which has no ready and coalesces
module cps_rsp_ack
  import cps_pkg::*;
  import cps_rsp_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    // Jobs
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  ack_job_t job_i,
    // Address handle cache
    output logic     rsp_ctx_ah_req_valid_o,
    input  logic     rsp_ctx_ah_req_ready_i,
    output ah_req_t  rsp_ctx_ah_req_o,
    input  logic     ctx_rsp_ah_rsp_valid_i,
    input  ah_rsp_t  ctx_rsp_ah_rsp_i,
    // Transmit ACK queue
    output logic     rsp_txb_ack_valid_o,
    output tx_job_t  rsp_txb_ack_job_o
);

  typedef enum logic [1:0] {
    AkIdle,
    AkLookup,
    AkWait,
    AkPost
  } ack_state_e;

  ack_state_e state_q;
  ack_job_t   job_q;
  // The handle's reserved bits and static rate are not part of a job
  /* verilator lint_off UNUSEDSIGNAL */
  ah_t        ah_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       ah_bad_q;

  assign job_ready_o = (state_q == AkIdle);
  assign rsp_ctx_ah_req_valid_o = (state_q == AkLookup);
  assign rsp_ctx_ah_req_o.ahn = job_q.ahn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= AkIdle;
      job_q    <= '0;
      ah_q     <= '0;
      ah_bad_q <= 1'b0;
    end else begin
      unique case (state_q)
        AkIdle: begin
          if (job_valid_i) begin
            job_q   <= job_i;
            state_q <= AkLookup;
          end
        end
        AkLookup: begin
          if (rsp_ctx_ah_req_ready_i) begin
            state_q <= AkWait;
          end
        end
        AkWait: begin
          if (ctx_rsp_ah_rsp_valid_i) begin
            ah_q     <= ctx_rsp_ah_rsp_i.ah;
            ah_bad_q <= ctx_rsp_ah_rsp_i.bad;
            state_q  <= AkPost;
          end
        end
        AkPost:  state_q <= AkIdle;
        default: state_q <= AkIdle;
      endcase
    end
  end

  // A bad address handle leaves no path, so the ACK is dropped
  assign rsp_txb_ack_valid_o = (state_q == AkPost) && !ah_bad_q;

  always_comb begin
    rsp_txb_ack_job_o               = '0;
    rsp_txb_ack_job_o.qpn           = job_q.qpn;
    rsp_txb_ack_job_o.epoch         = job_q.epoch;
    rsp_txb_ack_job_o.dlid          = ah_q.dlid;
    rsp_txb_ack_job_o.src_path_bits = ah_q.src_path_bits;
    rsp_txb_ack_job_o.sl            = ah_q.sl;
    rsp_txb_ack_job_o.grh           = ah_q.grh;
    rsp_txb_ack_job_o.sgid_index    = ah_q.sgid_index;
    rsp_txb_ack_job_o.dgid          = ah_q.dgid;
    rsp_txb_ack_job_o.flow_label    = ah_q.flow_label;
    rsp_txb_ack_job_o.tclass        = ah_q.tclass;
    rsp_txb_ack_job_o.hop_limit     = ah_q.hop_limit;
    rsp_txb_ack_job_o.opcode        = {TransRc, OpAcknowledge};
    rsp_txb_ack_job_o.pkey_index    = job_q.pkey_index;
    rsp_txb_ack_job_o.dest_qp       = job_q.dest_qp;
    rsp_txb_ack_job_o.psn           = job_q.psn;
    rsp_txb_ack_job_o.aeth          = job_q.aeth;
    rsp_txb_ack_job_o.pay_src       = PaySrcNone;
  end

endmodule
