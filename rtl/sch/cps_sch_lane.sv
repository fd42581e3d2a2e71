// One lane of the scheduler's issue stage.
// Packet headers wait here in order while their address-handle and translation
// lookups run ahead. Translations are offered as soon as they are queued, and
// the translation unit answers them in order. A head packet that is dropped
// takes its request out unsent if it was never offered, and otherwise cancels
// the lookup in the unit, so a rewind never leaves the lane waiting on a
// translation nobody needs.
module cps_sch_lane
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned Depth  = 4,
    localparam int unsigned SpaceW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // From the segmenter
    input  logic                    push_valid_i,
    input  sch_issue_t              push_i,
    input  logic       [  AhnW-1:0] push_ahn_i,
    input  mtt_req_t                push_mtt_i,
    output logic       [SpaceW-1:0] space_o,

    // Address handles: requests leave through the issue stage, which returns
    // this lane's answers
    output logic               ah_req_valid_o,
    output logic    [AhnW-1:0] ah_req_ahn_o,
    input  logic               ah_req_fire_i,
    input  logic               ah_inflight_i,
    input  logic               ah_rsp_push_i,
    input  ah_rsp_t            ah_rsp_i,

    // Translation port
    output logic     mtt_req_valid_o,
    input  logic     mtt_req_ready_i,
    output mtt_req_t mtt_req_o,
    input  logic     mtt_rsp_valid_i,
    output logic     mtt_rsp_ready_o,
    output logic     mtt_cancel_o,

    // Head
    output logic       head_valid_o,
    output sch_issue_t head_o,
    output logic       head_ah_valid_o,
    output ah_rsp_t    head_ah_o,
    output logic       head_mtt_ok_o,
    input  logic       head_drop_i,
    input  logic       pop_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  // Queues
  /* verilator lint_off PINCONNECTEMPTY */
  // The segmenter pushes only against the item queue's free space, and the
  // lookup queues never hold more than the item queue, so no push is refused.
  logic              item_valid;
  logic [CountW-1:0] item_count;

  cps_fifo #(
      .Width($bits(sch_issue_t)),
      .Depth(Depth)
  ) u_item_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i),
      .push_ready_o(),
      .push_data_i (push_i),
      .pop_valid_o (item_valid),
      .pop_ready_i (pop_i),
      .pop_data_o  (head_o),
      .count_o     (item_count)
  );

  assign space_o = SpaceW'(Depth) - item_count;
  assign head_valid_o = item_valid;

  logic ah_queued;

  cps_fifo #(
      .Width(AhnW),
      .Depth(Depth)
  ) u_ah_req_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i & push_i.need_ah),
      .push_ready_o(),
      .push_data_i (push_ahn_i),
      .pop_valid_o (ah_queued),
      .pop_ready_i (ah_req_fire_i),
      .pop_data_o  (ah_req_ahn_o),
      .count_o     ()
  );

  // Requests are made only with room for their answers
  logic [CountW-1:0] ah_rsp_count;

  assign ah_req_valid_o = ah_queued & (32'(ah_rsp_count) + 32'(ah_inflight_i) < Depth);

  cps_fifo #(
      .Width($bits(ah_rsp_t)),
      .Depth(Depth)
  ) u_ah_rsp_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(ah_rsp_push_i),
      .push_ready_o(),
      .push_data_i (ah_rsp_i),
      .pop_valid_o (head_ah_valid_o),
      .pop_ready_i (pop_i & head_o.need_ah),
      .pop_data_o  (head_ah_o),
      .count_o     (ah_rsp_count)
  );

  logic mtt_queued;
  logic mtt_pop;

  cps_fifo #(
      .Width($bits(mtt_req_t)),
      .Depth(Depth)
  ) u_mtt_req_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i & push_i.need_mtt),
      .push_ready_o(),
      .push_data_i (push_mtt_i),
      .pop_valid_o (mtt_queued),
      .pop_ready_i (mtt_pop),
      .pop_data_o  (mtt_req_o),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Translations. The lookups in the unit belong to the oldest packets that
  // need one, so when any is out, the head packet's is the oldest of them.
  logic              skip;
  logic              in_unit;
  logic              req_fire;
  logic              rsp_fire;
  logic              offered_q;
  logic [CountW-1:0] out_q;

  assign in_unit = (out_q != '0);
  assign skip = item_valid & head_o.need_mtt & head_drop_i & ~in_unit & ~offered_q;

  assign mtt_req_valid_o = mtt_queued & (offered_q | ~skip);
  assign req_fire = mtt_req_valid_o & mtt_req_ready_i;
  assign mtt_pop = req_fire | (pop_i & skip);

  assign head_mtt_ok_o = ~head_o.need_mtt | mtt_rsp_valid_i | skip | (head_drop_i & in_unit);
  assign mtt_rsp_ready_o = pop_i & head_o.need_mtt & ~skip & mtt_rsp_valid_i;
  assign mtt_cancel_o = pop_i & head_o.need_mtt & ~skip & ~mtt_rsp_valid_i;
  assign rsp_fire = mtt_rsp_ready_o | mtt_cancel_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q     <= '0;
      offered_q <= 1'b0;
    end else begin
      out_q     <= out_q + CountW'(req_fire) - CountW'(rsp_fire);
      offered_q <= mtt_req_valid_o & ~mtt_req_ready_i;
    end
  end

endmodule
