// Header parser. Stage 1 places the LRH, GRH, BTH and the extension bytes
// and runs the field checks, stage 2 works out the lengths and compares the
// DGID against the GID table. Every packet end yields one parsed header.
module cps_rxp_parse
  import cps_pkg::*;
  import cps_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // Only the LID, LMC and QP limit are used
    input cfg_t                            dbc_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [GidEntries-1:0][GidW-1:0] dbc_gid_table_i,

    input logic     pkt_end_valid_i,
    input rxp_end_t pkt_end_i,

    output logic     hdr_valid_o,
    output rxp_hdr_t hdr_o
);

  // Opcode classes
  typedef struct packed {
    logic                 valid;
    logic                 response;
    logic                 no_payload;
    logic [HdrBytesW-1:0] ext_bytes;
  } op_class_t;

  function automatic op_class_t classify(ib_opcode_t opcode);
    op_class_t cls;
    logic [4:0] code;
    cls  = '0;
    code = opcode[4:0];
    case (opcode_transport(
        opcode
    ))
      TransRc: begin
        cls.valid = (code <= OpFetchAdd) || code == OpSendLastInv || code == OpSendOnlyInv;
        cls.response = (code >= OpReadRespFirst) && (code <= OpAtomicAck);
        cls.no_payload = code == OpReadRequest || code == OpAcknowledge || code == OpAtomicAck
            || code == OpCompareSwap || code == OpFetchAdd;
      end
      TransUc: begin
        cls.valid = code <= OpWriteOnlyImm;
      end
      TransUd: begin
        cls.valid = code == OpSendOnly || code == OpSendOnlyImm;
      end
      default: begin
        cls.valid = 1'b0;
      end
    endcase

    case (code)
      OpSendLastImm, OpSendOnlyImm, OpWriteLastImm, OpSendLastInv, OpSendOnlyInv,
      OpReadRespFirst, OpReadRespLast, OpReadRespOnly, OpAcknowledge:
      cls.ext_bytes = HdrBytesW'(4);
      OpWriteFirst, OpWriteOnly, OpReadRequest: cls.ext_bytes = HdrBytesW'(RethBytes);
      OpWriteOnlyImm: cls.ext_bytes = HdrBytesW'(RethBytes + ImmDtBytes);
      OpAtomicAck: cls.ext_bytes = HdrBytesW'(AethBytes + AtomicAckEthBytes);
      OpCompareSwap, OpFetchAdd: cls.ext_bytes = HdrBytesW'(AtomicEthBytes);
      default: cls.ext_bytes = '0;
    endcase

    // UD carries a DETH ahead of any ImmDt
    if (opcode_transport(opcode) == TransUd) begin
      cls.ext_bytes = HdrBytesW'(DethBytes) + ((code == OpSendOnlyImm) ? HdrBytesW'(ImmDtBytes) : '0);
    end
    return cls;
  endfunction

  // Stage 1: place the headers
  logic      [RawHdrW-1:0] wire_order;
  /* verilator lint_off UNUSEDSIGNAL */  // Variant and reserved fields are ignored on receive
  lrh_t                    lrh;
  grh_t                    grh;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    global_route;
  bth_t                    bth;
  logic      [   ExtW-1:0] ext;
  op_class_t               op_class;
  logic      [   LidW-1:0] lid_mask;

  // Byte i of the packet lands at the top-down position, so each header is a
  // plain slice in network order
  always_comb begin
    for (int unsigned i = 0; i < RawHdrBytes; i++) begin
      wire_order[8*(RawHdrBytes-1-i)+:8] = pkt_end_i.raw[8*i+:8];
    end
  end

  localparam int unsigned LrhTop = RawHdrW;
  localparam int unsigned GrhTop = RawHdrW - 8 * LrhBytes;
  localparam int unsigned BthLocalTop = GrhTop;
  localparam int unsigned BthGlobalTop = GrhTop - 8 * GrhBytes;

  assign lrh = lrh_t'(wire_order[LrhTop-1-:8*LrhBytes]);
  assign grh = grh_t'(wire_order[GrhTop-1-:8*GrhBytes]);
  assign global_route = (lrh.lnh == LnhIbaGlobal);
  assign bth = global_route ? bth_t'(wire_order[BthGlobalTop-1-:8*BthBytes])
      : bth_t'(wire_order[BthLocalTop-1-:8*BthBytes]);
  assign ext = global_route ? wire_order[BthGlobalTop-8*BthBytes-1-:ExtW]
      : wire_order[BthLocalTop-8*BthBytes-1-:ExtW];
  assign op_class = classify(bth.opcode);
  assign lid_mask = ~((LidW'(1) << dbc_cfg_i.lmc) - 1'b1);

  logic                       valid_q1;
  logic      [ RxPktIdxW-1:0] pkt_q1;
  logic      [RxBufAddrW-1:0] start_word_q1;
  logic      [  RealLenW-1:0] real_len_q1;
  logic                       link_bad_q1;
  logic      [           3:0] sl_q1;
  logic      [          10:0] pkt_len_q1;
  logic      [      LidW-1:0] slid_q1;
  logic      [          15:0] grh_pay_len_q1;
  logic      [      GidW-1:0] sgid_q1;
  logic      [      GidW-1:0] dgid_q1;
  logic                       global_q1;
  bth_t                       bth_q1;
  logic      [      ExtW-1:0] ext_q1;
  op_class_t                  class_q1;
  logic                       field_bad_q1;
  logic                       dlid_bad_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= pkt_end_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (pkt_end_valid_i) begin
      pkt_q1 <= pkt_end_i.pkt;
      start_word_q1 <= pkt_end_i.start_word;
      real_len_q1 <= pkt_end_i.real_len;
      link_bad_q1 <= pkt_end_i.link_bad;
      sl_q1 <= lrh.sl;
      pkt_len_q1 <= lrh.pkt_len;
      slid_q1 <= lrh.slid;
      grh_pay_len_q1 <= grh.pay_len;
      sgid_q1 <= grh.sgid;
      dgid_q1 <= grh.dgid;
      global_q1 <= global_route;
      bth_q1 <= bth;
      ext_q1 <= ext;
      class_q1 <= op_class;
      field_bad_q1   <= pkt_end_i.malformed || pkt_end_i.too_long || lrh.lver != LrhLver
          || (lrh.lnh != LnhIbaLocal && lrh.lnh != LnhIbaGlobal)
          || (global_route && (grh.ip_ver != GrhIpVer || grh.next_hdr != GrhNextHdrIba))
          || bth.tver != BthTver;
      dlid_bad_q1 <= (lrh.dlid & lid_mask) != (dbc_cfg_i.lid & lid_mask);
    end
  end

  // Stage 2: lengths, DGID and DestQP
  logic [HdrBytesW-1:0] hdr_bytes;
  logic [ RealLenW-1:0] overhead;
  logic [ RealLenW-1:0] pay_len;
  logic                 length_bad;
  logic                 dgid_hit;
  logic                 destqp_bad;

  assign hdr_bytes = HdrBytesW'(LrhBytes + BthBytes) + (global_q1 ? HdrBytesW'(GrhBytes) : '0)
      + class_q1.ext_bytes;
  assign overhead = RealLenW'(hdr_bytes) + RealLenW'(bth_q1.pad_cnt) + RealLenW'(IcrcBytes);
  assign pay_len = real_len_q1 - overhead;

  always_comb begin
    length_bad = real_len_q1 != {1'b0, pkt_len_q1, 2'b00} || real_len_q1 < overhead
        || pay_len > RealLenW'(MaxMtuBytes);
    if (global_q1 && grh_pay_len_q1 != 16'(real_len_q1 - RealLenW'(LrhBytes + GrhBytes))) begin
      length_bad = 1'b1;
    end
    if ((class_q1.no_payload || pay_len == '0) && bth_q1.pad_cnt != '0) begin
      length_bad = 1'b1;
    end
    if (class_q1.no_payload && pay_len != '0) begin
      length_bad = 1'b1;
    end
  end

  always_comb begin
    dgid_hit = 1'b0;
    for (int unsigned entry = 0; entry < GidEntries; entry++) begin
      dgid_hit = dgid_hit | (dgid_q1 == dbc_gid_table_i[entry]);
    end
  end

  assign destqp_bad = {1'b0, bth_q1.dest_qp} >= (WireQpnW + 1)'(dbc_cfg_i.qp_limit);

  logic     valid_q2;
  rxp_hdr_t hdr_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      hdr_q2.pkt        <= pkt_q1;
      hdr_q2.start_word <= start_word_q1;
      hdr_q2.hdr_bytes  <= hdr_bytes;
      hdr_q2.pay_len    <= PktLenW'(pay_len);
      hdr_q2.sl         <= sl_q1;
      hdr_q2.slid       <= slid_q1;
      hdr_q2.grh        <= global_q1;
      hdr_q2.sgid       <= global_q1 ? sgid_q1 : '0;
      hdr_q2.bth        <= bth_q1;
      hdr_q2.ext        <= ext_q1;
      hdr_q2.response   <= class_q1.response;
      hdr_q2.link_bad   <= link_bad_q1;
      hdr_q2.drop       <= 1'b1;
      if (field_bad_q1) begin
        hdr_q2.reason <= CntDropHeader;
      end else if (!class_q1.valid) begin
        hdr_q2.reason <= CntDropOpcode;
      end else if (length_bad) begin
        hdr_q2.reason <= CntDropHeader;
      end else if (dlid_bad_q1) begin
        hdr_q2.reason <= CntDropDlid;
      end else if (global_q1 && !dgid_hit) begin
        hdr_q2.reason <= CntDropDgid;
      end else if (destqp_bad) begin
        hdr_q2.reason <= CntDropDestQp;
      end else begin
        hdr_q2.drop   <= 1'b0;
        hdr_q2.reason <= CntRxPackets;
      end
    end
  end

  assign hdr_valid_o = valid_q2;
  assign hdr_o       = hdr_q2;

endmodule
