// Read order gate for the read responder.
// A READ response's payload read and an atomic's read must see every placement
// write that the DMA took before them. When a request first shows up we note
// the plain write ring's tail, and we pass it on to the front end once the
// data head has reached that mark, that is once every earlier data write has
// its B response.
module cps_dma_rd_order
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
#(
    parameter int unsigned Lanes = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic [Lanes-1:0] in_valid_i,
    output logic [Lanes-1:0] in_ready_o,
    output logic [Lanes-1:0] out_valid_o,
    input  logic [Lanes-1:0] out_ready_i,

    input logic [WrSeqW-1:0] track_seq_i,
    input logic [WrSeqW-1:0] data_head_i
);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic              wait_q;
    logic              open_q;
    logic [WrSeqW-1:0] mark_q;
    logic [WrSeqW-1:0] ahead;
    logic              reached;

    // The head never runs more than a ring past a waiting mark, and the
    // mark is checked every cycle, so the distance below never wraps
    assign ahead   = mark_q - data_head_i;
    assign reached = (ahead == '0) || (ahead > WrSeqW'(WrEntries));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= 1'b0;
        open_q <= 1'b0;
      end else if (open_q) begin
        open_q <= !out_ready_i[lane];
      end else if (wait_q) begin
        wait_q <= !reached;
        open_q <= reached;
      end else begin
        wait_q <= in_valid_i[lane];
      end
    end

    always_ff @(posedge clk) begin
      if (!wait_q && !open_q && in_valid_i[lane]) begin
        mark_q <= track_seq_i;
      end
    end

    assign out_valid_o[lane] = in_valid_i[lane] && open_q;
    assign in_ready_o[lane]  = out_ready_i[lane] && open_q;
  end

endmodule
