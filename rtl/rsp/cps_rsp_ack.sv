// Responder ACK stage: looks up the QP's address handle and posts the ACK or
// NAK to the transmit ACK queue, which has no ready and coalesces. READ and
// atomic requests, RC error NAKs, and the ACKs that must follow responses go
// to the read responder instead. A READ or atomic goes once every placement
// job of its hold bucket handed off before it has issued its writes. An ACK
// also goes there when the read responder still holds responses of its QP,
// which a duplicate READ can have without holding a resource.
module cps_rsp_ack
  import cps_pkg::*;
  import cps_rsp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Jobs
    input  logic                         job_valid_i,
    output logic                         job_ready_o,
    input  ack_job_t                     job_i,
    // Address handle cache
    output logic                         rsp_ctx_ah_req_valid_o,
    input  logic                         rsp_ctx_ah_req_ready_i,
    output ah_req_t                      rsp_ctx_ah_req_o,
    input  logic                         ctx_rsp_ah_rsp_valid_i,
    input  ah_rsp_t                      ctx_rsp_ah_rsp_i,
    // Placement jobs of the bucket before the job have issued their writes
    output logic         [PlaceSeqW-1:0] place_mark_o,
    input  logic                         place_clear_i,
    // Transmit ACK queue
    output logic                         rsp_txb_ack_valid_o,
    output tx_job_t                      rsp_txb_ack_job_o,
    // Read responder
    output logic         [     QpnW-1:0] rsp_rdr_busy_qpn_o,
    input  logic                         rdr_rsp_busy_i,
    output logic                         rsp_rdr_req_valid_o,
    input  logic                         rsp_rdr_req_ready_i,
    output rsp_rdr_req_t                 rsp_rdr_req_o
);

  typedef enum logic [1:0] {
    AkIdle,
    AkLookup,
    AkWait,
    AkPost
  } ack_state_e;

  ack_state_e state_q;
  logic       busy_q;
  logic       rdr_clear;
  logic       to_rdr;
  ack_job_t   job_q;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits and static rate unused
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
      busy_q   <= 1'b0;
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
            busy_q   <= rdr_rsp_busy_i;
            state_q  <= AkPost;
          end
        end
        AkPost: begin
          if (!to_rdr || ah_bad_q || (rdr_clear && rsp_rdr_req_ready_i)) begin
            state_q <= AkIdle;
          end
        end
        default: state_q <= AkIdle;
      endcase
    end
  end

  // Only this stage hands requests to the read responder, so the QP cannot
  // become busy there between the query and the post
  assign rsp_rdr_busy_qpn_o = job_q.qpn;
  assign to_rdr = job_q.to_rdr || busy_q;

  // A bad address handle leaves no path, so the ACK is dropped
  assign rsp_txb_ack_valid_o = (state_q == AkPost) && !ah_bad_q && !to_rdr;

  // Only a READ or atomic waits for the placement writes before it. An ACK or
  // NAK that goes this way does not, as on the direct path.
  assign place_mark_o = job_q.place_mark;
  assign rdr_clear = place_clear_i || job_q.opcode == OpAcknowledge;
  assign rsp_rdr_req_valid_o = (state_q == AkPost) && !ah_bad_q && to_rdr && rdr_clear;

  always_comb begin
    rsp_rdr_req_o = '0;
    rsp_rdr_req_o.qpn = job_q.qpn;
    rsp_rdr_req_o.epoch = job_q.epoch;
    rsp_rdr_req_o.psn = job_q.psn;
    rsp_rdr_req_o.opcode = job_q.opcode;
    rsp_rdr_req_o.duplicate = job_q.duplicate;
    rsp_rdr_req_o.resource_slot = job_q.resource_slot;
    rsp_rdr_req_o.syndrome = job_q.aeth.syndrome;
    rsp_rdr_req_o.msn = job_q.aeth.msn;
    rsp_rdr_req_o.mtu = job_q.mtu;
    rsp_rdr_req_o.pkey_index = job_q.pkey_index;
    rsp_rdr_req_o.remote_qpn = job_q.dest_qp;
    rsp_rdr_req_o.pd = job_q.pd;
    rsp_rdr_req_o.path.dlid = ah_q.dlid;
    rsp_rdr_req_o.path.src_path_bits = ah_q.src_path_bits;
    rsp_rdr_req_o.path.sl = ah_q.sl;
    rsp_rdr_req_o.path.grh = ah_q.grh;
    rsp_rdr_req_o.path.sgid_index = ah_q.sgid_index;
    rsp_rdr_req_o.path.dgid = ah_q.dgid;
    rsp_rdr_req_o.path.flow_label = ah_q.flow_label;
    rsp_rdr_req_o.path.tclass = ah_q.tclass;
    rsp_rdr_req_o.path.hop_limit = ah_q.hop_limit;
    rsp_rdr_req_o.reth.va = job_q.eth.va;
    rsp_rdr_req_o.reth.rkey = job_q.eth.rkey;
    rsp_rdr_req_o.reth.dma_len = job_q.dma_len;
    rsp_rdr_req_o.atomic_eth = job_q.eth;
  end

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
