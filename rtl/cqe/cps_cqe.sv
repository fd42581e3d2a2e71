// Completion unit: writes CQEs for the responder and requester completion, and
// raises events. Requests from the two clients are taken round robin into a
// small queue. For the head we lock its CQ in the context cache and then serve
// every queued request for that CQ under the one lock (up to BatchLimit), each
// in a cycle: discard if the CQ is in error, mark it in error on overflow and
// raise a CQ error event, or queue the CQE write and advance pi, with a
// completion event when the CQ's arm asks for one. Flush notes from the command
// unit are expanded by cps_cqe_flush into flush-error CQE requests and QP
// events, which join the intake as a third client, so a QP event is served
// under the lock of the QP's send CQ and takes that CQ's eqn. Failed deferred
// request ring reads and SRQ limit notes are a fourth client, and pass the CQ
// stage without a lock on their way to event queue 0. cps_cqe_wr turns the
// items into CQE writes, event entries and MSIs, and takes failed context
// accesses straight into its event slots.
module cps_cqe
  import cps_pkg::*;
  import cps_cqe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // only the event queue and MSI settings are used
    input cfg_t dbc_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Completion requests
    input  logic                        rsp_cqe_req_valid_i,
    output logic                        rsp_cqe_req_ready_o,
    input  cqe_req_t                    rsp_cqe_req_i,
    input  logic     [     RspSeqW-1:0] rsp_cqe_handed_i,
    input  logic     [     RspSeqW-1:0] rsp_cqe_done_i,
    input  logic     [             2:0] rsp_cqe_queued_i,
    input  logic                        rqc_cqe_req_valid_i,
    output logic                        rqc_cqe_req_ready_o,
    input  cqe_req_t                    rqc_cqe_req_i,
    input  logic     [RqcCqeCountW-1:0] rqc_cqe_queued_i,

    // CQ context, context-cache port 4
    output logic     cqe_ctx_req_valid_o,
    input  logic     cqe_ctx_req_ready_i,
    output ctx_req_t cqe_ctx_req_o,
    input  logic     ctx_cqe_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the CQ context's bank comes back
    input  ctx_rsp_t ctx_cqe_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Host writes: CQEs, event entries and MSIs
    output logic                          cqe_dma_wr_req_valid_o,
    input  logic                          cqe_dma_wr_req_ready_i,
    output dma_wr_req_t                   cqe_dma_wr_req_o,
    output logic                          cqe_dma_wr_beat_valid_o,
    input  logic                          cqe_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  cqe_dma_wr_beat_o,
    input  logic                          dma_cqe_wr_done_i,
    input  logic                          dma_cqe_wr_done_error_i,
    input  logic         [DmaCookieW-1:0] dma_cqe_wr_done_cookie_i,
    input  logic         [DmaCookieW-1:0] dma_cqe_msi_cookie_i,
    output dma_msi_t                      cqe_dma_msi_o,

    // QP and CQ contexts whose host access failed
    input  logic          ctx_cqe_err_valid_i,
    output logic          ctx_cqe_err_ready_o,
    input  ctx_host_err_t ctx_cqe_err_i,

    // QP errors to the command unit, and QPs it moved to ERR
    output logic        cqe_dbc_err_valid_o,
    input  logic        cqe_dbc_err_ready_i,
    output qp_err_req_t cqe_dbc_err_o,
    input  logic        dbc_cqe_flush_valid_i,
    output logic        cqe_dbc_flush_ready_o,
    input  qp_flush_t   dbc_cqe_flush_i,

    // SQ drained events from the scheduler
    input  logic            sch_cqe_drained_valid_i,
    output logic            sch_cqe_drained_ready_o,
    input  logic [QpnW-1:0] sch_cqe_drained_qpn_i,
    input  logic [CqnW-1:0] sch_cqe_drained_cqn_i,

    // SRQs that fell below their limit
    input  logic             rsp_cqe_srq_valid_i,
    output logic             rsp_cqe_srq_ready_o,
    input  logic [SrqnW-1:0] rsp_cqe_srq_i,

    // Failed deferred request ring reads
    input  logic                       rdr_cqe_ring_err_valid_i,
    output logic                       rdr_cqe_ring_err_ready_o,
    input  logic [DeferReadLogMax-1:0] rdr_cqe_ring_err_i,

    // Failed event entry and MSI writes, for EQ_CTRL
    output logic [NumEqs-1:0] cqe_dbc_eq_err_o,
    output logic [NumEqs-1:0] cqe_dbc_msi_err_o,

    output logic [NumCounters-1:0] cqe_cnt_inc_o
);

  localparam int unsigned BatchLimit = 8;
  localparam int unsigned BatchW = $clog2(BatchLimit + 1);
  localparam int unsigned Clients = 4;
  localparam int unsigned ClientRsp = 0;
  localparam int unsigned ClientRqc = 1;
  localparam int unsigned ClientFlush = 2;
  localparam int unsigned ClientSide = 3;

  localparam int unsigned SizeW = RingIdxW + 1;

  typedef enum logic [2:0] {
    CsStart      = 3'd0,
    CsIdle       = 3'd1,
    CsLockReq    = 3'd2,
    CsLockWait   = 3'd3,
    CsServe      = 3'd4,
    CsUnlockReq  = 3'd5,
    CsUnlockWait = 3'd6,
    CsOrphan     = 3'd7
  } cqe_state_e;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  logic        [Clients-1:0] in_valid;
  logic        [Clients-1:0] in_pick;
  logic        [        1:0] in_pick_idx;
  cqe_entry_t                in_entry;
  cqe_entry_t                flush_entry;
  cqe_entry_t                side_entry;
  logic                      queue_push;
  logic                      queue_push_ready;
  logic                      queue_valid;
  logic                      queue_pop;
  cqe_entry_t                queue_entry;
  cqe_req_t                  queue_head;

  // Flush stream
  logic                      flush_req_valid;
  logic                      flush_req_ready;
  cqe_req_t                  flush_req;
  logic                      flush_event_valid;
  logic                      flush_event_ready;
  event_type_e               flush_event_type;
  qp_err_e                   flush_event_cause;
  logic        [   QpnW-1:0] flush_event_qpn;
  logic        [   CqnW-1:0] flush_event_cqn;
  logic        [        1:0] queue_count;
  /* verilator lint_off UNUSEDSIGNAL */  // the error queue is judged by its ready flag
  logic        [        1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_valid = {
    rdr_cqe_ring_err_valid_i || rsp_cqe_srq_valid_i,
    flush_req_valid || flush_event_valid,
    rqc_cqe_req_valid_i,
    rsp_cqe_req_valid_i
  };

  cps_rr_arb #(
      .N(Clients)
  ) u_in_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (in_valid),
      .gnt_o    (in_pick),
      .gnt_idx_o(in_pick_idx),
      .advance_i(queue_push_ready)
  );

  assign queue_push = |in_valid && queue_push_ready;
  assign rsp_cqe_req_ready_o = in_pick[ClientRsp] && queue_push_ready;
  assign rqc_cqe_req_ready_o = in_pick[ClientRqc] && queue_push_ready;
  assign flush_req_ready = in_pick[ClientFlush] && queue_push_ready && !flush_event_valid;
  assign flush_event_ready = in_pick[ClientFlush] && queue_push_ready && flush_event_valid;
  assign rdr_cqe_ring_err_ready_o = in_pick[ClientSide] && queue_push_ready;
  assign rsp_cqe_srq_ready_o = in_pick[ClientSide] && queue_push_ready && !rdr_cqe_ring_err_valid_i;

  // The flush stream offers a request or an event, never both
  always_comb begin
    flush_entry = '{
        is_event: 1'b0,
        no_cq: 1'b0,
        event_type: EvCompletion,
        cause: ErrNone,
        req: flush_req
    };
    if (flush_event_valid) begin
      flush_entry            = '0;
      flush_entry.is_event   = 1'b1;
      flush_entry.no_cq      = flush_event_type == EvDeferRingError;
      flush_entry.event_type = flush_event_type;
      flush_entry.cause      = flush_event_cause;
      flush_entry.req.qpn    = flush_event_qpn;
      flush_entry.req.cqn    = flush_event_cqn;
    end
  end

  // A failed ring read goes ahead of an SRQ note. The ring index takes the
  // QPN's place.
  always_comb begin
    side_entry          = '0;
    side_entry.is_event = 1'b1;
    side_entry.no_cq    = 1'b1;
    if (rdr_cqe_ring_err_valid_i) begin
      side_entry.event_type = EvDeferReadRingError;
      side_entry.cause      = ErrHostBus;
      side_entry.req.qpn    = QpnW'(rdr_cqe_ring_err_i);
    end else begin
      side_entry.event_type = EvSrqLimit;
      side_entry.req.qpn    = QpnW'(rsp_cqe_srq_i);
    end
  end

  always_comb begin
    case (32'(in_pick_idx))
      ClientRsp:
      in_entry = '{
          is_event: 1'b0,
          no_cq: 1'b0,
          event_type: EvCompletion,
          cause: ErrNone,
          req: rsp_cqe_req_i
      };
      ClientRqc:
      in_entry = '{
          is_event: 1'b0,
          no_cq: 1'b0,
          event_type: EvCompletion,
          cause: ErrNone,
          req: rqc_cqe_req_i
      };
      ClientFlush: in_entry = flush_entry;
      default: in_entry = side_entry;
    endcase
  end

  cps_fifo #(
      .Width($bits(cqe_entry_t)),
      .Depth(2)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(queue_push),
      .push_ready_o(queue_push_ready),
      .push_data_i (in_entry),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_entry),
      .count_o     (queue_count)
  );

  assign queue_head = queue_entry.req;

  cps_cqe_flush u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .note_valid_i   (dbc_cqe_flush_valid_i),
      .note_ready_o   (cqe_dbc_flush_ready_o),
      .note_i         (dbc_cqe_flush_i),
      .req_valid_o    (flush_req_valid),
      .req_ready_i    (flush_req_ready),
      .req_o          (flush_req),
      .drained_valid_i(sch_cqe_drained_valid_i),
      .drained_ready_o(sch_cqe_drained_ready_o),
      .drained_qpn_i  (sch_cqe_drained_qpn_i),
      .drained_cqn_i  (sch_cqe_drained_cqn_i),
      .queue_next_i   (queue_count + 2'(queue_push) - 2'(queue_pop)),
      .queue_pop_i    (queue_pop),
      .rsp_handed_i   (rsp_cqe_handed_i),
      .rsp_done_i     (rsp_cqe_done_i),
      .rsp_queued_i   (rsp_cqe_queued_i),
      .rsp_take_i     (rsp_cqe_req_valid_i && rsp_cqe_req_ready_o),
      .rqc_queued_i   (rqc_cqe_queued_i),
      .rqc_take_i     (rqc_cqe_req_valid_i && rqc_cqe_req_ready_o),
      .event_valid_o  (flush_event_valid),
      .event_ready_i  (flush_event_ready),
      .event_type_o   (flush_event_type),
      .event_cause_o  (flush_event_cause),
      .event_qpn_o    (flush_event_qpn),
      .event_cqn_o    (flush_event_cqn)
  );

  // ---------------------------------------------------------------------------
  // CQ lock and service
  // ---------------------------------------------------------------------------
  cqe_state_e                  state_q;
  cqc_t                        cqc_q;
  logic       [CtxLineIdW-1:0] line_q;
  logic       [      CqnW-1:0] cqn_q;
  logic       [    BatchW-1:0] batch_q;

  logic                        err_push_ready;
  logic                        err_push;
  logic                        item_ready;
  logic                        item_push;
  logic                        events_full;
  logic                        err_room;
  logic                        serve;
  logic                        serve_more;
  logic                        overflow;
  logic       [  RingIdxW-1:0] used;
  logic       [     SizeW-1:0] size;
  logic       [  RingIdxW-1:0] slot;
  logic                        owner;
  cqe_t                        cqe;
  logic       [ HostAddrW-1:0] cqe_addr;
  cqc_t                        cqc_next;
  logic                        discard;
  logic                        cq_error;
  logic                        arm_hit;
  cqe_item_t                   item;
  logic                        event_drop;
  logic                        lock_failed;
  logic                        orphan_push;

  assign used = cqc_q.pi - cqc_q.ci;
  assign size = SizeW'(1) << cqc_q.log_size;
  assign overflow = {1'b0, used} == size;
  assign slot = cqc_q.pi & RingIdxW'(size - 1'b1);
  assign owner = (cqc_q.log_size < 5'(RingIdxW)) ? !cqc_q.pi[cqc_q.log_size[3:0]] : 1'b1;
  assign cqe_addr = {cqc_q.base, 5'b0} + HostAddrW'({slot, 5'b0});

  // A request is served only while both output queues have room, so the CQ
  // lock never waits on the command unit taking an error. While the writer's
  // event slots are full, which can last a host write latency, the lock is let
  // go. A flush CQE that overflows posts an error too, which moves a QP in SQE
  // to ERR. The command unit takes errors even while its flush note waits for
  // us, so waiting here for the error queue cannot close a loop.
  assign err_room = err_push_ready;
  assign serve_more = queue_valid && !queue_entry.no_cq && queue_head.cqn == cqn_q &&
      batch_q < BatchW'(BatchLimit) && err_room && !events_full;
  assign serve = (state_q == CsServe) && serve_more && item_ready;
  assign discard = !queue_entry.is_event && (cqc_q.in_error || overflow);
  assign cq_error = !queue_entry.is_event && !cqc_q.in_error && overflow;
  assign lock_failed = state_q == CsLockWait && ctx_cqe_rsp_valid_i &&
      ctx_cqe_rsp_i.status != CtxRspOk;
  assign orphan_push = (state_q == CsOrphan) && item_ready;
  assign queue_pop = serve || orphan_push || (lock_failed && !queue_entry.is_event);
  assign err_push = serve && cq_error;

  // Solicited CQEs are receive completions with SE set, and every error
  always_comb begin
    unique case (cqc_q.arm)
      CqArmAny: arm_hit = 1'b1;
      CqArmSolicited:
      arm_hit = (queue_head.is_recv && queue_head.solicited) || (queue_head.status != StSuccess);
      default: arm_hit = 1'b0;
    endcase
  end

  always_comb begin
    cqc_next = cqc_q;
    if (discard) begin
      cqc_next.in_error   = 1'b1;
      cqc_next.disc_count = cqc_q.disc_count + 1'b1;
    end else if (!queue_entry.is_event) begin
      cqc_next.pi = cqc_q.pi + 1'b1;
      if (arm_hit) begin
        cqc_next.arm = CqArmNone;
      end
    end
  end

  // A QP event whose CQ cannot be locked, and an event without a CQ, go to event
  // queue 0
  always_comb begin
    item             = '0;
    item.cqe_valid   = !discard;
    item.event_valid = (!discard && arm_hit) || cq_error;
    item.event_type  = cq_error ? EvCqError : EvCompletion;
    item.number      = cqn_q;
    item.eqn         = cqc_q.eqn[EqnW-1:0];
    item.cqe_addr    = cqe_addr;
    item.cqe         = cqe;
    if (queue_entry.is_event) begin
      item             = '0;
      item.event_valid = 1'b1;
      item.event_type  = queue_entry.event_type;
      item.cause       = queue_entry.cause;
      item.number      = queue_head.qpn;
      item.eqn         = (state_q == CsOrphan) ? '0 : cqc_q.eqn[EqnW-1:0];
    end
  end

  assign item_push = orphan_push || (serve && (!discard || cq_error));

  always_comb begin
    cqe            = '0;
    cqe.owner      = owner;
    cqe.pkey_index = queue_head.pkey_index;
    cqe.place_tag  = queue_head.place_tag;
    cqe.sl         = queue_head.sl;
    cqe.slid       = queue_head.slid;
    cqe.src_qp     = queue_head.src_qp;
    cqe.imm_inv    = queue_head.imm_inv;
    cqe.byte_len   = queue_head.byte_len;
    cqe.wqe_idx    = queue_head.wqe_idx;
    cqe.qpn        = queue_head.qpn;
    cqe.solicited  = queue_head.solicited;
    cqe.grh        = queue_head.grh;
    cqe.is_recv    = queue_head.is_recv;
    cqe.inv_valid  = queue_head.inv_valid;
    cqe.imm_valid  = queue_head.imm_valid;
    cqe.status     = queue_head.status;
    cqe.opcode     = queue_head.opcode;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CsStart;
    end else begin
      case (state_q)
        CsStart: state_q <= CsIdle;
        CsIdle: begin
          if (queue_valid && queue_entry.no_cq) begin
            state_q <= CsOrphan;
          end else if (queue_valid && err_room && !events_full) begin
            state_q <= CsLockReq;
          end
        end
        CsLockReq: begin
          if (cqe_ctx_req_ready_i) begin
            state_q <= CsLockWait;
          end
        end
        CsLockWait: begin
          if (ctx_cqe_rsp_valid_i && ctx_cqe_rsp_i.status == CtxRspOk) begin
            state_q <= CsServe;
          end else if (ctx_cqe_rsp_valid_i) begin
            state_q <= queue_entry.is_event ? CsOrphan : CsIdle;
          end
        end
        CsOrphan: begin
          if (orphan_push) begin
            state_q <= CsIdle;
          end
        end
        CsServe: begin
          if (!serve_more) begin
            state_q <= CsUnlockReq;
          end
        end
        CsUnlockReq: begin
          if (cqe_ctx_req_ready_i) begin
            state_q <= CsUnlockWait;
          end
        end
        CsUnlockWait: begin
          if (ctx_cqe_rsp_valid_i) begin
            state_q <= CsIdle;
          end
        end
        default: state_q <= CsIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqn_q <= '0;
    end else if (state_q == CsIdle) begin
      cqn_q <= queue_head.cqn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqc_q  <= '0;
      line_q <= '0;
    end else if (state_q == CsLockWait && ctx_cqe_rsp_valid_i) begin
      cqc_q  <= cqc_t'(ctx_cqe_rsp_i.rdata[CtxBankW-1:0]);
      line_q <= ctx_cqe_rsp_i.line;
    end else if (serve) begin
      cqc_q <= cqc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_q <= '0;
    end else if (state_q == CsLockWait) begin
      batch_q <= '0;
    end else if (serve) begin
      batch_q <= batch_q + 1'b1;
    end
  end

  // Context-cache requests
  always_comb begin
    cqe_ctx_req_o          = '0;
    cqe_ctx_req_o.kind     = CtxKindCq;
    cqe_ctx_req_o.num      = cqn_q;
    cqe_ctx_req_o.line     = line_q;
    cqe_ctx_req_o.wr_banks = 3'b001;
    cqe_ctx_req_o.wdata    = CtxLineW'(cqc_q);
    cqe_ctx_req_o.op       = (state_q == CsUnlockReq) ? CtxOpWriteUnlock : CtxOpLock;
  end

  assign cqe_ctx_req_valid_o = (state_q == CsLockReq) || (state_q == CsUnlockReq);

  always_comb begin
    cqe_cnt_inc_o = '0;
    cqe_cnt_inc_o[CntCqDiscards] = (serve && discard) || (lock_failed && !queue_entry.is_event);
    cqe_cnt_inc_o[CntEventDrops] = event_drop;
  end

  // ---------------------------------------------------------------------------
  // Error requests
  // ---------------------------------------------------------------------------
  qp_err_req_t err_req;

  assign err_req.qpn = queue_head.qpn;
  assign err_req.cause = ErrCqOverflow;
  assign err_req.msg_open = 1'b0;

  cps_fifo #(
      .Width($bits(qp_err_req_t)),
      .Depth(2)
  ) u_err_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(err_push),
      .push_ready_o(err_push_ready),
      .push_data_i (err_req),
      .pop_valid_o (cqe_dbc_err_valid_o),
      .pop_ready_i (cqe_dbc_err_ready_i),
      .pop_data_o  (cqe_dbc_err_o),
      .count_o     (err_count)
  );

  // ---------------------------------------------------------------------------
  // Host writes
  // ---------------------------------------------------------------------------
  logic [NumEqs-1:0][HostAddrW-1:4] eq_base;
  logic [NumEqs-1:0][HostAddrW-1:2] msi_addr;

  for (genvar q = 0; q < NumEqs; q++) begin : g_eq
    assign eq_base[q]  = dbc_cfg_i.eq_base[q][HostAddrW-1:4];
    assign msi_addr[q] = dbc_cfg_i.msi_addr[q][HostAddrW-1:2];
  end

  cps_cqe_wr u_wr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .eq_base_i               (eq_base),
      .eq_log_size_i           (dbc_cfg_i.eq_log_size),
      .eq_ci_i                 (dbc_cfg_i.eq_ci),
      .eq_enable_i             (dbc_cfg_i.eq_enable),
      .msi_enable_i            (dbc_cfg_i.msi_enable),
      .msi_addr_i              (msi_addr),
      .msi_data_i              (dbc_cfg_i.msi_data),
      .item_valid_i            (item_push),
      .item_ready_o            (item_ready),
      .item_i                  (item),
      .events_full_o           (events_full),
      .ctx_fail_valid_i        (ctx_cqe_err_valid_i),
      .ctx_fail_ready_o        (ctx_cqe_err_ready_o),
      .ctx_fail_i              (ctx_cqe_err_i),
      .cqe_dma_wr_req_valid_o  (cqe_dma_wr_req_valid_o),
      .cqe_dma_wr_req_ready_i  (cqe_dma_wr_req_ready_i),
      .cqe_dma_wr_req_o        (cqe_dma_wr_req_o),
      .cqe_dma_wr_beat_valid_o (cqe_dma_wr_beat_valid_o),
      .cqe_dma_wr_beat_ready_i (cqe_dma_wr_beat_ready_i),
      .cqe_dma_wr_beat_o       (cqe_dma_wr_beat_o),
      .dma_cqe_wr_done_i       (dma_cqe_wr_done_i),
      .dma_cqe_wr_done_error_i (dma_cqe_wr_done_error_i),
      .dma_cqe_wr_done_cookie_i(dma_cqe_wr_done_cookie_i),
      .msi_cookie_i            (dma_cqe_msi_cookie_i),
      .msi_o                   (cqe_dma_msi_o),
      .eq_err_o                (cqe_dbc_eq_err_o),
      .msi_err_o               (cqe_dbc_msi_err_o),
      .event_drop_o            (event_drop)
  );

endmodule
