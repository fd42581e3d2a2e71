// In-order dispatch. Each checked header meets its ICRC verdict here; a
// failing packet is counted and freed at once, a passing one becomes a
// descriptor for the responder (requests) or requester completion
// (responses). A descriptor waiting for its consumer holds back both.
module cps_rxp_disp
  import cps_pkg::*;
  import cps_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         checked_valid_i,
    output logic         checked_ready_o,
    input  rxp_checked_t checked_i,

    input  logic verdict_valid_i,
    output logic verdict_ready_o,
    input  logic verdict_ok_i,

    output logic     rxp_rsp_desc_valid_o,
    input  logic     rxp_rsp_desc_ready_i,
    output rx_desc_t rxp_rsp_desc_o,
    output logic     rxp_rqc_desc_valid_o,
    input  logic     rxp_rqc_desc_ready_i,
    output rx_desc_t rxp_rqc_desc_o,

    output logic                   drop_free_valid_o,
    output logic [  RxPktIdxW-1:0] drop_free_pkt_o,
    output logic                   done_valid_o,
    output logic [NumCounters-1:0] cnt_inc_o
);

  // Extension fields, by opcode
  function automatic rx_desc_t describe(rxp_checked_t entry);
    rx_desc_t            desc;

    logic     [     4:0] code;
    logic                ud;
    logic     [ExtW-1:0] ext;

    code            = entry.hdr.bth.opcode[4:0];
    ud              = opcode_transport(entry.hdr.bth.opcode) == TransUd;
    ext             = entry.hdr.ext;
    desc            = '0;

    desc.pkt        = entry.hdr.pkt;
    desc.word       = entry.hdr.start_word + RxBufAddrW'(entry.hdr.hdr_bytes[HdrBytesW-1]);
    desc.pay_off    = entry.hdr.hdr_bytes[BeatOffW-1:0];
    desc.pay_len    = entry.hdr.pay_len;
    desc.qpn        = entry.hdr.bth.dest_qp[QpnW-1:0];
    desc.slid       = entry.hdr.slid;
    desc.sl         = entry.hdr.sl;
    desc.grh        = entry.hdr.grh;
    desc.sgid       = entry.hdr.sgid;
    desc.bth        = entry.hdr.bth;
    desc.pkey_index = entry.pkey_index;

    if (ud) begin
      desc.deth = deth_t'(ext[ExtW-1-:8*DethBytes]);
      if (code == OpSendOnlyImm) begin
        desc.imm_ieth = ext[ExtW-1-8*DethBytes-:ImmW];
      end
    end else begin
      case (code)
        OpWriteFirst, OpWriteOnly, OpReadRequest: begin
          desc.reth = reth_t'(ext[ExtW-1-:8*RethBytes]);
        end
        OpWriteOnlyImm: begin
          desc.reth     = reth_t'(ext[ExtW-1-:8*RethBytes]);
          desc.imm_ieth = ext[ExtW-1-8*RethBytes-:ImmW];
        end
        OpSendLastImm, OpSendOnlyImm, OpWriteLastImm, OpSendLastInv, OpSendOnlyInv: begin
          desc.imm_ieth = ext[ExtW-1-:ImmW];
        end
        OpReadRespFirst, OpReadRespLast, OpReadRespOnly, OpAcknowledge: begin
          desc.aeth = aeth_t'(ext[ExtW-1-:8*AethBytes]);
        end
        OpAtomicAck: begin
          desc.aeth        = aeth_t'(ext[ExtW-1-:8*AethBytes]);
          desc.atomic_orig = ext[ExtW-1-8*AethBytes-:AtomicW];
        end
        OpCompareSwap, OpFetchAdd: begin
          desc.atomic_eth = atomic_eth_t'(ext);
        end
        default: begin
        end
      endcase
    end
    return desc;
  endfunction

  // Descriptor register
  logic     desc_valid_q;
  logic     desc_response_q;
  rx_desc_t desc_q;

  logic     desc_fire;
  logic     take;
  logic     pass;
  counter_e drop_reason;

  assign desc_fire = desc_valid_q & (desc_response_q ? rxp_rqc_desc_ready_i : rxp_rsp_desc_ready_i);
  assign take = checked_valid_i & verdict_valid_i & (~desc_valid_q | desc_fire);

  always_comb begin
    pass        = 1'b0;
    drop_reason = checked_i.hdr.reason;
    if (checked_i.hdr.link_bad) begin
      drop_reason = CntDropLinkBad;
    end else if (!verdict_ok_i) begin
      drop_reason = CntDropIcrc;
    end else if (!checked_i.hdr.drop) begin
      pass = 1'b1;
    end
  end

  assign checked_ready_o = take;
  assign verdict_ready_o = take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= 1'b0;
    end else if (take) begin
      desc_valid_q <= pass;
    end else if (desc_fire) begin
      desc_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && pass) begin
      desc_response_q <= checked_i.hdr.response;
      desc_q          <= describe(checked_i);
    end
  end

  assign rxp_rsp_desc_valid_o = desc_valid_q & ~desc_response_q;
  assign rxp_rqc_desc_valid_o = desc_valid_q & desc_response_q;
  assign rxp_rsp_desc_o       = desc_q;
  assign rxp_rqc_desc_o       = desc_q;

  // Frees and counters
  logic                   free_valid_q;
  logic [  RxPktIdxW-1:0] free_pkt_q;
  logic                   done_q;
  logic [NumCounters-1:0] cnt_inc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      done_q       <= 1'b0;
      cnt_inc_q    <= '0;
    end else begin
      free_valid_q <= take & ~pass;
      done_q       <= take;
      cnt_inc_q    <= '0;
      if (take) begin
        cnt_inc_q[pass?CntRxPackets : drop_reason] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      free_pkt_q <= checked_i.hdr.pkt;
    end
  end

  assign drop_free_valid_o = free_valid_q;
  assign drop_free_pkt_o   = free_pkt_q;
  assign done_valid_o      = done_q;
  assign cnt_inc_o         = cnt_inc_q;

endmodule
