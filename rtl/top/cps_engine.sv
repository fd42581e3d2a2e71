// InfiniBand transport engine top level. It joins the doorbell and command
// unit, the context cache, the send and receive paths, translation, DMA and
// completion, and synchronizes the reset that they all share. The read and
// atomic responder is not built yet, so its transmit queue is tied off.
module cps_engine
  import cps_pkg::*;
#(
    parameter int unsigned CTX_ENTRIES    = 256,
    parameter int unsigned MAX_QPS        = 65536,
    parameter int unsigned RESP_RESOURCES = 16,
    parameter int unsigned XLATE_ENTRIES  = 512
) (
    input logic clk,
    input logic rst_n,

    // Register and doorbell slave
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [LiteAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [LiteDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [LiteAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [LiteDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // Host memory master
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,
    output logic [   AxiIdW-1:0] m_axi_awid,
    output logic [HostAddrW-1:0] m_axi_awaddr,
    output logic [  AxiLenW-1:0] m_axi_awlen,
    output logic [          2:0] m_axi_awsize,
    output logic [          1:0] m_axi_awburst,
    output logic [          3:0] m_axi_awcache,
    output logic [          2:0] m_axi_awprot,
    output logic                 m_axi_wvalid,
    input  logic                 m_axi_wready,
    output logic [    DataW-1:0] m_axi_wdata,
    output logic [    KeepW-1:0] m_axi_wstrb,
    output logic                 m_axi_wlast,
    input  logic                 m_axi_bvalid,
    output logic                 m_axi_bready,
    input  logic [   AxiIdW-1:0] m_axi_bid,
    input  logic [          1:0] m_axi_bresp,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    output logic [   AxiIdW-1:0] m_axi_arid,
    output logic [HostAddrW-1:0] m_axi_araddr,
    output logic [  AxiLenW-1:0] m_axi_arlen,
    output logic [          2:0] m_axi_arsize,
    output logic [          1:0] m_axi_arburst,
    output logic [          3:0] m_axi_arcache,
    output logic [          2:0] m_axi_arprot,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,
    input  logic [   AxiIdW-1:0] m_axi_rid,
    input  logic [    DataW-1:0] m_axi_rdata,
    input  logic [          1:0] m_axi_rresp,
    input  logic                 m_axi_rlast,

    // Link transmit
    output logic             m_axis_tx_tvalid,
    input  logic             m_axis_tx_tready,
    output logic [DataW-1:0] m_axis_tx_tdata,
    output logic [KeepW-1:0] m_axis_tx_tkeep,
    output logic             m_axis_tx_tlast,

    // Link receive
    input  logic             s_axis_rx_tvalid,
    output logic             s_axis_rx_tready,
    input  logic [DataW-1:0] s_axis_rx_tdata,
    input  logic [KeepW-1:0] s_axis_rx_tkeep,
    input  logic             s_axis_rx_tlast,
    input  logic             s_axis_rx_tuser
);

  // Build-time checks
  if (CTX_ENTRIES < 32 || CTX_ENTRIES > 1024 || (CTX_ENTRIES & (CTX_ENTRIES - 1)) != 0) begin : g_bad_ctx
    $error("CTX_ENTRIES must be a power of two from 32 to 1024");
  end
  if (MAX_QPS < 64 || MAX_QPS > 65536 || (MAX_QPS & (MAX_QPS - 1)) != 0) begin : g_bad_qps
    $error("MAX_QPS must be a power of two from 64 to 65536");
  end
  if (RESP_RESOURCES < 1 || RESP_RESOURCES > 16) begin : g_bad_resources
    $error("RESP_RESOURCES must be from 1 to 16");
  end
  if (XLATE_ENTRIES < 64 || XLATE_ENTRIES > 2048 || (XLATE_ENTRIES & (XLATE_ENTRIES - 1)) != 0)
  begin : g_bad_xlate
    $error("XLATE_ENTRIES must be a power of two from 64 to 2048");
  end
  if ($bits(
          qpc_common_t
      ) != CtxBankW || $bits(
          qpc_req_t
      ) != CtxBankW || $bits(
          qpc_resp_t
      ) != CtxBankW) begin : g_bad_qpc
    $error("each QP context bank must be exactly one 256-bit line");
  end
  if ($bits(
          cqc_t
      ) != CtxBankW || $bits(
          srqc_t
      ) != CtxBankW || $bits(
          ah_t
      ) != CtxBankW) begin : g_bad_cs
    $error("CQ, SRQ and address-handle contexts must be exactly 256 bits");
  end
  if ($bits(
          send_wqe_t
      ) != DataW || $bits(
          recv_wqe_t
      ) != RecvWqeStride * 8 || $bits(
          cqe_t
      ) != CqeStride * 8 || $bits(
          key_entry_t
      ) != KeyStride * 8) begin : g_bad_layout
    $error("a host-memory layout does not match its stride");
  end

  // Reset synchronizer
  logic rst_sync_n;

  cps_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n)
  );


  // Completion unit channels
  logic [NumCounters-1:0] cqe_cnt_inc;
  logic [NumEqs-1:0] cqe_dbc_eq_err;
  logic [NumEqs-1:0] cqe_dbc_msi_err;
  ctx_req_t cqe_ctx_req;
  logic cqe_ctx_req_ready;
  logic cqe_ctx_req_valid;
  qp_err_req_t cqe_dbc_err;
  logic cqe_dbc_err_ready;
  logic cqe_dbc_err_valid;
  qp_flush_t dbc_cqe_flush;
  logic cqe_dbc_flush_ready;
  logic dbc_cqe_flush_valid;
  logic sch_cqe_drained_valid;
  logic [RspSeqW-1:0] rsp_cqe_handed;
  logic [RspSeqW-1:0] rsp_cqe_done;
  logic [2:0] rsp_cqe_queued;
  logic [CqeNums-1:0] rsp_dma_cqe_failed;
  logic sch_cqe_drained_ready;
  logic [QpnW-1:0] sch_cqe_drained_qpn;
  logic [CqnW-1:0] sch_cqe_drained_cqn;
  dma_wr_beat_t cqe_dma_wr_beat;
  logic cqe_dma_wr_beat_ready;
  logic cqe_dma_wr_beat_valid;
  dma_wr_req_t cqe_dma_wr_req;
  logic cqe_dma_wr_req_ready;
  logic cqe_dma_wr_req_valid;

  // Context cache channels
  ctx_rsp_t ctx_cqe_rsp;
  logic ctx_cqe_rsp_valid;
  ctx_rsp_t ctx_dbc_rsp;
  logic ctx_dbc_rsp_valid;
  dma_rd_req_t ctx_dma_rd_req;
  logic ctx_dma_rd_req_ready;
  logic ctx_dma_rd_req_valid;
  dma_wr_beat_t ctx_dma_wr_beat;
  logic ctx_dma_wr_beat_ready;
  logic ctx_dma_wr_beat_valid;
  dma_wr_req_t ctx_dma_wr_req;
  logic ctx_dma_wr_req_ready;
  logic ctx_dma_wr_req_valid;
  ctx_rsp_t ctx_rqc_rsp;
  logic ctx_rqc_rsp_valid;
  ctx_rsp_t ctx_rqc_lane1_rsp;
  logic ctx_rqc_lane1_rsp_valid;
  ah_rsp_t ctx_rsp_ah_rsp;
  logic ctx_rsp_ah_rsp_valid;
  ctx_rsp_t ctx_rsp_rsp;
  logic ctx_rsp_rsp_valid;
  ctx_rsp_t ctx_rxp_rsp;
  logic ctx_rxp_rsp_valid;
  ah_rsp_t ctx_sch_ah_rsp;
  logic ctx_sch_ah_rsp_valid;
  ctx_rsp_t ctx_sch_rsp;
  logic ctx_sch_rsp_valid;

  // Doorbell and command unit channels
  cfg_t dbc_cfg;
  ctx_req_t dbc_ctx_req;
  logic dbc_ctx_req_ready;
  logic dbc_ctx_req_valid;
  dma_rd_req_t dbc_dma_rd_req;
  logic dbc_dma_rd_req_ready;
  logic dbc_dma_rd_req_valid;
  dma_wr_beat_t dbc_dma_wr_beat;
  logic dbc_dma_wr_beat_ready;
  logic dbc_dma_wr_beat_valid;
  dma_wr_req_t dbc_dma_wr_req;
  logic dbc_dma_wr_req_ready;
  logic dbc_dma_wr_req_valid;
  epoch_note_t dbc_epoch_note;
  logic dbc_epoch_note_valid;
  logic dbc_rsp_srq_gone_valid;
  logic [SrqnW-1:0] dbc_rsp_srq_gone;
  logic [GidEntries-1:0][GidW-1:0] dbc_gid_table;
  mtt_inv_req_t dbc_mtt_inv_req;
  logic dbc_mtt_inv_req_ready;
  logic dbc_mtt_inv_req_valid;
  logic [PkeyEntries-1:0][PkeyW-1:0] dbc_pkey_table;
  logic dbc_sch_defer_pending;
  sq_note_t dbc_sch_note;
  logic dbc_sch_note_ready;
  logic dbc_sch_note_valid;

  // DMA channels
  logic dma_cqe_wr_done;
  logic [DmaCookieW-1:0] dma_cqe_wr_done_cookie;
  logic [DmaCookieW-1:0] dma_cqe_msi_cookie;
  dma_msi_t cqe_dma_msi;
  logic dma_ctx_wr_done;
  logic [DmaCookieW-1:0] dma_ctx_wr_done_cookie;
  logic dma_dbc_wr_done;
  logic [DmaCookieW-1:0] dma_dbc_wr_done_cookie;
  logic dma_mtt_wr_done;
  logic [DmaCookieW-1:0] dma_mtt_wr_done_cookie;
  dma_rd_rsp_t dma_rd_rsp;
  logic dma_rd_rsp_valid;
  logic dma_rsp_wr_done;
  logic [DmaCookieW-1:0] dma_rsp_wr_done_cookie;
  logic [PayTicketW-1:0] dma_sch_pay_ticket;
  logic [PayTickets-1:0] dma_txb_landed;
  dma_pay_beat_t dma_txb_pay_beat;
  logic [1:0][NumCounters-1:0] dma_cnt_inc;

  logic dma_ctx_wr_done_error;
  logic dma_rsp_wr_done_error;
  logic dma_cqe_wr_done_error;
  logic dma_mtt_wr_done_error;
  ctx_host_err_t ctx_cqe_err;
  logic ctx_cqe_err_ready;
  logic ctx_cqe_err_valid;
  logic dma_dbc_wr_done_error;

  // Invalidation fence
  logic mtt_dma_fence_valid;
  logic mtt_dma_fence_ready;
  logic dma_mtt_fence_done;
  logic dma_txb_pay_beat_ready;
  logic dma_txb_pay_beat_valid;

  // Translation channels
  mtt_inv_rsp_t mtt_dbc_inv_rsp;
  logic mtt_dbc_inv_rsp_valid;
  dma_rd_req_t mtt_dma_rd_req;
  logic mtt_dma_rd_req_ready;
  logic mtt_dma_rd_req_valid;
  dma_wr_beat_t mtt_dma_wr_beat;
  logic mtt_dma_wr_beat_ready;
  logic mtt_dma_wr_beat_valid;
  dma_wr_req_t mtt_dma_wr_req;
  logic mtt_dma_wr_req_ready;
  logic mtt_dma_wr_req_valid;
  mtt_rsp_t mtt_rsp_rsp;
  logic mtt_rsp_rsp_ready;
  logic mtt_rsp_rsp_valid;
  mtt_rsp_t mtt_sch_rsp;
  logic mtt_sch_rsp_ready;
  logic mtt_sch_rsp_valid;

  // Responder SRQ lock channels
  logic rsp_ctx_srq_req_valid;
  logic rsp_ctx_srq_req_ready;
  ctx_req_t rsp_ctx_srq_req;
  logic ctx_rsp_srq_rsp_valid;
  ctx_rsp_t ctx_rsp_srq_rsp;

  // Requester completion channels
  logic [NumCounters-1:0] rqc_cnt_inc;
  cqe_req_t rqc_cqe_req;
  logic rqc_cqe_req_ready;
  logic rqc_cqe_req_valid;
  logic [RqcCqeCountW-1:0] rqc_cqe_queued;
  ctx_req_t rqc_ctx_req;
  logic rqc_ctx_req_ready;
  logic rqc_ctx_req_valid;
  ctx_req_t rqc_ctx_lane1_req;
  logic rqc_ctx_lane1_req_ready;
  logic rqc_ctx_lane1_req_valid;
  qp_err_req_t rqc_dbc_err;
  logic rqc_dbc_err_ready;
  logic rqc_dbc_err_valid;
  epoch_note_t rqc_epoch_note;
  logic rqc_epoch_note_valid;
  logic sch_rqc_park_valid;
  logic [ActIdxW-1:0] sch_rqc_park_idx;
  logic sch_rqc_nak_valid;
  logic [ActIdxW-1:0] sch_rqc_nak_idx;
  logic [QpnW-1:0] sch_rqc_nak_qpn;
  logic rqc_sch_wake_valid;
  logic [QpnW-1:0] rqc_sch_wake_qpn;
  logic rqc_sch_wake_held;
  logic [ActIdxW-1:0] rqc_sch_wake_idx;
  logic [RxPktIdxW-1:0] rqc_rxp_free_pkt;
  logic rqc_rxp_free_valid;
  rxbuf_rd_req_t rqc_rxp_rd;
  logic rqc_rxp_rd_ready;
  logic rqc_rxp_rd_valid;
  logic [ActIdxW-1:0] rqc_sch_psn_idx;
  sch_retire_req_t rqc_sch_retire;
  logic rqc_sch_retire_ready;
  logic rqc_sch_retire_valid;
  logic sch_rqc_sent_valid;
  sch_sent_note_t sch_rqc_sent;
  logic [TimeW-1:0] rqc_sch_tick;

  // Responder channels
  logic [NumCounters-1:0] rsp_cnt_inc;
  cqe_req_t rsp_cqe_req;
  logic rsp_cqe_req_ready;
  logic rsp_cqe_req_valid;
  ah_req_t rsp_ctx_ah_req;
  logic rsp_ctx_ah_req_ready;
  logic rsp_ctx_ah_req_valid;
  ctx_req_t rsp_ctx_req;
  logic rsp_ctx_req_ready;
  logic rsp_ctx_req_valid;
  qp_err_req_t rsp_dbc_err;
  logic [SrqnW-1:0] rsp_cqe_srq;
  logic rsp_cqe_srq_ready;
  logic rsp_cqe_srq_valid;
  logic rsp_dbc_err_ready;
  logic rsp_dbc_err_valid;
  dma_rd_req_t rsp_dma_rd_req;
  logic rsp_dma_rd_req_ready;
  logic rsp_dma_rd_req_valid;
  dma_wr_beat_t rsp_dma_wr_beat;
  logic rsp_dma_wr_beat_ready;
  logic rsp_dma_wr_beat_valid;
  dma_wr_req_t rsp_dma_wr_req;
  logic rsp_dma_wr_req_ready;
  logic rsp_dma_wr_req_valid;
  mtt_req_t rsp_mtt_req;
  mtt_inv_req_t rsp_mtt_inv_req;
  logic rsp_mtt_inv_req_valid;
  logic rsp_mtt_inv_req_ready;
  mtt_inv_rsp_t mtt_rsp_inv_rsp;
  logic mtt_rsp_inv_rsp_valid;
  logic rsp_mtt_used;
  logic [1:0] rsp_mtt_drop;
  logic rsp_mtt_keep;
  logic rsp_mtt_active;
  logic rsp_mtt_settle;
  logic mtt_rsp_inv_accept;
  logic [KeyIdxW-1:0] mtt_rsp_inv_idx;
  logic rdr_mtt_keep;
  logic rdr_mtt_used;
  logic rdr_mtt_drop;
  logic rqc_mtt_keep;
  logic rqc_mtt_used;
  logic rsp_mtt_req_ready;
  logic rsp_mtt_req_valid;
  logic [RxPktIdxW-1:0] rsp_rxp_free_pkt;
  logic rsp_rxp_free_valid;
  rxbuf_rd_req_t rsp_rxp_rd;
  logic rsp_rxp_rd_ready;
  logic rsp_rxp_rd_valid;
  tx_job_t rsp_txb_ack;
  logic rsp_txb_ack_valid;

  // Receive parser channels
  logic [NumCounters-1:0] rxp_cnt_inc;
  ctx_req_t rxp_ctx_req;
  logic rxp_ctx_req_ready;
  logic rxp_ctx_req_valid;
  rx_desc_t rxp_rqc_desc;
  logic rxp_rqc_desc_ready;
  logic rxp_rqc_desc_valid;
  logic [DataW-1:0] rxp_rqc_rd_data;
  rx_desc_t rxp_rsp_desc;
  logic rxp_rsp_desc_ready;
  logic rxp_rsp_desc_valid;
  logic [DataW-1:0] rxp_rsp_rd_data;

  // Scheduler channels
  logic [NumCounters-1:0] sch_cnt_inc;
  ah_req_t sch_ctx_ah_req;
  logic sch_ctx_ah_req_ready;
  logic sch_ctx_ah_req_valid;
  ctx_req_t sch_ctx_req;
  logic sch_ctx_req_ready;
  logic sch_ctx_req_valid;
  defer_req_t sch_dbc_defer;
  logic sch_dbc_defer_ready;
  logic sch_dbc_defer_valid;
  logic sch_dbc_room;
  logic sch_dma_free_ready;
  logic [PayTicketW-1:0] sch_dma_free_ticket;
  logic sch_dma_free_valid;
  dma_pay_req_t sch_dma_pay_req;
  logic sch_dma_pay_req_ready;
  logic sch_dma_pay_req_valid;
  logic dma_sch_pay_taken;
  dma_rd_req_t sch_dma_rd_req;
  logic sch_dma_rd_req_ready;
  logic sch_dma_rd_req_valid;
  mtt_req_t sch_mtt_req;
  mtt_inv_req_t sch_mtt_inv_req;
  logic sch_mtt_inv_req_ready;
  logic sch_mtt_inv_req_valid;
  mtt_inv_rsp_t mtt_sch_inv_rsp;
  logic mtt_sch_inv_rsp_valid;
  logic sch_mtt_req_ready;
  logic sch_mtt_req_valid;
  logic sch_mtt_cancel;
  mtt_req_t sch_mtt_retx_req;
  logic sch_mtt_retx_req_valid;
  logic sch_mtt_retx_req_ready;
  mtt_rsp_t mtt_sch_retx_rsp;
  logic mtt_sch_retx_rsp_valid;
  logic mtt_sch_retx_rsp_ready;
  logic sch_mtt_retx_cancel;
  sch_cpl_req_t sch_rqc_cpl;
  logic sch_rqc_cpl_ready;
  logic sch_rqc_cpl_valid;
  logic [PsnW-1:0] sch_rqc_next_psn;
  logic sch_rqc_retx;
  logic [PsnW-1:0] sch_rqc_retx_end;
  logic sch_rqc_resume;
  sch_retire_rec_t sch_rqc_rec;
  sch_retire_stop_t sch_rqc_stop;
  logic sch_rqc_rec_ready;
  logic sch_rqc_rec_valid;
  tx_job_t sch_txb_req;
  logic sch_txb_req_ready;
  logic sch_txb_req_valid;
  tx_job_t sch_txb_retx;
  logic sch_txb_retx_ready;
  logic sch_txb_retx_valid;
  sq_retire_note_t sch_txb_retire_note;
  logic sch_txb_retire_note_valid;

  // Packet builder channels
  logic [NumCounters-1:0] txb_cnt_inc;
  sch_cpl_req_t txb_sch_cpl;
  logic txb_sch_cpl_ready;
  logic txb_sch_cpl_valid;
  logic txb_sch_cpl_drop;
  logic txb_sch_req_pop;
  logic txb_sch_retx_pop;
  logic txb_sch_drop;
  logic txb_sch_sent;
  txb_host_err_t txb_rqc_err;
  logic txb_rqc_err_ready;
  logic txb_rqc_err_valid;
  dma_pay_rd_t txb_dma_pay_rd;
  logic txb_dma_pay_rd_ready;
  logic txb_dma_pay_rd_valid;

  // The scheduler reports its errors and counts through requester completion
  assign sch_cnt_inc = '0;

  // Read and atomic responder channels
  logic rsp_rdr_req_valid;
  logic rsp_rdr_req_ready;
  rsp_rdr_req_t rsp_rdr_req;
  logic rdr_rsp_retire_valid;
  rdr_rsp_retire_t rdr_rsp_retire;
  logic rdr_txb_rd_valid;
  logic rdr_txb_rd_ready;
  tx_job_t rdr_txb_rd;
  logic txb_rdr_rd_pop;
  logic rdr_mtt_req_valid;
  logic rdr_mtt_req_ready;
  mtt_req_t rdr_mtt_req;
  logic mtt_rdr_rsp_valid;
  logic mtt_rdr_rsp_ready;
  mtt_rsp_t mtt_rdr_rsp;
  logic rdr_dma_rd_req_valid;
  logic rdr_dma_rd_req_ready;
  dma_rd_req_t rdr_dma_rd_req;
  logic rdr_dma_pay_req_valid;
  logic rdr_dma_pay_req_ready;
  dma_pay_req_t rdr_dma_pay_req;
  logic [PayTicketW-1:0] dma_rdr_pay_ticket;
  logic rdr_dma_wr_req_valid;
  logic rdr_dma_wr_req_ready;
  dma_wr_req_t rdr_dma_wr_req;
  logic rdr_dma_wr_beat_valid;
  logic rdr_dma_wr_beat_ready;
  dma_wr_beat_t rdr_dma_wr_beat;
  logic dma_rdr_wr_done;
  logic dma_rdr_wr_done_error;
  logic [DmaCookieW-1:0] dma_rdr_wr_done_cookie;
  logic rdr_rsp_atomic_done_valid;
  logic [QpnW-1:0] rdr_rsp_atomic_done_qpn;
  logic rdr_rsp_dup_drop;
  logic rdr_rsp_dup_miss;
  qp_err_req_t rdr_dbc_err;
  logic rdr_dbc_err_ready;
  logic rdr_dbc_err_valid;
  logic [DeferReadLogMax-1:0] rdr_cqe_ring_err;
  logic rdr_cqe_ring_err_ready;
  logic rdr_cqe_ring_err_valid;
  logic [QpnW-1:0] rsp_rdr_busy_qpn;
  logic rdr_rsp_busy;
  logic [NumCounters-1:0] rsp_rdr_cnt_inc;

  // Duplicate atomics that the read responder leaves unanswered
  always_comb begin
    rsp_rdr_cnt_inc = rsp_cnt_inc;
    rsp_rdr_cnt_inc[CntDupDrops] = rdr_rsp_dup_drop || rdr_rsp_dup_miss;
  end

  // Requester completion's translations and host writes for READ responses
  // and atomic results
  logic rqc_mtt_req_valid;
  mtt_req_t rqc_mtt_req;
  logic mtt_rqc_rsp_ready;
  logic rqc_dma_wr_req_valid;
  dma_wr_req_t rqc_dma_wr_req;
  logic rqc_dma_wr_beat_valid;
  dma_wr_beat_t rqc_dma_wr_beat;
  logic rqc_mtt_req_ready;
  logic mtt_rqc_rsp_valid;
  mtt_rsp_t mtt_rqc_rsp;
  logic rqc_dma_wr_req_ready;
  logic rqc_dma_wr_beat_ready;
  logic dma_rqc_wr_done;
  logic dma_rqc_wr_done_error;
  logic [DmaCookieW-1:0] dma_rqc_wr_done_cookie;


  cps_dbc #(
      .MAX_QPS(MAX_QPS)
  ) u_dbc (
      .clk(clk),
      .rst_n(rst_sync_n),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_awaddr_i(s_axil_awaddr),
      .s_axil_awprot_i(s_axil_awprot),
      .s_axil_wvalid_i(s_axil_wvalid),
      .s_axil_wready_o(s_axil_wready),
      .s_axil_wdata_i(s_axil_wdata),
      .s_axil_wstrb_i(s_axil_wstrb),
      .s_axil_bvalid_o(s_axil_bvalid),
      .s_axil_bready_i(s_axil_bready),
      .s_axil_bresp_o(s_axil_bresp),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_araddr_i(s_axil_araddr),
      .s_axil_arprot_i(s_axil_arprot),
      .s_axil_rvalid_o(s_axil_rvalid),
      .s_axil_rready_i(s_axil_rready),
      .s_axil_rdata_o(s_axil_rdata),
      .s_axil_rresp_o(s_axil_rresp),
      .dbc_cfg_o(dbc_cfg),
      .dbc_pkey_table_o(dbc_pkey_table),
      .dbc_gid_table_o(dbc_gid_table),
      .rxp_cnt_inc_i(rxp_cnt_inc),
      .txb_cnt_inc_i(txb_cnt_inc),
      .rsp_cnt_inc_i(rsp_rdr_cnt_inc),
      .rqc_cnt_inc_i(rqc_cnt_inc),
      .cqe_cnt_inc_i(cqe_cnt_inc),
      .cqe_dbc_eq_err_i(cqe_dbc_eq_err),
      .cqe_dbc_msi_err_i(cqe_dbc_msi_err),
      .sch_cnt_inc_i(sch_cnt_inc),
      .dma_cnt_inc_i(dma_cnt_inc),
      .dbc_ctx_req_valid_o(dbc_ctx_req_valid),
      .dbc_ctx_req_ready_i(dbc_ctx_req_ready),
      .dbc_ctx_req_o(dbc_ctx_req),
      .ctx_dbc_rsp_valid_i(ctx_dbc_rsp_valid),
      .ctx_dbc_rsp_i(ctx_dbc_rsp),
      .dbc_dma_rd_req_valid_o(dbc_dma_rd_req_valid),
      .dbc_dma_rd_req_ready_i(dbc_dma_rd_req_ready),
      .dbc_dma_rd_req_o(dbc_dma_rd_req),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid),
      .dma_rd_rsp_i(dma_rd_rsp),
      .dbc_dma_wr_req_valid_o(dbc_dma_wr_req_valid),
      .dbc_dma_wr_req_ready_i(dbc_dma_wr_req_ready),
      .dbc_dma_wr_req_o(dbc_dma_wr_req),
      .dbc_dma_wr_beat_valid_o(dbc_dma_wr_beat_valid),
      .dbc_dma_wr_beat_ready_i(dbc_dma_wr_beat_ready),
      .dbc_dma_wr_beat_o(dbc_dma_wr_beat),
      .dma_dbc_wr_done_i(dma_dbc_wr_done),
      .dma_dbc_wr_done_error_i(dma_dbc_wr_done_error),
      .dma_dbc_wr_done_cookie_i(dma_dbc_wr_done_cookie),
      .dbc_sch_note_valid_o(dbc_sch_note_valid),
      .dbc_sch_note_ready_i(dbc_sch_note_ready),
      .dbc_sch_note_o(dbc_sch_note),
      .sch_dbc_defer_valid_i(sch_dbc_defer_valid),
      .sch_dbc_defer_ready_o(sch_dbc_defer_ready),
      .sch_dbc_defer_i(sch_dbc_defer),
      .sch_dbc_room_i(sch_dbc_room),
      .dbc_sch_defer_pending_o(dbc_sch_defer_pending),
      .dbc_epoch_note_valid_o(dbc_epoch_note_valid),
      .dbc_epoch_note_o(dbc_epoch_note),
      .dbc_rsp_srq_gone_valid_o(dbc_rsp_srq_gone_valid),
      .dbc_rsp_srq_gone_o(dbc_rsp_srq_gone),
      .dbc_mtt_inv_req_valid_o(dbc_mtt_inv_req_valid),
      .dbc_mtt_inv_req_ready_i(dbc_mtt_inv_req_ready),
      .dbc_mtt_inv_req_o(dbc_mtt_inv_req),
      .mtt_dbc_inv_rsp_valid_i(mtt_dbc_inv_rsp_valid),
      .mtt_dbc_inv_rsp_i(mtt_dbc_inv_rsp),
      // The scheduler reports its errors through requester completion, so
      // its error port carries the read responder's lost ring entries
      .sch_dbc_err_valid_i(rdr_dbc_err_valid),
      .sch_dbc_err_ready_o(rdr_dbc_err_ready),
      .sch_dbc_err_i(rdr_dbc_err),
      .rsp_dbc_err_valid_i(rsp_dbc_err_valid),
      .rsp_dbc_err_ready_o(rsp_dbc_err_ready),
      .rsp_dbc_err_i(rsp_dbc_err),
      .rqc_dbc_err_valid_i(rqc_dbc_err_valid),
      .rqc_dbc_err_ready_o(rqc_dbc_err_ready),
      .rqc_dbc_err_i(rqc_dbc_err),
      .cqe_dbc_err_valid_i(cqe_dbc_err_valid),
      .cqe_dbc_err_ready_o(cqe_dbc_err_ready),
      .cqe_dbc_err_i(cqe_dbc_err),
      .dbc_cqe_flush_valid_o(dbc_cqe_flush_valid),
      .cqe_dbc_flush_ready_i(cqe_dbc_flush_ready),
      .dbc_cqe_flush_o(dbc_cqe_flush)
  );

  cps_ctx #(
      .CTX_ENTRIES(CTX_ENTRIES),
      .MAX_QPS(MAX_QPS)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .dbc_cfg_i(dbc_cfg),
      .dbc_ctx_req_valid_i(dbc_ctx_req_valid),
      .dbc_ctx_req_ready_o(dbc_ctx_req_ready),
      .dbc_ctx_req_i(dbc_ctx_req),
      .ctx_dbc_rsp_valid_o(ctx_dbc_rsp_valid),
      .ctx_dbc_rsp_o(ctx_dbc_rsp),
      .sch_ctx_req_valid_i(sch_ctx_req_valid),
      .sch_ctx_req_ready_o(sch_ctx_req_ready),
      .sch_ctx_req_i(sch_ctx_req),
      .ctx_sch_rsp_valid_o(ctx_sch_rsp_valid),
      .ctx_sch_rsp_o(ctx_sch_rsp),
      .rsp_ctx_req_valid_i(rsp_ctx_req_valid),
      .rsp_ctx_req_ready_o(rsp_ctx_req_ready),
      .rsp_ctx_req_i(rsp_ctx_req),
      .ctx_rsp_rsp_valid_o(ctx_rsp_rsp_valid),
      .ctx_rsp_rsp_o(ctx_rsp_rsp),
      .rsp_ctx_rsp_room_i(1'b1),
      .rqc_ctx_req_valid_i(rqc_ctx_req_valid),
      .rqc_ctx_req_ready_o(rqc_ctx_req_ready),
      .rqc_ctx_req_i(rqc_ctx_req),
      .ctx_rqc_rsp_valid_o(ctx_rqc_rsp_valid),
      .ctx_rqc_rsp_o(ctx_rqc_rsp),
      .rqc_ctx_lane1_req_valid_i(rqc_ctx_lane1_req_valid),
      .rqc_ctx_lane1_req_ready_o(rqc_ctx_lane1_req_ready),
      .rqc_ctx_lane1_req_i(rqc_ctx_lane1_req),
      .ctx_rqc_lane1_rsp_valid_o(ctx_rqc_lane1_rsp_valid),
      .ctx_rqc_lane1_rsp_o(ctx_rqc_lane1_rsp),
      .cqe_ctx_req_valid_i(cqe_ctx_req_valid),
      .cqe_ctx_req_ready_o(cqe_ctx_req_ready),
      .cqe_ctx_req_i(cqe_ctx_req),
      .ctx_cqe_rsp_valid_o(ctx_cqe_rsp_valid),
      .ctx_cqe_rsp_o(ctx_cqe_rsp),
      .rsp_ctx_srq_req_valid_i(rsp_ctx_srq_req_valid),
      .rsp_ctx_srq_req_ready_o(rsp_ctx_srq_req_ready),
      .rsp_ctx_srq_req_i(rsp_ctx_srq_req),
      .ctx_rsp_srq_rsp_valid_o(ctx_rsp_srq_rsp_valid),
      .ctx_rsp_srq_rsp_o(ctx_rsp_srq_rsp),
      .rxp_ctx_req_valid_i(rxp_ctx_req_valid),
      .rxp_ctx_req_ready_o(rxp_ctx_req_ready),
      .rxp_ctx_req_i(rxp_ctx_req),
      .ctx_rxp_rsp_valid_o(ctx_rxp_rsp_valid),
      .ctx_rxp_rsp_o(ctx_rxp_rsp),
      .sch_ctx_ah_req_valid_i(sch_ctx_ah_req_valid),
      .sch_ctx_ah_req_ready_o(sch_ctx_ah_req_ready),
      .sch_ctx_ah_req_i(sch_ctx_ah_req),
      .ctx_sch_ah_rsp_valid_o(ctx_sch_ah_rsp_valid),
      .ctx_sch_ah_rsp_o(ctx_sch_ah_rsp),
      .rsp_ctx_ah_req_valid_i(rsp_ctx_ah_req_valid),
      .rsp_ctx_ah_req_ready_o(rsp_ctx_ah_req_ready),
      .rsp_ctx_ah_req_i(rsp_ctx_ah_req),
      .ctx_rsp_ah_rsp_valid_o(ctx_rsp_ah_rsp_valid),
      .ctx_rsp_ah_rsp_o(ctx_rsp_ah_rsp),
      .ctx_dma_rd_req_valid_o(ctx_dma_rd_req_valid),
      .ctx_dma_rd_req_ready_i(ctx_dma_rd_req_ready),
      .ctx_dma_rd_req_o(ctx_dma_rd_req),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid),
      .dma_rd_rsp_i(dma_rd_rsp),
      .ctx_dma_wr_req_valid_o(ctx_dma_wr_req_valid),
      .ctx_dma_wr_req_ready_i(ctx_dma_wr_req_ready),
      .ctx_dma_wr_req_o(ctx_dma_wr_req),
      .ctx_dma_wr_beat_valid_o(ctx_dma_wr_beat_valid),
      .ctx_dma_wr_beat_ready_i(ctx_dma_wr_beat_ready),
      .ctx_dma_wr_beat_o(ctx_dma_wr_beat),
      .dma_ctx_wr_done_i(dma_ctx_wr_done),
      .dma_ctx_wr_done_error_i(dma_ctx_wr_done_error),
      .dma_ctx_wr_done_cookie_i(dma_ctx_wr_done_cookie),
      .ctx_cqe_err_valid_o(ctx_cqe_err_valid),
      .ctx_cqe_err_ready_i(ctx_cqe_err_ready),
      .ctx_cqe_err_o(ctx_cqe_err)
  );

  cps_sch #(
      .CTX_ENTRIES (CTX_ENTRIES),
      .TxbReqDepth (cps_txb_pkg::ReqDepth),
      .TxbRetxDepth(cps_txb_pkg::RetxDepth)
  ) u_sch (
      .clk(clk),
      .rst_n(rst_sync_n),
      .dbc_sch_note_valid_i(dbc_sch_note_valid),
      .dbc_sch_note_ready_o(dbc_sch_note_ready),
      .dbc_sch_note_i(dbc_sch_note),
      .sch_dbc_defer_valid_o(sch_dbc_defer_valid),
      .sch_dbc_defer_ready_i(sch_dbc_defer_ready),
      .sch_dbc_defer_o(sch_dbc_defer),
      .sch_dbc_room_o(sch_dbc_room),
      .dbc_sch_defer_pending_i(dbc_sch_defer_pending),
      .dbc_epoch_note_valid_i(dbc_epoch_note_valid),
      .dbc_epoch_note_i(dbc_epoch_note),
      .sch_ctx_req_valid_o(sch_ctx_req_valid),
      .sch_ctx_req_ready_i(sch_ctx_req_ready),
      .sch_ctx_req_o(sch_ctx_req),
      .ctx_sch_rsp_valid_i(ctx_sch_rsp_valid),
      .ctx_sch_rsp_i(ctx_sch_rsp),
      .sch_ctx_ah_req_valid_o(sch_ctx_ah_req_valid),
      .sch_ctx_ah_req_ready_i(sch_ctx_ah_req_ready),
      .sch_ctx_ah_req_o(sch_ctx_ah_req),
      .ctx_sch_ah_rsp_valid_i(ctx_sch_ah_rsp_valid),
      .ctx_sch_ah_rsp_i(ctx_sch_ah_rsp),
      .sch_mtt_req_valid_o(sch_mtt_req_valid),
      .sch_mtt_req_ready_i(sch_mtt_req_ready),
      .sch_mtt_req_o(sch_mtt_req),
      .mtt_sch_rsp_valid_i(mtt_sch_rsp_valid),
      .mtt_sch_rsp_ready_o(mtt_sch_rsp_ready),
      .mtt_sch_rsp_i(mtt_sch_rsp),
      .sch_mtt_cancel_o(sch_mtt_cancel),
      .sch_mtt_retx_req_valid_o(sch_mtt_retx_req_valid),
      .sch_mtt_retx_req_ready_i(sch_mtt_retx_req_ready),
      .sch_mtt_retx_req_o(sch_mtt_retx_req),
      .mtt_sch_retx_rsp_valid_i(mtt_sch_retx_rsp_valid),
      .mtt_sch_retx_rsp_ready_o(mtt_sch_retx_rsp_ready),
      .mtt_sch_retx_rsp_i(mtt_sch_retx_rsp),
      .sch_mtt_retx_cancel_o(sch_mtt_retx_cancel),
      .sch_mtt_inv_req_valid_o(sch_mtt_inv_req_valid),
      .sch_mtt_inv_req_ready_i(sch_mtt_inv_req_ready),
      .sch_mtt_inv_req_o(sch_mtt_inv_req),
      .mtt_sch_inv_rsp_valid_i(mtt_sch_inv_rsp_valid),
      .mtt_sch_inv_rsp_i(mtt_sch_inv_rsp),
      .sch_dma_rd_req_valid_o(sch_dma_rd_req_valid),
      .sch_dma_rd_req_ready_i(sch_dma_rd_req_ready),
      .sch_dma_rd_req_o(sch_dma_rd_req),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid),
      .dma_rd_rsp_i(dma_rd_rsp),
      .sch_dma_pay_req_valid_o(sch_dma_pay_req_valid),
      .sch_dma_pay_req_ready_i(sch_dma_pay_req_ready),
      .sch_dma_pay_req_o(sch_dma_pay_req),
      .dma_sch_pay_taken_i(dma_sch_pay_taken),
      .dma_sch_pay_ticket_i(dma_sch_pay_ticket),
      .sch_dma_free_valid_o(sch_dma_free_valid),
      .sch_dma_free_ready_i(sch_dma_free_ready),
      .sch_dma_free_ticket_o(sch_dma_free_ticket),
      .sch_txb_req_valid_o(sch_txb_req_valid),
      .sch_txb_req_ready_i(sch_txb_req_ready),
      .sch_txb_req_o(sch_txb_req),
      .sch_txb_retx_valid_o(sch_txb_retx_valid),
      .sch_txb_retx_ready_i(sch_txb_retx_ready),
      .sch_txb_retx_o(sch_txb_retx),
      .sch_txb_retire_note_valid_o(sch_txb_retire_note_valid),
      .sch_txb_retire_note_o(sch_txb_retire_note),
      .txb_sch_cpl_valid_i(txb_sch_cpl_valid),
      .txb_sch_cpl_ready_o(txb_sch_cpl_ready),
      .txb_sch_cpl_i(txb_sch_cpl),
      .txb_sch_cpl_drop_i(txb_sch_cpl_drop),
      .txb_sch_req_pop_i(txb_sch_req_pop),
      .txb_sch_retx_pop_i(txb_sch_retx_pop),
      .txb_sch_drop_i(txb_sch_drop),
      .txb_sch_sent_i(txb_sch_sent),
      .rqc_sch_retire_valid_i(rqc_sch_retire_valid),
      .rqc_sch_retire_ready_o(rqc_sch_retire_ready),
      .rqc_sch_retire_i(rqc_sch_retire),
      .sch_rqc_rec_valid_o(sch_rqc_rec_valid),
      .sch_rqc_rec_ready_i(sch_rqc_rec_ready),
      .sch_rqc_rec_o(sch_rqc_rec),
      .sch_rqc_stop_o(sch_rqc_stop),
      .sch_rqc_cpl_valid_o(sch_rqc_cpl_valid),
      .sch_rqc_cpl_ready_i(sch_rqc_cpl_ready),
      .sch_rqc_cpl_o(sch_rqc_cpl),
      .rqc_sch_psn_idx_i(rqc_sch_psn_idx),
      .sch_rqc_next_psn_o(sch_rqc_next_psn),
      .sch_rqc_retx_o(sch_rqc_retx),
      .sch_rqc_retx_end_o(sch_rqc_retx_end),
      .sch_rqc_resume_o(sch_rqc_resume),
      .rqc_epoch_note_valid_i(rqc_epoch_note_valid),
      .rqc_epoch_note_i(rqc_epoch_note),
      .sch_rqc_park_valid_o(sch_rqc_park_valid),
      .sch_rqc_park_idx_o(sch_rqc_park_idx),
      .sch_rqc_nak_valid_o(sch_rqc_nak_valid),
      .sch_rqc_nak_idx_o(sch_rqc_nak_idx),
      .sch_rqc_nak_qpn_o(sch_rqc_nak_qpn),
      .rqc_sch_wake_valid_i(rqc_sch_wake_valid),
      .rqc_sch_wake_qpn_i(rqc_sch_wake_qpn),
      .rqc_sch_wake_held_i(rqc_sch_wake_held),
      .rqc_sch_wake_idx_i(rqc_sch_wake_idx),
      .sch_rqc_sent_valid_o(sch_rqc_sent_valid),
      .sch_rqc_sent_o(sch_rqc_sent),
      .rqc_sch_tick_i(rqc_sch_tick),
      .sch_cqe_drained_valid_o(sch_cqe_drained_valid),
      .sch_cqe_drained_ready_i(sch_cqe_drained_ready),
      .sch_cqe_drained_qpn_o(sch_cqe_drained_qpn),
      .sch_cqe_drained_cqn_o(sch_cqe_drained_cqn)
  );

  cps_rqc #(
      .CTX_ENTRIES(CTX_ENTRIES)
  ) u_rqc (
      .clk(clk),
      .rst_n(rst_sync_n),
      .dbc_cfg_i(dbc_cfg),
      .rxp_rqc_desc_valid_i(rxp_rqc_desc_valid),
      .rxp_rqc_desc_ready_o(rxp_rqc_desc_ready),
      .rxp_rqc_desc_i(rxp_rqc_desc),
      .rqc_rxp_free_valid_o(rqc_rxp_free_valid),
      .rqc_rxp_free_pkt_o(rqc_rxp_free_pkt),
      .rqc_rxp_rd_valid_o(rqc_rxp_rd_valid),
      .rqc_rxp_rd_ready_i(rqc_rxp_rd_ready),
      .rxp_rqc_rd_data_i(rxp_rqc_rd_data),
      .rqc_rxp_rd_o(rqc_rxp_rd),
      .rqc_ctx_req_valid_o(rqc_ctx_req_valid),
      .rqc_ctx_req_ready_i(rqc_ctx_req_ready),
      .rqc_ctx_req_o(rqc_ctx_req),
      .ctx_rqc_rsp_valid_i(ctx_rqc_rsp_valid),
      .ctx_rqc_rsp_i(ctx_rqc_rsp),
      .rqc_ctx_lane1_req_valid_o(rqc_ctx_lane1_req_valid),
      .rqc_ctx_lane1_req_ready_i(rqc_ctx_lane1_req_ready),
      .rqc_ctx_lane1_req_o(rqc_ctx_lane1_req),
      .ctx_rqc_lane1_rsp_valid_i(ctx_rqc_lane1_rsp_valid),
      .ctx_rqc_lane1_rsp_i(ctx_rqc_lane1_rsp),
      .rqc_sch_retire_valid_o(rqc_sch_retire_valid),
      .rqc_sch_retire_ready_i(rqc_sch_retire_ready),
      .rqc_sch_retire_o(rqc_sch_retire),
      .sch_rqc_rec_valid_i(sch_rqc_rec_valid),
      .sch_rqc_rec_ready_o(sch_rqc_rec_ready),
      .sch_rqc_rec_i(sch_rqc_rec),
      .sch_rqc_stop_i(sch_rqc_stop),
      .sch_rqc_cpl_valid_i(sch_rqc_cpl_valid),
      .sch_rqc_cpl_ready_o(sch_rqc_cpl_ready),
      .sch_rqc_cpl_i(sch_rqc_cpl),
      .rqc_sch_psn_idx_o(rqc_sch_psn_idx),
      .sch_rqc_next_psn_i(sch_rqc_next_psn),
      .sch_rqc_retx_i(sch_rqc_retx),
      .sch_rqc_retx_end_i(sch_rqc_retx_end),
      .sch_rqc_resume_i(sch_rqc_resume),
      .rqc_epoch_note_valid_o(rqc_epoch_note_valid),
      .rqc_epoch_note_o(rqc_epoch_note),
      .sch_rqc_park_valid_i(sch_rqc_park_valid),
      .sch_rqc_park_idx_i(sch_rqc_park_idx),
      .sch_rqc_nak_valid_i(sch_rqc_nak_valid),
      .sch_rqc_nak_idx_i(sch_rqc_nak_idx),
      .sch_rqc_nak_qpn_i(sch_rqc_nak_qpn),
      .rqc_sch_wake_valid_o(rqc_sch_wake_valid),
      .rqc_sch_wake_qpn_o(rqc_sch_wake_qpn),
      .rqc_sch_wake_held_o(rqc_sch_wake_held),
      .rqc_sch_wake_idx_o(rqc_sch_wake_idx),
      .sch_rqc_sent_valid_i(sch_rqc_sent_valid),
      .sch_rqc_sent_i(sch_rqc_sent),
      .rqc_sch_tick_o(rqc_sch_tick),
      .txb_rqc_err_valid_i(txb_rqc_err_valid),
      .txb_rqc_err_ready_o(txb_rqc_err_ready),
      .txb_rqc_err_i(txb_rqc_err),
      .rqc_cqe_req_valid_o(rqc_cqe_req_valid),
      .rqc_cqe_req_ready_i(rqc_cqe_req_ready),
      .rqc_cqe_req_o(rqc_cqe_req),
      .rqc_cqe_queued_o(rqc_cqe_queued),
      .rqc_dbc_err_valid_o(rqc_dbc_err_valid),
      .rqc_dbc_err_ready_i(rqc_dbc_err_ready),
      .rqc_dbc_err_o(rqc_dbc_err),
      .rqc_mtt_req_valid_o(rqc_mtt_req_valid),
      .rqc_mtt_req_ready_i(rqc_mtt_req_ready),
      .rqc_mtt_req_o(rqc_mtt_req),
      .mtt_rqc_rsp_valid_i(mtt_rqc_rsp_valid),
      .mtt_rqc_rsp_ready_o(mtt_rqc_rsp_ready),
      .mtt_rqc_rsp_i(mtt_rqc_rsp),
      .rqc_mtt_keep_o(rqc_mtt_keep),
      .rqc_mtt_used_o(rqc_mtt_used),
      .rqc_dma_wr_req_valid_o(rqc_dma_wr_req_valid),
      .rqc_dma_wr_req_ready_i(rqc_dma_wr_req_ready),
      .rqc_dma_wr_req_o(rqc_dma_wr_req),
      .rqc_dma_wr_beat_valid_o(rqc_dma_wr_beat_valid),
      .rqc_dma_wr_beat_ready_i(rqc_dma_wr_beat_ready),
      .rqc_dma_wr_beat_o(rqc_dma_wr_beat),
      .dma_rqc_wr_done_i(dma_rqc_wr_done),
      .dma_rqc_wr_done_error_i(dma_rqc_wr_done_error),
      .dma_rqc_wr_done_cookie_i(dma_rqc_wr_done_cookie),
      .rqc_cnt_inc_o(rqc_cnt_inc)
  );

  cps_txb u_txb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rsp_txb_ack_valid_i(rsp_txb_ack_valid),
      .rsp_txb_ack_job_i(rsp_txb_ack),
      .sch_txb_retx_valid_i(sch_txb_retx_valid),
      .sch_txb_retx_ready_o(sch_txb_retx_ready),
      .sch_txb_retx_job_i(sch_txb_retx),
      .rdr_txb_rd_valid_i(rdr_txb_rd_valid),
      .rdr_txb_rd_ready_o(rdr_txb_rd_ready),
      .rdr_txb_rd_job_i(rdr_txb_rd),
      .txb_rdr_rd_pop_o(txb_rdr_rd_pop),
      .sch_txb_req_valid_i(sch_txb_req_valid),
      .sch_txb_req_ready_o(sch_txb_req_ready),
      .sch_txb_req_job_i(sch_txb_req),
      .txb_sch_req_pop_o(txb_sch_req_pop),
      .txb_sch_retx_pop_o(txb_sch_retx_pop),
      .txb_sch_drop_o(txb_sch_drop),
      .txb_sch_sent_o(txb_sch_sent),
      .dbc_epoch_note_valid_i(dbc_epoch_note_valid),
      .dbc_epoch_note_i(dbc_epoch_note),
      .rqc_epoch_note_valid_i(rqc_epoch_note_valid),
      .rqc_epoch_note_i(rqc_epoch_note),
      .sch_retire_note_valid_i(sch_txb_retire_note_valid),
      .sch_retire_note_i(sch_txb_retire_note),
      .dbc_cfg_i(dbc_cfg),
      .dbc_pkey_table_i(dbc_pkey_table),
      .dbc_gid_table_i(dbc_gid_table),
      .dma_txb_landed_i(dma_txb_landed),
      .txb_dma_pay_rd_valid_o(txb_dma_pay_rd_valid),
      .txb_dma_pay_rd_ready_i(txb_dma_pay_rd_ready),
      .txb_dma_pay_rd_o(txb_dma_pay_rd),
      .dma_txb_pay_beat_valid_i(dma_txb_pay_beat_valid),
      .dma_txb_pay_beat_ready_o(dma_txb_pay_beat_ready),
      .dma_txb_pay_beat_i(dma_txb_pay_beat),
      .m_axis_tx_tvalid_o(m_axis_tx_tvalid),
      .m_axis_tx_tready_i(m_axis_tx_tready),
      .m_axis_tx_tdata_o(m_axis_tx_tdata),
      .m_axis_tx_tkeep_o(m_axis_tx_tkeep),
      .m_axis_tx_tlast_o(m_axis_tx_tlast),
      .txb_sch_cpl_valid_o(txb_sch_cpl_valid),
      .txb_sch_cpl_ready_i(txb_sch_cpl_ready),
      .txb_sch_cpl_o(txb_sch_cpl),
      .txb_sch_cpl_drop_o(txb_sch_cpl_drop),
      .txb_rqc_err_valid_o(txb_rqc_err_valid),
      .txb_rqc_err_ready_i(txb_rqc_err_ready),
      .txb_rqc_err_o(txb_rqc_err),
      .txb_cnt_inc_o(txb_cnt_inc)
  );

  cps_rxp u_rxp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .s_axis_rx_tvalid_i(s_axis_rx_tvalid),
      .s_axis_rx_tready_o(s_axis_rx_tready),
      .s_axis_rx_tdata_i(s_axis_rx_tdata),
      .s_axis_rx_tkeep_i(s_axis_rx_tkeep),
      .s_axis_rx_tlast_i(s_axis_rx_tlast),
      .s_axis_rx_tuser_i(s_axis_rx_tuser),
      .dbc_cfg_i(dbc_cfg),
      .dbc_pkey_table_i(dbc_pkey_table),
      .dbc_gid_table_i(dbc_gid_table),
      .rxp_ctx_req_valid_o(rxp_ctx_req_valid),
      .rxp_ctx_req_ready_i(rxp_ctx_req_ready),
      .rxp_ctx_req_o(rxp_ctx_req),
      .ctx_rxp_rsp_valid_i(ctx_rxp_rsp_valid),
      .ctx_rxp_rsp_i(ctx_rxp_rsp),
      .rxp_rsp_desc_valid_o(rxp_rsp_desc_valid),
      .rxp_rsp_desc_ready_i(rxp_rsp_desc_ready),
      .rxp_rsp_desc_o(rxp_rsp_desc),
      .rxp_rqc_desc_valid_o(rxp_rqc_desc_valid),
      .rxp_rqc_desc_ready_i(rxp_rqc_desc_ready),
      .rxp_rqc_desc_o(rxp_rqc_desc),
      .rsp_rxp_rd_valid_i(rsp_rxp_rd_valid),
      .rsp_rxp_rd_ready_o(rsp_rxp_rd_ready),
      .rsp_rxp_rd_i(rsp_rxp_rd),
      .rxp_rsp_rd_data_o(rxp_rsp_rd_data),
      .rqc_rxp_rd_valid_i(rqc_rxp_rd_valid),
      .rqc_rxp_rd_ready_o(rqc_rxp_rd_ready),
      .rqc_rxp_rd_i(rqc_rxp_rd),
      .rxp_rqc_rd_data_o(rxp_rqc_rd_data),
      .rsp_rxp_free_valid_i(rsp_rxp_free_valid),
      .rsp_rxp_free_pkt_i(rsp_rxp_free_pkt),
      .rqc_rxp_free_valid_i(rqc_rxp_free_valid),
      .rqc_rxp_free_pkt_i(rqc_rxp_free_pkt),
      .rxp_cnt_inc_o(rxp_cnt_inc)
  );

  cps_rsp #(
      .RESP_RESOURCES(RESP_RESOURCES)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rxp_rsp_desc_valid_i(rxp_rsp_desc_valid),
      .rxp_rsp_desc_ready_o(rxp_rsp_desc_ready),
      .rxp_rsp_desc_i(rxp_rsp_desc),
      .rsp_rxp_rd_valid_o(rsp_rxp_rd_valid),
      .rsp_rxp_rd_ready_i(rsp_rxp_rd_ready),
      .rsp_rxp_rd_o(rsp_rxp_rd),
      .rxp_rsp_rd_data_i(rxp_rsp_rd_data),
      .rsp_rxp_free_valid_o(rsp_rxp_free_valid),
      .rsp_rxp_free_pkt_o(rsp_rxp_free_pkt),
      .rsp_ctx_req_valid_o(rsp_ctx_req_valid),
      .rsp_ctx_req_ready_i(rsp_ctx_req_ready),
      .rsp_ctx_req_o(rsp_ctx_req),
      .ctx_rsp_rsp_valid_i(ctx_rsp_rsp_valid),
      .ctx_rsp_rsp_i(ctx_rsp_rsp),
      .rsp_ctx_srq_req_valid_o(rsp_ctx_srq_req_valid),
      .rsp_ctx_srq_req_ready_i(rsp_ctx_srq_req_ready),
      .rsp_ctx_srq_req_o(rsp_ctx_srq_req),
      .ctx_rsp_srq_rsp_valid_i(ctx_rsp_srq_rsp_valid),
      .ctx_rsp_srq_rsp_i(ctx_rsp_srq_rsp),
      .rsp_ctx_ah_req_valid_o(rsp_ctx_ah_req_valid),
      .rsp_ctx_ah_req_ready_i(rsp_ctx_ah_req_ready),
      .rsp_ctx_ah_req_o(rsp_ctx_ah_req),
      .ctx_rsp_ah_rsp_valid_i(ctx_rsp_ah_rsp_valid),
      .ctx_rsp_ah_rsp_i(ctx_rsp_ah_rsp),
      .rsp_dma_rd_req_valid_o(rsp_dma_rd_req_valid),
      .rsp_dma_rd_req_ready_i(rsp_dma_rd_req_ready),
      .rsp_dma_rd_req_o(rsp_dma_rd_req),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid),
      .dma_rd_rsp_i(dma_rd_rsp),
      .rsp_dma_wr_req_valid_o(rsp_dma_wr_req_valid),
      .rsp_dma_wr_req_ready_i(rsp_dma_wr_req_ready),
      .rsp_dma_wr_req_o(rsp_dma_wr_req),
      .rsp_dma_wr_beat_valid_o(rsp_dma_wr_beat_valid),
      .rsp_dma_wr_beat_ready_i(rsp_dma_wr_beat_ready),
      .rsp_dma_wr_beat_o(rsp_dma_wr_beat),
      .dma_rsp_wr_done_i(dma_rsp_wr_done),
      .dma_rsp_wr_done_error_i(dma_rsp_wr_done_error),
      .dma_rsp_wr_done_cookie_i(dma_rsp_wr_done_cookie),
      .rsp_mtt_req_valid_o(rsp_mtt_req_valid),
      .rsp_mtt_req_ready_i(rsp_mtt_req_ready),
      .rsp_mtt_req_o(rsp_mtt_req),
      .mtt_rsp_rsp_valid_i(mtt_rsp_rsp_valid),
      .mtt_rsp_rsp_ready_o(mtt_rsp_rsp_ready),
      .mtt_rsp_rsp_i(mtt_rsp_rsp),
      .rsp_mtt_used_o(rsp_mtt_used),
      .rsp_mtt_drop_o(rsp_mtt_drop),
      .rsp_mtt_keep_o(rsp_mtt_keep),
      .rsp_mtt_active_o(rsp_mtt_active),
      .rsp_mtt_settle_o(rsp_mtt_settle),
      .mtt_rsp_inv_accept_i(mtt_rsp_inv_accept),
      .mtt_rsp_inv_idx_i(mtt_rsp_inv_idx),
      .rsp_mtt_inv_req_valid_o(rsp_mtt_inv_req_valid),
      .rsp_mtt_inv_req_ready_i(rsp_mtt_inv_req_ready),
      .rsp_mtt_inv_req_o(rsp_mtt_inv_req),
      .mtt_rsp_inv_rsp_valid_i(mtt_rsp_inv_rsp_valid),
      .mtt_rsp_inv_rsp_i(mtt_rsp_inv_rsp),
      .rsp_txb_ack_valid_o(rsp_txb_ack_valid),
      .rsp_txb_ack_job_o(rsp_txb_ack),
      .rsp_rdr_req_valid_o(rsp_rdr_req_valid),
      .rsp_rdr_req_ready_i(rsp_rdr_req_ready),
      .rsp_rdr_req_o(rsp_rdr_req),
      .rsp_rdr_busy_qpn_o(rsp_rdr_busy_qpn),
      .rdr_rsp_busy_i(rdr_rsp_busy),
      .rdr_rsp_retire_valid_i(rdr_rsp_retire_valid),
      .rdr_rsp_retire_i(rdr_rsp_retire),
      .rdr_rsp_atomic_done_valid_i(rdr_rsp_atomic_done_valid),
      .rdr_rsp_atomic_done_qpn_i(rdr_rsp_atomic_done_qpn),
      .rsp_cqe_req_valid_o(rsp_cqe_req_valid),
      .rsp_cqe_req_ready_i(rsp_cqe_req_ready),
      .rsp_cqe_req_o(rsp_cqe_req),
      .rsp_cqe_handed_o(rsp_cqe_handed),
      .rsp_cqe_done_o(rsp_cqe_done),
      .rsp_cqe_queued_o(rsp_cqe_queued),
      .rsp_dma_cqe_failed_o(rsp_dma_cqe_failed),
      .rsp_cqe_srq_valid_o(rsp_cqe_srq_valid),
      .rsp_cqe_srq_ready_i(rsp_cqe_srq_ready),
      .rsp_cqe_srq_o(rsp_cqe_srq),
      .rsp_dbc_err_valid_o(rsp_dbc_err_valid),
      .rsp_dbc_err_ready_i(rsp_dbc_err_ready),
      .rsp_dbc_err_o(rsp_dbc_err),
      .rsp_cnt_inc_o(rsp_cnt_inc),
      .dbc_epoch_note_valid_i(dbc_epoch_note_valid),
      .dbc_epoch_note_i(dbc_epoch_note),
      .rqc_epoch_note_valid_i(rqc_epoch_note_valid),
      .rqc_epoch_note_i(rqc_epoch_note),
      .dbc_rsp_srq_gone_valid_i(dbc_rsp_srq_gone_valid),
      .dbc_rsp_srq_gone_i(dbc_rsp_srq_gone)
  );

  cps_rdr #(
      .RESP_RESOURCES(RESP_RESOURCES)
  ) u_rdr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_resp_ring_base_i(dbc_cfg.resp_ring_base),
      .cfg_defer_read_base_i(dbc_cfg.defer_read_base),
      .cfg_defer_read_log_size_i(dbc_cfg.defer_read_log_size),
      .rsp_rdr_req_valid_i(rsp_rdr_req_valid),
      .rsp_rdr_req_ready_o(rsp_rdr_req_ready),
      .rsp_rdr_req_i(rsp_rdr_req),
      .rsp_rdr_busy_qpn_i(rsp_rdr_busy_qpn),
      .rdr_rsp_busy_o(rdr_rsp_busy),
      .dbc_epoch_note_valid_i(dbc_epoch_note_valid),
      .dbc_epoch_note_i(dbc_epoch_note),
      .rdr_rsp_retire_valid_o(rdr_rsp_retire_valid),
      .rdr_rsp_retire_o(rdr_rsp_retire),
      .rdr_rsp_atomic_done_valid_o(rdr_rsp_atomic_done_valid),
      .rdr_rsp_atomic_done_qpn_o(rdr_rsp_atomic_done_qpn),
      .rdr_rsp_dup_drop_o(rdr_rsp_dup_drop),
      .rdr_rsp_dup_miss_o(rdr_rsp_dup_miss),
      .rdr_dbc_err_valid_o(rdr_dbc_err_valid),
      .rdr_dbc_err_ready_i(rdr_dbc_err_ready),
      .rdr_dbc_err_o(rdr_dbc_err),
      .rdr_cqe_ring_err_valid_o(rdr_cqe_ring_err_valid),
      .rdr_cqe_ring_err_ready_i(rdr_cqe_ring_err_ready),
      .rdr_cqe_ring_err_o(rdr_cqe_ring_err),
      .rdr_mtt_req_valid_o(rdr_mtt_req_valid),
      .rdr_mtt_req_ready_i(rdr_mtt_req_ready),
      .rdr_mtt_req_o(rdr_mtt_req),
      .mtt_rdr_rsp_valid_i(mtt_rdr_rsp_valid),
      .mtt_rdr_rsp_ready_o(mtt_rdr_rsp_ready),
      .mtt_rdr_rsp_i(mtt_rdr_rsp),
      .rdr_mtt_keep_o(rdr_mtt_keep),
      .rdr_mtt_used_o(rdr_mtt_used),
      .rdr_mtt_drop_o(rdr_mtt_drop),
      .rdr_dma_pay_req_valid_o(rdr_dma_pay_req_valid),
      .rdr_dma_pay_req_ready_i(rdr_dma_pay_req_ready),
      .rdr_dma_pay_req_o(rdr_dma_pay_req),
      .dma_rdr_pay_ticket_i(dma_rdr_pay_ticket),
      .rdr_dma_rd_req_valid_o(rdr_dma_rd_req_valid),
      .rdr_dma_rd_req_ready_i(rdr_dma_rd_req_ready),
      .rdr_dma_rd_req_o(rdr_dma_rd_req),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid),
      .dma_rd_rsp_i(dma_rd_rsp),
      .rdr_dma_wr_req_valid_o(rdr_dma_wr_req_valid),
      .rdr_dma_wr_req_ready_i(rdr_dma_wr_req_ready),
      .rdr_dma_wr_req_o(rdr_dma_wr_req),
      .rdr_dma_wr_beat_valid_o(rdr_dma_wr_beat_valid),
      .rdr_dma_wr_beat_ready_i(rdr_dma_wr_beat_ready),
      .rdr_dma_wr_beat_o(rdr_dma_wr_beat),
      .dma_rdr_wr_done_i(dma_rdr_wr_done),
      .dma_rdr_wr_done_error_i(dma_rdr_wr_done_error),
      .dma_rdr_wr_done_cookie_i(dma_rdr_wr_done_cookie),
      .rdr_txb_rd_valid_o(rdr_txb_rd_valid),
      .rdr_txb_rd_ready_i(rdr_txb_rd_ready),
      .rdr_txb_rd_job_o(rdr_txb_rd),
      .txb_rdr_rd_pop_i(txb_rdr_rd_pop)
  );

  cps_mtt #(
      .XLATE_ENTRIES(XLATE_ENTRIES)
  ) u_mtt (
      .clk(clk),
      .rst_n(rst_sync_n),
      .dbc_cfg_i(dbc_cfg),
      .sch_mtt_req_valid_i(sch_mtt_req_valid),
      .sch_mtt_req_ready_o(sch_mtt_req_ready),
      .sch_mtt_req_i(sch_mtt_req),
      .mtt_sch_rsp_valid_o(mtt_sch_rsp_valid),
      .mtt_sch_rsp_ready_i(mtt_sch_rsp_ready),
      .mtt_sch_rsp_o(mtt_sch_rsp),
      .sch_mtt_cancel_i(sch_mtt_cancel),
      .sch_mtt_retx_req_valid_i(sch_mtt_retx_req_valid),
      .sch_mtt_retx_req_ready_o(sch_mtt_retx_req_ready),
      .sch_mtt_retx_req_i(sch_mtt_retx_req),
      .mtt_sch_retx_rsp_valid_o(mtt_sch_retx_rsp_valid),
      .mtt_sch_retx_rsp_ready_i(mtt_sch_retx_rsp_ready),
      .mtt_sch_retx_rsp_o(mtt_sch_retx_rsp),
      .sch_mtt_retx_cancel_i(sch_mtt_retx_cancel),
      .rsp_mtt_req_valid_i(rsp_mtt_req_valid),
      .rsp_mtt_req_ready_o(rsp_mtt_req_ready),
      .rsp_mtt_req_i(rsp_mtt_req),
      .mtt_rsp_rsp_valid_o(mtt_rsp_rsp_valid),
      .mtt_rsp_rsp_ready_i(mtt_rsp_rsp_ready),
      .mtt_rsp_rsp_o(mtt_rsp_rsp),
      .rdr_mtt_req_valid_i(rdr_mtt_req_valid),
      .rdr_mtt_req_ready_o(rdr_mtt_req_ready),
      .rdr_mtt_req_i(rdr_mtt_req),
      .mtt_rdr_rsp_valid_o(mtt_rdr_rsp_valid),
      .mtt_rdr_rsp_ready_i(mtt_rdr_rsp_ready),
      .mtt_rdr_rsp_o(mtt_rdr_rsp),
      .rqc_mtt_req_valid_i(rqc_mtt_req_valid),
      .rqc_mtt_req_ready_o(rqc_mtt_req_ready),
      .rqc_mtt_req_i(rqc_mtt_req),
      .mtt_rqc_rsp_valid_o(mtt_rqc_rsp_valid),
      .mtt_rqc_rsp_ready_i(mtt_rqc_rsp_ready),
      .mtt_rqc_rsp_o(mtt_rqc_rsp),
      .dbc_mtt_inv_req_valid_i(dbc_mtt_inv_req_valid),
      .dbc_mtt_inv_req_ready_o(dbc_mtt_inv_req_ready),
      .dbc_mtt_inv_req_i(dbc_mtt_inv_req),
      .mtt_dbc_inv_rsp_valid_o(mtt_dbc_inv_rsp_valid),
      .mtt_dbc_inv_rsp_o(mtt_dbc_inv_rsp),
      .rsp_mtt_inv_req_valid_i(rsp_mtt_inv_req_valid),
      .rsp_mtt_inv_req_ready_o(rsp_mtt_inv_req_ready),
      .rsp_mtt_inv_req_i(rsp_mtt_inv_req),
      .mtt_rsp_inv_rsp_valid_o(mtt_rsp_inv_rsp_valid),
      .mtt_rsp_inv_rsp_o(mtt_rsp_inv_rsp),
      .sch_mtt_inv_req_valid_i(sch_mtt_inv_req_valid),
      .sch_mtt_inv_req_ready_o(sch_mtt_inv_req_ready),
      .sch_mtt_inv_req_i(sch_mtt_inv_req),
      .mtt_sch_inv_rsp_valid_o(mtt_sch_inv_rsp_valid),
      .mtt_sch_inv_rsp_o(mtt_sch_inv_rsp),
      .mtt_rsp_inv_accept_o(mtt_rsp_inv_accept),
      .mtt_rsp_inv_idx_o(mtt_rsp_inv_idx),
      .rsp_mtt_active_i(rsp_mtt_active),
      .rsp_mtt_settle_i(rsp_mtt_settle),
      .rsp_mtt_keep_i(rsp_mtt_keep),
      .rsp_mtt_used_i(rsp_mtt_used),
      .rsp_mtt_drop_i(rsp_mtt_drop),
      .rdr_mtt_keep_i(rdr_mtt_keep),
      .rdr_mtt_used_i(rdr_mtt_used),
      .rdr_mtt_drop_i(rdr_mtt_drop),
      .rqc_mtt_keep_i(rqc_mtt_keep),
      .rqc_mtt_used_i(rqc_mtt_used),
      .mtt_dma_rd_req_valid_o(mtt_dma_rd_req_valid),
      .mtt_dma_rd_req_ready_i(mtt_dma_rd_req_ready),
      .mtt_dma_rd_req_o(mtt_dma_rd_req),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid),
      .dma_rd_rsp_i(dma_rd_rsp),
      .mtt_dma_wr_req_valid_o(mtt_dma_wr_req_valid),
      .mtt_dma_wr_req_ready_i(mtt_dma_wr_req_ready),
      .mtt_dma_wr_req_o(mtt_dma_wr_req),
      .mtt_dma_wr_beat_valid_o(mtt_dma_wr_beat_valid),
      .mtt_dma_wr_beat_ready_i(mtt_dma_wr_beat_ready),
      .mtt_dma_wr_beat_o(mtt_dma_wr_beat),
      .dma_mtt_wr_done_i(dma_mtt_wr_done),
      .dma_mtt_wr_done_error_i(dma_mtt_wr_done_error),
      .dma_mtt_wr_done_cookie_i(dma_mtt_wr_done_cookie),
      .mtt_dma_fence_valid_o(mtt_dma_fence_valid),
      .mtt_dma_fence_ready_i(mtt_dma_fence_ready),
      .dma_mtt_fence_done_i(dma_mtt_fence_done)
  );

  cps_dma u_dma (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctx_dma_rd_req_valid_i(ctx_dma_rd_req_valid),
      .ctx_dma_rd_req_ready_o(ctx_dma_rd_req_ready),
      .ctx_dma_rd_req_i(ctx_dma_rd_req),
      .sch_dma_rd_req_valid_i(sch_dma_rd_req_valid),
      .sch_dma_rd_req_ready_o(sch_dma_rd_req_ready),
      .sch_dma_rd_req_i(sch_dma_rd_req),
      .rsp_dma_rd_req_valid_i(rsp_dma_rd_req_valid),
      .rsp_dma_rd_req_ready_o(rsp_dma_rd_req_ready),
      .rsp_dma_rd_req_i(rsp_dma_rd_req),
      .mtt_dma_rd_req_valid_i(mtt_dma_rd_req_valid),
      .mtt_dma_rd_req_ready_o(mtt_dma_rd_req_ready),
      .mtt_dma_rd_req_i(mtt_dma_rd_req),
      .dbc_dma_rd_req_valid_i(dbc_dma_rd_req_valid),
      .dbc_dma_rd_req_ready_o(dbc_dma_rd_req_ready),
      .dbc_dma_rd_req_i(dbc_dma_rd_req),
      .rdr_dma_rd_req_valid_i(rdr_dma_rd_req_valid),
      .rdr_dma_rd_req_ready_o(rdr_dma_rd_req_ready),
      .rdr_dma_rd_req_i(rdr_dma_rd_req),
      .dma_rd_rsp_valid_o(dma_rd_rsp_valid),
      .dma_rd_rsp_o(dma_rd_rsp),
      .sch_dma_pay_req_valid_i(sch_dma_pay_req_valid),
      .sch_dma_pay_req_ready_o(sch_dma_pay_req_ready),
      .dma_sch_pay_taken_o(dma_sch_pay_taken),
      .sch_dma_pay_req_i(sch_dma_pay_req),
      .dma_sch_pay_ticket_o(dma_sch_pay_ticket),
      .rdr_dma_pay_req_valid_i(rdr_dma_pay_req_valid),
      .rdr_dma_pay_req_ready_o(rdr_dma_pay_req_ready),
      .rdr_dma_pay_req_i(rdr_dma_pay_req),
      .dma_rdr_pay_ticket_o(dma_rdr_pay_ticket),
      .dma_txb_landed_o(dma_txb_landed),
      // The builder starts every packet on its landed flag
      /* verilator lint_off PINCONNECTEMPTY */
      .dma_txb_early_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .txb_dma_pay_rd_valid_i(txb_dma_pay_rd_valid),
      .txb_dma_pay_rd_ready_o(txb_dma_pay_rd_ready),
      .txb_dma_pay_rd_i(txb_dma_pay_rd),
      .dma_txb_pay_beat_valid_o(dma_txb_pay_beat_valid),
      .dma_txb_pay_beat_ready_i(dma_txb_pay_beat_ready),
      .dma_txb_pay_beat_o(dma_txb_pay_beat),
      .sch_dma_free_valid_i(sch_dma_free_valid),
      .sch_dma_free_ready_o(sch_dma_free_ready),
      .sch_dma_free_ticket_i(sch_dma_free_ticket),
      .ctx_dma_wr_req_valid_i(ctx_dma_wr_req_valid),
      .ctx_dma_wr_req_ready_o(ctx_dma_wr_req_ready),
      .ctx_dma_wr_req_i(ctx_dma_wr_req),
      .ctx_dma_wr_beat_valid_i(ctx_dma_wr_beat_valid),
      .ctx_dma_wr_beat_ready_o(ctx_dma_wr_beat_ready),
      .ctx_dma_wr_beat_i(ctx_dma_wr_beat),
      .dma_ctx_wr_done_o(dma_ctx_wr_done),
      .dma_ctx_wr_done_error_o(dma_ctx_wr_done_error),
      .dma_ctx_wr_done_cookie_o(dma_ctx_wr_done_cookie),
      .rsp_dma_wr_req_valid_i(rsp_dma_wr_req_valid),
      .rsp_dma_wr_req_ready_o(rsp_dma_wr_req_ready),
      .rsp_dma_wr_req_i(rsp_dma_wr_req),
      .rsp_dma_wr_beat_valid_i(rsp_dma_wr_beat_valid),
      .rsp_dma_wr_beat_ready_o(rsp_dma_wr_beat_ready),
      .rsp_dma_wr_beat_i(rsp_dma_wr_beat),
      .dma_rsp_wr_done_o(dma_rsp_wr_done),
      .dma_rsp_wr_done_error_o(dma_rsp_wr_done_error),
      .dma_rsp_wr_done_cookie_o(dma_rsp_wr_done_cookie),
      .cqe_dma_wr_req_valid_i(cqe_dma_wr_req_valid),
      .cqe_dma_wr_req_ready_o(cqe_dma_wr_req_ready),
      .cqe_dma_wr_req_i(cqe_dma_wr_req),
      .cqe_dma_wr_beat_valid_i(cqe_dma_wr_beat_valid),
      .cqe_dma_wr_beat_ready_o(cqe_dma_wr_beat_ready),
      .cqe_dma_wr_beat_i(cqe_dma_wr_beat),
      .dma_cqe_wr_done_o(dma_cqe_wr_done),
      .dma_cqe_wr_done_error_o(dma_cqe_wr_done_error),
      .dma_cqe_wr_done_cookie_o(dma_cqe_wr_done_cookie),
      .dma_cqe_msi_cookie_o(dma_cqe_msi_cookie),
      .cqe_dma_msi_i(cqe_dma_msi),
      .dbc_dma_wr_req_valid_i(dbc_dma_wr_req_valid),
      .dbc_dma_wr_req_ready_o(dbc_dma_wr_req_ready),
      .dbc_dma_wr_req_i(dbc_dma_wr_req),
      .dbc_dma_wr_beat_valid_i(dbc_dma_wr_beat_valid),
      .dbc_dma_wr_beat_ready_o(dbc_dma_wr_beat_ready),
      .dbc_dma_wr_beat_i(dbc_dma_wr_beat),
      .dma_dbc_wr_done_o(dma_dbc_wr_done),
      .dma_dbc_wr_done_error_o(dma_dbc_wr_done_error),
      .dma_dbc_wr_done_cookie_o(dma_dbc_wr_done_cookie),
      .mtt_dma_wr_req_valid_i(mtt_dma_wr_req_valid),
      .mtt_dma_wr_req_ready_o(mtt_dma_wr_req_ready),
      .mtt_dma_wr_req_i(mtt_dma_wr_req),
      .mtt_dma_wr_beat_valid_i(mtt_dma_wr_beat_valid),
      .mtt_dma_wr_beat_ready_o(mtt_dma_wr_beat_ready),
      .mtt_dma_wr_beat_i(mtt_dma_wr_beat),
      .dma_mtt_wr_done_o(dma_mtt_wr_done),
      .dma_mtt_wr_done_error_o(dma_mtt_wr_done_error),
      .dma_mtt_wr_done_cookie_o(dma_mtt_wr_done_cookie),
      .rdr_dma_wr_req_valid_i(rdr_dma_wr_req_valid),
      .rdr_dma_wr_req_ready_o(rdr_dma_wr_req_ready),
      .rdr_dma_wr_req_i(rdr_dma_wr_req),
      .rdr_dma_wr_beat_valid_i(rdr_dma_wr_beat_valid),
      .rdr_dma_wr_beat_ready_o(rdr_dma_wr_beat_ready),
      .rdr_dma_wr_beat_i(rdr_dma_wr_beat),
      .dma_rdr_wr_done_o(dma_rdr_wr_done),
      .dma_rdr_wr_done_error_o(dma_rdr_wr_done_error),
      .dma_rdr_wr_done_cookie_o(dma_rdr_wr_done_cookie),
      .rqc_dma_wr_req_valid_i(rqc_dma_wr_req_valid),
      .rqc_dma_wr_req_ready_o(rqc_dma_wr_req_ready),
      .rqc_dma_wr_req_i(rqc_dma_wr_req),
      .rqc_dma_wr_beat_valid_i(rqc_dma_wr_beat_valid),
      .rqc_dma_wr_beat_ready_o(rqc_dma_wr_beat_ready),
      .rqc_dma_wr_beat_i(rqc_dma_wr_beat),
      .dma_rqc_wr_done_o(dma_rqc_wr_done),
      .dma_rqc_wr_done_error_o(dma_rqc_wr_done_error),
      .dma_rqc_wr_done_cookie_o(dma_rqc_wr_done_cookie),
      .dma_dbc_cnt_inc_o(dma_cnt_inc),
      .rsp_dma_cqe_failed_i(rsp_dma_cqe_failed),
      .mtt_dma_fence_valid_i(mtt_dma_fence_valid),
      .mtt_dma_fence_ready_o(mtt_dma_fence_ready),
      .dma_mtt_fence_done_o(dma_mtt_fence_done),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_awid_o(m_axi_awid),
      .m_axi_awaddr_o(m_axi_awaddr),
      .m_axi_awlen_o(m_axi_awlen),
      .m_axi_awsize_o(m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o(m_axi_awprot),
      .m_axi_wvalid_o(m_axi_wvalid),
      .m_axi_wready_i(m_axi_wready),
      .m_axi_wdata_o(m_axi_wdata),
      .m_axi_wstrb_o(m_axi_wstrb),
      .m_axi_wlast_o(m_axi_wlast),
      .m_axi_bvalid_i(m_axi_bvalid),
      .m_axi_bready_o(m_axi_bready),
      .m_axi_bid_i(m_axi_bid),
      .m_axi_bresp_i(m_axi_bresp),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_arid_o(m_axi_arid),
      .m_axi_araddr_o(m_axi_araddr),
      .m_axi_arlen_o(m_axi_arlen),
      .m_axi_arsize_o(m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arcache_o(m_axi_arcache),
      .m_axi_arprot_o(m_axi_arprot),
      .m_axi_rvalid_i(m_axi_rvalid),
      .m_axi_rready_o(m_axi_rready),
      .m_axi_rid_i(m_axi_rid),
      .m_axi_rdata_i(m_axi_rdata),
      .m_axi_rresp_i(m_axi_rresp),
      .m_axi_rlast_i(m_axi_rlast)
  );

  cps_cqe u_cqe (
      .clk(clk),
      .rst_n(rst_sync_n),
      .dbc_cfg_i(dbc_cfg),
      .rsp_cqe_req_valid_i(rsp_cqe_req_valid),
      .rsp_cqe_req_ready_o(rsp_cqe_req_ready),
      .rsp_cqe_req_i(rsp_cqe_req),
      .rsp_cqe_handed_i(rsp_cqe_handed),
      .rsp_cqe_done_i(rsp_cqe_done),
      .rsp_cqe_queued_i(rsp_cqe_queued),
      .rqc_cqe_req_valid_i(rqc_cqe_req_valid),
      .rqc_cqe_req_ready_o(rqc_cqe_req_ready),
      .rqc_cqe_req_i(rqc_cqe_req),
      .rqc_cqe_queued_i(rqc_cqe_queued),
      .cqe_ctx_req_valid_o(cqe_ctx_req_valid),
      .cqe_ctx_req_ready_i(cqe_ctx_req_ready),
      .cqe_ctx_req_o(cqe_ctx_req),
      .ctx_cqe_rsp_valid_i(ctx_cqe_rsp_valid),
      .ctx_cqe_rsp_i(ctx_cqe_rsp),
      .cqe_dma_wr_req_valid_o(cqe_dma_wr_req_valid),
      .cqe_dma_wr_req_ready_i(cqe_dma_wr_req_ready),
      .cqe_dma_wr_req_o(cqe_dma_wr_req),
      .cqe_dma_wr_beat_valid_o(cqe_dma_wr_beat_valid),
      .cqe_dma_wr_beat_ready_i(cqe_dma_wr_beat_ready),
      .cqe_dma_wr_beat_o(cqe_dma_wr_beat),
      .dma_cqe_wr_done_i(dma_cqe_wr_done),
      .dma_cqe_wr_done_error_i(dma_cqe_wr_done_error),
      .ctx_cqe_err_valid_i(ctx_cqe_err_valid),
      .ctx_cqe_err_ready_o(ctx_cqe_err_ready),
      .ctx_cqe_err_i(ctx_cqe_err),
      .dma_cqe_wr_done_cookie_i(dma_cqe_wr_done_cookie),
      .dma_cqe_msi_cookie_i(dma_cqe_msi_cookie),
      .cqe_dma_msi_o(cqe_dma_msi),
      .cqe_dbc_err_valid_o(cqe_dbc_err_valid),
      .cqe_dbc_err_ready_i(cqe_dbc_err_ready),
      .cqe_dbc_err_o(cqe_dbc_err),
      .dbc_cqe_flush_valid_i(dbc_cqe_flush_valid),
      .cqe_dbc_flush_ready_o(cqe_dbc_flush_ready),
      .dbc_cqe_flush_i(dbc_cqe_flush),
      .sch_cqe_drained_valid_i(sch_cqe_drained_valid),
      .sch_cqe_drained_ready_o(sch_cqe_drained_ready),
      .sch_cqe_drained_qpn_i(sch_cqe_drained_qpn),
      .sch_cqe_drained_cqn_i(sch_cqe_drained_cqn),
      .rsp_cqe_srq_valid_i(rsp_cqe_srq_valid),
      .rsp_cqe_srq_ready_o(rsp_cqe_srq_ready),
      .rsp_cqe_srq_i(rsp_cqe_srq),
      .rdr_cqe_ring_err_valid_i(rdr_cqe_ring_err_valid),
      .rdr_cqe_ring_err_ready_o(rdr_cqe_ring_err_ready),
      .rdr_cqe_ring_err_i(rdr_cqe_ring_err),
      .cqe_dbc_eq_err_o(cqe_dbc_eq_err),
      .cqe_dbc_msi_err_o(cqe_dbc_msi_err),
      .cqe_cnt_inc_o(cqe_cnt_inc)
  );

endmodule
