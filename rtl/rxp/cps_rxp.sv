// Receive parser and ICRC check. Packets land in the 16 KB ring as they
// arrive, while the ICRC is computed on the fly and the first two beats are
// parsed. Each packet then gets one context peek for its QP checks, and the
// dispatch stage releases it only once its ICRC has passed. Receive
// backpressure is used: tready drops between packets while the ring, the
// packet slots or the dispatch pipeline are full.
module cps_rxp
  import cps_pkg::*;
  import cps_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Link
    input  logic             s_axis_rx_tvalid_i,
    output logic             s_axis_rx_tready_o,
    input  logic [DataW-1:0] s_axis_rx_tdata_i,
    input  logic [KeepW-1:0] s_axis_rx_tkeep_i,
    input  logic             s_axis_rx_tlast_i,
    input  logic             s_axis_rx_tuser_i,

    // Configuration
    input cfg_t                              dbc_cfg_i,
    input logic [PkeyEntries-1:0][PkeyW-1:0] dbc_pkey_table_i,
    input logic [ GidEntries-1:0][ GidW-1:0] dbc_gid_table_i,

    // Context port 5
    output logic     rxp_ctx_req_valid_o,
    input  logic     rxp_ctx_req_ready_i,
    output ctx_req_t rxp_ctx_req_o,
    input  logic     ctx_rxp_rsp_valid_i,
    input  ctx_rsp_t ctx_rxp_rsp_i,

    // Dispatch
    output logic     rxp_rsp_desc_valid_o,
    input  logic     rxp_rsp_desc_ready_i,
    output rx_desc_t rxp_rsp_desc_o,
    output logic     rxp_rqc_desc_valid_o,
    input  logic     rxp_rqc_desc_ready_i,
    output rx_desc_t rxp_rqc_desc_o,

    // Ring reads
    input  logic                      rsp_rxp_rd_valid_i,
    output logic                      rsp_rxp_rd_ready_o,
    input  rxbuf_rd_req_t             rsp_rxp_rd_i,
    output logic          [DataW-1:0] rxp_rsp_rd_data_o,
    input  logic                      rqc_rxp_rd_valid_i,
    output logic                      rqc_rxp_rd_ready_o,
    input  rxbuf_rd_req_t             rqc_rxp_rd_i,
    output logic          [DataW-1:0] rxp_rqc_rd_data_o,

    // Frees
    input logic                 rsp_rxp_free_valid_i,
    input logic [RxPktIdxW-1:0] rsp_rxp_free_pkt_i,
    input logic                 rqc_rxp_free_valid_i,
    input logic [RxPktIdxW-1:0] rqc_rxp_free_pkt_i,

    output logic [NumCounters-1:0] rxp_cnt_inc_o
);

  // Front end
  logic                      reclaim_valid;
  logic     [  RxBufAddrW:0] reclaim_words;
  logic                      done_valid;
  logic                      ring_wr_en;
  logic     [RxBufAddrW-1:0] ring_wr_addr;
  logic     [     DataW-1:0] ring_wr_data;
  logic                      slot_end_valid;
  logic     [ RxPktIdxW-1:0] slot_end_pkt;
  logic     [RxBufAddrW-1:0] slot_end_word;
  logic                      beat_valid;
  logic                      beat_first;
  logic                      beat_last;
  logic     [     DataW-1:0] beat_data;
  logic     [     KeepW-1:0] beat_keep;
  logic                      pkt_end_valid;
  rxp_end_t                  pkt_end;

  cps_rxp_in u_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_rx_tvalid_i(s_axis_rx_tvalid_i),
      .s_axis_rx_tready_o(s_axis_rx_tready_o),
      .s_axis_rx_tdata_i (s_axis_rx_tdata_i),
      .s_axis_rx_tkeep_i (s_axis_rx_tkeep_i),
      .s_axis_rx_tlast_i (s_axis_rx_tlast_i),
      .s_axis_rx_tuser_i (s_axis_rx_tuser_i),
      .reclaim_valid_i   (reclaim_valid),
      .reclaim_words_i   (reclaim_words),
      .done_valid_i      (done_valid),
      .ring_wr_en_o      (ring_wr_en),
      .ring_wr_addr_o    (ring_wr_addr),
      .ring_wr_data_o    (ring_wr_data),
      .slot_end_valid_o  (slot_end_valid),
      .slot_end_pkt_o    (slot_end_pkt),
      .slot_end_word_o   (slot_end_word),
      .beat_valid_o      (beat_valid),
      .beat_first_o      (beat_first),
      .beat_last_o       (beat_last),
      .beat_data_o       (beat_data),
      .beat_keep_o       (beat_keep),
      .pkt_end_valid_o   (pkt_end_valid),
      .pkt_end_o         (pkt_end)
  );

  // ICRC
  logic verdict_valid;
  logic verdict_ready;
  logic verdict_ok;

  cps_rxp_icrc u_icrc (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid_i   (beat_valid),
      .beat_first_i   (beat_first),
      .beat_last_i    (beat_last),
      .beat_data_i    (beat_data),
      .beat_keep_i    (beat_keep),
      .verdict_valid_o(verdict_valid),
      .verdict_ready_i(verdict_ready),
      .verdict_ok_o   (verdict_ok)
  );

  // Headers
  logic     hdr_valid;
  rxp_hdr_t hdr;

  cps_rxp_parse u_parse (
      .clk            (clk),
      .rst_n          (rst_n),
      .dbc_cfg_i      (dbc_cfg_i),
      .dbc_gid_table_i(dbc_gid_table_i),
      .pkt_end_valid_i(pkt_end_valid),
      .pkt_end_i      (pkt_end),
      .hdr_valid_o    (hdr_valid),
      .hdr_o          (hdr)
  );

  // QP checks
  logic         checked_valid;
  logic         checked_ready;
  rxp_checked_t checked;

  cps_rxp_check u_check (
      .clk                (clk),
      .rst_n              (rst_n),
      .dbc_pkey_table_i   (dbc_pkey_table_i),
      .hdr_valid_i        (hdr_valid),
      .hdr_i              (hdr),
      .rxp_ctx_req_valid_o(rxp_ctx_req_valid_o),
      .rxp_ctx_req_ready_i(rxp_ctx_req_ready_i),
      .rxp_ctx_req_o      (rxp_ctx_req_o),
      .ctx_rxp_rsp_valid_i(ctx_rxp_rsp_valid_i),
      .ctx_rxp_rsp_i      (ctx_rxp_rsp_i),
      .checked_valid_o    (checked_valid),
      .checked_ready_i    (checked_ready),
      .checked_o          (checked)
  );

  // Dispatch
  logic                 drop_free_valid;
  logic [RxPktIdxW-1:0] drop_free_pkt;

  cps_rxp_disp u_disp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .checked_valid_i     (checked_valid),
      .checked_ready_o     (checked_ready),
      .checked_i           (checked),
      .verdict_valid_i     (verdict_valid),
      .verdict_ready_o     (verdict_ready),
      .verdict_ok_i        (verdict_ok),
      .rxp_rsp_desc_valid_o(rxp_rsp_desc_valid_o),
      .rxp_rsp_desc_ready_i(rxp_rsp_desc_ready_i),
      .rxp_rsp_desc_o      (rxp_rsp_desc_o),
      .rxp_rqc_desc_valid_o(rxp_rqc_desc_valid_o),
      .rxp_rqc_desc_ready_i(rxp_rqc_desc_ready_i),
      .rxp_rqc_desc_o      (rxp_rqc_desc_o),
      .drop_free_valid_o   (drop_free_valid),
      .drop_free_pkt_o     (drop_free_pkt),
      .done_valid_o        (done_valid),
      .cnt_inc_o           (rxp_cnt_inc_o)
  );

  // Ring
  cps_rxp_buf u_buf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ring_wr_en_i        (ring_wr_en),
      .ring_wr_addr_i      (ring_wr_addr),
      .ring_wr_data_i      (ring_wr_data),
      .slot_end_valid_i    (slot_end_valid),
      .slot_end_pkt_i      (slot_end_pkt),
      .slot_end_word_i     (slot_end_word),
      .rsp_rxp_free_valid_i(rsp_rxp_free_valid_i),
      .rsp_rxp_free_pkt_i  (rsp_rxp_free_pkt_i),
      .rqc_rxp_free_valid_i(rqc_rxp_free_valid_i),
      .rqc_rxp_free_pkt_i  (rqc_rxp_free_pkt_i),
      .drop_free_valid_i   (drop_free_valid),
      .drop_free_pkt_i     (drop_free_pkt),
      .reclaim_valid_o     (reclaim_valid),
      .reclaim_words_o     (reclaim_words),
      .rsp_rxp_rd_valid_i  (rsp_rxp_rd_valid_i),
      .rsp_rxp_rd_ready_o  (rsp_rxp_rd_ready_o),
      .rsp_rxp_rd_i        (rsp_rxp_rd_i),
      .rxp_rsp_rd_data_o   (rxp_rsp_rd_data_o),
      .rqc_rxp_rd_valid_i  (rqc_rxp_rd_valid_i),
      .rqc_rxp_rd_ready_o  (rqc_rxp_rd_ready_o),
      .rqc_rxp_rd_i        (rqc_rxp_rd_i),
      .rxp_rqc_rd_data_o   (rxp_rqc_rd_data_o)
  );

endmodule
