// Beat engine. Builds one beat per cycle: header bytes from the header
// stage, payload shifted from its DMA alignment to its packet offset through
// a two-beat window, then zero pad and room for the ICRC. Each beat goes to
// the link FIFO, and the bytes ahead of the ICRC, with the variant fields
// set to ones, go to the ICRC engine.
module cps_txb_fmt
  import cps_pkg::*;
  import cps_txb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    pkt_valid_i,
    output logic    pkt_ready_o,
    input  tx_pkt_t pkt_i,

    input  logic          pay_valid_i,
    output logic          pay_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // last flag only checked against the beat count
    input  dma_pay_beat_t pay_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Reports of finished packets
    input  logic          cpl_room_i,
    input  logic          host_err_room_i,
    output logic          cpl_valid_o,
    output sch_cpl_req_t  cpl_o,
    output logic          host_err_valid_o,
    output txb_host_err_t host_err_o,

    output logic     beat_valid_o,
    input  logic     beat_room_i,
    output tx_beat_t beat_o,
    output logic     start_token_o,

    output logic             crc_valid_o,
    output logic             crc_first_o,
    output logic             crc_last_o,
    output logic [DataW-1:0] crc_data_o,
    output logic [KeepW-1:0] crc_keep_o,
    output logic             crc_short_o
);

  localparam int unsigned PosW = PktLenW + 1;

  function automatic logic [KeepW-1:0] bytes_below(logic signed [PosW-1:0] limit);
    logic [KeepW-1:0] mask;
    for (int unsigned j = 0; j < KeepW; j++) begin
      mask[j] = $signed(PosW'(j)) < limit;
    end
    return mask;
  endfunction

  // Packet state. The packet is read in place from the header stage's
  // register and taken on its last beat.
  tx_pkt_t                  pkt;
  logic    [BeatCountW-1:0] beat_q;
  logic    [BeatCountW-1:0] dma_taken_q;
  logic                     prefilled_q;
  logic    [     DataW-1:0] prev_q;
  logic                     pay_error_q;

  logic                     need_prefill;
  logic                     need_dma;
  logic                     emit;
  logic                     prefill;
  logic                     last_beat;
  logic                     done;
  logic                     report_wait;
  logic                     pay_error;
  logic                     uc_early;

  assign pkt = pkt_i;
  assign need_prefill = pkt.payload & pkt.dma_prefill & ~prefilled_q;
  assign need_dma = pkt.payload && (beat_q != '0 || !pkt.dma_late) && dma_taken_q < pkt.dma_beats;
  assign prefill = pkt_valid_i & need_prefill & pay_valid_i;
  assign report_wait = ((pkt.cpl_valid | uc_early) & ~cpl_room_i) |
      (pkt.request & pkt.payload & ~pkt.cpl_valid & ~pkt.uc & ~host_err_room_i);
  assign emit = pkt_valid_i & ~need_prefill & beat_room_i & (~need_dma | pay_valid_i) &
      ~((beat_q == '0) & report_wait);
  assign last_beat = (beat_q == pkt.beats - 1'b1);
  assign done = emit & last_beat;
  assign pay_ready_o = prefill | (emit & need_dma);
  assign pkt_ready_o = done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= '0;
      dma_taken_q <= '0;
      prefilled_q <= 1'b0;
      pay_error_q <= 1'b0;
    end else if (done) begin
      beat_q      <= '0;
      dma_taken_q <= '0;
      prefilled_q <= 1'b0;
      pay_error_q <= 1'b0;
    end else begin
      if (emit) begin
        beat_q <= beat_q + 1'b1;
      end
      if (pay_ready_o) begin
        dma_taken_q <= dma_taken_q + 1'b1;
        pay_error_q <= pay_error_q | pay_i.error;
      end
      if (prefill) begin
        prefilled_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pay_ready_o) begin
      prev_q <= pay_i.data;
    end
  end

  // Beat assembly
  logic [  DataW-1:0] current;
  logic [2*DataW-1:0] window;
  logic [  DataW-1:0] aligned;
  logic [   PosW-1:0] base;
  logic [  KeepW-1:0] hdr_mask;
  logic [  KeepW-1:0] pay_mask;
  logic [  DataW-1:0] hdr_part;
  logic [  DataW-1:0] beat_data;

  assign current = need_dma ? pay_i.data : '0;
  assign window = {current, prev_q};
  assign aligned = window[8*(KeepW-int'(pkt.dma_byte_shift))+:DataW];
  assign base = PosW'({beat_q, {BeatOffW{1'b0}}});

  assign hdr_mask = bytes_below($signed(PosW'(pkt.hdr_len)) - $signed(base));
  assign pay_mask = bytes_below(
      $signed(PosW'(pkt.hdr_len) + PosW'(pkt.pay_len)) - $signed(base)
  ) & ~hdr_mask;

  always_comb begin
    hdr_part = '0;
    if (beat_q == '0) begin
      hdr_part = pkt.hdr[DataW-1:0];
    end else if (beat_q == BeatCountW'(1)) begin
      hdr_part[HdrW-DataW-1:0] = pkt.hdr[HdrW-1:DataW];
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < KeepW; j++) begin
      beat_data[8*j+:8] = hdr_mask[j] ? hdr_part[8*j+:8] : (pay_mask[j] ? aligned[8*j+:8] : 8'h00);
    end
  end

  // Link beat
  logic signed [PosW-1:0] icrc_offset;

  assign icrc_offset = $signed(PosW'(pkt.total_len) - PosW'(IcrcBytes)) - $signed(base);

  assign beat_valid_o = emit;
  assign beat_o.data = beat_data;
  assign beat_o.last = last_beat;
  assign beat_o.last_bytes = (BeatOffW + 1)'(PosW'(pkt.total_len) - base);
  assign beat_o.icrc_here = icrc_offset > -$signed(
      PosW'(IcrcBytes)
  ) && icrc_offset < $signed(
      PosW'(KeepW)
  );
  assign beat_o.icrc_pos = (BeatOffW + 1)'(icrc_offset + $signed(PosW'(IcrcBytes - 1)));

  // Every payload beat has been taken by the first beat of the ICRC, so
  // a failed read always spoils the ICRC and the peer drops the packet
  assign pay_error = pay_error_q | (pay_ready_o & pay_i.error);
  assign beat_o.poison = pay_error;

  // Reports, room for them taken at the first beat. A failed UC or UD send
  // completes with a local QP operation error, and any other failed request
  // goes to requester completion by its PSN. A failed UC packet before the
  // last one completes its message at once (early set), on the completion
  // path so that it stays in order with the QP's other completions, and
  // requester completion discards the message's own completion later.
  assign uc_early = pkt.request & pkt.uc & pkt.payload & ~pkt.cpl_valid;

  always_comb begin
    cpl_valid_o = emit & last_beat & (pkt.cpl_valid | (uc_early & pay_error));
    cpl_o       = pkt.cpl;
    cpl_o.early = ~pkt.cpl_valid;
    if (pay_error) begin
      cpl_o.status = StLocQpOpErr;
    end
    host_err_valid_o = emit & last_beat & ~pkt.cpl_valid & pkt.request & ~pkt.uc & pay_error;
    host_err_o       = pkt.note;
  end

  // A long packet may start once StartLag of its beats are built
  assign start_token_o = emit && pkt.beats >= BeatCountW'(StartLag) && beat_q == BeatCountW'(StartLag - 1);

  // ICRC input: every byte ahead of the ICRC, variant fields set to ones
  logic [DataW-1:0] variant_mask;

  always_comb begin
    variant_mask = '0;
    variant_mask[7:4] = 4'hf;
    if (pkt.hdr[9:8] == LnhIbaGlobal) begin
      variant_mask[8*8+:4]  = 4'hf;
      variant_mask[8*9+:24] = 24'hff_ffff;
      variant_mask[8*15+:8] = 8'hff;
      variant_mask[8*52+:8] = 8'hff;
    end else begin
      variant_mask[8*12+:8] = 8'hff;
    end
  end

  assign crc_valid_o = emit && icrc_offset > 0;
  assign crc_first_o = (beat_q == '0);
  assign crc_last_o  = icrc_offset <= $signed(PosW'(KeepW));
  assign crc_data_o  = (beat_q == '0) ? (beat_data | variant_mask) : beat_data;
  assign crc_keep_o  = bytes_below(icrc_offset);
  assign crc_short_o = pkt.beats < BeatCountW'(StartLag);

endmodule
