// DMA and translation unit with one flat port per field for the cocotb testbench
module tb_dma
  import cps_pkg::*;
#(
    parameter int unsigned XLATE_ENTRIES = 512
) (
    input logic clk,
    input logic rst_n,
    input logic ctx_rd_valid,
    output logic ctx_rd_ready,
    input logic [HostAddrW-1:0] ctx_rd_addr,
    input logic [DmaRdLenW-1:0] ctx_rd_len,
    input logic [DmaCookieW-1:0] ctx_rd_cookie,
    input logic ctx_rd_land_odd,
    input logic sch_rd_valid,
    output logic sch_rd_ready,
    input logic [HostAddrW-1:0] sch_rd_addr,
    input logic [DmaRdLenW-1:0] sch_rd_len,
    input logic [DmaCookieW-1:0] sch_rd_cookie,
    input logic sch_rd_land_odd,
    input logic rsp_rd_valid,
    output logic rsp_rd_ready,
    input logic [HostAddrW-1:0] rsp_rd_addr,
    input logic [DmaRdLenW-1:0] rsp_rd_len,
    input logic [DmaCookieW-1:0] rsp_rd_cookie,
    input logic rsp_rd_land_odd,
    input logic dbc_rd_valid,
    output logic dbc_rd_ready,
    input logic [HostAddrW-1:0] dbc_rd_addr,
    input logic [DmaRdLenW-1:0] dbc_rd_len,
    input logic [DmaCookieW-1:0] dbc_rd_cookie,
    input logic dbc_rd_land_odd,
    output logic rsp_valid,
    output logic [3:0] rsp_client,
    output logic [DmaCookieW-1:0] rsp_cookie,
    output logic [5:0] rsp_beat,
    output logic rsp_last,
    output logic rsp_ticket_valid,
    output logic [PayTicketW-1:0] rsp_ticket,
    output logic [DataW-1:0] rsp_data,
    output logic rsp_error,
    input logic pay_valid,
    output logic pay_ready,
    input logic [HostAddrW-1:0] pay_seg0_addr,
    input logic [PktLenW-1:0] pay_seg0_len,
    input logic [HostAddrW-1:0] pay_seg1_addr,
    input logic [PktLenW-1:0] pay_seg1_len,
    input logic pay_retx,
    output logic [PayTicketW-1:0] pay_ticket,
    output logic [PayTickets-1:0] landed,
    output logic [PayTickets-1:0] early,
    input logic txb_rd_valid,
    output logic txb_rd_ready,
    input logic [PayTicketW-1:0] txb_rd_ticket,
    input logic txb_rd_discard,
    output logic beat_valid,
    input logic beat_ready,
    output logic [DataW-1:0] beat_data,
    output logic beat_last,
    output logic beat_error,
    input logic free_valid,
    output logic free_ready,
    input logic [PayTicketW-1:0] free_ticket,
    input logic ctx_wr_valid,
    output logic ctx_wr_ready,
    input logic [HostAddrW-1:0] ctx_wr_addr,
    input logic [DmaRdLenW-1:0] ctx_wr_len,
    input logic [BeatOffW-1:0] ctx_wr_src_off,
    input logic ctx_wr_fence,
    input logic [DmaCookieW-1:0] ctx_wr_cookie,
    input logic ctx_wb_valid,
    output logic ctx_wb_ready,
    input logic [DataW-1:0] ctx_wb_data,
    input logic ctx_wb_last,
    output logic ctx_wr_done,
    output logic ctx_wr_done_error,
    output logic [DmaCookieW-1:0] ctx_wr_done_cookie,
    input logic rsp_wr_valid,
    output logic rsp_wr_ready,
    input logic [HostAddrW-1:0] rsp_wr_addr,
    input logic [DmaRdLenW-1:0] rsp_wr_len,
    input logic [BeatOffW-1:0] rsp_wr_src_off,
    input logic rsp_wr_fence,
    input logic [DmaCookieW-1:0] rsp_wr_cookie,
    input logic rsp_wb_valid,
    output logic rsp_wb_ready,
    input logic [DataW-1:0] rsp_wb_data,
    input logic rsp_wb_last,
    output logic rsp_wr_done,
    output logic rsp_wr_done_error,
    output logic [DmaCookieW-1:0] rsp_wr_done_cookie,
    input logic cqe_wr_valid,
    output logic cqe_wr_ready,
    input logic [HostAddrW-1:0] cqe_wr_addr,
    input logic [DmaRdLenW-1:0] cqe_wr_len,
    input logic [BeatOffW-1:0] cqe_wr_src_off,
    input logic cqe_wr_fence,
    input logic [DmaCookieW-1:0] cqe_wr_cookie,
    input logic cqe_wb_valid,
    output logic cqe_wb_ready,
    input logic [DataW-1:0] cqe_wb_data,
    input logic cqe_wb_last,
    output logic cqe_wr_done,
    output logic cqe_wr_done_error,
    output logic [DmaCookieW-1:0] cqe_wr_done_cookie,
    input logic dbc_wr_valid,
    output logic dbc_wr_ready,
    input logic [HostAddrW-1:0] dbc_wr_addr,
    input logic [DmaRdLenW-1:0] dbc_wr_len,
    input logic [BeatOffW-1:0] dbc_wr_src_off,
    input logic dbc_wr_fence,
    input logic [DmaCookieW-1:0] dbc_wr_cookie,
    input logic dbc_wb_valid,
    output logic dbc_wb_ready,
    input logic [DataW-1:0] dbc_wb_data,
    input logic dbc_wb_last,
    output logic dbc_wr_done,
    output logic dbc_wr_done_error,
    output logic [DmaCookieW-1:0] dbc_wr_done_cookie,
    input logic [HostAddrW-1:0] key_base,
    input logic sch_mtt_valid,
    output logic sch_mtt_ready,
    input logic [KeyW-1:0] sch_mtt_key,
    input logic [63:0] sch_mtt_va,
    input logic [PktLenW-1:0] sch_mtt_len,
    input logic [PdW-1:0] sch_mtt_pd,
    input logic [3:0] sch_mtt_need,
    input logic sch_mtt_remote,
    output logic sch_mtt_rsp_valid,
    input logic sch_mtt_rsp_ready,
    output logic [2:0] sch_mtt_status,
    output logic [HostAddrW-1:0] sch_mtt_seg0_addr,
    output logic [PktLenW-1:0] sch_mtt_seg0_len,
    output logic [HostAddrW-1:0] sch_mtt_seg1_addr,
    output logic [PktLenW-1:0] sch_mtt_seg1_len,
    input logic rsp_mtt_valid,
    output logic rsp_mtt_ready,
    input logic [KeyW-1:0] rsp_mtt_key,
    input logic [63:0] rsp_mtt_va,
    input logic [PktLenW-1:0] rsp_mtt_len,
    input logic [PdW-1:0] rsp_mtt_pd,
    input logic [3:0] rsp_mtt_need,
    input logic rsp_mtt_remote,
    output logic rsp_mtt_rsp_valid,
    input logic rsp_mtt_rsp_ready,
    output logic [2:0] rsp_mtt_status,
    output logic [HostAddrW-1:0] rsp_mtt_seg0_addr,
    output logic [PktLenW-1:0] rsp_mtt_seg0_len,
    output logic [HostAddrW-1:0] rsp_mtt_seg1_addr,
    output logic [PktLenW-1:0] rsp_mtt_seg1_len,
    input logic inv_valid,
    output logic inv_ready,
    input logic [KeyW-1:0] inv_key,
    input logic [PdW-1:0] inv_pd,
    input logic inv_check_pd,
    output logic inv_rsp_valid,
    output logic inv_rsp_ok,
    output logic [1:0] host_error_count,
    input logic fence_valid,
    input logic [CqeNums-1:0] cqe_failed,
    input logic msi_lookup,
    input logic [NumEqs-1:0] msi_live,
    input logic [NumEqs-1:0][HostAddrW-1:2] msi_addr,
    input logic [NumEqs-1:0][31:0] msi_data,
    output logic fence_ready,
    output logic fence_done,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AxiIdW-1:0] m_axi_awid,
    output logic [HostAddrW-1:0] m_axi_awaddr,
    output logic [AxiLenW-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [DataW-1:0] m_axi_wdata,
    output logic [KeepW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [AxiIdW-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [AxiIdW-1:0] m_axi_arid,
    output logic [HostAddrW-1:0] m_axi_araddr,
    output logic [AxiLenW-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [AxiIdW-1:0] m_axi_rid,
    input logic [DataW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast
);

  dma_rd_req_t ctx_rd_req;
  dma_rd_req_t sch_rd_req;
  dma_rd_req_t rsp_rd_req;
  dma_rd_req_t dbc_rd_req;
  dma_wr_req_t ctx_wr_req;
  dma_wr_beat_t ctx_wb;
  dma_wr_req_t rsp_wr_req;
  dma_wr_beat_t rsp_wb;
  dma_wr_req_t cqe_wr_req;
  logic [DmaCookieW-1:0] msi_cookie;
  dma_msi_t msi_values;
  logic [EqnW-1:0] msi_queue;
  dma_wr_beat_t cqe_wb;
  dma_wr_req_t dbc_wr_req;
  dma_wr_beat_t dbc_wb;
  dma_rd_rsp_t rd_rsp;
  logic rd_rsp_valid;
  dma_pay_req_t pay_req;
  dma_pay_rd_t txb_rd;
  dma_pay_beat_t pay_beat;
  mtt_req_t sch_mtt_req;
  mtt_req_t rsp_mtt_req;
  mtt_rsp_t sch_mtt_rsp;
  mtt_rsp_t rsp_mtt_rsp;
  mtt_inv_req_t inv_req;
  mtt_inv_rsp_t inv_rsp;
  logic mtt_fence_valid;
  cfg_t cfg;
  logic mtt_rd_valid;
  logic mtt_rd_ready;
  dma_rd_req_t mtt_rd_req;
  logic mtt_wr_valid;
  logic mtt_wr_ready;
  dma_wr_req_t mtt_wr_req;
  logic mtt_wb_valid;
  logic mtt_wb_ready;
  dma_wr_beat_t mtt_wb;
  logic mtt_wr_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // The translation unit does not take the error flag yet
  logic mtt_wr_done_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][NumCounters-1:0] cnt_inc;
  logic [DmaCookieW-1:0] mtt_wr_done_cookie;

  // Requests
  assign ctx_rd_req.addr = ctx_rd_addr;
  assign ctx_rd_req.len = ctx_rd_len;
  assign ctx_rd_req.cookie = ctx_rd_cookie;
  assign ctx_rd_req.land_odd = ctx_rd_land_odd;
  assign sch_rd_req.addr = sch_rd_addr;
  assign sch_rd_req.len = sch_rd_len;
  assign sch_rd_req.cookie = sch_rd_cookie;
  assign sch_rd_req.land_odd = sch_rd_land_odd;
  assign rsp_rd_req.addr = rsp_rd_addr;
  assign rsp_rd_req.len = rsp_rd_len;
  assign rsp_rd_req.cookie = rsp_rd_cookie;
  assign rsp_rd_req.land_odd = rsp_rd_land_odd;
  assign dbc_rd_req.addr = dbc_rd_addr;
  assign dbc_rd_req.len = dbc_rd_len;
  assign dbc_rd_req.cookie = dbc_rd_cookie;
  assign dbc_rd_req.land_odd = dbc_rd_land_odd;
  assign ctx_wr_req.addr = ctx_wr_addr;
  assign ctx_wr_req.len = ctx_wr_len;
  assign ctx_wr_req.src_off = ctx_wr_src_off;
  assign ctx_wr_req.fence = ctx_wr_fence;
  assign ctx_wr_req.cookie = ctx_wr_cookie;
  assign ctx_wb.data = ctx_wb_data;
  assign ctx_wb.last = ctx_wb_last;
  assign rsp_wr_req.addr = rsp_wr_addr;
  assign rsp_wr_req.len = rsp_wr_len;
  assign rsp_wr_req.src_off = rsp_wr_src_off;
  assign rsp_wr_req.fence = rsp_wr_fence;
  assign rsp_wr_req.cookie = rsp_wr_cookie;
  assign rsp_wb.data = rsp_wb_data;
  assign rsp_wb.last = rsp_wb_last;
  // The completion unit's MSI lookup: the untagged bit 5 with the MSI bit 2
  // above the queue, while a test asks for it
  assign msi_queue = msi_cookie[EqnW-1:0];
  assign msi_values.msi = msi_lookup && msi_cookie[5] && msi_cookie[EqnW];
  assign msi_values.live = msi_live[msi_queue];
  assign msi_values.addr = msi_addr[msi_queue];
  assign msi_values.data = msi_data[msi_queue];

  assign cqe_wr_req.addr = cqe_wr_addr;
  assign cqe_wr_req.len = cqe_wr_len;
  assign cqe_wr_req.src_off = cqe_wr_src_off;
  assign cqe_wr_req.fence = cqe_wr_fence;
  assign cqe_wr_req.cookie = cqe_wr_cookie;
  assign cqe_wb.data = cqe_wb_data;
  assign cqe_wb.last = cqe_wb_last;
  assign dbc_wr_req.addr = dbc_wr_addr;
  assign dbc_wr_req.len = dbc_wr_len;
  assign dbc_wr_req.src_off = dbc_wr_src_off;
  assign dbc_wr_req.fence = dbc_wr_fence;
  assign dbc_wr_req.cookie = dbc_wr_cookie;
  assign dbc_wb.data = dbc_wb_data;
  assign dbc_wb.last = dbc_wb_last;

  // Responses
  assign rsp_valid = rd_rsp_valid;
  assign rsp_client = rd_rsp.client;
  assign rsp_cookie = rd_rsp.cookie;
  assign rsp_beat = rd_rsp.beat;
  assign rsp_last = rd_rsp.last;
  assign rsp_ticket_valid = rd_rsp.ticket_valid;
  assign rsp_ticket = rd_rsp.ticket;
  assign rsp_data = rd_rsp.data;
  assign rsp_error = rd_rsp.error;
  assign host_error_count = 2'(cnt_inc[0][CntHostErrors]) + 2'(cnt_inc[1][CntHostErrors]);

  // Payload
  assign pay_req.seg0_addr = pay_seg0_addr;
  assign pay_req.seg0_len = pay_seg0_len;
  assign pay_req.seg1_addr = pay_seg1_addr;
  assign pay_req.seg1_len = pay_seg1_len;
  assign pay_req.retx = pay_retx;
  assign txb_rd.ticket = txb_rd_ticket;
  assign txb_rd.discard = txb_rd_discard;
  assign beat_data = pay_beat.data;
  assign beat_last = pay_beat.last;
  assign beat_error = pay_beat.error;

  // Translation
  assign sch_mtt_req.key = sch_mtt_key;
  assign sch_mtt_req.va = sch_mtt_va;
  assign sch_mtt_req.len = sch_mtt_len;
  assign sch_mtt_req.pd = sch_mtt_pd;
  assign sch_mtt_req.need = access_t'(sch_mtt_need);
  assign sch_mtt_req.remote = sch_mtt_remote;
  assign sch_mtt_status = sch_mtt_rsp.status;
  assign sch_mtt_seg0_addr = sch_mtt_rsp.seg0_addr;
  assign sch_mtt_seg0_len = sch_mtt_rsp.seg0_len;
  assign sch_mtt_seg1_addr = sch_mtt_rsp.seg1_addr;
  assign sch_mtt_seg1_len = sch_mtt_rsp.seg1_len;
  assign rsp_mtt_req.key = rsp_mtt_key;
  assign rsp_mtt_req.va = rsp_mtt_va;
  assign rsp_mtt_req.len = rsp_mtt_len;
  assign rsp_mtt_req.pd = rsp_mtt_pd;
  assign rsp_mtt_req.need = access_t'(rsp_mtt_need);
  assign rsp_mtt_req.remote = rsp_mtt_remote;
  assign rsp_mtt_status = rsp_mtt_rsp.status;
  assign rsp_mtt_seg0_addr = rsp_mtt_rsp.seg0_addr;
  assign rsp_mtt_seg0_len = rsp_mtt_rsp.seg0_len;
  assign rsp_mtt_seg1_addr = rsp_mtt_rsp.seg1_addr;
  assign rsp_mtt_seg1_len = rsp_mtt_rsp.seg1_len;
  assign inv_req.key = inv_key;
  assign inv_req.pd = inv_pd;
  assign inv_req.check_pd = inv_check_pd;
  assign inv_rsp_ok = inv_rsp.ok;

  always_comb begin
    cfg = '0;
    cfg.key_base = key_base;
  end

  cps_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_dma_rd_req_valid_i(ctx_rd_valid),
      .ctx_dma_rd_req_ready_o(ctx_rd_ready),
      .ctx_dma_rd_req_i(ctx_rd_req),
      .sch_dma_rd_req_valid_i(sch_rd_valid),
      .sch_dma_rd_req_ready_o(sch_rd_ready),
      .sch_dma_rd_req_i(sch_rd_req),
      .rsp_dma_rd_req_valid_i(rsp_rd_valid),
      .rsp_dma_rd_req_ready_o(rsp_rd_ready),
      .rsp_dma_rd_req_i(rsp_rd_req),
      .mtt_dma_rd_req_valid_i(mtt_rd_valid),
      .mtt_dma_rd_req_ready_o(mtt_rd_ready),
      .mtt_dma_rd_req_i(mtt_rd_req),
      .dbc_dma_rd_req_valid_i(dbc_rd_valid),
      .dbc_dma_rd_req_ready_o(dbc_rd_ready),
      .dbc_dma_rd_req_i(dbc_rd_req),
      .rdr_dma_rd_req_valid_i(1'b0),
      .rdr_dma_rd_req_ready_o(),
      .rdr_dma_rd_req_i('0),
      .dma_rd_rsp_valid_o(rd_rsp_valid),
      .dma_rd_rsp_o(rd_rsp),
      .sch_dma_pay_req_valid_i(pay_valid),
      .sch_dma_pay_req_ready_o(pay_ready),
      .dma_sch_pay_taken_o(),
      .sch_dma_pay_req_i(pay_req),
      .dma_sch_pay_ticket_o(pay_ticket),
      .rdr_dma_pay_req_valid_i(1'b0),
      .rdr_dma_pay_req_ready_o(),
      .rdr_dma_pay_req_i('0),
      .dma_rdr_pay_ticket_o(),
      .dma_txb_landed_o(landed),
      .dma_txb_early_o(early),
      .txb_dma_pay_rd_valid_i(txb_rd_valid),
      .txb_dma_pay_rd_ready_o(txb_rd_ready),
      .txb_dma_pay_rd_i(txb_rd),
      .dma_txb_pay_beat_valid_o(beat_valid),
      .dma_txb_pay_beat_ready_i(beat_ready),
      .dma_txb_pay_beat_o(pay_beat),
      .sch_dma_free_valid_i(free_valid),
      .sch_dma_free_ready_o(free_ready),
      .sch_dma_free_ticket_i(free_ticket),
      .ctx_dma_wr_req_valid_i(ctx_wr_valid),
      .ctx_dma_wr_req_ready_o(ctx_wr_ready),
      .ctx_dma_wr_req_i(ctx_wr_req),
      .ctx_dma_wr_beat_valid_i(ctx_wb_valid),
      .ctx_dma_wr_beat_ready_o(ctx_wb_ready),
      .ctx_dma_wr_beat_i(ctx_wb),
      .dma_ctx_wr_done_o(ctx_wr_done),
      .dma_ctx_wr_done_error_o(ctx_wr_done_error),
      .dma_ctx_wr_done_cookie_o(ctx_wr_done_cookie),
      .rsp_dma_wr_req_valid_i(rsp_wr_valid),
      .rsp_dma_wr_req_ready_o(rsp_wr_ready),
      .rsp_dma_wr_req_i(rsp_wr_req),
      .rsp_dma_wr_beat_valid_i(rsp_wb_valid),
      .rsp_dma_wr_beat_ready_o(rsp_wb_ready),
      .rsp_dma_wr_beat_i(rsp_wb),
      .dma_rsp_wr_done_o(rsp_wr_done),
      .dma_rsp_wr_done_error_o(rsp_wr_done_error),
      .dma_rsp_wr_done_cookie_o(rsp_wr_done_cookie),
      .cqe_dma_wr_req_valid_i(cqe_wr_valid),
      .cqe_dma_wr_req_ready_o(cqe_wr_ready),
      .cqe_dma_wr_req_i(cqe_wr_req),
      .cqe_dma_wr_beat_valid_i(cqe_wb_valid),
      .cqe_dma_wr_beat_ready_o(cqe_wb_ready),
      .cqe_dma_wr_beat_i(cqe_wb),
      .dma_cqe_wr_done_o(cqe_wr_done),
      .dma_cqe_wr_done_error_o(cqe_wr_done_error),
      .dma_cqe_wr_done_cookie_o(cqe_wr_done_cookie),
      .dbc_dma_wr_req_valid_i(dbc_wr_valid),
      .dbc_dma_wr_req_ready_o(dbc_wr_ready),
      .dbc_dma_wr_req_i(dbc_wr_req),
      .dbc_dma_wr_beat_valid_i(dbc_wb_valid),
      .dbc_dma_wr_beat_ready_o(dbc_wb_ready),
      .dbc_dma_wr_beat_i(dbc_wb),
      .dma_dbc_wr_done_o(dbc_wr_done),
      .dma_dbc_wr_done_error_o(dbc_wr_done_error),
      .dma_dbc_wr_done_cookie_o(dbc_wr_done_cookie),
      .mtt_dma_wr_req_valid_i(mtt_wr_valid),
      .mtt_dma_wr_req_ready_o(mtt_wr_ready),
      .mtt_dma_wr_req_i(mtt_wr_req),
      .mtt_dma_wr_beat_valid_i(mtt_wb_valid),
      .mtt_dma_wr_beat_ready_o(mtt_wb_ready),
      .mtt_dma_wr_beat_i(mtt_wb),
      .dma_mtt_wr_done_o(mtt_wr_done),
      .dma_mtt_wr_done_error_o(mtt_wr_done_error),
      .dma_mtt_wr_done_cookie_o(mtt_wr_done_cookie),
      .rdr_dma_wr_req_valid_i(1'b0),
      .rdr_dma_wr_req_ready_o(),
      .rdr_dma_wr_req_i('0),
      .rdr_dma_wr_beat_valid_i(1'b0),
      .rdr_dma_wr_beat_ready_o(),
      .rdr_dma_wr_beat_i('0),
      .dma_rdr_wr_done_o(),
      .dma_rdr_wr_done_error_o(),
      .dma_rdr_wr_done_cookie_o(),
      .rqc_dma_wr_req_valid_i(1'b0),
      .rqc_dma_wr_req_ready_o(),
      .rqc_dma_wr_req_i('0),
      .rqc_dma_wr_beat_valid_i(1'b0),
      .rqc_dma_wr_beat_ready_o(),
      .rqc_dma_wr_beat_i('0),
      .dma_rqc_wr_done_o(),
      .dma_rqc_wr_done_error_o(),
      .dma_rqc_wr_done_cookie_o(),
      .dma_dbc_cnt_inc_o(cnt_inc),
      .rsp_dma_cqe_failed_i(cqe_failed),
      .dma_cqe_msi_cookie_o(msi_cookie),
      .cqe_dma_msi_i(msi_values),
      .mtt_dma_fence_valid_i(fence_valid || mtt_fence_valid),
      .mtt_dma_fence_ready_o(fence_ready),
      .dma_mtt_fence_done_o(fence_done),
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

  cps_mtt #(
      .XLATE_ENTRIES(XLATE_ENTRIES)
  ) u_mtt (
      .clk(clk),
      .rst_n(rst_n),
      .dbc_cfg_i(cfg),
      .sch_mtt_req_valid_i(sch_mtt_valid),
      .sch_mtt_req_ready_o(sch_mtt_ready),
      .sch_mtt_req_i(sch_mtt_req),
      .mtt_sch_rsp_valid_o(sch_mtt_rsp_valid),
      .mtt_sch_rsp_ready_i(sch_mtt_rsp_ready),
      .mtt_sch_rsp_o(sch_mtt_rsp),
      .sch_mtt_cancel_i(1'b0),
      .sch_mtt_retx_req_valid_i(1'b0),
      .sch_mtt_retx_req_ready_o(),
      .sch_mtt_retx_req_i('0),
      .mtt_sch_retx_rsp_valid_o(),
      .mtt_sch_retx_rsp_ready_i(1'b1),
      .mtt_sch_retx_rsp_o(),
      .sch_mtt_retx_cancel_i(1'b0),
      .rsp_mtt_req_valid_i(rsp_mtt_valid),
      .rsp_mtt_req_ready_o(rsp_mtt_ready),
      .rsp_mtt_req_i(rsp_mtt_req),
      .mtt_rsp_rsp_valid_o(rsp_mtt_rsp_valid),
      .mtt_rsp_rsp_ready_i(rsp_mtt_rsp_ready),
      .mtt_rsp_rsp_o(rsp_mtt_rsp),
      .rdr_mtt_req_valid_i(1'b0),
      .rdr_mtt_req_ready_o(),
      .rdr_mtt_req_i('0),
      .mtt_rdr_rsp_valid_o(),
      .mtt_rdr_rsp_ready_i(1'b1),
      .mtt_rdr_rsp_o(),
      .rqc_mtt_req_valid_i(1'b0),
      .rqc_mtt_req_ready_o(),
      .rqc_mtt_req_i('0),
      .mtt_rqc_rsp_valid_o(),
      .mtt_rqc_rsp_ready_i(1'b1),
      .mtt_rqc_rsp_o(),
      .dbc_mtt_inv_req_valid_i(inv_valid),
      .dbc_mtt_inv_req_ready_o(inv_ready),
      .dbc_mtt_inv_req_i(inv_req),
      .mtt_dbc_inv_rsp_valid_o(inv_rsp_valid),
      .mtt_dbc_inv_rsp_o(inv_rsp),
      .mtt_dma_rd_req_valid_o(mtt_rd_valid),
      .mtt_dma_rd_req_ready_i(mtt_rd_ready),
      .mtt_dma_rd_req_o(mtt_rd_req),
      .dma_rd_rsp_valid_i(rd_rsp_valid),
      .dma_rd_rsp_i(rd_rsp),
      .mtt_dma_wr_req_valid_o(mtt_wr_valid),
      .mtt_dma_wr_req_ready_i(mtt_wr_ready),
      .mtt_dma_wr_req_o(mtt_wr_req),
      .mtt_dma_wr_beat_valid_o(mtt_wb_valid),
      .mtt_dma_wr_beat_ready_i(mtt_wb_ready),
      .mtt_dma_wr_beat_o(mtt_wb),
      .dma_mtt_wr_done_i(mtt_wr_done),
      .dma_mtt_wr_done_error_i(mtt_wr_done_error),
      .dma_mtt_wr_done_cookie_i(mtt_wr_done_cookie),
      .rsp_mtt_inv_req_valid_i(1'b0),
      .rsp_mtt_inv_req_ready_o(),
      .rsp_mtt_inv_req_i('0),
      .mtt_rsp_inv_rsp_valid_o(),
      .mtt_rsp_inv_rsp_o(),
      // The testbench's responder port hands each translation on as it takes it
      .mtt_rsp_inv_accept_o(),
      .mtt_rsp_inv_idx_o(),
      .rsp_mtt_active_i(1'b0),
      .rsp_mtt_settle_i(1'b0),
      .rsp_mtt_keep_i(rsp_mtt_rsp_valid && rsp_mtt_rsp_ready && rsp_mtt_rsp.status == KeyOk &&
                      rsp_mtt_rsp.seg0_len != '0),
      .rsp_mtt_used_i(rsp_mtt_rsp_valid && rsp_mtt_rsp_ready && rsp_mtt_rsp.status == KeyOk &&
                      rsp_mtt_rsp.seg0_len != '0),
      .rsp_mtt_drop_i(2'b0),
      .rdr_mtt_keep_i(1'b0),
      .rdr_mtt_used_i(1'b0),
      .rdr_mtt_drop_i(1'b0),
      .rqc_mtt_keep_i(1'b0),
      .rqc_mtt_used_i(1'b0),
      .mtt_dma_fence_valid_o(mtt_fence_valid),
      .mtt_dma_fence_ready_i(fence_ready),
      .dma_mtt_fence_done_i(fence_done)
  );

endmodule
