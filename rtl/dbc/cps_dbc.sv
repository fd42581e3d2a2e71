// Doorbell and command unit.
// Software reaches the engine here: AXI4-Lite registers, doorbells, the command
// mailbox and the counters. Doorbells queue in a FIFO so that their B response
// never waits on a context, and a single sequencer applies doorbells, commands,
// error requests and the deferred send ring to contexts through context port 0.
module cps_dbc
  import cps_pkg::*;
  import cps_dbc_pkg::*;
#(
    parameter int unsigned MAX_QPS = 65536
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [LiteAddrW-1:0] s_axil_awaddr_i,
    input  logic [          2:0] s_axil_awprot_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    input  logic [LiteDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    output logic [          1:0] s_axil_bresp_o,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    input  logic [LiteAddrW-1:0] s_axil_araddr_i,
    input  logic [          2:0] s_axil_arprot_i,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,
    output logic [LiteDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,

    // Configuration
    output cfg_t                              dbc_cfg_o,
    output logic [PkeyEntries-1:0][PkeyW-1:0] dbc_pkey_table_o,
    output logic [ GidEntries-1:0][ GidW-1:0] dbc_gid_table_o,

    // Counter pulses
    input logic [NumCounters-1:0] rxp_cnt_inc_i,
    input logic [NumCounters-1:0] txb_cnt_inc_i,
    input logic [NumCounters-1:0] rsp_cnt_inc_i,
    input logic [NumCounters-1:0] rqc_cnt_inc_i,
    input logic [NumCounters-1:0] cqe_cnt_inc_i,
    input logic [NumCounters-1:0] sch_cnt_inc_i,
    input logic [1:0][NumCounters-1:0] dma_cnt_inc_i,

    // Failed event entry and MSI writes, for EQ_CTRL
    input logic [NumEqs-1:0] cqe_dbc_eq_err_i,
    input logic [NumEqs-1:0] cqe_dbc_msi_err_i,

    // Context port 0
    output logic     dbc_ctx_req_valid_o,
    input  logic     dbc_ctx_req_ready_i,
    output ctx_req_t dbc_ctx_req_o,
    input  logic     ctx_dbc_rsp_valid_i,
    input  ctx_rsp_t ctx_dbc_rsp_i,

    // DMA
    output logic                          dbc_dma_rd_req_valid_o,
    input  logic                          dbc_dma_rd_req_ready_i,
    output dma_rd_req_t                   dbc_dma_rd_req_o,
    input  logic                          dma_rd_rsp_valid_i,
    input  dma_rd_rsp_t                   dma_rd_rsp_i,
    output logic                          dbc_dma_wr_req_valid_o,
    input  logic                          dbc_dma_wr_req_ready_i,
    output dma_wr_req_t                   dbc_dma_wr_req_o,
    output logic                          dbc_dma_wr_beat_valid_o,
    input  logic                          dbc_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  dbc_dma_wr_beat_o,
    input  logic                          dma_dbc_wr_done_i,
    input  logic                          dma_dbc_wr_done_error_i,
    input  logic         [DmaCookieW-1:0] dma_dbc_wr_done_cookie_i,

    // Scheduler
    output logic        dbc_sch_note_valid_o,
    input  logic        dbc_sch_note_ready_i,
    output sq_note_t    dbc_sch_note_o,
    input  logic        sch_dbc_defer_valid_i,
    output logic        sch_dbc_defer_ready_o,
    input  defer_req_t  sch_dbc_defer_i,
    input  logic        sch_dbc_room_i,
    output logic        dbc_sch_defer_pending_o,
    output logic        dbc_epoch_note_valid_o,
    output epoch_note_t dbc_epoch_note_o,

    // Destroyed SRQs, for the receive WQE cache
    output logic             dbc_rsp_srq_gone_valid_o,
    output logic [SrqnW-1:0] dbc_rsp_srq_gone_o,

    // Key invalidation
    output logic         dbc_mtt_inv_req_valid_o,
    input  logic         dbc_mtt_inv_req_ready_i,
    output mtt_inv_req_t dbc_mtt_inv_req_o,
    input  logic         mtt_dbc_inv_rsp_valid_i,
    input  mtt_inv_rsp_t mtt_dbc_inv_rsp_i,

    // Error requests
    input  logic        sch_dbc_err_valid_i,
    output logic        sch_dbc_err_ready_o,
    input  qp_err_req_t sch_dbc_err_i,
    input  logic        rsp_dbc_err_valid_i,
    output logic        rsp_dbc_err_ready_o,
    input  qp_err_req_t rsp_dbc_err_i,
    input  logic        rqc_dbc_err_valid_i,
    output logic        rqc_dbc_err_ready_o,
    input  qp_err_req_t rqc_dbc_err_i,
    input  logic        cqe_dbc_err_valid_i,
    output logic        cqe_dbc_err_ready_o,
    input  qp_err_req_t cqe_dbc_err_i,

    // Flushes and QP-fatal events for the completion unit
    output logic      dbc_cqe_flush_valid_o,
    input  logic      cqe_dbc_flush_ready_i,
    output qp_flush_t dbc_cqe_flush_o
);

  localparam int unsigned DbFifoDepth = 8;
  localparam int unsigned NoteFifoDepth = 4;
  localparam int unsigned ErrPorts = 4;
  localparam int unsigned ErrSch = 0;
  localparam int unsigned ErrRqc = 2;
  localparam int unsigned CntSources = 9;
  localparam int unsigned CntIndexW = $clog2(NumCounters);

  // Register access
  logic                 reg_wr_valid;
  logic                 reg_wr_ready;
  logic [LiteAddrW-1:0] reg_wr_addr;
  logic [LiteDataW-1:0] reg_wr_data;
  logic [          3:0] reg_wr_strb;
  logic                 reg_wr_error;
  logic [LiteAddrW-1:0] reg_rd_addr;
  logic [LiteDataW-1:0] reg_rd_data;
  logic                 reg_rd_error;

  cps_dbc_axil u_axil (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .reg_wr_valid_o  (reg_wr_valid),
      .reg_wr_ready_i  (reg_wr_ready),
      .reg_wr_addr_o   (reg_wr_addr),
      .reg_wr_data_o   (reg_wr_data),
      .reg_wr_strb_o   (reg_wr_strb),
      .reg_wr_error_i  (reg_wr_error),
      .reg_rd_addr_o   (reg_rd_addr),
      .reg_rd_data_i   (reg_rd_data),
      .reg_rd_error_i  (reg_rd_error)
  );

  // Registers
  logic                        db_push_valid;
  logic                        db_push_ready;
  db_entry_t                   db_push_entry;
  logic                        cnt_clear_valid;
  logic        [CntIndexW-1:0] cnt_clear_index;
  logic        [CntIndexW-1:0] cnt_rd_index;
  logic        [ CounterW-1:0] cnt_rd_data;
  logic                        cmd_valid;
  logic                        cmd_ready;
  logic        [          7:0] cmd_opcode;
  logic        [         31:0] cmd_object;
  logic        [         63:0] cmd_param;
  logic                        cmd_done;
  logic                        cmd_again;
  cmd_status_e                 cmd_status;
  logic        [          3:0] cmd_result;
  logic                        db_pop_valid;
  logic                        seq_busy;
  logic                        ring_writes_pending;
  logic        [       QpnW:0] qp_limit;
  logic        [HostAddrW-1:0] defer_send_base;

  cps_dbc_regs #(
      .MAX_QPS(MAX_QPS)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wr_valid_i           (reg_wr_valid),
      .wr_ready_o           (reg_wr_ready),
      .wr_addr_i            (reg_wr_addr),
      .wr_data_i            (reg_wr_data),
      .wr_strb_i            (reg_wr_strb),
      .wr_error_o           (reg_wr_error),
      .rd_addr_i            (reg_rd_addr),
      .rd_data_o            (reg_rd_data),
      .rd_error_o           (reg_rd_error),
      .db_push_valid_o      (db_push_valid),
      .db_push_ready_i      (db_push_ready),
      .db_push_entry_o      (db_push_entry),
      .cnt_clear_valid_o    (cnt_clear_valid),
      .cnt_clear_index_o    (cnt_clear_index),
      .cnt_rd_index_o       (cnt_rd_index),
      .cnt_rd_data_i        (cnt_rd_data),
      .cmd_valid_o          (cmd_valid),
      .cmd_ready_i          (cmd_ready),
      .cmd_opcode_o         (cmd_opcode),
      .cmd_object_o         (cmd_object),
      .cmd_param_o          (cmd_param),
      .cmd_done_i           (cmd_done),
      .cmd_again_i          (cmd_again),
      .cmd_status_i         (cmd_status),
      .cmd_result_i         (cmd_result),
      .db_pending_i         (db_pop_valid),
      .defer_pending_i      (dbc_sch_defer_pending_o),
      .seq_busy_i           (seq_busy),
      .ring_writes_pending_i(ring_writes_pending),
      .eq_err_i             (cqe_dbc_eq_err_i),
      .msi_err_i            (cqe_dbc_msi_err_i),
      .qp_limit_o           (qp_limit),
      .defer_send_base_o    (defer_send_base),
      .dbc_cfg_o            (dbc_cfg_o),
      .dbc_pkey_table_o     (dbc_pkey_table_o),
      .dbc_gid_table_o      (dbc_gid_table_o)
  );

  // Counters
  logic                                   db_drop;
  logic [CntSources-1:0][NumCounters-1:0] cnt_inc;

  always_comb begin
    cnt_inc = '0;
    cnt_inc[0] = rxp_cnt_inc_i;
    cnt_inc[1] = txb_cnt_inc_i;
    cnt_inc[2] = rsp_cnt_inc_i;
    cnt_inc[3] = rqc_cnt_inc_i;
    cnt_inc[4] = cqe_cnt_inc_i;
    cnt_inc[5] = sch_cnt_inc_i;
    cnt_inc[6][CntDoorbellDrops] = db_drop;
    cnt_inc[7] = dma_cnt_inc_i[0];
    cnt_inc[8] = dma_cnt_inc_i[1];
  end

  cps_dbc_cnt #(
      .Sources(CntSources)
  ) u_cnt (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_inc_i    (cnt_inc),
      .clear_valid_i(cnt_clear_valid),
      .clear_index_i(cnt_clear_index),
      .rd_index_i   (cnt_rd_index),
      .rd_data_o    (cnt_rd_data)
  );

  // Doorbell queue
  logic                                  db_pop_ready;
  db_entry_t                             db_pop_entry;
  logic      [$clog2(DbFifoDepth+1)-1:0] db_count;

  cps_fifo #(
      .Width($bits(db_entry_t)),
      .Depth(DbFifoDepth)
  ) u_db_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(db_push_valid),
      .push_ready_o(db_push_ready),
      .push_data_i (db_push_entry),
      .pop_valid_o (db_pop_valid),
      .pop_ready_i (db_pop_ready),
      .pop_data_o  (db_pop_entry),
      .count_o     (db_count)
  );

  // Error requests: one register slice per source, then round robin
  logic        [        ErrPorts-1:0] err_in_valid;
  logic        [        ErrPorts-1:0] err_in_ready;
  qp_err_req_t [        ErrPorts-1:0] err_in_req;
  logic        [        ErrPorts-1:0] err_out_valid;
  logic        [        ErrPorts-1:0] err_out_ready;
  qp_err_req_t [        ErrPorts-1:0] err_out_req;
  logic        [        ErrPorts-1:0] err_gnt;
  logic        [$clog2(ErrPorts)-1:0] err_gnt_idx;
  logic                               err_take;

  assign err_in_valid = {
    cqe_dbc_err_valid_i, rqc_dbc_err_valid_i, rsp_dbc_err_valid_i, sch_dbc_err_valid_i
  };
  assign err_in_req = {cqe_dbc_err_i, rqc_dbc_err_i, rsp_dbc_err_i, sch_dbc_err_i};
  assign sch_dbc_err_ready_o = err_in_ready[0];
  assign rsp_dbc_err_ready_o = err_in_ready[1];
  assign rqc_dbc_err_ready_o = err_in_ready[2];
  assign cqe_dbc_err_ready_o = err_in_ready[3];

  for (genvar p = 0; p < ErrPorts; p++) begin : g_err
    cps_skid #(
        .Width($bits(qp_err_req_t))
    ) u_err_skid (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid_i (err_in_valid[p]),
        .in_ready_o (err_in_ready[p]),
        .in_data_i  (err_in_req[p]),
        .out_valid_o(err_out_valid[p]),
        .out_ready_i(err_out_ready[p]),
        .out_data_o (err_out_req[p])
    );
  end

  cps_rr_arb #(
      .N(ErrPorts)
  ) u_err_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (err_out_valid),
      .gnt_o    (err_gnt),
      .gnt_idx_o(err_gnt_idx),
      .advance_i(err_take)
  );

  assign err_out_ready = err_take ? err_gnt : '0;

  // Deferred-ring appends
  logic       defer_valid;
  logic       defer_ready;
  defer_req_t defer_req;

  cps_skid #(
      .Width($bits(defer_req_t))
  ) u_defer_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (sch_dbc_defer_valid_i),
      .in_ready_o (sch_dbc_defer_ready_o),
      .in_data_i  (sch_dbc_defer_i),
      .out_valid_o(defer_valid),
      .out_ready_i(defer_ready),
      .out_data_o (defer_req)
  );

  // Scheduler notes
  logic                                   note_push_valid;
  logic                                   note_push_ready;
  sq_note_t                               note_push;
  logic     [$clog2(NoteFifoDepth+1)-1:0] note_count;

  cps_fifo #(
      .Width($bits(sq_note_t)),
      .Depth(NoteFifoDepth)
  ) u_note_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(note_push_valid),
      .push_ready_o(note_push_ready),
      .push_data_i (note_push),
      .pop_valid_o (dbc_sch_note_valid_o),
      .pop_ready_i (dbc_sch_note_ready_i),
      .pop_data_o  (dbc_sch_note_o),
      .count_o     (note_count)
  );

  // Sequencer and its host requests
  logic                           rd_issue;
  logic                           rd_ring;
  logic [          DmaRdLenW-1:0] rd_param_len;
  logic [               QpnW-1:0] ring_qpn;
  logic [               QpnW-1:0] ring_index;
  logic                           ring_lost_valid;
  logic [               QpnW-1:0] ring_lost_index;
  logic [               QpnW-1:0] ring_lost_qpn;
  logic                           ring_lost_pop;
  logic                           ring_room;
  logic                           ring_pop;
  logic                           wr_issue;
  logic [               QpnW-1:0] wr_qpn;
  logic                           ring_push;
  logic                           inv_issue;
  logic [$clog2(MAX_QPS + 1)-1:0] ring_count;
  logic                           ring_full;

  cps_dbc_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .qp_limit_i             (qp_limit),
      .db_valid_i             (db_pop_valid),
      .db_ready_o             (db_pop_ready),
      .db_entry_i             (db_pop_entry),
      .err_valid_i            (|err_out_valid),
      .err_ready_o            (err_take),
      .err_req_i              (err_out_req[err_gnt_idx]),
      .err_send_side_i        ((32'(err_gnt_idx) == ErrSch) || (32'(err_gnt_idx) == ErrRqc)),
      .defer_valid_i          (defer_valid),
      .defer_ready_o          (defer_ready),
      .defer_req_i            (defer_req),
      .sch_dbc_room_i         (sch_dbc_room_i),
      .ring_full_i            (ring_full),
      .ring_pending_i         (dbc_sch_defer_pending_o),
      .cmd_valid_i            (cmd_valid),
      .cmd_ready_o            (cmd_ready),
      .cmd_opcode_i           (cmd_opcode),
      .cmd_object_i           (cmd_object),
      .cmd_param_low_i        (cmd_param[6:0]),
      .cmd_done_o             (cmd_done),
      .cmd_again_o            (cmd_again),
      .cmd_status_o           (cmd_status),
      .cmd_result_o           (cmd_result),
      .dbc_ctx_req_valid_o    (dbc_ctx_req_valid_o),
      .dbc_ctx_req_ready_i    (dbc_ctx_req_ready_i),
      .dbc_ctx_req_o          (dbc_ctx_req_o),
      .ctx_dbc_rsp_valid_i    (ctx_dbc_rsp_valid_i),
      .ctx_dbc_rsp_i          (ctx_dbc_rsp_i),
      .rd_issue_o             (rd_issue),
      .rd_ring_o              (rd_ring),
      .rd_param_len_o         (rd_param_len),
      .dma_rd_rsp_valid_i     (dma_rd_rsp_valid_i),
      .dma_rd_rsp_i           (dma_rd_rsp_i),
      .ring_qpn_i             (ring_qpn),
      .ring_index_i           (ring_index),
      .ring_lost_valid_i      (ring_lost_valid),
      .ring_lost_index_i      (ring_lost_index),
      .ring_lost_qpn_i        (ring_lost_qpn),
      .ring_lost_pop_o        (ring_lost_pop),
      .ring_room_i            (ring_room),
      .ring_pop_o             (ring_pop),
      .wr_issue_o             (wr_issue),
      .wr_qpn_o               (wr_qpn),
      .ring_push_i            (ring_push),
      .inv_issue_o            (inv_issue),
      .mtt_dbc_inv_rsp_valid_i(mtt_dbc_inv_rsp_valid_i),
      .mtt_dbc_inv_rsp_i      (mtt_dbc_inv_rsp_i),
      .note_push_valid_o      (note_push_valid),
      .note_push_ready_i      (note_push_ready),
      .note_push_o            (note_push),
      .dbc_epoch_note_valid_o (dbc_epoch_note_valid_o),
      .dbc_epoch_note_o       (dbc_epoch_note_o),
      .srq_gone_valid_o       (dbc_rsp_srq_gone_valid_o),
      .srq_gone_o             (dbc_rsp_srq_gone_o),
      .dbc_cqe_flush_valid_o  (dbc_cqe_flush_valid_o),
      .cqe_dbc_flush_ready_i  (cqe_dbc_flush_ready_i),
      .dbc_cqe_flush_o        (dbc_cqe_flush_o),
      .db_drop_o              (db_drop),
      .busy_o                 (seq_busy)
  );

  cps_dbc_host #(
      .MAX_QPS(MAX_QPS)
  ) u_host (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .defer_send_base_i      (defer_send_base),
      .rd_issue_i             (rd_issue),
      .rd_ring_i              (rd_ring),
      .rd_param_addr_i        (cmd_param),
      .rd_param_len_i         (rd_param_len),
      .ring_qpn_o             (ring_qpn),
      .ring_index_o           (ring_index),
      .ring_pop_i             (ring_pop),
      .wr_issue_i             (wr_issue),
      .wr_qpn_i               (wr_qpn),
      .ring_push_o            (ring_push),
      .inv_issue_i            (inv_issue),
      .inv_key_i              (cmd_object),
      .ring_count_o           (ring_count),
      .ring_full_o            (ring_full),
      .dbc_sch_defer_pending_o(dbc_sch_defer_pending_o),
      .ring_writes_pending_o  (ring_writes_pending),
      .dbc_dma_rd_req_valid_o (dbc_dma_rd_req_valid_o),
      .dbc_dma_rd_req_ready_i (dbc_dma_rd_req_ready_i),
      .dbc_dma_rd_req_o       (dbc_dma_rd_req_o),
      .dma_rd_rsp_i           (dma_rd_rsp_i),
      .dbc_dma_wr_req_valid_o (dbc_dma_wr_req_valid_o),
      .dbc_dma_wr_req_ready_i (dbc_dma_wr_req_ready_i),
      .dbc_dma_wr_req_o       (dbc_dma_wr_req_o),
      .dbc_dma_wr_beat_valid_o(dbc_dma_wr_beat_valid_o),
      .dbc_dma_wr_beat_ready_i(dbc_dma_wr_beat_ready_i),
      .dbc_dma_wr_beat_o      (dbc_dma_wr_beat_o),
      .dma_dbc_wr_done_i      (dma_dbc_wr_done_i),
      .dma_dbc_wr_done_error_i(dma_dbc_wr_done_error_i),
      .lost_valid_o           (ring_lost_valid),
      .lost_index_o           (ring_lost_index),
      .lost_qpn_o             (ring_lost_qpn),
      .lost_pop_i             (ring_lost_pop),
      .ring_room_o            (ring_room),
      .dbc_mtt_inv_req_valid_o(dbc_mtt_inv_req_valid_o),
      .dbc_mtt_inv_req_ready_i(dbc_mtt_inv_req_ready_i),
      .dbc_mtt_inv_req_o      (dbc_mtt_inv_req_o)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // occupancy counts and the write cookie carry nothing here
  logic unused_counts;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_counts = ^{db_count, note_count, dma_dbc_wr_done_cookie_i};

endmodule
