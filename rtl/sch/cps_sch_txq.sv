// Entry indices of the scheduler's jobs in one stage of the builder.
// Jobs pass each stage in order, and the builder reports each one that leaves
// it a cycle late. We keep the entry of every job that enters in a ring of the
// stage's depth and raise the entries that still have one there.
module cps_sch_txq #(
    parameter  int unsigned ActEntries = 64,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic               push_i,
    input logic [EntIdxW-1:0] push_idx_i,
    input logic               pop_i,

    output logic [   EntIdxW-1:0] head_idx_o,
    output logic [ActEntries-1:0] held_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  logic [Depth-1:0]              valid_q;
  logic [Depth-1:0][EntIdxW-1:0] idx_q;
  logic [ PtrW-1:0]              wr_ptr_q;
  logic [ PtrW-1:0]              rd_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= (wr_ptr_q == LastSlot) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= (rd_ptr_q == LastSlot) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  assign head_idx_o = idx_q[rd_ptr_q];

  // The report comes a cycle late, so a full queue's builder can take a job
  // in the cycle its head's report arrives. The push then lands on the slot
  // being popped and wins.
  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    logic write_here;

    assign write_here = push_i && wr_ptr_q == PtrW'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[slot] <= 1'b0;
      end else if (write_here) begin
        valid_q[slot] <= 1'b1;
      end else if (pop_i && rd_ptr_q == PtrW'(slot)) begin
        valid_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (write_here) begin
        idx_q[slot] <= push_idx_i;
      end
    end
  end

  always_comb begin
    held_o = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (valid_q[slot]) begin
        held_o[idx_q[slot]] = 1'b1;
      end
    end
  end

endmodule
