// Checker for cps_shift_q
module cps_shift_q_chk #(
    parameter int unsigned Depth = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_i,
    input logic             pop_i,
    input logic [Depth-1:0] valid_o
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions sample the reset synchronously, the design uses it asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Valid slots are packed from slot 0
  valid_packed :
  assert property (((valid_o + Depth'(1)) & valid_o) == '0);

  no_pop_when_empty :
  assert property (pop_i |-> valid_o[0]);

  no_push_when_full :
  assert property (push_i && valid_o[Depth-1] |-> pop_i);

endmodule

bind cps_shift_q cps_shift_q_chk #(
    .Depth(Depth)
) u_shift_q_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .push_i (push_i),
    .pop_i  (pop_i),
    .valid_o(valid_o)
);
