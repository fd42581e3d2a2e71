// ACK queue. A new ACK or NAK replaces the newest queued entry of its QP
// when that entry is an ACK, so coalescing keeps order; a queued NAK or RNR
// NAK is never replaced. With no entry to replace and no room, the new one
// is dropped and counted, because receive processing never waits on
// transmit.
module cps_txb_ackq
  import cps_pkg::*;
  import cps_txb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    push_valid_i,
    input tx_job_t push_job_i,

    input logic        [1:0] note_valid_i,
    input epoch_note_t [1:0] note_i,

    output logic     head_valid_o,
    output txb_job_t head_job_o,
    output logic     head_stale_o,
    input  logic     pop_i,

    output logic full_drop_o
);

  localparam int unsigned Depth = AckDepth;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  ack_entry_t [Depth-1:0] entry_q;
  logic [Depth-1:0] occupied_q;
  logic [Depth-1:0] newest_q;
  logic [Depth-1:0] stale_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  ack_entry_t push_entry;
  logic push_stale;
  logic pop_fire;
  logic [Depth-1:0] match;
  logic [PtrW-1:0] match_idx;
  logic replace;
  logic append;
  logic room;

  assign push_entry = job_to_ack(push_job_i);
  assign push_stale = note_hits(note_valid_i, note_i, push_job_i.qpn, push_job_i.epoch);

  assign head_valid_o = (count_q != '0);
  assign head_job_o = ack_to_job(entry_q[rd_ptr_q]);
  assign head_stale_o = stale_q[rd_ptr_q];
  assign pop_fire = pop_i & head_valid_o;

  // The newest live ACK of the QP, unless it is leaving this cycle
  always_comb begin
    match_idx = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      match[slot] = occupied_q[slot] && newest_q[slot] && !stale_q[slot]
          && entry_q[slot].qpn == push_job_i.qpn
          && entry_q[slot].aeth.syndrome[7:5] == AethAck
          && !(pop_fire && rd_ptr_q == PtrW'(slot));
      if (match[slot]) begin
        match_idx = PtrW'(slot);
      end
    end
  end

  assign room    = (count_q != CountW'(Depth)) | pop_fire;
  assign replace = push_valid_i & (|match) & ~push_stale;
  assign append  = push_valid_i & ~replace & room;
  assign full_drop_o = push_valid_i & ~replace & ~room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (append) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (append != pop_fire) begin
        count_q <= append ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    logic append_here;
    logic replace_here;
    logic note_here;

    assign append_here = append && wr_ptr_q == PtrW'(slot);
    assign replace_here = replace && match_idx == PtrW'(slot);
    assign note_here = note_hits(note_valid_i, note_i, entry_q[slot].qpn, entry_q[slot].epoch);

    always_ff @(posedge clk) begin
      if (append_here || replace_here) begin
        entry_q[slot] <= push_entry;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occupied_q[slot] <= 1'b0;
        newest_q[slot]   <= 1'b0;
        stale_q[slot]    <= 1'b0;
      end else begin
        if (append_here) begin
          occupied_q[slot] <= 1'b1;
        end else if (pop_fire && rd_ptr_q == PtrW'(slot)) begin
          occupied_q[slot] <= 1'b0;
        end

        // An appended entry becomes the newest of its QP
        if (append_here) begin
          newest_q[slot] <= 1'b1;
        end else if (append && entry_q[slot].qpn == push_job_i.qpn) begin
          newest_q[slot] <= 1'b0;
        end

        if (append_here) begin
          stale_q[slot] <= push_stale;
        end else if (note_here) begin
          stale_q[slot] <= 1'b1;
        end
      end
    end
  end

endmodule
