// Replay cache of atomics. An atomic is entered as pending when it is
// accepted and marked done with its original value once its write is
// acknowledged. An entry is reused only when it is done, its own atomic ACK
// has left the window and its done slot is written in the resource ring, so
// a duplicate finds the original value in one place or the other.
module cps_rdr_replay
  import cps_pkg::*;
  import cps_rdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup by QPN and PSN
    input  logic [   QpnW-1:0] lookup_qpn_i,
    input  logic [   PsnW-1:0] lookup_psn_i,
    output logic               lookup_hit_o,
    output logic               lookup_done_o,
    output logic [AtomicW-1:0] lookup_orig_o,
    output logic [        4:0] lookup_code_o,
    output logic [   MsnW-1:0] lookup_msn_o,

    // Allocation
    output logic                  alloc_ready_o,
    output logic [ReplayIdxW-1:0] alloc_idx_o,
    input  logic                  alloc_valid_i,
    input  logic [      QpnW-1:0] alloc_qpn_i,
    input  logic [      PsnW-1:0] alloc_psn_i,
    input  logic [      MsnW-1:0] alloc_msn_i,

    // Execution result
    input  logic                  done_valid_i,
    input  logic [ReplayIdxW-1:0] done_idx_i,
    input  logic [   AtomicW-1:0] done_orig_i,
    input  logic [           4:0] done_code_i,
    output logic [      QpnW-1:0] done_qpn_o,

    // Window head
    input  logic [ReplayIdxW-1:0] rd_idx_i,
    output logic                  rd_done_o,
    output logic [   AtomicW-1:0] rd_orig_o,
    output logic [           4:0] rd_code_o,
    input  logic                  sent_valid_i,
    input  logic [ReplayIdxW-1:0] sent_idx_i,

    // Done slots acknowledged in the resource ring
    input logic [ReplayEntries-1:0] written_i
);

  logic [ReplayEntries-1:0] valid_q;
  logic [ReplayEntries-1:0] done_q;
  logic [ReplayEntries-1:0] sent_q;
  logic [QpnW-1:0] qpn_q[ReplayEntries];
  logic [PsnW-1:0] psn_q[ReplayEntries];
  logic [AtomicW-1:0] orig_q[ReplayEntries];
  logic [4:0] code_q[ReplayEntries];
  logic [MsnW-1:0] msn_q[ReplayEntries];

  // Lookup
  logic [ReplayEntries-1:0] hit;
  logic [ReplayIdxW-1:0] hit_idx;

  always_comb begin
    hit_idx = '0;
    for (int unsigned e = 0; e < ReplayEntries; e++) begin
      hit[e] = valid_q[e] && qpn_q[e] == lookup_qpn_i && psn_q[e] == lookup_psn_i;
      if (hit[e]) begin
        hit_idx = ReplayIdxW'(e);
      end
    end
  end

  assign lookup_hit_o  = |hit;
  assign lookup_done_o = done_q[hit_idx];
  assign lookup_orig_o = orig_q[hit_idx];
  assign lookup_code_o = code_q[hit_idx];
  assign lookup_msn_o  = msn_q[hit_idx];

  // Victim: a free entry, or a done entry whose ACK has left
  logic [ReplayEntries-1:0] reusable;
  logic [ReplayEntries-1:0] victim_gnt;
  logic alloc_fire;

  assign reusable = ~valid_q | (done_q & sent_q & written_i);
  assign alloc_ready_o = |reusable;
  assign alloc_fire = alloc_valid_i && alloc_ready_o;

  cps_rr_arb #(
      .N(ReplayEntries)
  ) u_victim (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (reusable),
      .gnt_o    (victim_gnt),
      .gnt_idx_o(alloc_idx_o),
      .advance_i(alloc_fire)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      done_q  <= '0;
      sent_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < ReplayEntries; e++) begin
        if (alloc_fire && victim_gnt[e]) begin
          valid_q[e] <= 1'b1;
          done_q[e]  <= 1'b0;
          sent_q[e]  <= 1'b0;
        end else begin
          if (done_valid_i && done_idx_i == ReplayIdxW'(e)) begin
            done_q[e] <= 1'b1;
          end
          if (sent_valid_i && sent_idx_i == ReplayIdxW'(e)) begin
            sent_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  // Entry data is read only while valid_q is set
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ReplayEntries; e++) begin
      if (alloc_fire && victim_gnt[e]) begin
        qpn_q[e] <= alloc_qpn_i;
        psn_q[e] <= alloc_psn_i;
        msn_q[e] <= alloc_msn_i;
      end
      if (done_valid_i && done_idx_i == ReplayIdxW'(e)) begin
        orig_q[e] <= done_orig_i;
        code_q[e] <= done_code_i;
      end
    end
  end

  assign done_qpn_o = qpn_q[done_idx_i];
  assign rd_done_o  = done_q[rd_idx_i];
  assign rd_orig_o  = orig_q[rd_idx_i];
  assign rd_code_o  = code_q[rd_idx_i];

endmodule
