// Receive ICRC check. The variant fields of the first beat are set to ones,
// and every beat waits in a one-beat hold until the next one shows where the
// ICRC starts, so the engine sees exactly the bytes ahead of the ICRC. One
// verdict per packet leaves in packet order.
module cps_rxp_icrc
  import cps_pkg::*;
  import cps_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             beat_valid_i,
    input logic             beat_first_i,
    input logic             beat_last_i,
    input logic [DataW-1:0] beat_data_i,
    input logic [KeepW-1:0] beat_keep_i,

    output logic verdict_valid_o,
    input  logic verdict_ready_i,
    output logic verdict_ok_o
);

  localparam int unsigned IcrcBits = 8 * IcrcBytes;
  localparam int unsigned ExpectDepth = InflightMax;

  // Variant fields set to ones: VL, and either the BTH reserved byte after
  // the LRH or the GRH's TClass, FlowLabel and HopLmt and the later BTH byte
  logic [DataW-1:0] local_mask;
  logic [DataW-1:0] global_mask;
  logic [DataW-1:0] masked_data;

  always_comb begin
    local_mask = '0;
    local_mask[7:4] = 4'hf;
    local_mask[8*12+:8] = 8'hff;
    global_mask = '0;
    global_mask[7:4] = 4'hf;
    global_mask[8*8+:4] = 4'hf;
    global_mask[8*9+:24] = 24'hff_ffff;
    global_mask[8*15+:8] = 8'hff;
    global_mask[8*52+:8] = 8'hff;
  end

  always_comb begin
    masked_data = beat_data_i;
    if (beat_first_i) begin
      masked_data = beat_data_i | ((beat_data_i[9:8] == LnhIbaGlobal) ? global_mask : local_mask);
    end
  end

  // One-beat hold
  logic              hold_valid_q;
  logic              hold_first_q;
  logic              hold_last_q;
  logic [ DataW-1:0] hold_data_q;
  logic [ KeepW-1:0] hold_keep_q;

  logic [BeatOffW:0] beat_bytes;
  logic              short_tail;
  logic              feed_valid;
  logic              feed_last;
  logic [ KeepW-1:0] feed_keep;
  logic              hold_load;

  assign beat_bytes = keep_bytes(beat_keep_i);
  // A last beat of four bytes or fewer holds only ICRC bytes, so the beat
  // before it ends the CRC
  assign short_tail = beat_valid_i & beat_last_i & ~beat_first_i & (beat_bytes <= (BeatOffW + 1)'(IcrcBytes));

  always_comb begin
    feed_valid = 1'b0;
    feed_last  = 1'b0;
    feed_keep  = '1;
    if (hold_valid_q && hold_last_q) begin
      feed_valid = 1'b1;
      feed_last  = 1'b1;
      // A packet of one short beat is bad anyway; feed it one byte
      feed_keep  = hold_keep_q[IcrcBytes] ? (hold_keep_q >> IcrcBytes) : KeepW'(1);
    end else if (hold_valid_q && beat_valid_i) begin
      feed_valid = 1'b1;
      if (short_tail) begin
        feed_last = 1'b1;
        feed_keep = {beat_keep_i[IcrcBytes-1:0], {(KeepW - IcrcBytes) {1'b1}}};
      end
    end
  end

  assign hold_load = beat_valid_i & ~short_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (hold_load) begin
      hold_valid_q <= 1'b1;
    end else if (feed_valid) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_first_q <= beat_first_i;
      hold_last_q  <= beat_last_i;
      hold_data_q  <= masked_data;
      hold_keep_q  <= beat_keep_i;
    end
  end

  // CRC engine
  logic                crc_valid;
  logic [IcrcBits-1:0] crc_value;

  cps_crc32_512 u_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (feed_valid),
      .in_first_i (hold_first_q),
      .in_last_i  (feed_last),
      .in_data_i  (hold_data_q),
      .in_keep_i  (feed_keep),
      .out_valid_o(crc_valid),
      .out_crc_o  (crc_value)
  );

  // Received ICRC: the four bytes ahead of the end, over the previous beat's
  // top bytes when the last beat is short
  logic [DataW+IcrcBits-1:0] tail_window;
  logic [      IcrcBits-1:0] received_icrc;

  assign tail_window = {beat_data_i, hold_data_q[DataW-1-:IcrcBits]};
  // A full beat's last four bytes are taken apart, so the window index has
  // six bits and every value of it stays inside the window
  assign received_icrc = beat_bytes[BeatOffW] ? beat_data_i[DataW-1-:IcrcBits] :
      tail_window[8*beat_bytes[BeatOffW-1:0]+:IcrcBits];

  /* verilator lint_off UNUSEDSIGNAL */  // levels for the checker only
  logic expect_room;
  logic [$clog2(ExpectDepth+1)-1:0] expect_count;
  logic verdict_room;
  logic [$clog2(InflightMax+1)-1:0] verdict_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic expect_valid;
  logic [IcrcBits-1:0] expect_icrc;

  cps_fifo #(
      .Width(IcrcBits),
      .Depth(ExpectDepth)
  ) u_expect_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(beat_valid_i & beat_last_i),
      .push_ready_o(expect_room),
      .push_data_i (received_icrc),
      .pop_valid_o (expect_valid),
      .pop_ready_i (crc_valid),
      .pop_data_o  (expect_icrc),
      .count_o     (expect_count)
  );

  // Verdicts
  cps_fifo #(
      .Width(1),
      .Depth(InflightMax)
  ) u_verdict_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(crc_valid),
      .push_ready_o(verdict_room),
      .push_data_i (expect_valid && crc_value == expect_icrc),
      .pop_valid_o (verdict_valid_o),
      .pop_ready_i (verdict_ready_i),
      .pop_data_o  (verdict_ok_o),
      .count_o     (verdict_count)
  );

endmodule
