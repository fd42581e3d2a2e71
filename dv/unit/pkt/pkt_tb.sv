// Testbench top: the packet builder's link output looped into the receive
// parser, with flat ports for the Python models
module pkt_tb
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [LidW-1:0] cfg_lid,
    input logic [2:0] cfg_lmc,
    input logic [QpnW:0] cfg_qp_limit,
    input logic [PkeyEntries*PkeyW-1:0] pkey_table,
    input logic [GidEntries*GidW-1:0] gid_table,

    // Job fields, shared by the four queue inputs
    input logic push_ack,
    input logic push_retx,
    input logic push_rd,
    input logic push_req,
    output logic retx_ready,
    output logic rd_ready,
    output logic rd_pop,
    output logic req_ready,
    input logic [QpnW-1:0] job_qpn,
    input logic [EpochW-1:0] job_epoch,
    input logic [LidW-1:0] job_dlid,
    input logic [6:0] job_src_path_bits,
    input logic [3:0] job_sl,
    input logic job_grh,
    input logic [GidIdxW-1:0] job_sgid_index,
    input logic [GidW-1:0] job_dgid,
    input logic [19:0] job_flow_label,
    input logic [7:0] job_tclass,
    input logic [7:0] job_hop_limit,
    input logic [7:0] job_opcode,
    input logic job_se,
    input logic [PkeyIdxW-1:0] job_pkey_index,
    input logic [WireQpnW-1:0] job_dest_qp,
    input logic job_ack_req,
    input logic [PsnW-1:0] job_psn,
    input logic [63:0] job_reth_va,
    input logic [31:0] job_reth_rkey,
    input logic [31:0] job_reth_len,
    input logic [31:0] job_deth_qkey,
    input logic [WireQpnW-1:0] job_deth_src_qp,
    input logic [63:0] job_atomic_va,
    input logic [31:0] job_atomic_rkey,
    input logic [63:0] job_atomic_swap,
    input logic [63:0] job_atomic_compare,
    input logic [7:0] job_aeth_syndrome,
    input logic [MsnW-1:0] job_aeth_msn,
    input logic [63:0] job_atomic_orig,
    input logic [31:0] job_imm,
    input logic job_landing,
    input logic [PayTicketW-1:0] job_ticket,
    input logic [BeatOffW-1:0] job_pay_offset,
    input logic [PktLenW-1:0] job_pay_len,
    input logic job_cpl_valid,
    input logic [RingIdxW-1:0] job_cpl_sq_idx,
    input logic pay_beat_error,

    // Builder reports
    output logic txb_cpl_valid,
    output logic [7:0] txb_cpl_status,
    output logic [QpnW-1:0] txb_cpl_qpn,
    output logic [RingIdxW-1:0] txb_cpl_sq_idx,
    output logic txb_cpl_early,
    output logic txb_err_valid,
    output logic [PsnW-1:0] txb_err_psn,

    // Epoch notes
    input logic dbc_note_valid,
    input logic [QpnW-1:0] dbc_note_qpn,
    input logic [EpochW-1:0] dbc_note_epoch,
    input logic rqc_note_valid,
    input logic [QpnW-1:0] rqc_note_qpn,
    input logic [EpochW-1:0] rqc_note_epoch,

    // Retire notes
    input logic sch_note_valid,
    input logic [QpnW-1:0] sch_note_qpn,
    input logic [PsnW-1:0] sch_note_psn,

    // Landing buffer
    input logic [PayTickets-1:0] landed,
    output logic pay_rd_valid,
    input logic pay_rd_ready,
    output logic [PayTicketW-1:0] pay_rd_ticket,
    output logic pay_rd_discard,
    input logic pay_beat_valid,
    output logic pay_beat_ready,
    input logic [DataW-1:0] pay_beat_data,
    input logic pay_beat_last,

    // Link between the two, as the builder sees it
    input logic link_stall,
    input logic corrupt_arm,
    input logic bad_arm,
    output logic tx_tvalid,
    output logic tx_tready,
    output logic [DataW-1:0] tx_tdata,
    output logic [KeepW-1:0] tx_tkeep,
    output logic tx_tlast,
    output logic corrupt_armed,
    output logic bad_armed,

    // Context peek
    output logic ctx_req_valid,
    input logic ctx_req_ready,
    output logic [QpnW-1:0] ctx_req_num,
    output logic [2:0] ctx_req_op,
    input logic ctx_rsp_valid,
    input logic [1:0] ctx_rsp_status,
    input logic [2:0] ctx_rsp_state,
    input logic [1:0] ctx_rsp_svc,
    input logic [PkeyIdxW-1:0] ctx_rsp_pkey_index,
    input logic [QkeyW-1:0] ctx_rsp_qkey,

    // Descriptors
    output logic rsp_desc_valid,
    input logic rsp_desc_ready,
    output logic rqc_desc_valid,
    input logic rqc_desc_ready,
    output logic [RxPktIdxW-1:0] desc_pkt,
    output logic [RxBufAddrW-1:0] desc_word,
    output logic [BeatOffW-1:0] desc_pay_off,
    output logic [PktLenW-1:0] desc_pay_len,
    output logic [QpnW-1:0] desc_qpn,
    output logic [LidW-1:0] desc_slid,
    output logic [3:0] desc_sl,
    output logic desc_grh,
    output logic [GidW-1:0] desc_sgid,
    output logic [7:0] desc_opcode,
    output logic desc_se,
    output logic [1:0] desc_pad_cnt,
    output logic [PkeyW-1:0] desc_pkey,
    output logic [WireQpnW-1:0] desc_dest_qp,
    output logic desc_ack_req,
    output logic [PsnW-1:0] desc_psn,
    output logic [127:0] desc_reth,
    output logic [63:0] desc_deth,
    output logic [223:0] desc_atomic_eth,
    output logic [31:0] desc_aeth,
    output logic [63:0] desc_atomic_orig,
    output logic [31:0] desc_imm,
    output logic [PkeyIdxW-1:0] desc_pkey_index,

    // Ring reads and frees
    input logic rsp_rd_valid,
    output logic rsp_rd_ready,
    input logic [RxBufAddrW-1:0] rsp_rd_word,
    output logic [DataW-1:0] rsp_rd_data,
    input logic rqc_rd_valid,
    output logic rqc_rd_ready,
    input logic [RxBufAddrW-1:0] rqc_rd_word,
    output logic [DataW-1:0] rqc_rd_data,
    input logic rsp_free_valid,
    input logic [RxPktIdxW-1:0] rsp_free_pkt,
    input logic rqc_free_valid,
    input logic [RxPktIdxW-1:0] rqc_free_pkt,

    output logic [NumCounters-1:0] txb_cnt,
    output logic [NumCounters-1:0] rxp_cnt
);

  cfg_t                                         cfg;
  logic            [PkeyEntries-1:0][PkeyW-1:0] pkey_rows;
  logic            [ GidEntries-1:0][ GidW-1:0] gid_rows;
  tx_job_t                                      job;
  epoch_note_t                                  dbc_note;
  epoch_note_t                                  rqc_note;
  sq_retire_note_t                              sch_note;

  always_comb begin
    cfg = '0;
    cfg.lid = cfg_lid;
    cfg.lmc = cfg_lmc;
    cfg.qp_limit = cfg_qp_limit;
    cfg.enable = 1'b1;
    pkey_rows = pkey_table;
    gid_rows = gid_table;

    job = '0;
    job.qpn = job_qpn;
    job.epoch = job_epoch;
    job.dlid = job_dlid;
    job.src_path_bits = job_src_path_bits;
    job.sl = job_sl;
    job.grh = job_grh;
    job.sgid_index = job_sgid_index;
    job.dgid = job_dgid;
    job.flow_label = job_flow_label;
    job.tclass = job_tclass;
    job.hop_limit = job_hop_limit;
    job.opcode = job_opcode;
    job.se = job_se;
    job.pkey_index = job_pkey_index;
    job.dest_qp = job_dest_qp;
    job.ack_req = job_ack_req;
    job.psn = job_psn;
    job.reth.va = job_reth_va;
    job.reth.rkey = job_reth_rkey;
    job.reth.dma_len = job_reth_len;
    job.deth.qkey = job_deth_qkey;
    job.deth.src_qp = job_deth_src_qp;
    job.atomic_eth.va = job_atomic_va;
    job.atomic_eth.rkey = job_atomic_rkey;
    job.atomic_eth.swap_add = job_atomic_swap;
    job.atomic_eth.compare = job_atomic_compare;
    job.aeth.syndrome = job_aeth_syndrome;
    job.aeth.msn = job_aeth_msn;
    job.atomic_orig = job_atomic_orig;
    job.imm_ieth = job_imm;
    job.pay_src = job_landing ? PaySrcLanding : PaySrcNone;
    job.pay_ticket = job_ticket;
    job.pay_offset = job_pay_offset;
    job.pay_len = job_pay_len;
    job.cpl_valid = job_cpl_valid;
    job.cpl.qpn = job_qpn;
    job.cpl.sq_idx = job_cpl_sq_idx;

    dbc_note.qpn = dbc_note_qpn;
    dbc_note.epoch = dbc_note_epoch;
    rqc_note.qpn = rqc_note_qpn;
    rqc_note.epoch = rqc_note_epoch;
    sch_note.qpn = sch_note_qpn;
    sch_note.psn = sch_note_psn;
  end

  // Builder
  dma_pay_rd_t   pay_rd;
  dma_pay_beat_t pay_beat;
  sch_cpl_req_t  txb_cpl;
  txb_host_err_t txb_err;
  logic          txb_tvalid;
  logic          txb_tready;

  assign pay_beat.data  = pay_beat_data;
  assign pay_beat.last  = pay_beat_last;
  assign pay_beat.error = pay_beat_error;
  assign pay_rd_ticket  = pay_rd.ticket;
  assign pay_rd_discard = pay_rd.discard;

  cps_txb u_txb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rsp_txb_ack_valid_i     (push_ack),
      .rsp_txb_ack_job_i       (job),
      .sch_txb_retx_valid_i    (push_retx),
      .sch_txb_retx_ready_o    (retx_ready),
      .sch_txb_retx_job_i      (job),
      .rdr_txb_rd_valid_i      (push_rd),
      .rdr_txb_rd_ready_o      (rd_ready),
      .rdr_txb_rd_job_i        (job),
      .txb_rdr_rd_pop_o        (rd_pop),
      .sch_txb_req_valid_i     (push_req),
      .sch_txb_req_ready_o     (req_ready),
      .sch_txb_req_job_i       (job),
      .dbc_epoch_note_valid_i  (dbc_note_valid),
      .dbc_epoch_note_i        (dbc_note),
      .rqc_epoch_note_valid_i  (rqc_note_valid),
      .rqc_epoch_note_i        (rqc_note),
      .sch_retire_note_valid_i (sch_note_valid),
      .sch_retire_note_i       (sch_note),
      .dbc_cfg_i               (cfg),
      .dbc_pkey_table_i        (pkey_rows),
      .dbc_gid_table_i         (gid_rows),
      .dma_txb_landed_i        (landed),
      .txb_dma_pay_rd_valid_o  (pay_rd_valid),
      .txb_dma_pay_rd_ready_i  (pay_rd_ready),
      .txb_dma_pay_rd_o        (pay_rd),
      .dma_txb_pay_beat_valid_i(pay_beat_valid),
      .dma_txb_pay_beat_ready_o(pay_beat_ready),
      .dma_txb_pay_beat_i      (pay_beat),
      .m_axis_tx_tvalid_o      (txb_tvalid),
      .m_axis_tx_tready_i      (txb_tready),
      .m_axis_tx_tdata_o       (tx_tdata),
      .m_axis_tx_tkeep_o       (tx_tkeep),
      .m_axis_tx_tlast_o       (tx_tlast),
      .txb_sch_cpl_valid_o     (txb_cpl_valid),
      .txb_sch_cpl_ready_i     (1'b1),
      .txb_sch_cpl_o           (txb_cpl),
      .txb_sch_cpl_drop_o      (),
      .txb_rqc_err_valid_o     (txb_err_valid),
      .txb_rqc_err_ready_i     (1'b1),
      .txb_rqc_err_o           (txb_err),
      .txb_cnt_inc_o           (txb_cnt)
  );

  assign txb_cpl_status = txb_cpl.status;
  assign txb_cpl_qpn    = txb_cpl.qpn;
  assign txb_cpl_sq_idx = txb_cpl.sq_idx;
  assign txb_cpl_early  = txb_cpl.early;
  assign txb_err_psn    = txb_err.psn;

  // Link: a stall holds both sides, but never withdraws a beat the parser
  // has already seen
  logic             rxp_tvalid;
  logic             rxp_tready;
  logic [DataW-1:0] rxp_tdata;
  logic             rxp_tuser;
  logic             stall;
  logic             held_q;
  logic             first_q;
  logic             corrupt_q;
  logic             bad_q;

  assign stall = link_stall & ~held_q;
  assign rxp_tvalid = txb_tvalid & ~stall;
  assign txb_tready = rxp_tready & ~stall;
  assign tx_tvalid = txb_tvalid;
  assign tx_tready = txb_tready;

  // An armed corruption flips the PSN's low bit of the next packet's first
  // beat; an armed link error marks the next packet's last beat
  assign rxp_tdata = tx_tdata ^ ((corrupt_q && first_q) ? {{(DataW - 8 * 20) {1'b0}}, 8'h01, {(8 * 19) {1'b0}}} : '0);
  assign rxp_tuser = bad_q & tx_tlast;
  assign corrupt_armed = corrupt_q;
  assign bad_armed = bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      first_q   <= 1'b1;
      corrupt_q <= 1'b0;
      bad_q     <= 1'b0;
    end else begin
      held_q <= rxp_tvalid & ~rxp_tready;
      if (rxp_tvalid && rxp_tready) begin
        first_q <= tx_tlast;
        if (first_q) begin
          corrupt_q <= 1'b0;
        end
        if (tx_tlast) begin
          bad_q <= 1'b0;
        end
      end
      if (corrupt_arm) begin
        corrupt_q <= 1'b1;
      end
      if (bad_arm) begin
        bad_q <= 1'b1;
      end
    end
  end

  // Parser
  ctx_req_t      ctx_req;
  ctx_rsp_t      ctx_rsp;
  qpc_t          ctx_line;
  rx_desc_t      rsp_desc;
  rx_desc_t      rqc_desc;
  rx_desc_t      desc;
  rxbuf_rd_req_t rsp_rd;
  rxbuf_rd_req_t rqc_rd;

  assign ctx_req_num = ctx_req.num;
  assign ctx_req_op  = ctx_req.op;

  always_comb begin
    ctx_line = '0;
    ctx_line.common.state = qp_state_e'(ctx_rsp_state);
    ctx_line.common.svc = svc_e'(ctx_rsp_svc);
    ctx_line.common.pkey_index = ctx_rsp_pkey_index;
    ctx_line.resp.qkey = ctx_rsp_qkey;
    ctx_rsp = '0;
    ctx_rsp.status = ctx_rsp_status_e'(ctx_rsp_status);
    ctx_rsp.rdata = ctx_line;
  end

  assign rsp_rd.word = rsp_rd_word;
  assign rqc_rd.word = rqc_rd_word;

  cps_rxp u_rxp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_rx_tvalid_i  (rxp_tvalid),
      .s_axis_rx_tready_o  (rxp_tready),
      .s_axis_rx_tdata_i   (rxp_tdata),
      .s_axis_rx_tkeep_i   (tx_tkeep),
      .s_axis_rx_tlast_i   (tx_tlast),
      .s_axis_rx_tuser_i   (rxp_tuser),
      .dbc_cfg_i           (cfg),
      .dbc_pkey_table_i    (pkey_rows),
      .dbc_gid_table_i     (gid_rows),
      .rxp_ctx_req_valid_o (ctx_req_valid),
      .rxp_ctx_req_ready_i (ctx_req_ready),
      .rxp_ctx_req_o       (ctx_req),
      .ctx_rxp_rsp_valid_i (ctx_rsp_valid),
      .ctx_rxp_rsp_i       (ctx_rsp),
      .rxp_rsp_desc_valid_o(rsp_desc_valid),
      .rxp_rsp_desc_ready_i(rsp_desc_ready),
      .rxp_rsp_desc_o      (rsp_desc),
      .rxp_rqc_desc_valid_o(rqc_desc_valid),
      .rxp_rqc_desc_ready_i(rqc_desc_ready),
      .rxp_rqc_desc_o      (rqc_desc),
      .rsp_rxp_rd_valid_i  (rsp_rd_valid),
      .rsp_rxp_rd_ready_o  (rsp_rd_ready),
      .rsp_rxp_rd_i        (rsp_rd),
      .rxp_rsp_rd_data_o   (rsp_rd_data),
      .rqc_rxp_rd_valid_i  (rqc_rd_valid),
      .rqc_rxp_rd_ready_o  (rqc_rd_ready),
      .rqc_rxp_rd_i        (rqc_rd),
      .rxp_rqc_rd_data_o   (rqc_rd_data),
      .rsp_rxp_free_valid_i(rsp_free_valid),
      .rsp_rxp_free_pkt_i  (rsp_free_pkt),
      .rqc_rxp_free_valid_i(rqc_free_valid),
      .rqc_rxp_free_pkt_i  (rqc_free_pkt),
      .rxp_cnt_inc_o       (rxp_cnt)
  );

  assign desc = rqc_desc_valid ? rqc_desc : rsp_desc;
  assign desc_pkt = desc.pkt;
  assign desc_word = desc.word;
  assign desc_pay_off = desc.pay_off;
  assign desc_pay_len = desc.pay_len;
  assign desc_qpn = desc.qpn;
  assign desc_slid = desc.slid;
  assign desc_sl = desc.sl;
  assign desc_grh = desc.grh;
  assign desc_sgid = desc.sgid;
  assign desc_opcode = desc.bth.opcode;
  assign desc_se = desc.bth.se;
  assign desc_pad_cnt = desc.bth.pad_cnt;
  assign desc_pkey = desc.bth.pkey;
  assign desc_dest_qp = desc.bth.dest_qp;
  assign desc_ack_req = desc.bth.ack_req;
  assign desc_psn = desc.bth.psn;
  assign desc_reth = desc.reth;
  assign desc_deth = desc.deth;
  assign desc_atomic_eth = desc.atomic_eth;
  assign desc_aeth = desc.aeth;
  assign desc_atomic_orig = desc.atomic_orig;
  assign desc_imm = desc.imm_ieth;
  assign desc_pkey_index = desc.pkey_index;

endmodule
