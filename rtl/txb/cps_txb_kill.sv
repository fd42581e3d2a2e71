// Packets that the builder has taken and not yet started on the link, oldest
// first, each with its owner and a kill flag. A packet joins as the header
// stage takes its job and leaves as its first beat is loaded for the link.
// An epoch or retire note that hits a request in between sets its flag, and
// the link stage drops the packet when its first beat comes up. Responses
// are listed only to keep the order and are never flagged.
module cps_txb_kill
  import cps_pkg::*;
  import cps_txb_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk,
    input logic rst_n,

    // The slot is written with every job taken, and kept only for a live one
    input  logic       take_i,
    input  logic       keep_i,
    input  txb_owner_t owner_i,
    output logic       room_o,

    input logic            [1:0] note_valid_i,
    input epoch_note_t     [1:0] note_i,
    input logic                  retire_valid_i,
    input sq_retire_note_t       retire_note_i,

    output logic oldest_kill_o,
    input  logic pop_i
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  txb_owner_t [ Depth-1:0] owner_q;
  logic       [ Depth-1:0] kill_q;
  logic       [ Depth-1:0] hit;
  logic       [  PtrW-1:0] wr_ptr_q;
  logic       [  PtrW-1:0] rd_ptr_q;
  logic       [CountW-1:0] count_q;
  logic                    push;

  assign push   = take_i & keep_i;
  assign room_o = (count_q != CountW'(Depth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastSlot) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= (rd_ptr_q == LastSlot) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push != pop_i) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // A note in the cycle of the take has already made the job stale, so a
  // kept packet starts with its flag clear. Flags of free slots are
  // don't-care.
  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    logic write_here;

    assign write_here = take_i && wr_ptr_q == PtrW'(slot);
    assign hit[slot] = owner_hits(
        note_valid_i, note_i, retire_valid_i, retire_note_i, owner_q[slot]
    );

    always_ff @(posedge clk) begin
      if (write_here) begin
        owner_q[slot] <= owner_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kill_q[slot] <= 1'b0;
      end else if (write_here) begin
        kill_q[slot] <= 1'b0;
      end else if (hit[slot]) begin
        kill_q[slot] <= 1'b1;
      end
    end
  end

  // A note in the cycle of the first beat still counts
  assign oldest_kill_o = kill_q[rd_ptr_q] | hit[rd_ptr_q];

endmodule
