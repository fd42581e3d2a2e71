// Host read and key check ports of the read responder, shared by its parts
module cps_rdr_arb
  import cps_pkg::*;
  import cps_rdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host reads: atomics, ring lookups and slot read-backs
    input  logic        atomic_rd_valid_i,
    output logic        atomic_rd_ready_o,
    input  dma_rd_req_t atomic_rd_req_i,
    input  logic        lookup_rd_valid_i,
    output logic        lookup_rd_ready_o,
    input  dma_rd_req_t lookup_rd_req_i,
    input  logic        refill_rd_valid_i,
    output logic        refill_rd_ready_o,
    input  dma_rd_req_t refill_rd_req_i,
    input  logic        spill_rd_valid_i,
    output logic        spill_rd_ready_o,
    input  dma_rd_req_t spill_rd_req_i,
    output logic        rdr_dma_rd_req_valid_o,
    input  logic        rdr_dma_rd_req_ready_i,
    output dma_rd_req_t rdr_dma_rd_req_o,

    // Key checks: atomics and response packets
    input  logic     atomic_mtt_valid_i,
    output logic     atomic_mtt_ready_o,
    input  mtt_req_t atomic_mtt_req_i,
    input  logic     pkt_mtt_valid_i,
    output logic     pkt_mtt_ready_o,
    input  mtt_req_t pkt_mtt_req_i,
    output logic     rdr_mtt_req_valid_o,
    input  logic     rdr_mtt_req_ready_i,
    output mtt_req_t rdr_mtt_req_o,

    // Key check answers, routed back in request order
    input  logic mtt_rsp_valid_i,
    output logic mtt_rsp_ready_o,
    output logic atomic_rsp_valid_o,
    input  logic atomic_rsp_ready_i,
    output logic pkt_rsp_valid_o,
    input  logic pkt_rsp_ready_i
);

  localparam int unsigned MttInFlight = 8;

  // Host reads: atomics, then ring lookups, then slot reads, then deferred
  // request ring reads. An offer that was not taken keeps the port.
  typedef enum logic [2:0] {
    RdNone   = 3'd0,
    RdAtomic = 3'd1,
    RdLookup = 3'd2,
    RdRefill = 3'd3,
    RdSpill  = 3'd4
  } rd_source_e;

  rd_source_e rd_hold_q;
  rd_source_e rd_pick;

  always_comb begin
    if (rd_hold_q != RdNone) begin
      rd_pick = rd_hold_q;
    end else if (atomic_rd_valid_i) begin
      rd_pick = RdAtomic;
    end else if (lookup_rd_valid_i) begin
      rd_pick = RdLookup;
    end else if (refill_rd_valid_i) begin
      rd_pick = RdRefill;
    end else if (spill_rd_valid_i) begin
      rd_pick = RdSpill;
    end else begin
      rd_pick = RdNone;
    end
  end

  always_comb begin
    unique case (rd_pick)
      RdAtomic: rdr_dma_rd_req_o = atomic_rd_req_i;
      RdLookup: rdr_dma_rd_req_o = lookup_rd_req_i;
      RdSpill:  rdr_dma_rd_req_o = spill_rd_req_i;
      default:  rdr_dma_rd_req_o = refill_rd_req_i;
    endcase
  end

  assign rdr_dma_rd_req_valid_o = rd_pick != RdNone;
  assign atomic_rd_ready_o = rdr_dma_rd_req_ready_i && rd_pick == RdAtomic;
  assign lookup_rd_ready_o = rdr_dma_rd_req_ready_i && rd_pick == RdLookup;
  assign refill_rd_ready_o = rdr_dma_rd_req_ready_i && rd_pick == RdRefill;
  assign spill_rd_ready_o = rdr_dma_rd_req_ready_i && rd_pick == RdSpill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hold_q <= RdNone;
    end else begin
      rd_hold_q <= rdr_dma_rd_req_ready_i ? RdNone : rd_pick;
    end
  end

  // Key checks: atomics first. A packet's request that is already offered
  // keeps the port until taken.
  logic src_push_ready;
  logic atomic_wins;
  logic pkt_hold_q;
  logic src_valid;
  logic src_atomic;
  logic mtt_fire;

  assign atomic_wins = atomic_mtt_valid_i && !pkt_hold_q;
  assign rdr_mtt_req_valid_o = src_push_ready && (atomic_wins || pkt_mtt_valid_i);
  assign rdr_mtt_req_o = atomic_wins ? atomic_mtt_req_i : pkt_mtt_req_i;
  assign mtt_fire = rdr_mtt_req_valid_o && rdr_mtt_req_ready_i;
  assign atomic_mtt_ready_o = src_push_ready && rdr_mtt_req_ready_i && !pkt_hold_q;
  assign pkt_mtt_ready_o = src_push_ready && rdr_mtt_req_ready_i && !atomic_wins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_hold_q <= 1'b0;
    end else begin
      pkt_hold_q <= rdr_mtt_req_valid_o && !rdr_mtt_req_ready_i && !atomic_wins;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width(1),
      .Depth(MttInFlight)
  ) u_mtt_src (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(mtt_fire),
      .push_ready_o(src_push_ready),
      .push_data_i (atomic_wins),
      .pop_valid_o (src_valid),
      .pop_ready_i (mtt_rsp_valid_i && mtt_rsp_ready_o),
      .pop_data_o  (src_atomic),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign atomic_rsp_valid_o = mtt_rsp_valid_i && src_valid && src_atomic;
  assign pkt_rsp_valid_o = mtt_rsp_valid_i && src_valid && !src_atomic;
  assign mtt_rsp_ready_o = src_valid && (src_atomic ? atomic_rsp_ready_i : pkt_rsp_ready_i);

endmodule
