// Header stage. A stale job only returns its payload to the DMA (a discard
// read) and is counted. Any other job is turned into its header bytes and
// lengths for the beat engine, and its payload read is issued at the same
// time so the first beats are on their way while the header goes out.
module cps_txb_hdr
  import cps_pkg::*;
  import cps_txb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // Only the LID and LMC are used
    input cfg_t                              dbc_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [PkeyEntries-1:0][PkeyW-1:0] dbc_pkey_table_i,
    input logic [ GidEntries-1:0][ GidW-1:0] dbc_gid_table_i,

    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  txb_job_t job_i,
    input  logic     job_stale_i,

    // Room for one more taken packet
    input logic room_i,

    output logic        txb_dma_pay_rd_valid_o,
    input  logic        txb_dma_pay_rd_ready_i,
    output dma_pay_rd_t txb_dma_pay_rd_o,

    output logic    pkt_valid_o,
    input  logic    pkt_ready_i,
    output tx_pkt_t pkt_o,

    output logic stale_drop_o,
    output logic cpl_drop_o
);

  // Job register
  logic     busy_q;
  /* verilator lint_off UNUSEDSIGNAL */  // owner fields used only before the take
  txb_job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     stale_q;
  logic     rd_pending_q;
  logic     pkt_pending_q;
  logic     rd_fire;
  logic     pkt_load;
  logic     accept;

  assign job_ready_o = ~busy_q & room_i;
  assign accept = job_valid_i & job_ready_o;
  assign rd_fire = rd_pending_q & txb_dma_pay_rd_ready_i;
  assign pkt_load = pkt_pending_q & (~pkt_valid_o | pkt_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      rd_pending_q  <= 1'b0;
      pkt_pending_q <= 1'b0;
    end else if (accept) begin
      busy_q        <= 1'b1;
      rd_pending_q  <= job_i.payload;
      pkt_pending_q <= ~job_stale_i;
    end else begin
      if (rd_fire) begin
        rd_pending_q <= 1'b0;
      end
      if (pkt_load) begin
        pkt_pending_q <= 1'b0;
      end
      if ((!rd_pending_q || rd_fire) && (!pkt_pending_q || pkt_load)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q   <= job_i;
      stale_q <= job_stale_i;
    end
  end

  assign txb_dma_pay_rd_valid_o   = rd_pending_q;
  assign txb_dma_pay_rd_o.ticket  = job_q.pay_ticket;
  assign txb_dma_pay_rd_o.discard = stale_q;

  // Stale drops are counted as they are accepted, and a dropped completion
  // is given back to the scheduler
  logic stale_drop_q;
  logic cpl_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_drop_q <= 1'b0;
      cpl_drop_q   <= 1'b0;
    end else begin
      stale_drop_q <= accept & job_stale_i;
      cpl_drop_q   <= accept & job_stale_i & job_i.cpl_valid;
    end
  end

  assign stale_drop_o = stale_drop_q;
  assign cpl_drop_o   = cpl_drop_q;

  // Headers
  logic [HdrLenW-1:0] hdr_len;
  logic [PktLenW-1:0] pay_len;
  logic [        1:0] pad;
  logic [PktLenW-1:0] total_len;
  logic [   LidW-1:0] lmc_mask;
  lrh_t               lrh;
  grh_t               grh;
  bth_t               bth;
  logic [   HdrW-1:0] wire_order;
  logic [   HdrW-1:0] link_order;

  assign hdr_len = HdrLenW'(LrhBytes + BthBytes) + (job_q.path.grh ? HdrLenW'(GrhBytes) : '0) +
      ext_bytes(
      job_q.opcode
  );
  assign pay_len = job_q.pay_len;
  assign pad = 2'b00 - pay_len[1:0];
  assign total_len = PktLenW'(hdr_len) + pay_len + PktLenW'(pad) + PktLenW'(IcrcBytes);
  assign lmc_mask = (LidW'(1) << dbc_cfg_i.lmc) - 1'b1;

  always_comb begin
    lrh            = '0;
    lrh.vl         = '0;
    lrh.lver       = LrhLver;
    lrh.sl         = job_q.path.sl;
    lrh.lnh        = job_q.path.grh ? LnhIbaGlobal : LnhIbaLocal;
    lrh.dlid       = job_q.path.dlid;
    lrh.pkt_len    = total_len[PktLenW-1:2];
    lrh.slid       = dbc_cfg_i.lid | (LidW'(job_q.path.src_path_bits) & lmc_mask);

    grh            = '0;
    grh.ip_ver     = GrhIpVer;
    grh.tclass     = job_q.path.tclass;
    grh.flow_label = job_q.path.flow_label;
    grh.pay_len    = 16'(total_len - PktLenW'(LrhBytes + GrhBytes));
    grh.next_hdr   = GrhNextHdrIba;
    grh.hop_limit  = job_q.path.hop_limit;
    grh.sgid       = dbc_gid_table_i[job_q.path.sgid_index];
    grh.dgid       = job_q.path.dgid;

    bth            = '0;
    bth.opcode     = job_q.opcode;
    bth.se         = job_q.se;
    bth.pad_cnt    = pad;
    bth.tver       = BthTver;
    bth.pkey       = dbc_pkey_table_i[job_q.pkey_index];
    bth.dest_qp    = job_q.dest_qp;
    bth.ack_req    = job_q.ack_req;
    bth.psn        = job_q.psn;
  end

  assign wire_order = job_q.path.grh ? {lrh, grh, bth, job_q.ext} :
      {lrh, bth, job_q.ext, {(8 * GrhBytes) {1'b0}}};

  // Byte 0 of the packet goes to the low byte of the beat
  always_comb begin
    for (int unsigned i = 0; i < HdrMaxBytes; i++) begin
      link_order[8*i+:8] = wire_order[8*(HdrMaxBytes-1-i)+:8];
    end
  end

  // Payload alignment: payload byte i sits at packet byte hdr_len + i and at
  // byte pay_offset + i of the DMA beats
  logic [PktLenW:0] dma_span;
  logic signed [PktLenW:0] shift_bytes;

  assign dma_span = (PktLenW + 1)'(job_q.pay_offset) + (PktLenW + 1)'(pay_len) + (PktLenW + 1)'(BeatBytes - 1);
  assign shift_bytes = $signed((PktLenW + 1)'(hdr_len)) - $signed((PktLenW + 1)'(job_q.pay_offset));

  logic    pkt_valid_q;
  tx_pkt_t pkt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_valid_q <= 1'b0;
    end else if (pkt_load) begin
      pkt_valid_q <= 1'b1;
    end else if (pkt_ready_i) begin
      pkt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pkt_load) begin
      pkt_q.hdr            <= link_order;
      pkt_q.hdr_len        <= hdr_len;
      pkt_q.pay_len        <= pay_len;
      pkt_q.total_len      <= total_len;
      pkt_q.beats          <= BeatCountW'((total_len + PktLenW'(BeatBytes - 1)) >> BeatOffW);
      pkt_q.payload        <= job_q.payload;
      pkt_q.dma_beats      <= BeatCountW'(dma_span >> BeatOffW);
      pkt_q.dma_prefill    <= shift_bytes < 0;
      pkt_q.dma_late       <= shift_bytes >= $signed((PktLenW + 1)'(BeatBytes));
      pkt_q.dma_byte_shift <= shift_bytes[BeatOffW-1:0];
      pkt_q.cpl_valid      <= job_q.cpl_valid;
      pkt_q.cpl            <= job_q.cpl;
      pkt_q.request        <= is_request(job_q.opcode);
      pkt_q.note.qpn       <= job_q.qpn;
      pkt_q.note.psn       <= job_q.psn;
      pkt_q.uc             <= (opcode_transport(job_q.opcode) == TransUc);
    end
  end

  assign pkt_valid_o = pkt_valid_q;
  assign pkt_o       = pkt_q;

endmodule
