// Checker for cps_txb: link stream rules, handshakes, the start-token
// guarantee and the payload beat count
module cps_txb_chk
  import cps_pkg::*;
  import cps_txb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sch_txb_retx_ready_o,
    input logic rdr_txb_rd_ready_o,
    input logic sch_txb_req_ready_o,

    /* verilator lint_off UNUSEDSIGNAL */  // Only the payload fields and the opcode are checked
    input logic    rsp_txb_ack_valid_i,
    input tx_job_t rsp_txb_ack_job_i,
    input logic    sch_txb_retx_valid_i,
    input tx_job_t sch_txb_retx_job_i,
    input logic    rdr_txb_rd_valid_i,
    input tx_job_t rdr_txb_rd_job_i,
    input logic    sch_txb_req_valid_i,
    input tx_job_t sch_txb_req_job_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic        txb_dma_pay_rd_valid_o,
    input logic        txb_dma_pay_rd_ready_i,
    input dma_pay_rd_t txb_dma_pay_rd_o,
    input logic        dma_txb_pay_beat_ready_o,

    input logic             m_axis_tx_tvalid_o,
    input logic             m_axis_tx_tready_i,
    input logic [DataW-1:0] m_axis_tx_tdata_o,
    input logic [KeepW-1:0] m_axis_tx_tkeep_o,
    input logic             m_axis_tx_tlast_o,

    // Internal
    input logic out_in_packet,
    input logic out_free,
    input logic out_head_valid,
    input logic out_head_icrc_here,
    input logic out_icrc_valid,
    input logic crc_done,
    input logic crc_room,
    input logic short_room,
    input logic crc_last_fed,
    input logic pay_fire,
    input logic pay_last,
    input logic pay_expect_last,
    input logic pick_valid,
    input logic pick_ready,
    input logic pick_payload,
    input logic pick_landed,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the status and the early flag are checked
    input sch_cpl_req_t report_cpl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic report_cpl_valid,
    input logic report_cpl_room,
    input logic report_err_valid,
    input logic report_err_room,
    input logic taken_push,
    input logic taken_room,
    input logic taken_any,
    input logic link_start,
    input logic link_drop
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
      .NoGap(1'b1)
  ) u_link_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tx_tvalid_o),
      .tready(m_axis_tx_tready_i),
      .tdata (m_axis_tx_tdata_o),
      .tkeep (m_axis_tx_tkeep_o),
      .tlast (m_axis_tx_tlast_o),
      .tuser (1'b0)
  );

  // Reset, sampled at every edge while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  outputs_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !sch_txb_retx_ready_o && !rdr_txb_rd_ready_o && !sch_txb_req_ready_o && !txb_dma_pay_rd_valid_o && !dma_txb_pay_beat_ready_o && !m_axis_tx_tvalid_o);
  /* verilator lint_on SYNCASYNCNET */


  pay_rd_stable :
  assert property (txb_dma_pay_rd_valid_o && !txb_dma_pay_rd_ready_i
      |=> txb_dma_pay_rd_valid_o && $stable(
      txb_dma_pay_rd_o
  ));

  // Inside a packet the next beat, and its ICRC, are always there in time
  next_beat_ready_in_packet :
  assert property (out_in_packet && out_free |-> out_head_valid);

  icrc_ready_when_needed :
  assert property (out_in_packet && out_head_valid && out_head_icrc_here |-> out_icrc_valid);

  // Result queues never overflow
  icrc_queue_room :
  assert property (crc_done |-> crc_room);

  short_queue_room :
  assert property (crc_last_fed |-> short_room);

  // Payload bytes always come from the landing buffer
  retx_payload_needs_landing :
  assert property (sch_txb_retx_valid_i && sch_txb_retx_job_i.pay_len != '0
      |-> sch_txb_retx_job_i.pay_src == PaySrcLanding);

  rd_payload_needs_landing :
  assert property (rdr_txb_rd_valid_i && rdr_txb_rd_job_i.pay_len != '0
      |-> rdr_txb_rd_job_i.pay_src == PaySrcLanding);

  req_payload_needs_landing :
  assert property (sch_txb_req_valid_i && sch_txb_req_job_i.pay_len != '0
      |-> sch_txb_req_job_i.pay_src == PaySrcLanding);

  // The ACK queue keeps neither the opcode nor SE and AckReq
  ack_job_is_plain :
  assert property (rsp_txb_ack_valid_i
      |-> rsp_txb_ack_job_i.opcode == {TransRc, OpAcknowledge} && !rsp_txb_ack_job_i.se
      && !rsp_txb_ack_job_i.ack_req);

  // A job with payload starts only once the payload has landed
  payload_landed_at_pick :
  assert property (pick_valid && pick_ready && pick_payload |-> pick_landed);

  // The read-response queue keeps the AETH and atomic original only
  rd_ext_fits :
  assert property (rdr_txb_rd_valid_i |-> 32'(ext_bytes(
      rdr_txb_rd_job_i.opcode
  )) <= ReadRespExtW / 8);

  // The DMA's last flag falls on the beat count the builder worked out
  payload_last_matches :
  assert property (pay_fire |-> pay_last == pay_expect_last);

  // Reports find the room taken at the first beat, and an early completion
  // is always an error
  report_cpl_room_taken :
  assert property (report_cpl_valid |-> report_cpl_room);

  report_err_room_taken :
  assert property (report_err_valid |-> report_err_room);

  // The list of taken packets never overflows, and holds every packet that
  // reaches its first beat
  taken_list_room :
  assert property (taken_push |-> taken_room);

  link_start_was_taken :
  assert property (link_start |-> taken_any);

  early_cpl_is_error :
  assert property (report_cpl_valid && report_cpl.early |-> report_cpl.status == StLocQpOpErr);

  // Coverage of the main events
  cover_uc_early_cpl :
  cover property (report_cpl_valid && report_cpl.early);
  cover_retx_job :
  cover property (sch_txb_retx_valid_i && sch_txb_retx_ready_o);
  cover_read_response_job :
  cover property (rdr_txb_rd_valid_i && rdr_txb_rd_ready_o);
  cover_grh_request :
  cover property (sch_txb_req_valid_i && sch_txb_req_ready_o && sch_txb_req_job_i.grh);
  cover_payload_discard :
  cover property (txb_dma_pay_rd_valid_o && txb_dma_pay_rd_ready_i && txb_dma_pay_rd_o.discard);
  cover_link_stall_in_packet :
  cover property (out_in_packet && m_axis_tx_tvalid_o && !m_axis_tx_tready_i);
  cover_taken_packet_dropped :
  cover property (link_drop);
  cover_taken_list_full :
  cover property (!taken_room);

