// Checker for cps_fifo: handshakes, count and order
module cps_fifo_chk #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push_valid_i,
    input logic              push_ready_o,
    input logic [ Width-1:0] push_data_i,
    input logic              pop_valid_o,
    input logic              pop_ready_i,
    input logic [ Width-1:0] pop_data_o,
    input logic [CountW-1:0] count_o,
    input logic [  PtrW-1:0] wr_ptr,
    input logic [  PtrW-1:0] rd_ptr
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions sample the reset synchronously, the design uses it asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid_i & push_ready_o;
  assign pop_fire  = pop_valid_o & pop_ready_i;

  // Reset, sampled at every edge while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !push_ready_o);

  valid_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !pop_valid_o);
  /* verilator lint_on SYNCASYNCNET */


  // Pointers stay on the slots, so the read mux never selects its zero padding
  pointers_in_range :
  assert property (int'(wr_ptr) < Depth && int'(rd_ptr) < Depth);

  // Count
  count_in_range :
  assert property (32'(count_o) <= Depth);

  count_tracks_fires :
  assert property (##1 count_o == $past(
      count_o
  ) + CountW'($past(
      push_fire
  )) - CountW'($past(
      pop_fire
  )));

  valid_matches_count :
  assert property (pop_valid_o == (count_o != '0));

  no_ready_when_full :
  assert property (count_o == CountW'(Depth) |-> !push_ready_o);

  // Output held while stalled
  pop_data_stable :
  assert property (pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o));

  // Order, against a reference queue
  logic [Width-1:0] expect_queue[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_queue.delete();
    end else begin
      if (pop_fire) begin
        pop_in_order : assert (expect_queue.size() > 0 && pop_data_o == expect_queue[0]);
        if (expect_queue.size() > 0) begin
          void'(expect_queue.pop_front());
        end
      end
      if (push_fire) begin
        expect_queue.push_back(push_data_i);
      end
    end
  end

endmodule

bind cps_fifo cps_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data_o),
    .count_o     (count_o),
    .wr_ptr      (wr_ptr_q),
    .rd_ptr      (rd_ptr_q)
);
