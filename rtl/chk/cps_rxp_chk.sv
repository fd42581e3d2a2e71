// Checker for cps_rxp: handshakes, backpressure only between packets, one
// consumer at a time, and queues that never overflow
module cps_rxp_chk
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             s_axis_rx_tvalid_i,
    input logic             s_axis_rx_tready_o,
    input logic [DataW-1:0] s_axis_rx_tdata_i,
    input logic [KeepW-1:0] s_axis_rx_tkeep_i,
    input logic             s_axis_rx_tlast_i,
    input logic             s_axis_rx_tuser_i,

    input logic     rxp_ctx_req_valid_o,
    input logic     rxp_ctx_req_ready_i,
    input ctx_req_t rxp_ctx_req_o,

    input logic     rxp_rsp_desc_valid_o,
    input logic     rxp_rsp_desc_ready_i,
    input rx_desc_t rxp_rsp_desc_o,
    input logic     rxp_rqc_desc_valid_o,
    input logic     rxp_rqc_desc_ready_i,
    input rx_desc_t rxp_rqc_desc_o,
    input logic     rsp_rxp_rd_ready_o,
    input logic     rqc_rxp_rd_ready_o,

    // Internal
    input logic in_packet,
    input logic hdr_push,
    input logic hdr_room,
    input logic expect_push,
    input logic expect_room,
    input logic verdict_push,
    input logic verdict_room,
    input logic peek_waiting,
    input logic peek_answer
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions sample the reset synchronously, the design uses it asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  cps_axis_chk #(
      .DataW(DataW),
      .UserW(1),
      .NoGap(1'b0)
  ) u_link_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_rx_tvalid_i),
      .tready(s_axis_rx_tready_o),
      .tdata (s_axis_rx_tdata_i),
      .tkeep (s_axis_rx_tkeep_i),
      .tlast (s_axis_rx_tlast_i),
      .tuser (s_axis_rx_tuser_i)
  );

  // Reset, sampled at every edge while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  outputs_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_axis_rx_tready_o && !rxp_ctx_req_valid_o && !rxp_rsp_desc_valid_o && !rxp_rqc_desc_valid_o && !rsp_rxp_rd_ready_o && !rqc_rxp_rd_ready_o);
  /* verilator lint_on SYNCASYNCNET */


  // Backpressure only between packets
  ready_inside_packet :
  assert property (in_packet |-> s_axis_rx_tready_o);

  // Handshakes hold
  ctx_req_stable :
  assert property (rxp_ctx_req_valid_o && !rxp_ctx_req_ready_i |=> rxp_ctx_req_valid_o && $stable(
      rxp_ctx_req_o
  ));

  ctx_req_is_peek :
  assert property (rxp_ctx_req_valid_o |-> rxp_ctx_req_o.op == CtxOpPeek && rxp_ctx_req_o.kind == CtxKindQp);

  peek_answers_expected :
  assert property (peek_answer |-> peek_waiting);

  rsp_desc_stable :
  assert property (rxp_rsp_desc_valid_o && !rxp_rsp_desc_ready_i
      |=> rxp_rsp_desc_valid_o && $stable(
      rxp_rsp_desc_o
  ));

  rqc_desc_stable :
  assert property (rxp_rqc_desc_valid_o && !rxp_rqc_desc_ready_i
      |=> rxp_rqc_desc_valid_o && $stable(
      rxp_rqc_desc_o
  ));

  one_consumer :
  assert property (!(rxp_rsp_desc_valid_o && rxp_rqc_desc_valid_o));

  one_read_grant :
  assert property (!(rsp_rxp_rd_ready_o && rqc_rxp_rd_ready_o));

  // The inflight limit keeps the queues from overflowing
  header_queue_room :
  assert property (hdr_push |-> hdr_room);

  expect_queue_room :
  assert property (expect_push |-> expect_room);

  verdict_queue_room :
  assert property (verdict_push |-> verdict_room);

  // Coverage of the main events
  cover_grh_to_responder :
  cover property (rxp_rsp_desc_valid_o && rxp_rsp_desc_ready_i && rxp_rsp_desc_o.grh);
  cover_response_to_requester :
  cover property (rxp_rqc_desc_valid_o && rxp_rqc_desc_ready_i);
  cover_link_error :
  cover property (s_axis_rx_tvalid_i && s_axis_rx_tready_o && s_axis_rx_tlast_i && s_axis_rx_tuser_i);
  cover_held_between_packets :
  cover property (!in_packet && s_axis_rx_tvalid_i && !s_axis_rx_tready_o);

endmodule

bind cps_rxp cps_rxp_chk u_rxp_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_rx_tvalid_i  (s_axis_rx_tvalid_i),
    .s_axis_rx_tready_o  (s_axis_rx_tready_o),
    .s_axis_rx_tdata_i   (s_axis_rx_tdata_i),
    .s_axis_rx_tkeep_i   (s_axis_rx_tkeep_i),
    .s_axis_rx_tlast_i   (s_axis_rx_tlast_i),
    .s_axis_rx_tuser_i   (s_axis_rx_tuser_i),
    .rxp_ctx_req_valid_o (rxp_ctx_req_valid_o),
    .rxp_ctx_req_ready_i (rxp_ctx_req_ready_i),
    .rxp_ctx_req_o       (rxp_ctx_req_o),
    .rxp_rsp_desc_valid_o(rxp_rsp_desc_valid_o),
    .rxp_rsp_desc_ready_i(rxp_rsp_desc_ready_i),
    .rxp_rsp_desc_o      (rxp_rsp_desc_o),
    .rxp_rqc_desc_valid_o(rxp_rqc_desc_valid_o),
    .rxp_rqc_desc_ready_i(rxp_rqc_desc_ready_i),
    .rxp_rqc_desc_o      (rxp_rqc_desc_o),
    .rsp_rxp_rd_ready_o  (rsp_rxp_rd_ready_o),
    .rqc_rxp_rd_ready_o  (rqc_rxp_rd_ready_o),
    .in_packet           (u_in.in_packet_q),
    .hdr_push            (u_check.hdr_valid_i),
    .hdr_room            (u_check.hdr_room),
    .expect_push         (u_icrc.beat_valid_i && u_icrc.beat_last_i),
    .expect_room         (u_icrc.expect_room),
    .verdict_push        (u_icrc.crc_valid),
    .verdict_room        (u_icrc.verdict_room),
    .peek_waiting        (u_check.state_q == 2'd2),
    .peek_answer         (ctx_rxp_rsp_valid_i)
);