endmodule

bind cps_txb cps_txb_chk u_txb_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sch_txb_retx_ready_o    (sch_txb_retx_ready_o),
    .rdr_txb_rd_ready_o      (rdr_txb_rd_ready_o),
    .sch_txb_req_ready_o     (sch_txb_req_ready_o),
    .rsp_txb_ack_valid_i     (rsp_txb_ack_valid_i),
    .rsp_txb_ack_job_i       (rsp_txb_ack_job_i),
    .sch_txb_retx_valid_i    (sch_txb_retx_valid_i),
    .sch_txb_retx_job_i      (sch_txb_retx_job_i),
    .rdr_txb_rd_valid_i      (rdr_txb_rd_valid_i),
    .rdr_txb_rd_job_i        (rdr_txb_rd_job_i),
    .sch_txb_req_valid_i     (sch_txb_req_valid_i),
    .sch_txb_req_job_i       (sch_txb_req_job_i),
    .txb_dma_pay_rd_valid_o  (txb_dma_pay_rd_valid_o),
    .txb_dma_pay_rd_ready_i  (txb_dma_pay_rd_ready_i),
    .txb_dma_pay_rd_o        (txb_dma_pay_rd_o),
    .dma_txb_pay_beat_ready_o(dma_txb_pay_beat_ready_o),
    .m_axis_tx_tvalid_o      (m_axis_tx_tvalid_o),
    .m_axis_tx_tready_i      (m_axis_tx_tready_i),
    .m_axis_tx_tdata_o       (m_axis_tx_tdata_o),
    .m_axis_tx_tkeep_o       (m_axis_tx_tkeep_o),
    .m_axis_tx_tlast_o       (m_axis_tx_tlast_o),
    .out_in_packet           (u_out.in_packet_q),
    .out_free                (u_out.out_free),
    .out_head_valid          (u_out.head_valid),
    .out_head_icrc_here      (u_out.head.icrc_here),
    .out_icrc_valid          (u_out.icrc_valid),
    .crc_done                (u_out.crc_done),
    .crc_room                (u_out.crc_room),
    .short_room              (u_out.short_room),
    .crc_last_fed            (u_out.crc_valid_i && u_out.crc_last_i),
    .pay_fire                (u_fmt.pay_valid_i && u_fmt.pay_ready_o),
    .pay_last                (u_fmt.pay_i.last),
    .pay_expect_last         (u_fmt.dma_taken_q == u_fmt.pkt.dma_beats - 1'b1),
    .pick_valid              (u_sel.job_valid_o),
    .pick_ready              (u_sel.job_ready_i),
    .pick_payload            (u_sel.job_o.payload),
    .pick_landed             (dma_txb_landed_i[u_sel.job_o.pay_ticket]),
    .report_cpl              (cpl),
    .report_cpl_valid        (cpl_valid),
    .report_cpl_room         (cpl_room),
    .report_err_valid        (host_err_valid),
    .report_err_room         (host_err_room),
    .taken_push              (u_kill.push),
    .taken_room              (u_kill.room_o),
    .taken_any               (u_kill.count_q != '0),
    .link_start              (u_out.head_start_o),
    .link_drop               (u_out.head_drop_o)
);
