// Link front end of the receive parser. A packet starts only when the ring
// has room for the longest legal packet, a packet slot is free and fewer
// than InflightMax packets wait for dispatch, so tready only drops between
// packets. Beats are registered once, then written to the ring, passed to the
// ICRC stage and to the header capture.
module cps_rxp_in
  import cps_pkg::*;
  import cps_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Link
    input  logic             s_axis_rx_tvalid_i,
    output logic             s_axis_rx_tready_o,
    input  logic [DataW-1:0] s_axis_rx_tdata_i,
    input  logic [KeepW-1:0] s_axis_rx_tkeep_i,
    input  logic             s_axis_rx_tlast_i,
    input  logic             s_axis_rx_tuser_i,

    // Space returned by the ring and by dispatch
    input logic                reclaim_valid_i,
    input logic [RxBufAddrW:0] reclaim_words_i,
    input logic                done_valid_i,

    // Ring write and packet end
    output logic                  ring_wr_en_o,
    output logic [RxBufAddrW-1:0] ring_wr_addr_o,
    output logic [     DataW-1:0] ring_wr_data_o,
    output logic                  slot_end_valid_o,
    output logic [ RxPktIdxW-1:0] slot_end_pkt_o,
    output logic [RxBufAddrW-1:0] slot_end_word_o,

    // Registered beat, for the ICRC stage
    output logic             beat_valid_o,
    output logic             beat_first_o,
    output logic             beat_last_o,
    output logic [DataW-1:0] beat_data_o,
    output logic [KeepW-1:0] beat_keep_o,

    // Packet end, for the header parser
    output logic     pkt_end_valid_o,
    output rxp_end_t pkt_end_o
);

  localparam logic [RxBufAddrW:0] RoomWords = (RxBufAddrW + 1)'(RxBufWords - MaxPktBeats);
  localparam logic [RxPktIdxW:0] SlotCount = (RxPktIdxW + 1)'(RxPktSlots);
  localparam logic [InflightW-1:0] InflightLimit = InflightW'(InflightMax);
  localparam logic [BeatIdxW-1:0] BeatCap = BeatIdxW'(MaxPktBeats);

  // Handshake and admission
  logic                  ready_q;
  logic                  in_packet_q;
  logic [  BeatIdxW-1:0] beat_idx_q;
  logic [RxBufAddrW-1:0] wr_word_q;
  logic [ RxPktIdxW-1:0] alloc_pkt_q;
  logic [  RxBufAddrW:0] used_words_q;
  logic [   RxPktIdxW:0] used_slots_q;
  logic [ InflightW-1:0] inflight_q;

  logic                  link_fire;
  logic                  first_fire;
  logic                  word_fire;
  logic                  in_packet_next;
  logic [  RxBufAddrW:0] used_words_next;
  logic [   RxPktIdxW:0] used_slots_next;
  logic [ InflightW-1:0] inflight_next;

  assign s_axis_rx_tready_o = ready_q;

  assign link_fire = s_axis_rx_tvalid_i & ready_q;
  assign first_fire = link_fire & ~in_packet_q;
  assign word_fire = link_fire & (in_packet_q ? (beat_idx_q < BeatCap) : 1'b1);

  assign in_packet_next = link_fire ? ~s_axis_rx_tlast_i : in_packet_q;
  assign used_words_next = used_words_q + (RxBufAddrW + 1)'(word_fire)
      - (reclaim_valid_i ? reclaim_words_i : '0);
  assign used_slots_next = used_slots_q + (RxPktIdxW + 1)'(first_fire)
      - (RxPktIdxW + 1)'(reclaim_valid_i);
  assign inflight_next = inflight_q + InflightW'(first_fire) - InflightW'(done_valid_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      in_packet_q  <= 1'b0;
      beat_idx_q   <= '0;
      wr_word_q    <= '0;
      alloc_pkt_q  <= '0;
      used_words_q <= '0;
      used_slots_q <= '0;
      inflight_q   <= '0;
    end else begin
      ready_q <= in_packet_next | ((used_words_next <= RoomWords)
          & (used_slots_next < SlotCount) & (inflight_next < InflightLimit));
      in_packet_q <= in_packet_next;
      used_words_q <= used_words_next;
      used_slots_q <= used_slots_next;
      inflight_q <= inflight_next;
      if (link_fire) begin
        beat_idx_q <= s_axis_rx_tlast_i ? '0 : (first_fire ? BeatIdxW'(1)
            : (beat_idx_q == '1 ? beat_idx_q : beat_idx_q + 1'b1));
      end
      if (word_fire) begin
        wr_word_q <= wr_word_q + 1'b1;
      end
      if (first_fire) begin
        alloc_pkt_q <= alloc_pkt_q + 1'b1;
      end
    end
  end

  // Registered beat
  logic                  valid_q1;
  logic                  first_q1;
  logic                  last_q1;
  logic                  user_q1;
  logic                  write_q1;
  logic [  BeatIdxW-1:0] idx_q1;
  logic [RxBufAddrW-1:0] word_q1;
  logic [ RxPktIdxW-1:0] pkt_q1;
  logic [     DataW-1:0] data_q1;
  logic [     KeepW-1:0] keep_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= link_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (link_fire) begin
      first_q1 <= ~in_packet_q;
      last_q1  <= s_axis_rx_tlast_i;
      user_q1  <= s_axis_rx_tuser_i;
      write_q1 <= word_fire;
      idx_q1   <= in_packet_q ? beat_idx_q : '0;
      word_q1  <= wr_word_q;
      pkt_q1   <= first_fire ? alloc_pkt_q : pkt_q1;
      data_q1  <= s_axis_rx_tdata_i;
      keep_q1  <= s_axis_rx_tkeep_i;
    end
  end

  assign ring_wr_en_o   = valid_q1 & write_q1;
  assign ring_wr_addr_o = word_q1;
  assign ring_wr_data_o = data_q1;

  assign beat_valid_o   = valid_q1;
  assign beat_first_o   = first_q1;
  assign beat_last_o    = last_q1;
  assign beat_data_o    = data_q1;
  assign beat_keep_o    = keep_q1;

  // Per-packet state
  logic [   RxBufAddrW-1:0] start_word_q;
  logic                     malformed_q;
  logic [        DataW-1:0] hdr_first_q;
  logic [RawHdrW-DataW-1:0] hdr_second_q;

  logic                     malformed_beat;
  logic [       BeatOffW:0] last_bytes;

  assign malformed_beat = ~last_q1 & ~(&keep_q1);
  assign last_bytes = keep_bytes(keep_q1);

  always_ff @(posedge clk) begin
    if (valid_q1 && first_q1) begin
      start_word_q <= word_q1;
      hdr_first_q  <= data_q1;
    end
    if (valid_q1 && idx_q1 == BeatIdxW'(1)) begin
      hdr_second_q <= data_q1[RawHdrW-DataW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      malformed_q <= 1'b0;
    end else if (valid_q1) begin
      malformed_q <= last_q1 ? 1'b0 : ((first_q1 ? 1'b0 : malformed_q) | malformed_beat);
    end
  end

  // Packet end record
  logic     end_valid_q2;
  rxp_end_t end_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q2 <= 1'b0;
    end else begin
      end_valid_q2 <= valid_q1 & last_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1 && last_q1) begin
      end_q2.pkt <= pkt_q1;
      end_q2.start_word <= first_q1 ? word_q1 : start_word_q;
      end_q2.real_len <= {idx_q1, {BeatOffW{1'b0}}} + RealLenW'(last_bytes);
      end_q2.malformed <= ~first_q1 & malformed_q;
      end_q2.too_long <= ~write_q1;
      end_q2.link_bad <= user_q1;
      end_q2.raw[DataW-1:0] <= first_q1 ? data_q1 : hdr_first_q;
      end_q2.raw[RawHdrW-1:DataW] <= first_q1 ? '0
          : (idx_q1 == BeatIdxW'(1) ? data_q1[RawHdrW-DataW-1:0] : hdr_second_q);
    end
  end

  assign pkt_end_valid_o  = end_valid_q2;
  assign pkt_end_o        = end_q2;

  assign slot_end_valid_o = valid_q1 & last_q1;
  assign slot_end_pkt_o   = pkt_q1;
  assign slot_end_word_o  = word_q1 + RxBufAddrW'(write_q1);

endmodule
