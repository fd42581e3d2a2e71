// Packet builder. Jobs wait in four queues (ACK, retransmission, read
// response, request) and are picked by priority. A job is queued in a
// compact form with its extension headers already in wire order. Each
// picked job becomes a header and a payload read, the beat engine lays
// header, realigned payload and pad into beats at one per cycle, and the
// link stage appends the ICRC. Jobs made stale by an epoch or retire note
// are dropped with their payload freed, in their queue or, for a request once
// taken, at the link stage up to its first beat.
module cps_txb
  import cps_pkg::*;
  import cps_txb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job queues
    input logic    rsp_txb_ack_valid_i,
    input tx_job_t rsp_txb_ack_job_i,

    input  logic    sch_txb_retx_valid_i,
    output logic    sch_txb_retx_ready_o,
    input  tx_job_t sch_txb_retx_job_i,

    input  logic    rdr_txb_rd_valid_i,
    output logic    rdr_txb_rd_ready_o,
    input  tx_job_t rdr_txb_rd_job_i,
    // A read-response job has left its queue, sent or dropped
    output logic    txb_rdr_rd_pop_o,

    input  logic    sch_txb_req_valid_i,
    output logic    sch_txb_req_ready_o,
    input  tx_job_t sch_txb_req_job_i,
    // Requester jobs picked from their queues, the picks that are dropped,
    // and request packets whose last beat is built, each a cycle late
    output logic    txb_sch_req_pop_o,
    output logic    txb_sch_retx_pop_o,
    output logic    txb_sch_drop_o,
    output logic    txb_sch_sent_o,

    // Epoch notes
    input logic        dbc_epoch_note_valid_i,
    input epoch_note_t dbc_epoch_note_i,
    input logic        rqc_epoch_note_valid_i,
    input epoch_note_t rqc_epoch_note_i,

    // Retired WQEs of requester QPs
    input logic            sch_retire_note_valid_i,
    input sq_retire_note_t sch_retire_note_i,

    // Configuration
    input cfg_t                              dbc_cfg_i,
    input logic [PkeyEntries-1:0][PkeyW-1:0] dbc_pkey_table_i,
    input logic [ GidEntries-1:0][ GidW-1:0] dbc_gid_table_i,

    // Payload
    input  logic          [PayTickets-1:0] dma_txb_landed_i,
    output logic                           txb_dma_pay_rd_valid_o,
    input  logic                           txb_dma_pay_rd_ready_i,
    output dma_pay_rd_t                    txb_dma_pay_rd_o,
    input  logic                           dma_txb_pay_beat_valid_i,
    output logic                           dma_txb_pay_beat_ready_o,
    input  dma_pay_beat_t                  dma_txb_pay_beat_i,

    // Link
    output logic             m_axis_tx_tvalid_o,
    input  logic             m_axis_tx_tready_i,
    output logic [DataW-1:0] m_axis_tx_tdata_o,
    output logic [KeepW-1:0] m_axis_tx_tkeep_o,
    output logic             m_axis_tx_tlast_o,

    // Sends completed on the link, and requests whose payload read failed
    output logic          txb_sch_cpl_valid_o,
    input  logic          txb_sch_cpl_ready_i,
    output sch_cpl_req_t  txb_sch_cpl_o,
    output logic          txb_sch_cpl_drop_o,
    output logic          txb_rqc_err_valid_o,
    input  logic          txb_rqc_err_ready_i,
    output txb_host_err_t txb_rqc_err_o,

    output logic [NumCounters-1:0] txb_cnt_inc_o
);

  logic        [1:0] note_valid;
  epoch_note_t [1:0] note;

  logic        [1:0] resp_note_valid;

  // Responder queues ignore requester rewinds
  assign note_valid = {rqc_epoch_note_valid_i, dbc_epoch_note_valid_i};
  assign resp_note_valid = {1'b0, dbc_epoch_note_valid_i};
  assign note = {rqc_epoch_note_i, dbc_epoch_note_i};

  // Queues
  txb_job_t retx_push_job;
  txb_job_t rd_push_job;
  txb_job_t req_push_job;

  assign retx_push_job = compact_job(sch_txb_retx_job_i);
  assign rd_push_job   = compact_job(rdr_txb_rd_job_i);
  assign req_push_job  = compact_job(sch_txb_req_job_i);

  logic     ack_valid;
  txb_job_t ack_job;
  logic     ack_stale;
  logic     ack_pop;
  logic     ack_full_drop;

  cps_txb_ackq u_ackq (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(rsp_txb_ack_valid_i),
      .push_job_i  (rsp_txb_ack_job_i),
      .note_valid_i(resp_note_valid),
      .note_i      (note),
      .head_valid_o(ack_valid),
      .head_job_o  (ack_job),
      .head_stale_o(ack_stale),
      .pop_i       (ack_pop),
      .full_drop_o (ack_full_drop)
  );

  logic     retx_valid;
  txb_job_t retx_job;
  logic     retx_stale;
  logic     retx_pop;


  cps_txb_jobq #(
      .Depth(RetxDepth)
  ) u_retxq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid_i  (sch_txb_retx_valid_i),
      .push_ready_o  (sch_txb_retx_ready_o),
      .push_job_i    (retx_push_job),
      .note_valid_i  (note_valid),
      .note_i        (note),
      .retire_valid_i(sch_retire_note_valid_i),
      .retire_note_i (sch_retire_note_i),
      .head_valid_o  (retx_valid),
      .head_job_o    (retx_job),
      .head_stale_o  (retx_stale),
      .pop_i         (retx_pop)
  );

  logic     rd_valid;
  txb_job_t rd_job;
  logic     rd_stale;
  logic     rd_pop;

  assign txb_rdr_rd_pop_o = rd_pop;


  cps_txb_jobq #(
      .Depth   (ReadRespDepth),
      .ExtKeepW(ReadRespExtW)
  ) u_rdq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid_i  (rdr_txb_rd_valid_i),
      .push_ready_o  (rdr_txb_rd_ready_o),
      .push_job_i    (rd_push_job),
      .note_valid_i  (resp_note_valid),
      .note_i        (note),
      .retire_valid_i(1'b0),
      .retire_note_i ('0),
      .head_valid_o  (rd_valid),
      .head_job_o    (rd_job),
      .head_stale_o  (rd_stale),
      .pop_i         (rd_pop)
  );

  logic     req_valid;
  txb_job_t req_job;
  logic     req_stale;
  logic     req_pop;

  cps_txb_jobq #(
      .Depth(ReqDepth)
  ) u_reqq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid_i  (sch_txb_req_valid_i),
      .push_ready_o  (sch_txb_req_ready_o),
      .push_job_i    (req_push_job),
      .note_valid_i  (note_valid),
      .note_i        (note),
      .retire_valid_i(sch_retire_note_valid_i),
      .retire_note_i (sch_retire_note_i),
      .head_valid_o  (req_valid),
      .head_job_o    (req_job),
      .head_stale_o  (req_stale),
      .pop_i         (req_pop)
  );

  // Arbitration
  logic     job_valid;
  logic     job_ready;
  txb_job_t job;
  logic     job_stale;

  cps_txb_sel u_sel (
      .clk             (clk),
      .rst_n           (rst_n),
      .ack_valid_i     (ack_valid),
      .ack_job_i       (ack_job),
      .ack_stale_i     (ack_stale),
      .ack_pop_o       (ack_pop),
      .retx_valid_i    (retx_valid),
      .retx_incoming_i (sch_txb_retx_valid_i),
      .retx_job_i      (retx_job),
      .retx_stale_i    (retx_stale),
      .retx_pop_o      (retx_pop),
      .rd_valid_i      (rd_valid),
      .rd_job_i        (rd_job),
      .rd_stale_i      (rd_stale),
      .rd_pop_o        (rd_pop),
      .req_valid_i     (req_valid),
      .req_job_i       (req_job),
      .req_stale_i     (req_stale),
      .req_pop_o       (req_pop),
      .note_valid_i    (note_valid),
      .note_i          (note),
      .retire_valid_i  (sch_retire_note_valid_i),
      .retire_note_i   (sch_retire_note_i),
      .dma_txb_landed_i(dma_txb_landed_i),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .job_stale_o     (job_stale)
  );

  // Taken packets
  txb_owner_t owner;
  logic       take_room;
  logic       head_kill;
  logic       head_start;
  logic       head_drop;

  assign owner.qpn     = job.qpn;
  assign owner.epoch   = job.epoch;
  assign owner.psn     = job.psn;
  assign owner.request = is_request(job.opcode);

  cps_txb_kill u_kill (
      .clk           (clk),
      .rst_n         (rst_n),
      .take_i        (job_valid & job_ready),
      .keep_i        (~job_stale),
      .owner_i       (owner),
      .room_o        (take_room),
      .note_valid_i  (note_valid),
      .note_i        (note),
      .retire_valid_i(sch_retire_note_valid_i),
      .retire_note_i (sch_retire_note_i),
      .oldest_kill_o (head_kill),
      .pop_i         (head_start)
  );

  // Headers and payload reads
  logic    pkt_valid;
  logic    pkt_ready;
  tx_pkt_t pkt;
  logic    stale_drop;

  cps_txb_hdr u_hdr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dbc_cfg_i             (dbc_cfg_i),
      .dbc_pkey_table_i      (dbc_pkey_table_i),
      .dbc_gid_table_i       (dbc_gid_table_i),
      .job_valid_i           (job_valid),
      .job_ready_o           (job_ready),
      .job_i                 (job),
      .job_stale_i           (job_stale),
      .room_i                (take_room),
      .txb_dma_pay_rd_valid_o(txb_dma_pay_rd_valid_o),
      .txb_dma_pay_rd_ready_i(txb_dma_pay_rd_ready_i),
      .txb_dma_pay_rd_o      (txb_dma_pay_rd_o),
      .pkt_valid_o           (pkt_valid),
      .pkt_ready_i           (pkt_ready),
      .pkt_o                 (pkt),
      .stale_drop_o          (stale_drop),
      .cpl_drop_o            (txb_sch_cpl_drop_o)
  );

  // Payload beats enter through a register slice
  logic          pay_valid;
  logic          pay_ready;
  dma_pay_beat_t pay;

  cps_skid #(
      .Width($bits(dma_pay_beat_t))
  ) u_pay_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (dma_txb_pay_beat_valid_i),
      .in_ready_o (dma_txb_pay_beat_ready_o),
      .in_data_i  (dma_txb_pay_beat_i),
      .out_valid_o(pay_valid),
      .out_ready_i(pay_ready),
      .out_data_o (pay)
  );

  // Beats
  logic                      beat_valid;
  logic                      beat_room;
  tx_beat_t                  beat;
  logic                      start_token;
  logic                      crc_valid;
  logic                      crc_first;
  logic                      crc_last;
  logic          [DataW-1:0] crc_data;
  logic          [KeepW-1:0] crc_keep;
  logic                      crc_short;

  logic                      cpl_room;
  logic                      host_err_room;
  logic                      cpl_valid;
  sch_cpl_req_t              cpl;
  logic                      host_err_valid;
  txb_host_err_t             host_err;

  cps_txb_fmt u_fmt (
      .clk             (clk),
      .rst_n           (rst_n),
      .pkt_valid_i     (pkt_valid),
      .pkt_ready_o     (pkt_ready),
      .pkt_i           (pkt),
      .pay_valid_i     (pay_valid),
      .pay_ready_o     (pay_ready),
      .pay_i           (pay),
      .cpl_room_i      (cpl_room),
      .host_err_room_i (host_err_room),
      .cpl_valid_o     (cpl_valid),
      .cpl_o           (cpl),
      .host_err_valid_o(host_err_valid),
      .host_err_o      (host_err),
      .beat_valid_o    (beat_valid),
      .beat_room_i     (beat_room),
      .beat_o          (beat),
      .start_token_o   (start_token),
      .crc_valid_o     (crc_valid),
      .crc_first_o     (crc_first),
      .crc_last_o      (crc_last),
      .crc_data_o      (crc_data),
      .crc_keep_o      (crc_keep),
      .crc_short_o     (crc_short)
  );

  // Reports wait here so the link never does. The beat engine takes room in
  // the queue a packet may report to at its first beat, and only it pushes.

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(sch_cpl_req_t)),
      .Depth(ReportDepth)
  ) u_cpl_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(cpl_valid),
      .push_ready_o(cpl_room),
      .push_data_i (cpl),
      .pop_valid_o (txb_sch_cpl_valid_o),
      .pop_ready_i (txb_sch_cpl_ready_i),
      .pop_data_o  (txb_sch_cpl_o),
      .count_o     ()
  );

  cps_fifo #(
      .Width($bits(txb_host_err_t)),
      .Depth(ReportDepth)
  ) u_host_err_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(host_err_valid),
      .push_ready_o(host_err_room),
      .push_data_i (host_err),
      .pop_valid_o (txb_rqc_err_valid_o),
      .pop_ready_i (txb_rqc_err_ready_i),
      .pop_data_o  (txb_rqc_err_o),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Link
  logic tx_packet;

  cps_txb_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .beat_valid_i      (beat_valid),
      .beat_room_o       (beat_room),
      .beat_i            (beat),
      .start_token_i     (start_token),
      .head_kill_i       (head_kill),
      .head_start_o      (head_start),
      .head_drop_o       (head_drop),
      .crc_valid_i       (crc_valid),
      .crc_first_i       (crc_first),
      .crc_last_i        (crc_last),
      .crc_data_i        (crc_data),
      .crc_keep_i        (crc_keep),
      .crc_short_i       (crc_short),
      .m_axis_tx_tvalid_o(m_axis_tx_tvalid_o),
      .m_axis_tx_tready_i(m_axis_tx_tready_i),
      .m_axis_tx_tdata_o (m_axis_tx_tdata_o),
      .m_axis_tx_tkeep_o (m_axis_tx_tkeep_o),
      .m_axis_tx_tlast_o (m_axis_tx_tlast_o),
      .tx_packet_o       (tx_packet)
  );

  // Leave reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_sch_req_pop_o  <= 1'b0;
      txb_sch_retx_pop_o <= 1'b0;
      txb_sch_drop_o     <= 1'b0;
      txb_sch_sent_o     <= 1'b0;
    end else begin
      txb_sch_req_pop_o  <= req_pop;
      txb_sch_retx_pop_o <= retx_pop;
      txb_sch_drop_o     <= job_stale;
      txb_sch_sent_o     <= pkt_valid & pkt_ready & pkt.request;
    end
  end

  // Counters. A stale pick and a drop at the link can come in one cycle, so
  // the second is counted in a later one.
  logic [NumCounters-1:0] cnt_inc_q;
  logic [            2:0] stale_owed_q;
  logic [            3:0] stale_total;

  assign stale_total = 4'(stale_owed_q) + 4'(stale_drop) + 4'(head_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc_q    <= '0;
      stale_owed_q <= '0;
    end else begin
      cnt_inc_q                  <= '0;
      cnt_inc_q[CntTxPackets]    <= tx_packet;
      cnt_inc_q[CntAckQueueFull] <= ack_full_drop;
      cnt_inc_q[CntStaleJobs]    <= (stale_total != '0);
      stale_owed_q               <= (stale_total != '0) ? 3'(stale_total - 1'b1) : '0;
    end
  end

  assign txb_cnt_inc_o = cnt_inc_q;

endmodule
