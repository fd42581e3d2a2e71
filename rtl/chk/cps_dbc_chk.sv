// Checks of the doorbell unit's ports toward the context cache, DMA, translation and scheduler
module cps_dbc_chk
  import cps_pkg::*;
#(
    parameter int unsigned MAX_QPS  = 65536,
    parameter int unsigned RingCntW = $clog2(MAX_QPS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic     dbc_ctx_req_valid_o,
    input logic     dbc_ctx_req_ready_i,
    input ctx_req_t dbc_ctx_req_o,
    input logic     ctx_dbc_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // payload data is the testbench's to check
    input ctx_rsp_t ctx_dbc_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic         dbc_dma_rd_req_valid_o,
    input logic         dbc_dma_rd_req_ready_i,
    input dma_rd_req_t  dbc_dma_rd_req_o,
    input logic         dma_rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the client and last flag are checked
    input dma_rd_rsp_t  dma_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         dbc_dma_wr_req_valid_o,
    input logic         dbc_dma_wr_req_ready_i,
    input dma_wr_req_t  dbc_dma_wr_req_o,
    input logic         dbc_dma_wr_beat_valid_o,
    input logic         dbc_dma_wr_beat_ready_i,
    input dma_wr_beat_t dbc_dma_wr_beat_o,
    input logic         dma_dbc_wr_done_i,

    input logic         dbc_mtt_inv_req_valid_o,
    input logic         dbc_mtt_inv_req_ready_i,
    input mtt_inv_req_t dbc_mtt_inv_req_o,
    input logic         mtt_dbc_inv_rsp_valid_i,

    input logic        dbc_sch_note_valid_o,
    input logic        dbc_sch_note_ready_i,
    input sq_note_t    dbc_sch_note_o,
    input logic        sch_dbc_defer_ready_o,
    input logic        dbc_sch_defer_pending_o,
    input logic        dbc_epoch_note_valid_o,
    /* verilator lint_off UNUSEDSIGNAL */  // only the QPN is checked
    input epoch_note_t dbc_epoch_note_o,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic sch_dbc_err_ready_o,
    input logic rsp_dbc_err_ready_o,
    input logic rqc_dbc_err_ready_o,
    input logic cqe_dbc_err_ready_o,

    input logic      dbc_cqe_flush_valid_o,
    input logic      cqe_dbc_flush_ready_i,
    input qp_flush_t dbc_cqe_flush_o,

    input logic [RingCntW-1:0] ring_count,
    input logic                cmd_busy,
    input logic                flush_hand,
    input logic                flush_busy,
    input logic                lost_retry,
    input logic                lost_requeue,

    // Parked job register and owed range of the job intake
    input logic            park,
    input logic            park_valid,
    input logic            owed_valid,
    input logic [QpnW-1:0] owed_first,
    input logic [QpnW-1:0] owed_last
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Quiet in reset. The check samples rst_n on the clock on purpose.
  /* verilator lint_off SYNCASYNCNET */
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !dbc_ctx_req_valid_o && !dbc_dma_rd_req_valid_o &&
                   !dbc_dma_wr_req_valid_o && !dbc_dma_wr_beat_valid_o &&
                   !dbc_mtt_inv_req_valid_o && !dbc_sch_note_valid_o && !sch_dbc_defer_ready_o &&
                   !dbc_epoch_note_valid_o && !sch_dbc_err_ready_o && !rsp_dbc_err_ready_o &&
                   !rqc_dbc_err_ready_o && !cqe_dbc_err_ready_o && !dbc_cqe_flush_valid_o);
  /* verilator lint_on SYNCASYNCNET */

  // Requests held until taken
  flush_note_held :
  assert property (dbc_cqe_flush_valid_o && !cqe_dbc_flush_ready_i |=> dbc_cqe_flush_valid_o &&
                   $stable(
      dbc_cqe_flush_o
  ));

  // A failed receive WQE comes only with the QP-fatal event of a host bus error
  flush_failed_recv_fatal :
  assert property (dbc_cqe_flush_valid_o && dbc_cqe_flush_o.recv_failed |->
                   dbc_cqe_flush_o.fatal && dbc_cqe_flush_o.cause == ErrHostBus);

  // A flush note is handed over only into an empty register. A job that finds it taken owes
  // its flush instead, so no note is ever overwritten.
  flush_note_not_overwritten :
  assert property (flush_hand |-> !flush_busy);

  // The job of a lost ring write starts only with room in the ring, so it never releases its
  // QP to run again, which would raise its event twice
  lost_job_never_retries :
  assert property (!lost_retry);

  cover_lost_write_appended_again :
  cover property (lost_requeue);

  // A parked command is never overwritten, and error requests are taken while QPs owe ring
  // entries
  park_into_empty_register :
  assert property (park |-> !park_valid);

  owed_range_ordered :
  assert property (owed_valid |-> owed_first <= owed_last);

  cover_error_taken_while_entries_owed :
  cover property (owed_valid && (sch_dbc_err_ready_o || rsp_dbc_err_ready_o || rqc_dbc_err_ready_o ||
                                 cqe_dbc_err_ready_o));

  ctx_req_held :
  assert property (dbc_ctx_req_valid_o && !dbc_ctx_req_ready_i |=> dbc_ctx_req_valid_o && $stable(
      dbc_ctx_req_o
  ));

  dma_rd_held :
  assert property (dbc_dma_rd_req_valid_o && !dbc_dma_rd_req_ready_i |=>
                   dbc_dma_rd_req_valid_o && $stable(
      dbc_dma_rd_req_o
  ));

  dma_wr_held :
  assert property (dbc_dma_wr_req_valid_o && !dbc_dma_wr_req_ready_i |=>
                   dbc_dma_wr_req_valid_o && $stable(
      dbc_dma_wr_req_o
  ));

  dma_beat_held :
  assert property (dbc_dma_wr_beat_valid_o && !dbc_dma_wr_beat_ready_i |=>
                   dbc_dma_wr_beat_valid_o && $stable(
      dbc_dma_wr_beat_o
  ));

  inv_held :
  assert property (dbc_mtt_inv_req_valid_o && !dbc_mtt_inv_req_ready_i |=>
                   dbc_mtt_inv_req_valid_o && $stable(
      dbc_mtt_inv_req_o
  ));

  note_held :
  assert property (dbc_sch_note_valid_o && !dbc_sch_note_ready_i |=>
                   dbc_sch_note_valid_o && $stable(
      dbc_sch_note_o
  ));

  // Context port: one request in flight and the lock discipline
  logic                       ctx_open_q;
  logic                       held_q;
  ctx_kind_e                  held_kind_q;
  logic      [      QpnW-1:0] held_num_q;
  logic      [CtxLineIdW-1:0] held_line_q;
  ctx_op_e                    open_op_q;
  logic                       ctx_take;

  assign ctx_take = dbc_ctx_req_valid_o && dbc_ctx_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open_q <= 1'b0;
      open_op_q <= CtxOpLock;
      held_q <= 1'b0;
      held_kind_q <= CtxKindQp;
      held_num_q <= '0;
      held_line_q <= '0;
    end else begin
      if (ctx_take || ctx_dbc_rsp_valid_i) ctx_open_q <= ctx_take;
      if (ctx_take) open_op_q <= dbc_ctx_req_o.op;
      if (ctx_take && dbc_ctx_req_o.op == CtxOpLock) begin
        held_kind_q <= dbc_ctx_req_o.kind;
        held_num_q  <= dbc_ctx_req_o.num;
      end
      if (ctx_dbc_rsp_valid_i && open_op_q == CtxOpLock && ctx_dbc_rsp_i.status == CtxRspOk) begin
        held_q <= 1'b1;
        held_line_q <= ctx_dbc_rsp_i.line;
      end
      if (ctx_take && dbc_ctx_req_o.op inside {CtxOpWriteUnlock, CtxOpUnlock}) held_q <= 1'b0;
    end
  end

  ctx_one_in_flight :
  assert property (dbc_ctx_req_valid_o |-> !ctx_open_q);

  ctx_rsp_expected :
  assert property (ctx_dbc_rsp_valid_i |-> ctx_open_q);

  ctx_ops_of_this_port :
  assert property (dbc_ctx_req_valid_o |-> dbc_ctx_req_o.op inside
                   {CtxOpLock, CtxOpWriteUnlock, CtxOpUnlock, CtxOpCreate, CtxOpFlush});

  ctx_no_second_lock :
  assert property (dbc_ctx_req_valid_o && dbc_ctx_req_o.op inside {CtxOpLock, CtxOpCreate, CtxOpFlush}
                   |-> !held_q);

  ctx_release_of_held_line :
  assert property (dbc_ctx_req_valid_o && dbc_ctx_req_o.op inside {CtxOpWriteUnlock, CtxOpUnlock}
                   |-> held_q && dbc_ctx_req_o.kind == held_kind_q &&
                   dbc_ctx_req_o.num == held_num_q && dbc_ctx_req_o.line == held_line_q);

  ctx_write_selects_banks :
  assert property (dbc_ctx_req_valid_o && dbc_ctx_req_o.op == CtxOpWriteUnlock |->
                   dbc_ctx_req_o.wr_banks != '0);

  // Host reads: one in flight, beats only for it
  logic rd_open_q;
  logic rd_take;
  logic cmd_beat;

  assign rd_take  = dbc_dma_rd_req_valid_o && dbc_dma_rd_req_ready_i;
  assign cmd_beat = dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientCmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_q <= 1'b0;
    end else if (rd_take || (cmd_beat && dma_rd_rsp_i.last)) begin
      rd_open_q <= rd_take;
    end
  end

  rd_one_in_flight :
  assert property (dbc_dma_rd_req_valid_o |-> !rd_open_q);

  rd_beats_expected :
  assert property (cmd_beat |-> rd_open_q);

  rd_length :
  assert property (dbc_dma_rd_req_valid_o |-> dbc_dma_rd_req_o.len inside {4, 32, 128} &&
                   !dbc_dma_rd_req_o.land_odd);

  // Ring writes: a request, then exactly one beat; done never outruns them
  logic beat_owed_q;
  int unsigned writes_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_owed_q <= 1'b0;
      writes_open <= 0;
    end else begin
      if ((dbc_dma_wr_req_valid_o && dbc_dma_wr_req_ready_i) ||
          (dbc_dma_wr_beat_valid_o && dbc_dma_wr_beat_ready_i)) begin
        beat_owed_q <= dbc_dma_wr_req_valid_o && dbc_dma_wr_req_ready_i;
      end
      writes_open <= writes_open + (dbc_dma_wr_req_valid_o && dbc_dma_wr_req_ready_i) -
          dma_dbc_wr_done_i;
    end
  end

  wr_beat_after_req :
  assert property (dbc_dma_wr_beat_valid_o |-> beat_owed_q && dbc_dma_wr_beat_o.last);

  wr_no_req_while_beat_owed :
  assert property (dbc_dma_wr_req_valid_o |-> !beat_owed_q);

  wr_done_expected :
  assert property (dma_dbc_wr_done_i |-> writes_open > 0);

  wr_entry_size :
  assert property (dbc_dma_wr_req_valid_o |-> dbc_dma_wr_req_o.len == DmaRdLenW'(DeferStride) &&
                   dbc_dma_wr_req_o.src_off == '0);

  // Key invalidation: one in flight, and only for a command
  logic inv_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_open_q <= 1'b0;
    end else if ((dbc_mtt_inv_req_valid_o && dbc_mtt_inv_req_ready_i) || mtt_dbc_inv_rsp_valid_i) begin
      inv_open_q <= dbc_mtt_inv_req_valid_o && dbc_mtt_inv_req_ready_i;
    end
  end

  inv_one_in_flight :
  assert property (dbc_mtt_inv_req_valid_o |-> !inv_open_q && cmd_busy);

  inv_rsp_expected :
  assert property (mtt_dbc_inv_rsp_valid_i |-> inv_open_q);

  // Deferred ring occupancy
  ring_within_bounds :
  assert property (ring_count <= RingCntW'(MAX_QPS));

  ring_pending_flag :
  assert property (dbc_sch_defer_pending_o == (ring_count != '0));

  // Notes name a QP inside the table
  note_qpn_in_range :
  assert property (dbc_sch_note_valid_o |-> 32'(dbc_sch_note_o.qpn) < MAX_QPS);

  epoch_note_qpn_in_range :
  assert property (dbc_epoch_note_valid_o |-> 32'(dbc_epoch_note_o.qpn) < MAX_QPS);

  // Coverage of the main events
  cover_create :
  cover property (ctx_take && dbc_ctx_req_o.op == CtxOpCreate);
  cover_ctx_flush :
  cover property (ctx_take && dbc_ctx_req_o.op == CtxOpFlush);
  cover_key_invalidate :
  cover property (dbc_mtt_inv_req_valid_o && dbc_mtt_inv_req_ready_i);
  cover_flush_note :
  cover property (dbc_cqe_flush_valid_o && cqe_dbc_flush_ready_i);
  cover_flush_note_waits :
  cover property (dbc_cqe_flush_valid_o && !cqe_dbc_flush_ready_i);
  cover_epoch_note :
  cover property (dbc_epoch_note_valid_o);
  cover_ring_push :
  cover property (dbc_dma_wr_req_valid_o && dbc_dma_wr_req_ready_i);
  cover_ring_pop_read :
  cover property (rd_take && dbc_dma_rd_req_o.len == DmaRdLenW'(DeferStride));
  cover_ring_two_deep :
  cover property (ring_count > RingCntW'(1));

endmodule

bind cps_dbc cps_dbc_chk #(
    .MAX_QPS(MAX_QPS)
) u_dbc_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dbc_ctx_req_valid_o    (dbc_ctx_req_valid_o),
    .dbc_ctx_req_ready_i    (dbc_ctx_req_ready_i),
    .dbc_ctx_req_o          (dbc_ctx_req_o),
    .ctx_dbc_rsp_valid_i    (ctx_dbc_rsp_valid_i),
    .ctx_dbc_rsp_i          (ctx_dbc_rsp_i),
    .dbc_dma_rd_req_valid_o (dbc_dma_rd_req_valid_o),
    .dbc_dma_rd_req_ready_i (dbc_dma_rd_req_ready_i),
    .dbc_dma_rd_req_o       (dbc_dma_rd_req_o),
    .dma_rd_rsp_valid_i     (dma_rd_rsp_valid_i),
    .dma_rd_rsp_i           (dma_rd_rsp_i),
    .dbc_dma_wr_req_valid_o (dbc_dma_wr_req_valid_o),
    .dbc_dma_wr_req_ready_i (dbc_dma_wr_req_ready_i),
    .dbc_dma_wr_req_o       (dbc_dma_wr_req_o),
    .dbc_dma_wr_beat_valid_o(dbc_dma_wr_beat_valid_o),
    .dbc_dma_wr_beat_ready_i(dbc_dma_wr_beat_ready_i),
    .dbc_dma_wr_beat_o      (dbc_dma_wr_beat_o),
    .dma_dbc_wr_done_i      (dma_dbc_wr_done_i),
    .dbc_mtt_inv_req_valid_o(dbc_mtt_inv_req_valid_o),
    .dbc_mtt_inv_req_ready_i(dbc_mtt_inv_req_ready_i),
    .dbc_mtt_inv_req_o      (dbc_mtt_inv_req_o),
    .mtt_dbc_inv_rsp_valid_i(mtt_dbc_inv_rsp_valid_i),
    .dbc_sch_note_valid_o   (dbc_sch_note_valid_o),
    .dbc_sch_note_ready_i   (dbc_sch_note_ready_i),
    .dbc_sch_note_o         (dbc_sch_note_o),
    .sch_dbc_defer_ready_o  (sch_dbc_defer_ready_o),
    .dbc_sch_defer_pending_o(dbc_sch_defer_pending_o),
    .dbc_epoch_note_valid_o (dbc_epoch_note_valid_o),
    .dbc_epoch_note_o       (dbc_epoch_note_o),
    .sch_dbc_err_ready_o    (sch_dbc_err_ready_o),
    .rsp_dbc_err_ready_o    (rsp_dbc_err_ready_o),
    .rqc_dbc_err_ready_o    (rqc_dbc_err_ready_o),
    .cqe_dbc_err_ready_o    (cqe_dbc_err_ready_o),
    .dbc_cqe_flush_valid_o  (dbc_cqe_flush_valid_o),
    .cqe_dbc_flush_ready_i  (cqe_dbc_flush_ready_i),
    .dbc_cqe_flush_o        (dbc_cqe_flush_o),
    .ring_count             (ring_count),
    .cmd_busy               (u_regs.cmd_busy),
    .flush_hand             (u_seq.u_port.flush_hand_i),
    .flush_busy             (u_seq.u_port.flush_busy_o),
    .lost_retry             (u_seq.retry_q && u_seq.job_q == cps_dbc_pkg::JobRingLost),
    .lost_requeue           (u_seq.wr_issue_o && u_seq.job_q == cps_dbc_pkg::JobRingLost),
    .park                   (u_seq.park),
    .park_valid             (u_seq.park_valid),
    .owed_valid             (u_seq.owed_valid),
    .owed_first             (u_seq.u_take.owed_first_q),
    .owed_last              (u_seq.u_take.owed_last_q)
);
