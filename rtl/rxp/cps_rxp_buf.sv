// Receive ring. Packets take consecutive words and packet slots in arrival
// order. Consumers free slots in any order, and the oldest slot returns its
// words once it is freed, one slot per cycle. The two read ports share the
// RAM's read port round robin, with data two cycles after acceptance.
module cps_rxp_buf
  import cps_pkg::*;
  import cps_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Writes and packet ends from the front end
    input logic                  ring_wr_en_i,
    input logic [RxBufAddrW-1:0] ring_wr_addr_i,
    input logic [     DataW-1:0] ring_wr_data_i,
    input logic                  slot_end_valid_i,
    input logic [ RxPktIdxW-1:0] slot_end_pkt_i,
    input logic [RxBufAddrW-1:0] slot_end_word_i,

    // Frees
    input logic                 rsp_rxp_free_valid_i,
    input logic [RxPktIdxW-1:0] rsp_rxp_free_pkt_i,
    input logic                 rqc_rxp_free_valid_i,
    input logic [RxPktIdxW-1:0] rqc_rxp_free_pkt_i,
    input logic                 drop_free_valid_i,
    input logic [RxPktIdxW-1:0] drop_free_pkt_i,

    output logic                reclaim_valid_o,
    output logic [RxBufAddrW:0] reclaim_words_o,

    // Reads
    input  logic                      rsp_rxp_rd_valid_i,
    output logic                      rsp_rxp_rd_ready_o,
    input  rxbuf_rd_req_t             rsp_rxp_rd_i,
    output logic          [DataW-1:0] rxp_rsp_rd_data_o,
    input  logic                      rqc_rxp_rd_valid_i,
    output logic                      rqc_rxp_rd_ready_o,
    input  rxbuf_rd_req_t             rqc_rxp_rd_i,
    output logic          [DataW-1:0] rxp_rqc_rd_data_o
);

  // Slot table
  logic [RxPktSlots-1:0][RxBufAddrW-1:0] slot_end_q;
  logic [RxPktSlots-1:0]                 slot_freed_q;
  logic [ RxPktIdxW-1:0]                 head_q;
  logic [   RxPktIdxW:0]                 live_q;
  logic [RxBufAddrW-1:0]                 free_word_q;
  logic                                  reclaim;

  assign reclaim = (live_q != '0) & slot_freed_q[head_q];

  for (genvar slot = 0; slot < RxPktSlots; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (slot_end_valid_i && slot_end_pkt_i == RxPktIdxW'(slot)) begin
        slot_end_q[slot] <= slot_end_word_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_freed_q[slot] <= 1'b0;
      end else if ((rsp_rxp_free_valid_i && rsp_rxp_free_pkt_i == RxPktIdxW'(slot))
          || (rqc_rxp_free_valid_i && rqc_rxp_free_pkt_i == RxPktIdxW'(slot))
          || (drop_free_valid_i && drop_free_pkt_i == RxPktIdxW'(slot))) begin
        slot_freed_q[slot] <= 1'b1;
      end else if (reclaim && head_q == RxPktIdxW'(slot)) begin
        slot_freed_q[slot] <= 1'b0;
      end
    end
  end

  // A slot counts as live from its end to its reclaim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= '0;
      live_q      <= '0;
      free_word_q <= '0;
    end else begin
      live_q <= live_q + (RxPktIdxW + 1)'(slot_end_valid_i) - (RxPktIdxW + 1)'(reclaim);
      if (reclaim) begin
        head_q      <= head_q + 1'b1;
        free_word_q <= slot_end_q[head_q];
      end
    end
  end

  logic                reclaim_q;
  logic [RxBufAddrW:0] reclaim_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_q <= 1'b0;
    end else begin
      reclaim_q <= reclaim;
    end
  end

  // A packet never fills the whole ring, so a zero distance means no words
  always_ff @(posedge clk) begin
    if (reclaim) begin
      reclaim_words_q <= {1'b0, slot_end_q[head_q] - free_word_q};
    end
  end

  assign reclaim_valid_o = reclaim_q;
  assign reclaim_words_o = reclaim_words_q;

  // Read arbitration
  logic [           1:0] rd_request;
  logic [           1:0] rd_grant;
  logic                  rd_grant_idx;
  logic                  rd_en;
  logic [RxBufAddrW-1:0] rd_addr;
  logic                  alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign rd_request = {rqc_rxp_rd_valid_i, rsp_rxp_rd_valid_i} & {2{alive_q}};

  cps_rr_arb #(
      .N(2)
  ) u_rd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (rd_request),
      .gnt_o    (rd_grant),
      .gnt_idx_o(rd_grant_idx),
      .advance_i(1'b1)
  );

  assign rsp_rxp_rd_ready_o = rd_grant[0];
  assign rqc_rxp_rd_ready_o = rd_grant[1];
  assign rd_en = |rd_grant;
  assign rd_addr = rd_grant_idx ? rqc_rxp_rd_i.word : rsp_rxp_rd_i.word;

  // Ring RAM and the output register
  logic [DataW-1:0] ram_rd_data;
  logic             rd_en_q;
  logic [DataW-1:0] rd_data_q;

  cps_ram_1r1w #(
      .Depth(RxBufWords),
      .Width(DataW)
  ) u_ring (
      .clk      (clk),
      .wr_en_i  (ring_wr_en_i),
      .wr_addr_i(ring_wr_addr_i),
      .wr_data_i(ring_wr_data_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(ram_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q <= 1'b0;
    end else begin
      rd_en_q <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en_q) begin
      rd_data_q <= ram_rd_data;
    end
  end

  if (RxBufRdLatency != 2) begin : g_latency_check
    $error("the ring read path has two register stages");
  end

  assign rxp_rsp_rd_data_o = rd_data_q;
  assign rxp_rqc_rd_data_o = rd_data_q;

endmodule
