// Link side of the builder. Beats wait in a FIFO while the ICRC engine runs
// beside it, and a packet is let onto the link only when its start token
// has come: at its StartLag-th beat for a long packet, or when its ICRC is
// ready for a short one. From then on the FIFO never runs dry inside the
// packet, so tvalid stays high to tlast. The ICRC is laid into the last
// four bytes on the way out. A packet whose kill flag is set when its first
// beat comes up is dropped: its beats, ICRC and token are taken as if it were
// sent, but none of it is loaded for the link.
module cps_txb_out
  import cps_pkg::*;
  import cps_txb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     beat_valid_i,
    output logic     beat_room_o,
    input  tx_beat_t beat_i,
    input  logic     start_token_i,

    // The packet whose first beat is next, and its leaving
    input  logic head_kill_i,
    output logic head_start_o,
    output logic head_drop_o,

    input logic             crc_valid_i,
    input logic             crc_first_i,
    input logic             crc_last_i,
    input logic [DataW-1:0] crc_data_i,
    input logic [KeepW-1:0] crc_keep_i,
    input logic             crc_short_i,

    output logic             m_axis_tx_tvalid_o,
    input  logic             m_axis_tx_tready_i,
    output logic [DataW-1:0] m_axis_tx_tdata_o,
    output logic [KeepW-1:0] m_axis_tx_tkeep_o,
    output logic             m_axis_tx_tlast_o,

    output logic tx_packet_o
);

  localparam int unsigned IcrcBits = 8 * IcrcBytes;
  localparam int unsigned TokenW = $clog2(LinkFifoDepth + 1);

  // Beat FIFO
  logic                                   head_valid;
  logic                                   head_pop;
  tx_beat_t                               head;
  /* verilator lint_off UNUSEDSIGNAL */  // Levels, watched by the checker only
  logic     [$clog2(LinkFifoDepth+1)-1:0] beat_count;
  logic     [$clog2(LinkFifoDepth+1)-1:0] crc_count;
  logic                                   short_room;
  logic     [$clog2(Crc512Latency+3)-1:0] short_count;
  logic                                   crc_room;
  logic                                   short_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  cps_fifo #(
      .Width($bits(tx_beat_t)),
      .Depth(LinkFifoDepth)
  ) u_beat_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(beat_valid_i),
      .push_ready_o(beat_room_o),
      .push_data_i (beat_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (beat_count)
  );

  // ICRC engine and its results
  logic                crc_done;
  logic [IcrcBits-1:0] crc_value;
  logic                icrc_valid;
  logic                icrc_pop;
  logic [IcrcBits-1:0] icrc;
  logic                done_short;

  cps_crc32_512 u_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (crc_valid_i),
      .in_first_i (crc_first_i),
      .in_last_i  (crc_last_i),
      .in_data_i  (crc_data_i),
      .in_keep_i  (crc_keep_i),
      .out_valid_o(crc_done),
      .out_crc_o  (crc_value)
  );

  cps_fifo #(
      .Width(1),
      .Depth(Crc512Latency + 2)
  ) u_short_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(crc_valid_i & crc_last_i),
      .push_ready_o(short_room),
      .push_data_i (crc_short_i),
      .pop_valid_o (short_valid),
      .pop_ready_i (crc_done),
      .pop_data_o  (done_short),
      .count_o     (short_count)
  );

  cps_fifo #(
      .Width(IcrcBits),
      .Depth(LinkFifoDepth)
  ) u_icrc_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(crc_done),
      .push_ready_o(crc_room),
      .push_data_i (crc_value),
      .pop_valid_o (icrc_valid),
      .pop_ready_i (icrc_pop),
      .pop_data_o  (icrc),
      .count_o     (crc_count)
  );

  // Start tokens, one per packet, in packet order
  logic [TokenW-1:0] tokens_q;
  logic              token_in;
  logic              token_use;

  assign token_in = start_token_i | (crc_done & done_short);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else if (token_in != token_use) begin
      tokens_q <= token_in ? tokens_q + 1'b1 : tokens_q - 1'b1;
    end
  end

  // Output register
  logic                             out_valid_q;
  logic [                DataW-1:0] out_data_q;
  logic [                KeepW-1:0] out_keep_q;
  logic                             out_last_q;
  logic                             in_packet_q;
  logic                             drop_q;
  logic                             drop_beat;

  logic                             out_free;
  logic                             may_send;
  logic                             load;
  /* verilator lint_off UNUSEDSIGNAL */  // bottom bytes belong to the beat before
  logic [DataW+8*(IcrcBytes-1)-1:0] icrc_spread;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [                DataW-1:0] load_data;
  logic [                KeepW-1:0] load_keep;

  assign out_free = ~out_valid_q | m_axis_tx_tready_i;
  assign may_send = in_packet_q | (tokens_q != '0);
  assign load = out_free & head_valid & may_send & (~head.icrc_here | icrc_valid);
  assign head_pop = load;
  assign icrc_pop = load & head.last;
  assign token_use = load & ~in_packet_q;
  assign drop_beat = in_packet_q ? drop_q : head_kill_i;
  assign head_start_o = token_use;
  assign head_drop_o = token_use & head_kill_i;

  // ICRC byte k lands at beat byte icrc_pos - 3 + k; bytes before the beat
  // fall off the bottom
  assign icrc_spread = (DataW + 8 * (IcrcBytes - 1))'(icrc ^ {IcrcBits{head.poison}}) << (8 * head.icrc_pos);

  always_comb begin
    load_data = head.data;
    if (head.icrc_here) begin
      load_data = head.data | icrc_spread[DataW+8*(IcrcBytes-1)-1-:DataW];
    end
    for (int unsigned j = 0; j < KeepW; j++) begin
      load_keep[j] = !head.last || (BeatOffW + 1)'(j) < head.last_bytes;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      in_packet_q <= 1'b0;
      drop_q      <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= load & ~drop_beat;
      end
      if (load) begin
        in_packet_q <= ~head.last;
      end
      if (token_use) begin
        drop_q <= head_kill_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data_q <= load_data;
      out_keep_q <= load_keep;
      out_last_q <= head.last;
    end
  end

  assign m_axis_tx_tvalid_o = out_valid_q;
  assign m_axis_tx_tdata_o  = out_data_q;
  assign m_axis_tx_tkeep_o  = out_keep_q;
  assign m_axis_tx_tlast_o  = out_last_q;

  // Counted as each packet starts on the link
  logic tx_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_packet_q <= 1'b0;
    end else begin
      tx_packet_q <= token_use & ~head_kill_i;
    end
  end

  assign tx_packet_o = tx_packet_q;

endmodule
