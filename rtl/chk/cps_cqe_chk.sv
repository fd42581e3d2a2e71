// Checker for the completion unit
module cps_cqe_chk
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [3:0] in_valid,
    input logic [3:0] in_ready,

    input logic            ctx_req_valid,
    input logic            ctx_req_ready,
    input ctx_req_t        ctx_req,
    input logic            ctx_rsp_valid,
    input ctx_rsp_status_e ctx_rsp_status,

    input logic                          wr_req_valid,
    input logic                          wr_req_ready,
    input dma_wr_req_t                   wr_req,
    input logic                          wr_beat_valid,
    input logic                          wr_beat_ready,
    input dma_wr_beat_t                  wr_beat,
    input logic                          wr_done,
    input logic         [DmaCookieW-1:0] wr_done_cookie,

    input logic        err_valid,
    input logic        err_ready,
    input qp_err_req_t err,
    input logic        flush_valid,
    input logic        flush_ready,
    input qp_flush_t   flush,

    input logic drained_valid,
    input logic drained_ready,

    // Failed contexts, and the CQ stage waiting for its lock
    input logic ctx_err_valid,
    input logic ctx_err_ready,
    input logic lock_wait,

    // Event queue of the entry or MSI being written
    input logic [EqnW-1:0] entry_eqn,
    input logic [EqnW-1:0] msi_eqn,

    // Placement job counts
    input logic [RspSeqW-1:0] rsp_handed,
    input logic [RspSeqW-1:0] rsp_done,

    input logic     flush_req_valid,
    input logic     flush_req_ready,
    input cqe_req_t flush_req,

    // Failed CQE tags, and the sticky queue flags
    input logic [      31:0] tag_failed,
    input logic [NumEqs-1:0] eq_enable,
    input logic [NumEqs-1:0] eq_err,
    input logic [NumEqs-1:0] msi_err
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset reaches the checks through a wire, so the reset net itself is not
  // reported as sampled on the clock
  logic checks_off;
  assign checks_off = !rst_n;
  default disable iff (checks_off); ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) checks_off |-> in_ready == '0 &&
                   !ctx_req_valid && !wr_req_valid && !flush_ready);

  // Intake takes one client a cycle
  intake_one_at_a_time :
  assert property ($onehot0(in_ready & in_valid));

  // Context requests: one outstanding, and only lock or write-unlock of a CQ
  logic ctx_outstanding_q;
  logic lock_pending_q;
  logic holding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_outstanding_q <= 1'b0;
    end else if (ctx_req_valid && ctx_req_ready) begin
      ctx_outstanding_q <= 1'b1;
    end else if (ctx_rsp_valid) begin
      ctx_outstanding_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_pending_q <= 1'b0;
    end else if (ctx_req_valid && ctx_req_ready) begin
      lock_pending_q <= (ctx_req.op == CtxOpLock);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding_q <= 1'b0;
    end else if (ctx_rsp_valid && lock_pending_q) begin
      holding_q <= (ctx_rsp_status == CtxRspOk);
    end else if (ctx_req_valid && ctx_req_ready && ctx_req.op == CtxOpWriteUnlock) begin
      holding_q <= 1'b0;
    end
  end

  ctx_single_outstanding :
  assert property (ctx_req_valid && ctx_req_ready |-> !ctx_outstanding_q);

  ctx_response_has_request :
  assert property (ctx_rsp_valid |-> ctx_outstanding_q);

  ctx_request_stable :
  assert property (ctx_req_valid && !ctx_req_ready |=> ctx_req_valid && $stable(ctx_req));

  ctx_cq_only :
  assert property (ctx_req_valid |-> ctx_req.kind == CtxKindCq);

  ctx_lock_then_write :
  assert property (ctx_req_valid |-> (ctx_req.op == CtxOpLock && !holding_q) ||
                   (ctx_req.op == CtxOpWriteUnlock && holding_q && ctx_req.wr_banks == 3'b001));

  // Host writes, each one beat after its request and all fenced: a 32 B CQE,
  // a 16 B event entry or a 4 B MSI
  logic beat_due_q;
  logic is_cqe;
  logic is_entry;
  logic is_msi;

  assign is_cqe   = wr_req.fence && wr_req.len == 13'd32;
  assign is_entry = wr_req.fence && wr_req.len == 13'd16;
  assign is_msi   = wr_req.fence && wr_req.len == 13'd4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_due_q <= 1'b0;
    end else if (wr_req_valid && wr_req_ready) begin
      beat_due_q <= 1'b1;
    end else if (wr_beat_valid && wr_beat_ready) begin
      beat_due_q <= 1'b0;
    end
  end

  write_kind :
  assert property (wr_req_valid |-> (is_cqe || is_entry || is_msi) && wr_req.src_off == '0);

  write_aligned :
  assert property (wr_req_valid |-> (is_cqe && wr_req.addr[4:0] == '0) ||
                   (is_entry && wr_req.addr[3:0] == '0) || (is_msi && wr_req.addr[1:0] == '0));

  // CQE and entry writes still without their B response (the DMA drops an MSI
  // of a disabled queue with no done pulse), the CQE tags in flight, and
  // whether each queue had an entry written since its last MSI
  localparam int unsigned TagW = 5;

  logic [          6:0] outstanding_q;
  logic [(1<<TagW)-1:0] tag_busy_q;
  logic [   NumEqs-1:0] entry_since_msi_q;
  logic [          6:0] entries_open_q;
  logic                 done_tagged;
  logic                 done_entry;
  logic                 done_msi;

  assign done_tagged = wr_done && !wr_done_cookie[TagW];
  assign done_entry  = wr_done && wr_done_cookie[TagW] && !wr_done_cookie[EqnW];
  assign done_msi    = wr_done && wr_done_cookie[TagW] && wr_done_cookie[EqnW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 7'(wr_req_valid && wr_req_ready && !is_msi) -
          7'(wr_done && !done_msi);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      if (done_tagged) begin
        tag_busy_q[wr_done_cookie[TagW-1:0]] <= 1'b0;
      end
      if (wr_req_valid && wr_req_ready && is_cqe) begin
        tag_busy_q[wr_req.cookie[TagW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_open_q <= '0;
    end else begin
      entries_open_q <= entries_open_q + 7'(wr_req_valid && wr_req_ready && is_entry) -
          7'(done_entry);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_since_msi_q <= '0;
    end else if (wr_req_valid && wr_req_ready) begin
      if (is_entry) begin
        entry_since_msi_q[entry_eqn] <= 1'b1;
      end else if (is_msi) begin
        entry_since_msi_q[msi_eqn] <= 1'b0;
      end
    end
  end

  // A CQE's cookie is a tag that no other CQE in flight holds and whose failure
  // is not still waiting for its event. Entries and MSIs carry the untagged bit
  // and their queue, with the MSI bit above it.
  write_cookie :
  assert property (wr_req_valid |-> is_cqe ? (wr_req.cookie[DmaCookieW-1:TagW] == '0 &&
                                               !tag_busy_q[wr_req.cookie[TagW-1:0]] &&
                                               !tag_failed[wr_req.cookie[TagW-1:0]]) :
                   wr_req.cookie == (DmaCookieW'(1 << TagW) |
                                     DmaCookieW'({is_msi, is_msi ? msi_eqn : entry_eqn})));

  // A queue disabled in the cycle before keeps no failure flag
  err_flags_cleared :
  assert property (((eq_err | msi_err) & ~$past(eq_enable)) == '0);

  tagged_done_has_write :
  assert property (done_tagged |-> tag_busy_q[wr_done_cookie[TagW-1:0]]);

  done_has_write :
  assert property (wr_done && !done_msi |-> outstanding_q != '0);

  msi_after_entry :
  assert property (wr_req_valid && is_msi |-> entry_since_msi_q[msi_eqn]);

  msi_after_entry_response :
  assert property (wr_req_valid && is_msi |-> entries_open_q == '0);

  // The flush takes the finished count as at or past its mark while the top
  // bit of their difference is clear, which needs placement to trail by less
  // than half the count range
  logic [RspSeqW-1:0] rsp_lag;

  assign rsp_lag = rsp_handed - rsp_done;

  placement_lag :
  assert property (!rsp_lag[RspSeqW-1]);

  write_stable :
  assert property (wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(wr_req));

  beat_after_request :
  assert property (wr_beat_valid |-> beat_due_q && wr_beat.last);

  request_waits_for_beat :
  assert property (wr_req_valid |-> !beat_due_q);

  beat_stable :
  assert property (wr_beat_valid && !wr_beat_ready |=> wr_beat_valid && $stable(wr_beat));

  // Error requests
  error_stable :
  assert property (err_valid && !err_ready |=> err_valid && $stable(err));

  error_is_overflow :
  assert property (err_valid |-> err.cause == ErrCqOverflow && !err.msg_open);

  // Flush notes from the command unit
  flush_note_stable :
  assert property (flush_valid && !flush_ready |=> flush_valid && $stable(flush));

  // Flush stream: requests held until taken, and every one a flush error
  flush_req_stable :
  assert property (flush_req_valid && !flush_req_ready |=> flush_req_valid && $stable(flush_req));

  // The scheduler raises a drained event only with room for it
  drained_has_room :
  assert property (drained_valid |-> drained_ready);

  // Status 4 only for the receive WQE of a message cut by a failed placement write
  flush_req_status :
  assert property (flush_req_valid |-> flush_req.status == StWrFlushErr ||
                   (flush_req.status == StLocProtErr && flush_req.is_recv));

  // Coverage of the main events
  for (genvar client = 0; client < 4; client++) begin : g_cover
    cover_intake :
    cover property (in_valid[client] && in_ready[client]);
  end
  cover_intake_contention :
  cover property ($countones(in_valid) > 1);
  cover_flush_cqe :
  cover property (flush_req_valid && flush_req_ready);
  cover_flush_failed_recv :
  cover property (flush_req_valid && flush_req_ready && flush_req.status == StLocProtErr);
  cover_qp_error :
  cover property (err_valid && err_ready);
  cover_sq_drained :
  cover property (drained_valid && drained_ready);
  cover_ctx_error_during_lock :
  cover property (ctx_err_valid && ctx_err_ready && lock_wait);
  cover_two_failed_cqes :
  cover property ($countones(tag_failed) > 1);
  cover_eq_err :
  cover property (eq_err != '0);
  cover_msi_err :
  cover property (msi_err != '0);

endmodule

bind cps_cqe cps_cqe_chk u_cqe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready({
      rsp_cqe_srq_ready_o,
      flush_req_ready || flush_event_ready,
      rqc_cqe_req_ready_o,
      rsp_cqe_req_ready_o
    }),
    .ctx_req_valid(cqe_ctx_req_valid_o),
    .ctx_req_ready(cqe_ctx_req_ready_i),
    .ctx_req(cqe_ctx_req_o),
    .ctx_rsp_valid(ctx_cqe_rsp_valid_i),
    .ctx_rsp_status(ctx_cqe_rsp_i.status),
    .wr_req_valid(cqe_dma_wr_req_valid_o),
    .wr_req_ready(cqe_dma_wr_req_ready_i),
    .wr_req(cqe_dma_wr_req_o),
    .wr_beat_valid(cqe_dma_wr_beat_valid_o),
    .wr_beat_ready(cqe_dma_wr_beat_ready_i),
    .wr_beat(cqe_dma_wr_beat_o),
    .wr_done(dma_cqe_wr_done_i),
    .wr_done_cookie(dma_cqe_wr_done_cookie_i),
    .err_valid(cqe_dbc_err_valid_o),
    .err_ready(cqe_dbc_err_ready_i),
    .err(cqe_dbc_err_o),
    .flush_valid(dbc_cqe_flush_valid_i),
    .flush_ready(cqe_dbc_flush_ready_o),
    .flush(dbc_cqe_flush_i),
    .drained_valid(sch_cqe_drained_valid_i),
    .drained_ready(sch_cqe_drained_ready_o),
    .ctx_err_valid(ctx_cqe_err_valid_i),
    .ctx_err_ready(ctx_cqe_err_ready_o),
    .lock_wait(state_q == CsLockWait),
    .entry_eqn(u_wr.eq_sel),
    .msi_eqn(u_wr.msi_queue_q),
    .rsp_handed(rsp_cqe_handed_i),
    .rsp_done(rsp_cqe_done_i),
    .flush_req_valid(flush_req_valid),
    .flush_req_ready(flush_req_ready),
    .flush_req(flush_req),
    .tag_failed(u_wr.tag_failed_q),
    .eq_enable(dbc_cfg_i.eq_enable),
    .eq_err(cqe_dbc_eq_err_o),
    .msi_err(cqe_dbc_msi_err_o)
);
