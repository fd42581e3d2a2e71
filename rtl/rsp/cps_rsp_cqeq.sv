// Responder receive CQEs between placement and the completion unit.
// Most CQEs pass through the main queue in order. The CQE of a SEND with
// Invalidate, and every later CQE of its QP until those have left, is set
// aside in a small side queue, so an invalidation holds back only its own QP.
// Each CQE is numbered at its push and the older of the two queue heads goes
// first, so a side CQE never passes an older CQE of its QP in the main queue.
module cps_rsp_cqeq
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter  int unsigned CqeDepth  = 2,
    parameter  int unsigned SideDepth = 2,
    localparam int unsigned CountW    = $clog2(CqeDepth + SideDepth + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // CQEs from placement, numbered here
    input  logic                   push_valid_i,
    output logic                   push_ready_o,
    input  logic                   push_side_i,
    input  logic                   push_inv_wait_i,
    input  cqe_req_t               push_cqe_i,
    output logic     [CqeNumW-1:0] push_num_o,
    // Invalidation answers, in request order
    input  logic                   inv_rsp_valid_i,
    input  logic                   inv_rsp_ok_i,
    output logic                   inv_taken_o,
    // A failed invalidation needs the error queue in the cycle its CQE goes
    output logic                   inv_err_o,
    output logic     [   QpnW-1:0] inv_err_qpn_o,
    input  logic                   inv_err_room_i,
    // Strict age order while a flush may count on it
    input  logic                   ordered_i,
    // Failed bit of every CQE number
    input  logic     [CqeNums-1:0] cqe_failed_i,
    // Completion unit
    output logic                   cqe_valid_o,
    input  logic                   cqe_ready_i,
    output cqe_req_t               cqe_o,
    output logic                   side_taken_o,
    output logic     [ CountW-1:0] count_o
);

  localparam int unsigned SideW = $clog2(SideDepth + 1);
  localparam int unsigned MainW = $clog2(CqeDepth + 1);

  logic      [          CqeNumW-1:0] num_q;
  held_cqe_t                         push_entry;
  logic                              window_ok;

  // Main queue
  logic                              main_push_ready;
  logic                              main_valid;
  held_cqe_t                         main_head;
  logic      [$bits(held_cqe_t)-1:0] main_bits;
  logic      [            MainW-1:0] main_count;
  logic                              main_pop;

  // Side queue
  logic                              side_push_ready;
  logic                              side_valid;
  logic      [$bits(held_cqe_t)-1:0] side_bits;
  logic                              side_push;
  logic                              side_pop;
  held_cqe_t                         side_head;
  logic      [            SideW-1:0] side_count;

  // Answers
  logic                              answer_valid;
  logic                              answer_ok;

  // Choice
  logic                              side_older;
  logic                              side_ok;
  logic                              pick_side;
  logic                              pick_main;
  logic                              offered_q;
  logic                              offered_side_q;
  logic                              offered_failed_q;
  logic                              take_side;
  logic                              take_valid;
  held_cqe_t                         take;
  logic                              take_inv_bad;
  logic                              take_failed;

  // ---------------------------------------------------------------------------
  // Numbers. A CQE's number must not be given again before the DMA has looked
  // it up. Downstream, the completion unit and the DMA's park hold fewer than
  // 60 CQEs, so a push waits while a CQE held here is 64 numbers behind.
  // ---------------------------------------------------------------------------
  logic      [          CqeNumW-1:0] main_gap;
  logic      [          CqeNumW-1:0] side_gap;

  assign main_gap = num_q - main_head.num;
  assign side_gap = num_q - side_head.num;
  assign window_ok = !(main_valid && main_gap[CqeNumW-1]) && !(side_valid && side_gap[CqeNumW-1]);

  assign push_entry = '{inv_wait: push_inv_wait_i, num: num_q, cqe: push_cqe_i};
  assign push_num_o = num_q;
  assign push_ready_o = window_ok && (push_side_i ? side_push_ready : main_push_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      num_q <= '0;
    end else if (push_valid_i && push_ready_o) begin
      num_q <= num_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  cps_fifo #(
      .Width($bits(held_cqe_t)),
      .Depth(CqeDepth)
  ) u_main (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i && push_ready_o && !push_side_i),
      .push_ready_o(main_push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (main_valid),
      .pop_ready_i (main_pop),
      .pop_data_o  (main_bits),
      .count_o     (main_count)
  );

  assign main_head = held_cqe_t'(main_bits);
  assign side_head = held_cqe_t'(side_bits);
  assign side_push = push_valid_i && push_ready_o && push_side_i;

  cps_fifo #(
      .Width($bits(held_cqe_t)),
      .Depth(SideDepth)
  ) u_side (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(side_push),
      .push_ready_o(side_push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (side_valid),
      .pop_ready_i (side_pop),
      .pop_data_o  (side_bits),
      .count_o     (side_count)
  );

  assign count_o = CountW'(main_count) + CountW'(side_count);

  // One answer may come before its CQE is queued
  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width(1),
      .Depth(SideDepth)
  ) u_answers (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(inv_rsp_valid_i),
      .push_ready_o(),
      .push_data_i (inv_rsp_ok_i),
      .pop_valid_o (answer_valid),
      .pop_ready_i (inv_taken_o),
      .pop_data_o  (answer_ok),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Choice. The main queue never waits for an invalidation, except in strict
  // order, where the older head goes first whatever it waits for.
  // ---------------------------------------------------------------------------
  logic [CqeNumW-1:0] side_ahead;

  assign side_ahead = side_head.num - main_head.num;
  assign side_older = side_valid && (!main_valid || side_ahead[CqeNumW-1]);
  assign side_ok = side_valid && (!side_head.inv_wait || answer_valid);
  assign pick_side = side_ok && side_older;
  assign pick_main = main_valid && !(ordered_i && side_older);

  // The choice holds while the request is offered
  assign take_side = offered_q ? offered_side_q : pick_side;
  assign take = take_side ? side_head : main_head;
  assign take_valid = take_side ? side_ok : (main_valid && (offered_q || pick_main));
  assign take_inv_bad = take_side && take.inv_wait && !answer_ok;
  assign take_failed = offered_q ? offered_failed_q : cqe_failed_i[take.num];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q        <= 1'b0;
      offered_side_q   <= 1'b0;
      offered_failed_q <= 1'b0;
    end else begin
      offered_q        <= cqe_valid_o && !cqe_ready_i;
      offered_side_q   <= take_side;
      offered_failed_q <= take_failed;
    end
  end

  // A failed invalidation turns its CQE into a remote invalid request and
  // moves the QP to ERR, so it needs the error queue in the same cycle. Once
  // offered, placement keeps that room for it.
  assign cqe_valid_o = take_valid && (!take_inv_bad || inv_err_room_i || offered_q);
  assign main_pop = cqe_valid_o && cqe_ready_i && !take_side;
  assign side_pop = cqe_valid_o && cqe_ready_i && take_side;
  assign side_taken_o = side_pop;
  assign inv_taken_o = side_pop && side_head.inv_wait;
  assign inv_err_o = cqe_valid_o && take_inv_bad;
  assign inv_err_qpn_o = side_head.cqe.qpn;

  // A failed write of the message outranks a failed invalidation. A CQE that
  // leaves with status 0 keeps its number, so the DMA can still set status 4.
  always_comb begin
    cqe_o = take.cqe;
    if (take_inv_bad) begin
      cqe_o.status    = StRemInvReqErr;
      cqe_o.inv_valid = 1'b0;
    end
    if (take_failed && take.cqe.status == StSuccess) begin
      cqe_o.status    = StLocProtErr;
      cqe_o.inv_valid = 1'b0;
    end
    cqe_o.place_tag.valid = (take.cqe.status == StSuccess);
    cqe_o.place_tag.num   = take.num;
  end

endmodule
