// AXI4-Stream checker for the link ports. NoGap adds the transmit rule that
// tvalid stays high from the first beat of a packet to its last.
module cps_axis_chk #(
    parameter int unsigned DataW = 512,
    parameter int unsigned KeepW = DataW / 8,
    parameter int unsigned UserW = 1,
    parameter bit          NoGap = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tvalid,
    input logic             tready,
    input logic [DataW-1:0] tdata,
    input logic [KeepW-1:0] tkeep,
    input logic             tlast,
    input logic [UserW-1:0] tuser
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions sample the reset synchronously, the design uses it asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Held while stalled
  beat_stable :
  assert property (tvalid && !tready |=> tvalid && $stable({tdata, tkeep, tlast, tuser}));

  // Keep contiguous from byte 0, full inside a packet
  keep_contiguous :
  assert property (tvalid |-> tkeep != '0 && ((tkeep + 1'b1) & tkeep) == '0);

  keep_full_before_last :
  assert property (tvalid && !tlast |-> &tkeep);

  if (NoGap) begin : g_no_gap
    logic in_packet_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_packet_q <= 1'b0;
      end else if (tvalid && tready) begin
        in_packet_q <= !tlast;
      end
    end

    no_gap_in_packet :
    assert property (in_packet_q |-> tvalid);
  end

endmodule
