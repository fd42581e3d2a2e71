// Checker for the placement queue and its atomic hold
module cps_rsp_hold_chk
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           done_valid_i,
    input logic       [     HoldIdxW-1:0]                 done_bucket,
    input logic       [(1<<HoldIdxW)-1:0][HoldCountW-1:0] opened_q,
    input logic       [(1<<HoldIdxW)-1:0][HoldCountW-1:0] done_q,
    input place_job_t [        Depth-1:0]                 job_q,
    input logic       [        Depth-1:0]                 valid_q,
    input logic       [        Depth-1:0][     Depth-1:0] older_q,
    input logic       [        Depth-1:0]                 pick,
    input logic                                           pop_fire,
    input logic                                           push_valid_i,
    input logic                                           push_ready_o
);

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // The picked job, what is ahead of it, and its QP's older jobs, found
  // again from the QPNs
  logic                  picked_wait;
  logic [  HoldIdxW-1:0] picked_idx;
  logic [HoldCountW-1:0] picked_target;
  logic                  passes;
  logic                  own_qp_ahead;

  always_comb begin
    picked_wait = 1'b0;
    picked_idx = '0;
    picked_target = '0;
    passes = 1'b0;
    own_qp_ahead = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      if (pick[e]) begin
        picked_wait   = job_q[e].atomic_wait;
        picked_idx    = job_q[e].atomic_idx;
        picked_target = job_q[e].atomic_target;
        for (int f = 0; f < Depth; f++) begin
          if (valid_q[f] && older_q[e][f]) begin
            passes = 1'b1;
            own_qp_ahead = own_qp_ahead || job_q[f].err.qpn == job_q[e].err.qpn;
          end
        end
      end
    end
  end

  // An atomic is done only after it was opened in its bucket
  done_after_open :
  assert property (done_valid_i |-> opened_q[done_bucket] != done_q[done_bucket]);

  // One job at a time, never ahead of an older job of its QP, and a held job
  // only with its bucket's done count at the target
  one_pick :
  assert property ($onehot0(pick));
  pick_is_queued :
  assert property ((pick & ~valid_q) == '0);
  qp_order_kept :
  assert property (pop_fire |-> !own_qp_ahead);
  hold_kept :
  assert property (pop_fire && picked_wait |-> done_q[picked_idx] == picked_target);
  push_only_with_room :
  assert property (push_valid_i && push_ready_o |-> valid_q != '1);

  cover property (pop_fire && passes);
  cover property (pop_fire && picked_wait);
  cover property (push_valid_i && !push_ready_o);

endmodule

bind cps_rsp_hold cps_rsp_hold_chk #(
    .Depth(Depth)
) u_rsp_hold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .done_valid_i(done_valid_i),
    .done_bucket (done_bucket),
    .opened_q    (opened_q),
    .done_q      (done_q),
    .job_q       (job_q),
    .valid_q     (valid_q),
    .older_q     (older_q),
    .pick        (pick),
    .pop_fire    (pop_valid_o && pop_ready_i),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o)
);
