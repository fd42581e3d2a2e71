// Context cache: QP, CQ and SRQ contexts and address handles, write-back.
// Eight ports (seven that lock, plus the receive parser's peek) pass their
// requests through the shared lookup, the line lock and the bank RAMs, and
// answer them in request order. Misses go
// to four fill entries that run beside the hits, so a slow host read holds up
// only the ports waiting on that line. QP lines keep their three banks in
// separate RAMs, so clients touching different banks of the cache proceed in
// the same cycle.
module cps_ctx
  import cps_pkg::*;
  import cps_ctx_pkg::*;
#(
    parameter int unsigned CTX_ENTRIES = 256,
    parameter int unsigned MAX_QPS = 65536,
    // Requests in flight per port, in port order from the command unit's (bit 0) up
    parameter logic [CtxPorts-1:0][2:0] PORT_DEPTH = {
      3'd1, 3'd1, 3'd1, 3'd1, 3'd1, 3'd5, 3'd1, 3'd1
    }
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // only the bases and the QP limit are used
    input cfg_t dbc_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Command unit
    input  logic     dbc_ctx_req_valid_i,
    output logic     dbc_ctx_req_ready_o,
    input  ctx_req_t dbc_ctx_req_i,
    output logic     ctx_dbc_rsp_valid_o,
    output ctx_rsp_t ctx_dbc_rsp_o,

    // Scheduler
    input  logic     sch_ctx_req_valid_i,
    output logic     sch_ctx_req_ready_o,
    input  ctx_req_t sch_ctx_req_i,
    output logic     ctx_sch_rsp_valid_o,
    output ctx_rsp_t ctx_sch_rsp_o,

    // Responder
    input  logic     rsp_ctx_req_valid_i,
    output logic     rsp_ctx_req_ready_o,
    input  ctx_req_t rsp_ctx_req_i,
    output logic     ctx_rsp_rsp_valid_o,
    output ctx_rsp_t ctx_rsp_rsp_o,
    input  logic     rsp_ctx_rsp_room_i,

    // Requester completion
    input  logic     rqc_ctx_req_valid_i,
    output logic     rqc_ctx_req_ready_o,
    input  ctx_req_t rqc_ctx_req_i,
    output logic     ctx_rqc_rsp_valid_o,
    output ctx_rsp_t ctx_rqc_rsp_o,

    // Completion unit
    input  logic     cqe_ctx_req_valid_i,
    output logic     cqe_ctx_req_ready_o,
    input  ctx_req_t cqe_ctx_req_i,
    output logic     ctx_cqe_rsp_valid_o,
    output ctx_rsp_t ctx_cqe_rsp_o,
    // Responder's SRQ lock client, used while the responder holds a QP line
    input  logic     rsp_ctx_srq_req_valid_i,
    output logic     rsp_ctx_srq_req_ready_o,
    input  ctx_req_t rsp_ctx_srq_req_i,
    output logic     ctx_rsp_srq_rsp_valid_o,
    output ctx_rsp_t ctx_rsp_srq_rsp_o,
    // Requester completion's second lane
    input  logic     rqc_ctx_lane1_req_valid_i,
    output logic     rqc_ctx_lane1_req_ready_o,
    input  ctx_req_t rqc_ctx_lane1_req_i,
    output logic     ctx_rqc_lane1_rsp_valid_o,
    output ctx_rsp_t ctx_rqc_lane1_rsp_o,

    // Receive parser, peeks only
    input  logic     rxp_ctx_req_valid_i,
    output logic     rxp_ctx_req_ready_o,
    input  ctx_req_t rxp_ctx_req_i,
    output logic     ctx_rxp_rsp_valid_o,
    output ctx_rsp_t ctx_rxp_rsp_o,

    // Address handles
    input  logic    sch_ctx_ah_req_valid_i,
    output logic    sch_ctx_ah_req_ready_o,
    input  ah_req_t sch_ctx_ah_req_i,
    output logic    ctx_sch_ah_rsp_valid_o,
    output ah_rsp_t ctx_sch_ah_rsp_o,
    input  logic    rsp_ctx_ah_req_valid_i,
    output logic    rsp_ctx_ah_req_ready_o,
    input  ah_req_t rsp_ctx_ah_req_i,
    output logic    ctx_rsp_ah_rsp_valid_o,
    output ah_rsp_t ctx_rsp_ah_rsp_o,

    // DMA
    output logic                          ctx_dma_rd_req_valid_o,
    input  logic                          ctx_dma_rd_req_ready_i,
    output dma_rd_req_t                   ctx_dma_rd_req_o,
    input  logic                          dma_rd_rsp_valid_i,
    input  dma_rd_rsp_t                   dma_rd_rsp_i,
    output logic                          ctx_dma_wr_req_valid_o,
    input  logic                          ctx_dma_wr_req_ready_i,
    output dma_wr_req_t                   ctx_dma_wr_req_o,
    output logic                          ctx_dma_wr_beat_valid_o,
    input  logic                          ctx_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  ctx_dma_wr_beat_o,
    input  logic                          dma_ctx_wr_done_i,
    input  logic                          dma_ctx_wr_done_error_i,
    input  logic         [DmaCookieW-1:0] dma_ctx_wr_done_cookie_i,

    // QP and CQ contexts whose host access failed, for their events
    output logic          ctx_cqe_err_valid_o,
    input  logic          ctx_cqe_err_ready_i,
    output ctx_host_err_t ctx_cqe_err_o
);

  localparam int unsigned LineW = $clog2(CTX_ENTRIES);
  // Address-handle invalidation rides on a flush with the unused kind code
  localparam logic [1:0] FlushKindAh = 2'd3;

  logic                                            ah_flush;
  logic                                            ah_flush_ready_q;
  logic                                            ah_flush_rsp_q;

  // ---------------------------------------------------------------------------
  // Port bundles
  // ---------------------------------------------------------------------------
  logic            [   CtxPorts-1:0]               port_req_valid;
  logic            [   CtxPorts-1:0]               port_req_ready;
  ctx_req_t        [   CtxPorts-1:0]               port_req;
  logic            [   CtxPorts-1:0]               port_rsp_valid;
  ctx_rsp_status_e [   CtxPorts-1:0]               port_rsp_status;
  logic            [   CtxPorts-1:0][   LineW-1:0] port_rsp_line;
  ctx_rsp_t        [   CtxPorts-1:0]               port_rsp;

  logic            [   CtxPorts-1:0]               lkp_valid;
  ctx_op_e         [   CtxPorts-1:0]               lkp_op;
  ctx_kind_e       [   CtxPorts-1:0]               lkp_kind;
  logic            [   CtxPorts-1:0][    QpnW-1:0] lkp_num;
  logic            [   CtxPorts-1:0]               lkp_take;
  logic            [   CtxPorts-1:0]               res_valid;
  ctx_lookup_res_t                                 res;

  /* verilator lint_off UNUSEDSIGNAL */  // the peek port never locks, so its lock signals go nowhere
  logic            [   CtxPorts-1:0]               acq_valid;
  logic            [   CtxPorts-1:0]               acq_grant;
  logic            [   CtxPorts-1:0]               rel_valid;
  logic            [   CtxPorts-1:0][   LineW-1:0] acq_line;
  logic            [   CtxPorts-1:0][   LineW-1:0] rel_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [   CtxPorts-1:0]               ref_valid;
  logic            [   CtxPorts-1:0][   LineW-1:0] ref_line;
  logic            [   CtxPorts-1:0][   LineW-1:0] head_line;
  logic            [   CtxPorts-1:0]               dirty_set;
  logic            [   CtxPorts-1:0][   LineW-1:0] dirty_line;
  logic            [   CtxPorts-1:0]               drop;
  logic            [   CtxPorts-1:0]               wb_req;
  logic            [   CtxPorts-1:0]               port_ram_write;
  logic            [   CtxPorts-1:0][ CtxRams-1:0] port_ram_needs;
  logic            [   CtxPorts-1:0]               read_block;
  logic            [   CtxPorts-1:0][ CtxRams-1:0] post_needs;
  logic            [   CtxPorts-1:0]               post_late;
  logic            [   CtxPorts-1:0][   LineW-1:0] post_line;
  logic            [   CtxPorts-1:0][CtxLineW-1:0] post_wdata;
  logic            [   CtxPorts-1:0][ CtxRams-1:0] post_gnt;
  logic            [   CtxPorts-1:0]               port_room;

  logic            [CTX_ENTRIES-1:0]               line_valid;
  logic            [CTX_ENTRIES-1:0]               line_filling;
  logic            [CTX_ENTRIES-1:0]               line_dirty;
  logic            [CTX_ENTRIES-1:0]               line_locked;

  logic                                            alloc_valid;
  ctx_alloc_t                                      alloc;
  logic            [  MshrCount-1:0]               mshr_free;
  logic                                            fill_done;
  logic            [      LineW-1:0]               fill_done_line;
  logic                                            fill_done_dirty;
  logic                                            flush_done;
  logic                                            wb_idle;
  logic                                            flush_pending;
  logic                                            wb_query_pending;

  assign port_req_valid = {
    rxp_ctx_req_valid_i,
    rqc_ctx_lane1_req_valid_i,
    rsp_ctx_srq_req_valid_i,
    cqe_ctx_req_valid_i,
    rqc_ctx_req_valid_i,
    rsp_ctx_req_valid_i,
    sch_ctx_req_valid_i,
    dbc_ctx_req_valid_i
  };
  assign port_req = {
    rxp_ctx_req_i,
    rqc_ctx_lane1_req_i,
    rsp_ctx_srq_req_i,
    cqe_ctx_req_i,
    rqc_ctx_req_i,
    rsp_ctx_req_i,
    sch_ctx_req_i,
    dbc_ctx_req_i
  };

  assign {rxp_ctx_req_ready_o, rqc_ctx_lane1_req_ready_o, rsp_ctx_srq_req_ready_o, cqe_ctx_req_ready_o,
          rqc_ctx_req_ready_o, rsp_ctx_req_ready_o, sch_ctx_req_ready_o, dbc_ctx_req_ready_o} = port_req_ready;
  assign {ctx_rxp_rsp_valid_o, ctx_rqc_lane1_rsp_valid_o, ctx_rsp_srq_rsp_valid_o, ctx_cqe_rsp_valid_o,
          ctx_rqc_rsp_valid_o, ctx_rsp_rsp_valid_o, ctx_sch_rsp_valid_o} = port_rsp_valid[CtxPorts-1:1];
  assign ctx_dbc_rsp_valid_o = port_rsp_valid[0] || ah_flush_rsp_q;
  assign ctx_dbc_rsp_o = ah_flush_rsp_q ? '{status: CtxRspOk, line: '0, rdata: '0} : port_rsp[0];
  assign ctx_sch_rsp_o = port_rsp[1];
  assign ctx_rsp_rsp_o = port_rsp[2];
  assign ctx_rqc_rsp_o = port_rsp[3];
  assign ctx_cqe_rsp_o = port_rsp[4];
  assign ctx_rsp_srq_rsp_o = port_rsp[5];
  assign ctx_rqc_lane1_rsp_o = port_rsp[6];
  assign ctx_rxp_rsp_o = port_rsp[PeekPort];

  // An address-handle flush never reaches the context lines

  assign ah_flush = dbc_ctx_req_valid_i && dbc_ctx_req_i.op == CtxOpFlush &&
      dbc_ctx_req_i.kind == ctx_kind_e'(FlushKindAh);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic [CtxPorts-1:0] port_wb_gnt;
  logic [CtxPorts-1:0][CtxRams-1:0] port_ram_gnt;

  // Only the responder's QP client can run out of room for answers
  always_comb begin
    port_room = '1;
    port_room[PortRsp] = rsp_ctx_rsp_room_i;
  end

  // A read waits while a posted write of its line sits in a release register
  always_comb begin
    read_block = '0;
    for (int unsigned port = 0; port < CtxPorts; port++) begin
      for (int unsigned other = 0; other < CtxPorts; other++) begin
        if (PORT_DEPTH[other] > 3'd1 && post_needs[other] != '0 &&
            post_line[other] == head_line[port]) begin
          read_block[port] = 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < CtxPorts; port++) begin : g_port
    logic port_valid;
    logic port_ready;

    if (port == PortDbc) begin : g_dbc
      // Address-handle flushes are answered here in two cycles
      assign port_valid = port_req_valid[port] && !ah_flush;
      assign port_req_ready[port] = ah_flush ? ah_flush_ready_q : port_ready;
    end else begin : g_other
      assign port_valid = port_req_valid[port];
      assign port_req_ready[port] = port_ready;
    end

    cps_ctx_port #(
        .LineW  (LineW),
        .Depth  (int'(PORT_DEPTH[port])),
        .Partial(port == PeekPort)
    ) u_port (
        .clk                (clk),
        .rst_n              (rst_n),
        .req_valid_i        (port_valid),
        .req_ready_o        (port_ready),
        .req_op_i           (port_req[port].op),
        .req_kind_i         (port_req[port].kind),
        .req_num_i          (port_req[port].num),
        .req_line_i         (LineW'(port_req[port].line)),
        .req_banks_i        (port_req[port].wr_banks),
        .req_wdata_i        (port_req[port].wdata),
        .rsp_room_i         (port_room[port]),
        .rsp_valid_o        (port_rsp_valid[port]),
        .rsp_status_o       (port_rsp_status[port]),
        .rsp_line_o         (port_rsp_line[port]),
        .lkp_valid_o        (lkp_valid[port]),
        .lkp_op_o           (lkp_op[port]),
        .lkp_kind_o         (lkp_kind[port]),
        .lkp_num_o          (lkp_num[port]),
        .lkp_take_i         (lkp_take[port]),
        .res_valid_i        (res_valid[port]),
        .res_i              (res),
        .alloc_valid_i      (alloc_valid),
        .alloc_line_i       (alloc.line[LineW-1:0]),
        .drop_valid_i       (drop[PortDbc] && port != PortDbc),
        .drop_line_i        (head_line[PortDbc]),
        .acq_valid_o        (acq_valid[port]),
        .acq_line_o         (acq_line[port]),
        .acq_grant_i        (acq_grant[port]),
        .rel_valid_o        (rel_valid[port]),
        .rel_line_o         (rel_line[port]),
        .ref_valid_o        (ref_valid[port]),
        .ref_line_o         (ref_line[port]),
        .ref_line_valid_i   (line_valid[ref_line[port]]),
        .head_line_o        (head_line[port]),
        .head_line_valid_i  (line_valid[head_line[port]]),
        .head_line_filling_i(line_filling[head_line[port]]),
        .head_line_dirty_i  (line_dirty[head_line[port]]),
        .ram_needs_o        (port_ram_needs[port]),
        .ram_write_o        (port_ram_write[port]),
        .read_block_i       (read_block[port]),
        .ram_gnt_i          (port_ram_gnt[port]),
        .post_needs_o       (post_needs[port]),
        .post_late_o        (post_late[port]),
        .post_line_o        (post_line[port]),
        .post_wdata_o       (post_wdata[port]),
        .post_gnt_i         (post_gnt[port]),
        .dirty_set_o        (dirty_set[port]),
        .dirty_line_o       (dirty_line[port]),
        .drop_o             (drop[port]),
        .wb_req_o           (wb_req[port]),
        .wb_gnt_i           (port_wb_gnt[port]),
        .flush_done_i       (flush_done && port == PortDbc),
        .drain_done_i       (!flush_pending)
    );
  end

  // ---------------------------------------------------------------------------
  // Line locks
  // ---------------------------------------------------------------------------
  assign acq_grant[PeekPort] = 1'b0;

  // The responder's QP client holds the line being written back, the line being decided and the
  // next packet's line
  cps_ctx_lock #(
      .Clients   (LockClients),
      .Lines     (CTX_ENTRIES),
      .WideClient(PortRsp),
      .WideSlots (3)
  ) u_lock (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_valid_i  (acq_valid[LockClients-1:0]),
      .acq_line_i   (acq_line[LockClients-1:0]),
      .acq_grant_o  (acq_grant[LockClients-1:0]),
      .rel_valid_i  (rel_valid[LockClients-1:0]),
      .rel_line_i   (rel_line[LockClients-1:0]),
      .line_locked_o(line_locked)
  );

  // ---------------------------------------------------------------------------
  // Lookup and line state
  // ---------------------------------------------------------------------------
  cps_ctx_tags #(
      .Entries(CTX_ENTRIES),
      .MaxQps (MAX_QPS)
  ) u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .qp_limit_i       (dbc_cfg_i.qp_limit),
      .lkp_valid_i      (lkp_valid),
      .lkp_op_i         (lkp_op),
      .lkp_kind_i       (lkp_kind),
      .lkp_num_i        (lkp_num),
      .lkp_take_o       (lkp_take),
      .res_valid_o      (res_valid),
      .res_o            (res),
      .ref_valid_i      (ref_valid),
      .ref_line_i       (ref_line),
      .line_locked_i    (line_locked),
      .mshr_free_i      (mshr_free),
      .alloc_valid_o    (alloc_valid),
      .alloc_o          (alloc),
      .dirty_set_i      (dirty_set),
      .dirty_line_i     (dirty_line),
      .drop_i           (drop[PortDbc]),
      .drop_line_i      (head_line[PortDbc]),
      .fill_done_i      (fill_done),
      .fill_done_line_i (fill_done_line),
      .fill_done_dirty_i(fill_done_dirty),
      .line_valid_o     (line_valid),
      .line_filling_o   (line_filling),
      .line_dirty_o     (line_dirty)
  );

  // ---------------------------------------------------------------------------
  // Fills and write-backs
  // ---------------------------------------------------------------------------
  // The bases are registered where they enter. Layout puts hold buffers on every border input,
  // and behind them the address sums of the fill, write-back and handle reads no longer fit in a
  // cycle. A base written by the host therefore reaches these sums one cycle later.
  ctx_bases_t                 bases_q;
  logic       [HostAddrW-1:0] ah_base_q;

  always_ff @(posedge clk) begin
    bases_q   <= '{qpc: dbc_cfg_i.qpc_base, cqc: dbc_cfg_i.cqc_base, srqc: dbc_cfg_i.srqc_base};
    ah_base_q <= dbc_cfg_i.ah_base;
  end

  localparam int unsigned WbRequesters = MshrCount + 1;

  logic          [   MshrCount-1:0]               victim_req;
  logic          [   MshrCount-1:0]               victim_pending;
  logic          [   MshrCount-1:0][   LineW-1:0] victim_line;
  ctx_kind_e     [   MshrCount-1:0]               victim_kind;
  logic          [   MshrCount-1:0][    QpnW-1:0] victim_num;
  logic          [WbRequesters-1:0]               wb_alloc_req;
  logic          [WbRequesters-1:0][   LineW-1:0] wb_alloc_line;
  ctx_kind_e     [WbRequesters-1:0]               wb_alloc_kind;
  logic          [WbRequesters-1:0][    QpnW-1:0] wb_alloc_num;
  logic          [WbRequesters-1:0]               wb_alloc_gnt;

  logic          [     CtxRams-1:0]               fill_needs;
  logic          [       LineW-1:0]               fill_line;
  logic          [     CtxRams-1:0][CtxBankW-1:0] fill_wdata;
  logic          [     CtxRams-1:0]               install_needs;
  logic          [       LineW-1:0]               install_line;
  logic          [     CtxRams-1:0]               install_gnt;

  logic                                           ah_rd_valid;
  logic          [   HostAddrW-1:0]               ah_rd_addr;
  logic          [             4:0]               ah_rd_entry;
  logic                                           ah_rd_take;
  logic                                           ah_beat_valid;
  logic          [             4:0]               ah_beat_entry;
  logic          [       DataW-1:0]               ah_beat_data;
  logic                                           fill_error_valid;
  ctx_host_err_t                                  fill_error;
  logic                                           ah_beat_error;
  logic                                           wb_error_valid;
  ctx_host_err_t                                  wb_error;
  logic                                           fill_error_take;
  logic                                           wb_error_take;

  cps_ctx_fill #(
      .LineW(LineW)
  ) u_fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bases_i               (bases_q),
      .alloc_valid_i         (alloc_valid),
      .alloc_i               (alloc),
      .mshr_free_o           (mshr_free),
      .victim_req_o          (victim_req),
      .victim_line_o         (victim_line),
      .victim_kind_o         (victim_kind),
      .victim_num_o          (victim_num),
      .victim_gnt_i          (wb_alloc_gnt[MshrCount-1:0]),
      .victim_pending_o      (victim_pending),
      .wb_idle_i             (wb_idle),
      .fill_needs_o          (fill_needs),
      .fill_line_o           (fill_line),
      .fill_wdata_o          (fill_wdata),
      .install_needs_o       (install_needs),
      .install_line_o        (install_line),
      .install_gnt_i         (install_gnt),
      .fill_done_o           (fill_done),
      .fill_done_line_o      (fill_done_line),
      .fill_done_dirty_o     (fill_done_dirty),
      .ah_rd_valid_i         (ah_rd_valid),
      .ah_rd_addr_i          (ah_rd_addr),
      .ah_rd_entry_i         (ah_rd_entry),
      .ah_rd_take_o          (ah_rd_take),
      .ah_beat_valid_o       (ah_beat_valid),
      .ah_beat_entry_o       (ah_beat_entry),
      .ah_beat_data_o        (ah_beat_data),
      .ah_beat_error_o       (ah_beat_error),
      .fill_error_valid_o    (fill_error_valid),
      .fill_error_o          (fill_error),
      .fill_error_take_i     (fill_error_take),
      .ctx_dma_rd_req_valid_o(ctx_dma_rd_req_valid_o),
      .ctx_dma_rd_req_ready_i(ctx_dma_rd_req_ready_i),
      .ctx_dma_rd_req_o      (ctx_dma_rd_req_o),
      .dma_rd_rsp_valid_i    (dma_rd_rsp_valid_i),
      .dma_rd_rsp_i          (dma_rd_rsp_i)
  );

  // Failed fills and write-backs wait in their miss entries and trackers for
  // the completion unit, fills first
  assign ctx_cqe_err_valid_o = fill_error_valid || wb_error_valid;
  assign ctx_cqe_err_o = fill_error_valid ? fill_error : wb_error;
  assign fill_error_take = fill_error_valid && ctx_cqe_err_ready_i;
  assign wb_error_take = !fill_error_valid && wb_error_valid && ctx_cqe_err_ready_i;

  // Victims, then the flush of the command port's line
  assign wb_alloc_req = {wb_req[PortDbc], victim_req};
  assign wb_alloc_line = {head_line[PortDbc], victim_line};
  assign wb_alloc_kind = {lkp_kind[PortDbc], victim_kind};
  assign wb_alloc_num = {lkp_num[PortDbc], victim_num};

  always_comb begin
    port_wb_gnt = '0;
    port_wb_gnt[PortDbc] = wb_alloc_gnt[MshrCount];
  end

  logic [WbEntries-1:0][CtxRams-1:0] wb_ram_needs;
  logic [WbEntries-1:0][LineW-1:0] wb_ram_line;
  logic [WbEntries-1:0][CtxRams-1:0] wb_ram_gnt;
  logic [WbEntries-1:0][CtxRams-1:0] wb_ram_back;
  logic [CtxRams-1:0][CtxBankW-1:0] ram_rdata;

  cps_ctx_wb #(
      .LineW(LineW)
  ) u_wb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bases_i                 (bases_q),
      .alloc_req_i             (wb_alloc_req),
      .alloc_line_i            (wb_alloc_line),
      .alloc_kind_i            (wb_alloc_kind),
      .alloc_num_i             (wb_alloc_num),
      .alloc_gnt_o             (wb_alloc_gnt),
      .ram_needs_o             (wb_ram_needs),
      .ram_line_o              (wb_ram_line),
      .ram_gnt_i               (wb_ram_gnt),
      .ram_back_i              (wb_ram_back),
      .ram_rdata_i             (ram_rdata),
      .wb_idle_o               (wb_idle),
      .ctx_dma_wr_req_valid_o  (ctx_dma_wr_req_valid_o),
      .ctx_dma_wr_req_ready_i  (ctx_dma_wr_req_ready_i),
      .ctx_dma_wr_req_o        (ctx_dma_wr_req_o),
      .ctx_dma_wr_beat_valid_o (ctx_dma_wr_beat_valid_o),
      .ctx_dma_wr_beat_ready_i (ctx_dma_wr_beat_ready_i),
      .ctx_dma_wr_beat_o       (ctx_dma_wr_beat_o),
      .dma_ctx_wr_done_i       (dma_ctx_wr_done_i),
      .dma_ctx_wr_done_error_i (dma_ctx_wr_done_error_i),
      .dma_ctx_wr_done_cookie_i(dma_ctx_wr_done_cookie_i),
      .flush_done_o            (flush_done),
      .wb_error_valid_o        (wb_error_valid),
      .wb_error_o              (wb_error),
      .wb_error_take_i         (wb_error_take),
      .query_kind_i            (lkp_kind[PortDbc]),
      .query_num_i             (lkp_num[PortDbc]),
      .query_pending_o         (wb_query_pending)
  );

  // A flush that misses waits while its context is still being written back
  always_comb begin
    flush_pending = wb_query_pending;
    for (int unsigned mshr = 0; mshr < MshrCount; mshr++) begin
      if (victim_pending[mshr] && victim_kind[mshr] == lkp_kind[PortDbc] &&
          victim_num[mshr] == lkp_num[PortDbc]) begin
        flush_pending = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [Claimants-1:0][CtxRams-1:0]               claim_needs;
  logic [Claimants-1:0]                            claim_write;
  logic [Claimants-1:0]                            claim_partial;
  logic [Claimants-1:0][  LineW-1:0]               claim_line;
  logic [Claimants-1:0][CtxRams-1:0][CtxBankW-1:0] claim_wdata;
  logic [Claimants-1:0][CtxRams-1:0]               claim_gnt;
  logic [Claimants-1:0][CtxRams-1:0]               claim_back;

  // Context data of a request, laid out by RAM
  function automatic logic [CtxRams-1:0][CtxBankW-1:0] by_ram(logic [CtxLineW-1:0] data);
    return {data[CtxBankW-1:0], data};
  endfunction

  always_comb begin
    claim_needs   = '0;
    claim_write   = '0;
    claim_partial = '0;
    claim_line    = '0;
    for (int unsigned claimant = 0; claimant < Claimants; claimant++) begin
      claim_wdata[claimant] = '0;
    end

    claim_needs[ClaimFill]   = fill_needs;
    claim_write[ClaimFill]   = 1'b1;
    claim_partial[ClaimFill] = 1'b1;
    claim_line[ClaimFill]    = fill_line;
    claim_wdata[ClaimFill]   = fill_wdata;

    for (int unsigned entry = 0; entry < WbEntries; entry++) begin
      claim_needs[ClaimWb+entry]   = wb_ram_needs[entry];
      claim_partial[ClaimWb+entry] = 1'b1;
      claim_line[ClaimWb+entry]    = wb_ram_line[entry];
    end

    claim_needs[ClaimInstall]   = install_needs;
    claim_write[ClaimInstall]   = 1'b1;
    claim_partial[ClaimInstall] = 1'b1;
    claim_line[ClaimInstall]    = install_line;
    claim_wdata[ClaimInstall]   = by_ram(dbc_ctx_req_i.wdata);

    for (int unsigned port = 0; port < CtxPorts; port++) begin
      claim_needs[ClaimPort+port]   = port_ram_needs[port];
      claim_write[ClaimPort+port]   = port_ram_write[port];
      claim_partial[ClaimPort+port] = port_ram_write[port] || port == PeekPort;
      claim_line[ClaimPort+port]    = head_line[port];
      claim_wdata[ClaimPort+port]   = by_ram(port_req[port].wdata);

      claim_needs[ClaimPostLate+port]   = post_late[port] ? post_needs[port] : '0;
      claim_write[ClaimPostLate+port]   = 1'b1;
      claim_partial[ClaimPostLate+port] = 1'b1;
      claim_line[ClaimPostLate+port]    = post_line[port];
      claim_wdata[ClaimPostLate+port]   = by_ram(post_wdata[port]);

      claim_needs[ClaimPostNew+port]   = post_late[port] ? '0 : post_needs[port];
      claim_write[ClaimPostNew+port]   = 1'b1;
      claim_partial[ClaimPostNew+port] = 1'b1;
      claim_line[ClaimPostNew+port]    = post_line[port];
      claim_wdata[ClaimPostNew+port]   = by_ram(post_wdata[port]);
    end
  end

  cps_ctx_bank #(
      .Entries     (CTX_ENTRIES),
      .HeldClaimant(ClaimPort + PortRsp)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .needs_i  (claim_needs),
      .hold_i   (!rsp_ctx_rsp_room_i),
      .write_i  (claim_write),
      .partial_i(claim_partial),
      .line_i   (claim_line),
      .wdata_i  (claim_wdata),
      .gnt_o    (claim_gnt),
      .back_o   (claim_back),
      .rdata_o  (ram_rdata)
  );

  for (genvar entry = 0; entry < WbEntries; entry++) begin : g_wb_claim
    assign wb_ram_gnt[entry]  = claim_gnt[ClaimWb+entry];
    assign wb_ram_back[entry] = claim_back[ClaimWb+entry];
  end

  assign install_gnt = claim_gnt[ClaimInstall];

  for (genvar port = 0; port < CtxPorts; port++) begin : g_port_claim
    assign port_ram_gnt[port] = claim_gnt[ClaimPort+port];
    assign post_gnt[port] = claim_gnt[ClaimPostLate+port] | claim_gnt[ClaimPostNew+port];
  end

  // ---------------------------------------------------------------------------
  // Read data and responses
  // ---------------------------------------------------------------------------
  logic [ CtxRams-1:0][CtxBankW-1:0] shared_data_q;
  logic [CtxBanks-1:0][CtxBankW-1:0] peek_data_q;

  for (genvar ram = 0; ram < CtxRams; ram++) begin : g_capture
    logic shared_back;

    always_comb begin
      shared_back = 1'b0;
      for (int unsigned port = 0; port < LockClients; port++) begin
        if (claim_back[ClaimPort+port][ram]) begin
          shared_back = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (shared_back) begin
        shared_data_q[ram] <= ram_rdata[ram];
      end
    end
  end

  // The CQ part's data goes in the first slot
  always_ff @(posedge clk) begin
    if (claim_back[ClaimPort+PeekPort][RamCommon]) begin
      peek_data_q[RamCommon] <= ram_rdata[RamCommon];
    end else if (claim_back[ClaimPort+PeekPort][RamCq]) begin
      peek_data_q[RamCommon] <= ram_rdata[RamCq];
    end
  end

  always_ff @(posedge clk) begin
    if (claim_back[ClaimPort+PeekPort][RamReq]) begin
      peek_data_q[RamReq] <= ram_rdata[RamReq];
    end
  end

  always_ff @(posedge clk) begin
    if (claim_back[ClaimPort+PeekPort][RamResp]) begin
      peek_data_q[RamResp] <= ram_rdata[RamResp];
    end
  end

  for (genvar port = 0; port < CtxPorts; port++) begin : g_rsp
    logic rsp_cq;

    assign rsp_cq = &port_rsp_line[port][LineW-1-:2];
    assign port_rsp[port].status = port_rsp_status[port];
    assign port_rsp[port].line = CtxLineIdW'(port_rsp_line[port]);

    if (port == PeekPort) begin : g_peek
      assign port_rsp[port].rdata = rsp_cq ? CtxLineW'(peek_data_q[0]) : peek_data_q;
    end else begin : g_shared
      assign port_rsp[port].rdata = rsp_cq ?
          CtxLineW'(shared_data_q[RamCq]) :
          {shared_data_q[RamResp], shared_data_q[RamReq], shared_data_q[RamCommon]};
    end
  end

  // ---------------------------------------------------------------------------
  // Address handles
  // ---------------------------------------------------------------------------
  logic    [1:0] ah_req_valid;
  logic    [1:0] ah_req_ready;
  ah_req_t [1:0] ah_req;
  logic    [1:0] ah_rsp_valid;
  ah_rsp_t [1:0] ah_rsp;

  assign ah_req_valid = {rsp_ctx_ah_req_valid_i, sch_ctx_ah_req_valid_i};
  assign ah_req = {rsp_ctx_ah_req_i, sch_ctx_ah_req_i};
  assign {rsp_ctx_ah_req_ready_o, sch_ctx_ah_req_ready_o} = ah_req_ready;
  assign {ctx_rsp_ah_rsp_valid_o, ctx_sch_ah_rsp_valid_o} = ah_rsp_valid;
  assign ctx_sch_ah_rsp_o = ah_rsp[0];
  assign ctx_rsp_ah_rsp_o = ah_rsp[1];

  // An address-handle flush is taken on its second cycle and answered on the third

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ah_flush_ready_q <= 1'b0;
      ah_flush_rsp_q   <= 1'b0;
    end else begin
      ah_flush_ready_q <= ah_flush && !ah_flush_ready_q;
      ah_flush_rsp_q   <= ah_flush && ah_flush_ready_q;
    end
  end

  cps_ctx_ah u_ah (
      .clk         (clk),
      .rst_n       (rst_n),
      .ah_base_i   (ah_base_q),
      .req_valid_i (ah_req_valid),
      .req_ready_o (ah_req_ready),
      .req_i       (ah_req),
      .rsp_valid_o (ah_rsp_valid),
      .rsp_o       (ah_rsp),
      .inv_valid_i (ah_flush && ah_flush_ready_q),
      .inv_ahn_i   (dbc_ctx_req_i.num),
      .rd_valid_o  (ah_rd_valid),
      .rd_addr_o   (ah_rd_addr),
      .rd_entry_o  (ah_rd_entry),
      .rd_take_i   (ah_rd_take),
      .beat_valid_i(ah_beat_valid),
      .beat_entry_i(ah_beat_entry),
      .beat_error_i(ah_beat_error),
      .beat_data_i (ah_beat_data)
  );

endmodule
