// DMA engine between the units and the host AXI4 master port.
// Reads from six direct-landing clients and two payload ports share one
// front end, one burst splitter with 32 tags, and one response router that
// lands payload in the landing buffer and hands everything else to the
// shared response bus. The read responder's reads first wait for the
// placement writes taken before them. Writes from seven clients go through one realigning
// write path. Plain writes are tracked in one ring and hold reads back from
// lines still being written; fenced writes wait in a park until the placement
// writes accepted before them have their B responses, and then use a ring of
// their own. An MSI of the completion unit takes its address and data, or is
// dropped, as its AW is queued.
module cps_dma
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Direct-landing reads
    input  logic        ctx_dma_rd_req_valid_i,
    output logic        ctx_dma_rd_req_ready_o,
    input  dma_rd_req_t ctx_dma_rd_req_i,
    input  logic        sch_dma_rd_req_valid_i,
    output logic        sch_dma_rd_req_ready_o,
    input  dma_rd_req_t sch_dma_rd_req_i,
    input  logic        rsp_dma_rd_req_valid_i,
    output logic        rsp_dma_rd_req_ready_o,
    input  dma_rd_req_t rsp_dma_rd_req_i,
    input  logic        mtt_dma_rd_req_valid_i,
    output logic        mtt_dma_rd_req_ready_o,
    input  dma_rd_req_t mtt_dma_rd_req_i,
    input  logic        dbc_dma_rd_req_valid_i,
    output logic        dbc_dma_rd_req_ready_o,
    input  dma_rd_req_t dbc_dma_rd_req_i,
    input  logic        rdr_dma_rd_req_valid_i,
    output logic        rdr_dma_rd_req_ready_o,
    input  dma_rd_req_t rdr_dma_rd_req_i,
    output logic        dma_rd_rsp_valid_o,
    output dma_rd_rsp_t dma_rd_rsp_o,

    // Payload reads and the landing buffer
    input  logic                           sch_dma_pay_req_valid_i,
    output logic                           sch_dma_pay_req_ready_o,
    output logic                           dma_sch_pay_taken_o,
    input  dma_pay_req_t                   sch_dma_pay_req_i,
    output logic          [PayTicketW-1:0] dma_sch_pay_ticket_o,
    input  logic                           rdr_dma_pay_req_valid_i,
    output logic                           rdr_dma_pay_req_ready_o,
    input  dma_pay_req_t                   rdr_dma_pay_req_i,
    output logic          [PayTicketW-1:0] dma_rdr_pay_ticket_o,
    output logic          [PayTickets-1:0] dma_txb_landed_o,
    output logic          [PayTickets-1:0] dma_txb_early_o,
    input  logic                           txb_dma_pay_rd_valid_i,
    output logic                           txb_dma_pay_rd_ready_o,
    input  dma_pay_rd_t                    txb_dma_pay_rd_i,
    output logic                           dma_txb_pay_beat_valid_o,
    input  logic                           dma_txb_pay_beat_ready_i,
    output dma_pay_beat_t                  dma_txb_pay_beat_o,
    input  logic                           sch_dma_free_valid_i,
    output logic                           sch_dma_free_ready_o,
    input  logic          [PayTicketW-1:0] sch_dma_free_ticket_i,

    // Writes
    input  logic                          ctx_dma_wr_req_valid_i,
    output logic                          ctx_dma_wr_req_ready_o,
    input  dma_wr_req_t                   ctx_dma_wr_req_i,
    input  logic                          ctx_dma_wr_beat_valid_i,
    output logic                          ctx_dma_wr_beat_ready_o,
    input  dma_wr_beat_t                  ctx_dma_wr_beat_i,
    output logic                          dma_ctx_wr_done_o,
    output logic                          dma_ctx_wr_done_error_o,
    output logic         [DmaCookieW-1:0] dma_ctx_wr_done_cookie_o,
    input  logic                          rsp_dma_wr_req_valid_i,
    output logic                          rsp_dma_wr_req_ready_o,
    input  dma_wr_req_t                   rsp_dma_wr_req_i,
    input  logic                          rsp_dma_wr_beat_valid_i,
    output logic                          rsp_dma_wr_beat_ready_o,
    input  dma_wr_beat_t                  rsp_dma_wr_beat_i,
    output logic                          dma_rsp_wr_done_o,
    output logic                          dma_rsp_wr_done_error_o,
    output logic         [DmaCookieW-1:0] dma_rsp_wr_done_cookie_o,
    input  logic                          cqe_dma_wr_req_valid_i,
    output logic                          cqe_dma_wr_req_ready_o,
    input  dma_wr_req_t                   cqe_dma_wr_req_i,
    input  logic                          cqe_dma_wr_beat_valid_i,
    output logic                          cqe_dma_wr_beat_ready_o,
    input  dma_wr_beat_t                  cqe_dma_wr_beat_i,
    output logic                          dma_cqe_wr_done_o,
    output logic                          dma_cqe_wr_done_error_o,
    output logic         [DmaCookieW-1:0] dma_cqe_wr_done_cookie_o,
    output logic         [DmaCookieW-1:0] dma_cqe_msi_cookie_o,
    input  dma_msi_t                      cqe_dma_msi_i,
    input  logic                          dbc_dma_wr_req_valid_i,
    output logic                          dbc_dma_wr_req_ready_o,
    input  dma_wr_req_t                   dbc_dma_wr_req_i,
    input  logic                          dbc_dma_wr_beat_valid_i,
    output logic                          dbc_dma_wr_beat_ready_o,
    input  dma_wr_beat_t                  dbc_dma_wr_beat_i,
    output logic                          dma_dbc_wr_done_o,
    output logic                          dma_dbc_wr_done_error_o,
    output logic         [DmaCookieW-1:0] dma_dbc_wr_done_cookie_o,
    input  logic                          mtt_dma_wr_req_valid_i,
    output logic                          mtt_dma_wr_req_ready_o,
    input  dma_wr_req_t                   mtt_dma_wr_req_i,
    input  logic                          mtt_dma_wr_beat_valid_i,
    output logic                          mtt_dma_wr_beat_ready_o,
    input  dma_wr_beat_t                  mtt_dma_wr_beat_i,
    output logic                          dma_mtt_wr_done_o,
    output logic                          dma_mtt_wr_done_error_o,
    output logic         [DmaCookieW-1:0] dma_mtt_wr_done_cookie_o,
    input  logic                          rdr_dma_wr_req_valid_i,
    output logic                          rdr_dma_wr_req_ready_o,
    input  dma_wr_req_t                   rdr_dma_wr_req_i,
    input  logic                          rdr_dma_wr_beat_valid_i,
    output logic                          rdr_dma_wr_beat_ready_o,
    input  dma_wr_beat_t                  rdr_dma_wr_beat_i,
    output logic                          dma_rdr_wr_done_o,
    output logic                          dma_rdr_wr_done_error_o,
    output logic         [DmaCookieW-1:0] dma_rdr_wr_done_cookie_o,
    input  logic                          rqc_dma_wr_req_valid_i,
    output logic                          rqc_dma_wr_req_ready_o,
    input  dma_wr_req_t                   rqc_dma_wr_req_i,
    input  logic                          rqc_dma_wr_beat_valid_i,
    output logic                          rqc_dma_wr_beat_ready_o,
    input  dma_wr_beat_t                  rqc_dma_wr_beat_i,
    output logic                          dma_rqc_wr_done_o,
    output logic                          dma_rqc_wr_done_error_o,
    output logic         [DmaCookieW-1:0] dma_rqc_wr_done_cookie_o,

    // Host error counts, reads in row 0 and writes in row 1
    output logic [1:0][NumCounters-1:0] dma_dbc_cnt_inc_o,

    // Responder's failed receive CQE numbers
    input logic [CqeNums-1:0] rsp_dma_cqe_failed_i,

    // Invalidation fence
    input  logic mtt_dma_fence_valid_i,
    output logic mtt_dma_fence_ready_o,
    output logic dma_mtt_fence_done_o,

    // AXI4 master
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    output logic [   AxiIdW-1:0] m_axi_awid_o,
    output logic [HostAddrW-1:0] m_axi_awaddr_o,
    output logic [  AxiLenW-1:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    output logic [          3:0] m_axi_awcache_o,
    output logic [          2:0] m_axi_awprot_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    output logic [    DataW-1:0] m_axi_wdata_o,
    output logic [    KeepW-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    input  logic [   AxiIdW-1:0] m_axi_bid_i,
    input  logic [          1:0] m_axi_bresp_i,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    output logic [   AxiIdW-1:0] m_axi_arid_o,
    output logic [HostAddrW-1:0] m_axi_araddr_o,
    output logic [  AxiLenW-1:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic [          3:0] m_axi_arcache_o,
    output logic [          2:0] m_axi_arprot_o,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,
    input  logic [   AxiIdW-1:0] m_axi_rid_i,
    input  logic [    DataW-1:0] m_axi_rdata_i,
    input  logic [          1:0] m_axi_rresp_i,
    input  logic                 m_axi_rlast_i
);

  // Client bundles
  logic         [ RdDirect-1:0]                 rd_req_valid;
  logic         [ RdDirect-1:0]                 rd_req_ready;
  dma_rd_req_t  [ RdDirect-1:0]                 rd_req;
  logic         [WrClients-1:0]                 wr_req_valid;
  logic         [WrClients-1:0]                 wr_req_ready;
  dma_wr_req_t  [WrClients-1:0]                 wr_req;
  logic         [WrClients-1:0]                 wr_beat_valid;
  logic         [WrClients-1:0]                 wr_beat_ready;
  dma_wr_beat_t [WrClients-1:0]                 wr_beat;
  logic         [WrClients-1:0]                 wr_done;
  logic         [WrClients-1:0]                 wr_done_error;
  logic         [WrClients-1:0][DmaCookieW-1:0] wr_done_cookie;

  logic         [ PayPorts-1:0]                 pay_req_valid;
  logic         [ PayPorts-1:0]                 pay_req_ready;
  dma_pay_req_t [ PayPorts-1:0]                 pay_req;
  /* verilator lint_off UNUSEDSIGNAL */  // Only the scheduler offers a request in place of another
  logic         [ PayPorts-1:0]                 pay_req_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [          1:0]                 order_valid;
  logic         [          1:0]                 order_ready;

  assign rd_req_valid = {
    order_valid[0],
    dbc_dma_rd_req_valid_i,
    mtt_dma_rd_req_valid_i,
    rsp_dma_rd_req_valid_i,
    sch_dma_rd_req_valid_i,
    ctx_dma_rd_req_valid_i
  };
  assign rd_req = {
    rdr_dma_rd_req_i,
    dbc_dma_rd_req_i,
    mtt_dma_rd_req_i,
    rsp_dma_rd_req_i,
    sch_dma_rd_req_i,
    ctx_dma_rd_req_i
  };
  assign ctx_dma_rd_req_ready_o = rd_req_ready[RdCtx];
  assign sch_dma_rd_req_ready_o = rd_req_ready[RdSch];
  assign rsp_dma_rd_req_ready_o = rd_req_ready[RdRsp];
  assign mtt_dma_rd_req_ready_o = rd_req_ready[RdMtt];
  assign dbc_dma_rd_req_ready_o = rd_req_ready[RdDbc];
  assign pay_req_valid = {order_valid[1], sch_dma_pay_req_valid_i};
  assign pay_req = {rdr_dma_pay_req_i, sch_dma_pay_req_i};
  assign sch_dma_pay_req_ready_o = pay_req_ready[0];
  assign dma_sch_pay_taken_o = pay_req_taken[0];
  assign order_ready = {pay_req_ready[1], rd_req_ready[RdRdr]};


  assign wr_req_valid = {
    rqc_dma_wr_req_valid_i,
    rdr_dma_wr_req_valid_i,
    mtt_dma_wr_req_valid_i,
    dbc_dma_wr_req_valid_i,
    cqe_dma_wr_req_valid_i,
    rsp_dma_wr_req_valid_i,
    ctx_dma_wr_req_valid_i
  };
  assign wr_req = {
    rqc_dma_wr_req_i,
    rdr_dma_wr_req_i,
    mtt_dma_wr_req_i,
    dbc_dma_wr_req_i,
    cqe_dma_wr_req_i,
    rsp_dma_wr_req_i,
    ctx_dma_wr_req_i
  };
  assign wr_beat_valid = {
    rqc_dma_wr_beat_valid_i,
    rdr_dma_wr_beat_valid_i,
    mtt_dma_wr_beat_valid_i,
    dbc_dma_wr_beat_valid_i,
    cqe_dma_wr_beat_valid_i,
    rsp_dma_wr_beat_valid_i,
    ctx_dma_wr_beat_valid_i
  };
  assign wr_beat = {
    rqc_dma_wr_beat_i,
    rdr_dma_wr_beat_i,
    mtt_dma_wr_beat_i,
    dbc_dma_wr_beat_i,
    cqe_dma_wr_beat_i,
    rsp_dma_wr_beat_i,
    ctx_dma_wr_beat_i
  };

  assign ctx_dma_wr_req_ready_o = wr_req_ready[WrCtx];
  assign rsp_dma_wr_req_ready_o = wr_req_ready[WrRsp];
  assign cqe_dma_wr_req_ready_o = wr_req_ready[WrCqe];
  assign dbc_dma_wr_req_ready_o = wr_req_ready[WrDbc];
  assign mtt_dma_wr_req_ready_o = wr_req_ready[WrMtt];
  assign rdr_dma_wr_req_ready_o = wr_req_ready[WrRdr];
  assign rqc_dma_wr_req_ready_o = wr_req_ready[WrRqc];
  assign ctx_dma_wr_beat_ready_o = wr_beat_ready[WrCtx];
  assign rsp_dma_wr_beat_ready_o = wr_beat_ready[WrRsp];
  assign cqe_dma_wr_beat_ready_o = wr_beat_ready[WrCqe];
  assign dbc_dma_wr_beat_ready_o = wr_beat_ready[WrDbc];
  assign mtt_dma_wr_beat_ready_o = wr_beat_ready[WrMtt];
  assign rdr_dma_wr_beat_ready_o = wr_beat_ready[WrRdr];
  assign rqc_dma_wr_beat_ready_o = wr_beat_ready[WrRqc];
  assign dma_ctx_wr_done_o = wr_done[WrCtx];
  assign dma_rsp_wr_done_o = wr_done[WrRsp];
  assign dma_cqe_wr_done_o = wr_done[WrCqe];
  assign dma_dbc_wr_done_o = wr_done[WrDbc];
  assign dma_mtt_wr_done_o = wr_done[WrMtt];
  assign dma_rdr_wr_done_o = wr_done[WrRdr];
  assign dma_rqc_wr_done_o = wr_done[WrRqc];
  assign dma_ctx_wr_done_error_o = wr_done_error[WrCtx];
  assign dma_rsp_wr_done_error_o = wr_done_error[WrRsp];
  assign dma_cqe_wr_done_error_o = wr_done_error[WrCqe];
  assign dma_dbc_wr_done_error_o = wr_done_error[WrDbc];
  assign dma_mtt_wr_done_error_o = wr_done_error[WrMtt];
  assign dma_rdr_wr_done_error_o = wr_done_error[WrRdr];
  assign dma_rqc_wr_done_error_o = wr_done_error[WrRqc];
  assign dma_ctx_wr_done_cookie_o = wr_done_cookie[WrCtx];
  assign dma_rsp_wr_done_cookie_o = wr_done_cookie[WrRsp];
  assign dma_cqe_wr_done_cookie_o = wr_done_cookie[WrCqe];
  assign dma_dbc_wr_done_cookie_o = wr_done_cookie[WrDbc];
  assign dma_mtt_wr_done_cookie_o = wr_done_cookie[WrMtt];
  assign dma_rdr_wr_done_cookie_o = wr_done_cookie[WrRdr];
  assign dma_rqc_wr_done_cookie_o = wr_done_cookie[WrRqc];

  // Front end to splitter
  logic                         job_valid;
  logic                         job_ready;
  rd_job_t                      job;
  logic       [   SlotCntW-1:0] slot_free;
  logic       [ TicketCntW-1:0] ticket_free;
  logic                         pay_ticket_valid;
  logic       [ PayTicketW-1:0] pay_ticket;
  logic                         reserve_valid;
  logic       [   BeatCntW-1:0] reserve_slots;
  logic       [   BeatCntW-1:0] reserve_tickets;
  logic                         reserve_pay_ticket;
  logic       [HazardLineW-1:0] hazard_start0;
  logic       [   BeatCntW-1:0] hazard_count0;
  logic       [HazardLineW-1:0] hazard_start1;
  logic       [   BeatCntW-1:0] hazard_count1;
  logic                         hazard;
  logic                         write_retired;

  // Splitter, tags and landing
  logic       [   ReadTags-1:0] tag_free;
  logic       [         TagW:0] tag_count;
  logic                         alloc_valid;
  logic       [       TagW-1:0] alloc_tag;
  tag_entry_t                   alloc_entry;
  logic       [  LandSlotW-1:0] slot_pop_slot;
  logic                         ticket_init_valid;
  logic       [ PayTicketW-1:0] ticket_init_ticket;
  logic       [   BeatCntW-1:0] ticket_init_beats;
  logic                         ticket_head_valid;
  logic       [ PayTicketW-1:0] ticket_head_ticket;
  logic       [  LandSlotW-1:0] ticket_head_slot;
  logic                         route_slot_pop;
  logic                         route_ticket_pop;
  logic       [ PayTicketW-1:0] ticket_pop_ticket;
  logic                         land_wr_valid;
  logic       [  LandSlotW-1:0] land_wr_slot;
  logic       [      DataW-1:0] land_wr_data;
  logic                         link_wr_valid;
  logic       [  LandSlotW-1:0] link_wr_slot;
  logic       [  LandSlotW-1:0] link_wr_next;
  logic                         ticket_beat_valid;
  logic       [ PayTicketW-1:0] ticket_beat_ticket;
  logic                         ticket_odd_valid;
  logic       [ PayTicketW-1:0] ticket_odd_ticket;
  logic                         ticket_early_valid;
  logic       [ PayTicketW-1:0] ticket_early_ticket;
  logic                         ticket_error_valid;
  logic       [ PayTicketW-1:0] ticket_error_ticket;
  logic                         retx_landed;
  logic                         rd_error;
  logic                         wr_error;

  // Write path and table
  logic                         track_ready;
  logic       [   WrEntryW-1:0] track_entry;
  logic                         track_alloc;
  logic       [  WrClientW-1:0] track_client;
  logic       [ DmaCookieW-1:0] track_cookie;
  logic       [HazardLineW-1:0] track_start;
  logic       [   BeatCntW-1:0] track_count;
  logic       [     WrSeqW-1:0] track_seq;
  logic       [     WrSeqW-1:0] data_head;
  logic                         fenced_ready;
  logic       [   WrEntryW-1:0] fenced_entry;
  logic                         fenced_alloc;
  logic       [  WrClientW-1:0] fenced_client;
  logic       [ DmaCookieW-1:0] fenced_cookie;
  logic       [   ParkIdxW+1:0] fenced_waiting;
  logic                         fenced_drop;
  logic                         aw_issue;
  logic       [   WrEntryW-1:0] aw_entry;
  logic                         aw_last;

  // Fence
  logic                         rd_untagged;
  logic       [  WrEntries-1:0] plain_busy;
  logic       [  WrEntries-1:0] plain_retire;
  logic       [  WrEntries-1:0] fenced_busy;
  logic       [  WrEntries-1:0] fenced_retire;

  // The read responder's reads wait for earlier placement writes
  cps_dma_rd_order #(
      .Lanes(2)
  ) u_rd_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i ({rdr_dma_pay_req_valid_i, rdr_dma_rd_req_valid_i}),
      .in_ready_o ({rdr_dma_pay_req_ready_o, rdr_dma_rd_req_ready_o}),
      .out_valid_o(order_valid),
      .out_ready_i(order_ready),
      .track_seq_i(track_seq),
      .data_head_i(data_head)
  );

  cps_dma_rd_front u_rd_front (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rd_req_valid_i      (rd_req_valid),
      .rd_req_ready_o      (rd_req_ready),
      .rd_req_i            (rd_req),
      .pay_req_valid_i     (pay_req_valid),
      .pay_req_ready_o     (pay_req_ready),
      .pay_req_taken_o     (pay_req_taken),
      .pay_req_i           (pay_req),
      .slot_free_i         (slot_free),
      .ticket_free_i       (ticket_free),
      .pay_ticket_valid_i  (pay_ticket_valid),
      .pay_ticket_i        (pay_ticket),
      .reserve_valid_o     (reserve_valid),
      .reserve_slots_o     (reserve_slots),
      .reserve_tickets_o   (reserve_tickets),
      .reserve_pay_ticket_o(reserve_pay_ticket),
      .hazard_start0_o     (hazard_start0),
      .hazard_count0_o     (hazard_count0),
      .hazard_start1_o     (hazard_start1),
      .hazard_count1_o     (hazard_count1),
      .hazard_i            (hazard),
      .write_retired_i     (write_retired),
      .retx_landed_i       (retx_landed),
      .tag_count_i         (tag_count),
      .rd_untagged_i       (rd_untagged),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready),
      .job_o               (job)
  );

  assign dma_sch_pay_ticket_o = pay_ticket;
  assign dma_rdr_pay_ticket_o = pay_ticket;

  cps_dma_rd_issue u_rd_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_valid_i         (job_valid),
      .job_ready_o         (job_ready),
      .job_i               (job),
      .tag_free_i          (tag_free),
      .alloc_valid_o       (alloc_valid),
      .alloc_tag_o         (alloc_tag),
      .alloc_entry_o       (alloc_entry),
      .ticket_init_valid_o (ticket_init_valid),
      .ticket_init_ticket_o(ticket_init_ticket),
      .ticket_init_beats_o (ticket_init_beats),
      .untagged_o          (rd_untagged),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_arid_o        (m_axi_arid_o),
      .m_axi_araddr_o      (m_axi_araddr_o),
      .m_axi_arlen_o       (m_axi_arlen_o),
      .m_axi_arsize_o      (m_axi_arsize_o),
      .m_axi_arburst_o     (m_axi_arburst_o),
      .m_axi_arcache_o     (m_axi_arcache_o),
      .m_axi_arprot_o      (m_axi_arprot_o)
  );

  cps_dma_rd_route u_rd_route (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc_valid_i        (alloc_valid),
      .alloc_tag_i          (alloc_tag),
      .alloc_entry_i        (alloc_entry),
      .tag_free_o           (tag_free),
      .tag_count_o          (tag_count),
      .m_axi_rvalid_i       (m_axi_rvalid_i),
      .m_axi_rready_o       (m_axi_rready_o),
      .m_axi_rid_i          (m_axi_rid_i),
      .m_axi_rdata_i        (m_axi_rdata_i),
      .m_axi_rresp_i        (m_axi_rresp_i),
      .m_axi_rlast_i        (m_axi_rlast_i),
      .slot_pop_o           (route_slot_pop),
      .slot_pop_slot_i      (slot_pop_slot),
      .ticket_pop_o         (route_ticket_pop),
      .ticket_pop_ticket_i  (ticket_pop_ticket),
      .land_wr_valid_o      (land_wr_valid),
      .land_wr_slot_o       (land_wr_slot),
      .land_wr_data_o       (land_wr_data),
      .link_wr_valid_o      (link_wr_valid),
      .link_wr_slot_o       (link_wr_slot),
      .link_wr_next_o       (link_wr_next),
      .ticket_head_valid_o  (ticket_head_valid),
      .ticket_head_ticket_o (ticket_head_ticket),
      .ticket_head_slot_o   (ticket_head_slot),
      .ticket_beat_valid_o  (ticket_beat_valid),
      .ticket_beat_ticket_o (ticket_beat_ticket),
      .ticket_odd_valid_o   (ticket_odd_valid),
      .ticket_odd_ticket_o  (ticket_odd_ticket),
      .ticket_early_valid_o (ticket_early_valid),
      .ticket_early_ticket_o(ticket_early_ticket),
      .ticket_error_valid_o (ticket_error_valid),
      .ticket_error_ticket_o(ticket_error_ticket),
      .rd_error_o           (rd_error),
      .retx_landed_o        (retx_landed),
      .dma_rd_rsp_valid_o   (dma_rd_rsp_valid_o),
      .dma_rd_rsp_o         (dma_rd_rsp_o)
  );

  cps_dma_land u_land (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_free_o             (slot_free),
      .ticket_free_o           (ticket_free),
      .pay_ticket_valid_o      (pay_ticket_valid),
      .pay_ticket_o            (pay_ticket),
      .reserve_valid_i         (reserve_valid),
      .reserve_slots_i         (reserve_slots),
      .reserve_tickets_i       (reserve_tickets),
      .reserve_pay_ticket_i    (reserve_pay_ticket),
      .route_slot_pop_i        (route_slot_pop),
      .slot_pop_slot_o         (slot_pop_slot),
      .route_ticket_pop_i      (route_ticket_pop),
      .ticket_pop_ticket_o     (ticket_pop_ticket),
      .ticket_init_valid_i     (ticket_init_valid),
      .ticket_init_ticket_i    (ticket_init_ticket),
      .ticket_init_beats_i     (ticket_init_beats),
      .ticket_head_valid_i     (ticket_head_valid),
      .ticket_head_ticket_i    (ticket_head_ticket),
      .ticket_head_slot_i      (ticket_head_slot),
      .ticket_beat_valid_i     (ticket_beat_valid),
      .ticket_beat_ticket_i    (ticket_beat_ticket),
      .ticket_odd_valid_i      (ticket_odd_valid),
      .ticket_odd_ticket_i     (ticket_odd_ticket),
      .ticket_early_valid_i    (ticket_early_valid),
      .ticket_early_ticket_i   (ticket_early_ticket),
      .ticket_error_valid_i    (ticket_error_valid),
      .ticket_error_ticket_i   (ticket_error_ticket),
      .land_wr_valid_i         (land_wr_valid),
      .land_wr_slot_i          (land_wr_slot),
      .land_wr_data_i          (land_wr_data),
      .link_wr_valid_i         (link_wr_valid),
      .link_wr_slot_i          (link_wr_slot),
      .link_wr_next_i          (link_wr_next),
      .dma_txb_landed_o        (dma_txb_landed_o),
      .dma_txb_early_o         (dma_txb_early_o),
      .txb_dma_pay_rd_valid_i  (txb_dma_pay_rd_valid_i),
      .txb_dma_pay_rd_ready_o  (txb_dma_pay_rd_ready_o),
      .txb_dma_pay_rd_i        (txb_dma_pay_rd_i),
      .dma_txb_pay_beat_valid_o(dma_txb_pay_beat_valid_o),
      .dma_txb_pay_beat_ready_i(dma_txb_pay_beat_ready_i),
      .dma_txb_pay_beat_o      (dma_txb_pay_beat_o),
      .sch_dma_free_valid_i    (sch_dma_free_valid_i),
      .sch_dma_free_ready_o    (sch_dma_free_ready_o),
      .sch_dma_free_ticket_i   (sch_dma_free_ticket_i)
  );

  cps_dma_wr_track u_wr_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_ready_o  (track_ready),
      .alloc_entry_o  (track_entry),
      .alloc_seq_o    (track_seq),
      .alloc_valid_i  (track_alloc),
      .alloc_client_i (track_client),
      .alloc_cookie_i (track_cookie),
      .alloc_start_i  (track_start),
      .alloc_count_i  (track_count),
      .data_head_o    (data_head),
      .aw_issue_i     (aw_issue),
      .aw_entry_i     (aw_entry),
      .aw_last_i      (aw_last),
      .fenced_ready_o (fenced_ready),
      .fenced_entry_o (fenced_entry),
      .fenced_alloc_i (fenced_alloc),
      .fenced_client_i(fenced_client),
      .fenced_cookie_i(fenced_cookie),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .hazard_start0_i(hazard_start0),
      .hazard_count0_i(hazard_count0),
      .hazard_start1_i(hazard_start1),
      .hazard_count1_i(hazard_count1),
      .hazard_o       (hazard),
      .retired_o      (write_retired),
      .plain_busy_o   (plain_busy),
      .plain_retire_o (plain_retire),
      .fenced_busy_o  (fenced_busy),
      .fenced_retire_o(fenced_retire),
      .done_valid_o   (wr_done),
      .done_error_o   (wr_done_error),
      .done_cookie_o  (wr_done_cookie),
      .error_o        (wr_error)
  );

  cps_dma_wr u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_req_valid_i  (wr_req_valid),
      .wr_req_ready_o  (wr_req_ready),
      .wr_req_i        (wr_req),
      .wr_beat_valid_i (wr_beat_valid),
      .wr_beat_ready_o (wr_beat_ready),
      .wr_beat_i       (wr_beat),
      .track_ready_i   (track_ready),
      .track_entry_i   (track_entry),
      .track_seq_i     (track_seq),
      .track_alloc_o   (track_alloc),
      .track_client_o  (track_client),
      .track_cookie_o  (track_cookie),
      .track_start_o   (track_start),
      .track_count_o   (track_count),
      .data_head_i     (data_head),
      .aw_issue_o      (aw_issue),
      .aw_entry_o      (aw_entry),
      .aw_last_o       (aw_last),
      .fenced_ready_i  (fenced_ready),
      .fenced_entry_i  (fenced_entry),
      .fenced_alloc_o  (fenced_alloc),
      .fenced_client_o (fenced_client),
      .fenced_cookie_o (fenced_cookie),
      .fenced_waiting_o(fenced_waiting),
      .fenced_drop_o   (fenced_drop),
      .cqe_failed_i    (rsp_dma_cqe_failed_i),
      .msi_cookie_o    (dma_cqe_msi_cookie_o),
      .msi_i           (cqe_dma_msi_i),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o)
  );

  // Host errors, at most one read and one write a cycle. Each has a row of
  // its own, so the counters add both in the same cycle.
  always_comb begin
    dma_dbc_cnt_inc_o = '0;
    dma_dbc_cnt_inc_o[0][CntHostErrors] = rd_error;
    dma_dbc_cnt_inc_o[1][CntHostErrors] = wr_error;
  end

  cps_dma_fence u_fence (
      .clk             (clk),
      .rst_n           (rst_n),
      .fence_valid_i   (mtt_dma_fence_valid_i),
      .fence_ready_o   (mtt_dma_fence_ready_o),
      .fence_done_o    (dma_mtt_fence_done_o),
      .tag_free_i      (tag_free),
      .rd_untagged_i   (rd_untagged),
      .alloc_valid_i   (alloc_valid),
      .alloc_tag_i     (alloc_tag),
      .plain_busy_i    (plain_busy),
      .plain_retire_i  (plain_retire),
      .fenced_busy_i   (fenced_busy),
      .fenced_retire_i (fenced_retire),
      .fenced_waiting_i(fenced_waiting),
      .fenced_alloc_i  (fenced_alloc),
      .fenced_drop_i   (fenced_drop),
      .fenced_entry_i  (fenced_entry)
  );

endmodule
