// Checker for requester completion
module cps_rqc_chk
  import cps_pkg::*;
  import cps_rqc_pkg::*;
#(
    parameter int unsigned ActEntries = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [TimerBuckets-1:0][ActEntries-1:0] wheel_bucket,
    input logic [  ActEntries-1:0]                 wheel_due,
    input logic [  ActEntries-1:0]                 wheel_park,
    input logic [  ActEntries-1:0]                 wheel_held,

    input logic                                  rxp_rqc_desc_ready_o,
    input logic                                  rqc_rxp_free_valid_o,
    input logic            [Lanes-1:0]           ctx_req_valid,
    input logic            [Lanes-1:0]           ctx_req_ready,
    input ctx_req_t        [Lanes-1:0]           ctx_req,
    input logic            [Lanes-1:0]           ctx_rsp_valid,
    input logic            [Lanes-1:0]           lane_idle,
    input logic            [Lanes-1:0][QpnW-1:0] lane_qpn,
    input logic            [Lanes-1:0]           exec_grant,
    input logic                                  rqc_sch_retire_valid_o,
    input logic                                  rqc_sch_retire_ready_i,
    input sch_retire_req_t                       rqc_sch_retire_o,
    input logic                                  sch_rqc_rec_valid_i,
    input logic                                  sch_rqc_rec_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the last flag ends a walk
    input sch_retire_rec_t                       sch_rqc_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  sch_rqc_cpl_ready_o,
    input logic                                  rqc_cqe_req_valid_o,
    input logic                                  rqc_cqe_req_ready_i,
    input cqe_req_t                              rqc_cqe_req_o,
    input logic                                  rqc_dbc_err_valid_o,
    input logic                                  rqc_dbc_err_ready_i,
    input qp_err_req_t                           rqc_dbc_err_o,
    input logic                                  rqc_epoch_note_valid_o,
    input epoch_note_t                           rqc_epoch_note_o,
    input logic                                  rqc_rxp_rd_valid_o,
    input logic                                  rqc_mtt_req_valid_o,
    input logic                                  rqc_mtt_req_ready_i,
    input mtt_req_t                              rqc_mtt_req_o,
    input logic                                  rqc_dma_wr_req_valid_o,
    input logic                                  rqc_dma_wr_req_ready_i,
    input dma_wr_req_t                           rqc_dma_wr_req_o,
    input logic                                  rqc_dma_wr_beat_valid_o,
    input logic                                  rqc_dma_wr_beat_ready_i,
    input dma_wr_beat_t                          rqc_dma_wr_beat_o,
    input logic                                  place_wr_req_valid,
    input logic                                  place_wr_beat_valid,
    input logic                                  atomic_req_valid,
    input logic                                  atomic_beat_valid,
    input logic                                  place_free_valid,
    input logic                                  post_free_valid,
    input logic                                  dma_rqc_wr_done_i,
    input logic            [      5:0]           writes_open,
    input logic                                  cqe_push_valid,
    input logic            [Lanes-1:0][     3:0] cqe_reserve
);

  outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(rxp_rqc_desc_ready_o | rqc_rxp_free_valid_o |
      (|ctx_req_valid) | rqc_sch_retire_valid_o | sch_rqc_rec_ready_o | sch_rqc_cpl_ready_o |
      rqc_cqe_req_valid_o | rqc_dbc_err_valid_o | rqc_epoch_note_valid_o | rqc_rxp_rd_valid_o |
      rqc_mtt_req_valid_o | rqc_dma_wr_req_valid_o | rqc_dma_wr_beat_valid_o));

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Held offers
  retire_held :
  assert property (rqc_sch_retire_valid_o && !rqc_sch_retire_ready_i |=>
      rqc_sch_retire_valid_o && $stable(
      rqc_sch_retire_o
  ));
  cqe_held :
  assert property (rqc_cqe_req_valid_o && !rqc_cqe_req_ready_i |=> rqc_cqe_req_valid_o && $stable(
      rqc_cqe_req_o
  ));
  err_held :
  assert property (rqc_dbc_err_valid_o && !rqc_dbc_err_ready_i |=> rqc_dbc_err_valid_o && $stable(
      rqc_dbc_err_o
  ));

  mtt_req_held :
  assert property (rqc_mtt_req_valid_o && !rqc_mtt_req_ready_i |=> rqc_mtt_req_valid_o && $stable(
      rqc_mtt_req_o
  ));
  wr_req_held :
  assert property (rqc_dma_wr_req_valid_o && !rqc_dma_wr_req_ready_i |=>
      rqc_dma_wr_req_valid_o && $stable(
      rqc_dma_wr_req_o
  ));
  wr_beat_held :
  assert property (rqc_dma_wr_beat_valid_o && !rqc_dma_wr_beat_ready_i |=>
      rqc_dma_wr_beat_valid_o && $stable(
      rqc_dma_wr_beat_o
  ));

  // The placement and the atomic write never share the write port, and a
  // post's buffer free never meets a placement's
  one_writer :
  assert property (!((place_wr_req_valid | place_wr_beat_valid) &
                     (atomic_req_valid | atomic_beat_valid)));
  free_apart :
  assert property (place_free_valid && post_free_valid |=> post_free_valid);

  // Every write answer belongs to a write still open, and the count never wraps
  answer_expected :
  assert property (dma_rqc_wr_done_i |-> writes_open != '0);
  open_bounded :
  assert property (writes_open != '1);

  // Lock discipline of each lane's context client: one request at a time,
  // a lock only when free, a release only when held
  logic [Lanes-1:0] outstanding_q;
  logic [Lanes-1:0] held_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q[lane] <= 1'b0;
        held_q[lane]        <= 1'b0;
      end else begin
        if (ctx_req_valid[lane] && ctx_req_ready[lane]) begin
          outstanding_q[lane] <= 1'b1;
          held_q[lane]        <= (ctx_req[lane].op == CtxOpLock);
        end else if (ctx_rsp_valid[lane]) begin
          outstanding_q[lane] <= 1'b0;
        end
      end
    end

    ctx_held :
    assert property (ctx_req_valid[lane] && !ctx_req_ready[lane] |=> ctx_req_valid[lane] && $stable(
        ctx_req[lane]
    ));
    one_outstanding :
    assert property (outstanding_q[lane] |-> !ctx_req_valid[lane]);
    rsp_expected :
    assert property (ctx_rsp_valid[lane] |-> outstanding_q[lane]);
    ctx_ops :
    assert property (ctx_req_valid[lane] |-> ctx_req[lane].kind == CtxKindQp &&
        ctx_req[lane].op inside {CtxOpLock, CtxOpWriteUnlock, CtxOpUnlock});
    lock_only_when_free :
    assert property (ctx_req_valid[lane] && ctx_req[lane].op == CtxOpLock |-> !held_q[lane]);
    release_only_when_held :
    assert property (ctx_req_valid[lane] && ctx_req[lane].op != CtxOpLock |-> held_q[lane]);
    grant_under_lock :
    assert property (exec_grant[lane] |-> held_q[lane] && !outstanding_q[lane]);
  end

  // One QP is never in both lanes, and the shared stage serves one lane
  one_lane_per_qp :
  assert property (!lane_idle[0] && !lane_idle[1] |-> lane_qpn[0] != lane_qpn[1]);
  one_grant :
  assert property ($onehot0(exec_grant));

  // Retirement and CQEs only for the lane that holds the shared stage
  retire_granted :
  assert property (rqc_sch_retire_valid_o |-> |exec_grant);
  records_granted :
  assert property (sch_rqc_rec_ready_o |-> |exec_grant);
  error_after_release :
  assert property (rqc_dbc_err_valid_o && $rose(
      rqc_dbc_err_valid_o
  ) |-> !(|(held_q & ~lane_idle &
            {lane_qpn[1] == rqc_dbc_err_o.qpn, lane_qpn[0] == rqc_dbc_err_o.qpn})));

  // Retire request fields
  rewind_kinds :
  assert property (rqc_sch_retire_valid_o && rqc_sch_retire_o.rewind |->
      rqc_sch_retire_o.kind inside {AckKindRnr, AckKindTimeout} ||
      (rqc_sch_retire_o.kind == AckKindNak && rqc_sch_retire_o.code == NakPsnSeqError));
  park_only_rnr :
  assert property (rqc_sch_retire_valid_o && rqc_sch_retire_o.park |->
      rqc_sch_retire_o.kind == AckKindRnr && rqc_sch_retire_o.rewind);
  rnr_rewinds :
  assert property (rqc_sch_retire_valid_o && rqc_sch_retire_o.kind inside {AckKindRnr,
      AckKindTimeout} |-> rqc_sch_retire_o.rewind);
  seq_nak_rewinds :
  assert property (rqc_sch_retire_valid_o && rqc_sch_retire_o.kind == AckKindNak &&
      rqc_sch_retire_o.code == NakPsnSeqError |-> rqc_sch_retire_o.rewind);

  // A request that may fail an unanswered READ or atomic only fails
  exhausted_fails :
  assert property (rqc_sch_retire_valid_o && rqc_sch_retire_o.exhausted |->
      rqc_sch_retire_o.kind == AckKindNak && !rqc_sch_retire_o.rewind &&
      !rqc_sch_retire_o.peek && !rqc_sch_retire_o.answer);

  // A request that counts the WQEs before its PSN as sent is an error NAK's
  ahead_error_nak :
  assert property (rqc_sch_retire_valid_o && rqc_sch_retire_o.ahead |->
      rqc_sch_retire_o.kind == AckKindNak && rqc_sch_retire_o.code != NakPsnSeqError &&
      !rqc_sch_retire_o.rewind && !rqc_sch_retire_o.peek && !rqc_sch_retire_o.answer);

  // The epoch note comes with the first cycle of its rewind
  note_with_rewind :
  assert property (rqc_epoch_note_valid_o |-> rqc_sch_retire_valid_o &&
      rqc_sch_retire_o.rewind && rqc_sch_retire_o.qpn == rqc_epoch_note_o.qpn &&
      rqc_sch_retire_o.epoch == rqc_epoch_note_o.epoch);
  rewind_noted :
  assert property (rqc_sch_retire_valid_o && rqc_sch_retire_o.rewind && !$past(
      rqc_sch_retire_valid_o
  ) |-> rqc_epoch_note_valid_o);

  // Records arrive only for an accepted retire request
  logic walking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
    end else if (rqc_sch_retire_valid_o && rqc_sch_retire_ready_i) begin
      walking_q <= 1'b1;
    end else if (sch_rqc_rec_valid_i && sch_rqc_rec_ready_o && sch_rqc_rec_i.last) begin
      walking_q <= 1'b0;
    end
  end

  no_stray_take :
  assert property (sch_rqc_rec_ready_o |-> walking_q);

  // Each active entry sits in one bucket at most
  for (genvar entry = 0; entry < ActEntries; entry++) begin : g_entry
    logic [TimerBuckets-1:0] column;

    for (genvar bucket = 0; bucket < TimerBuckets; bucket++) begin : g_bucket
      assign column[bucket] = wheel_bucket[bucket][entry];
    end

    one_bucket :
    assert property ($onehot0(column));
    // A park check leaves the entry's bucket bit in place until its bucket comes up
    due_not_placed :
    assert property (wheel_due[entry] && !wheel_park[entry] |-> column == '0);
  end

  // A lane reserves room for every CQE of its event before it locks, so a
  // CQE never comes from a lane whose reservation is used up
  logic [Lanes-1:0] reserve_left;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_reserve
    assign reserve_left[lane] = (cqe_reserve[lane] != '0);
  end

  cqe_within_reserve :
  assert property (cqe_push_valid |-> |(exec_grant & reserve_left));

  // Coverage of the main events
  cover_rewind :
  cover property (rqc_sch_retire_valid_o && rqc_sch_retire_ready_i && rqc_sch_retire_o.rewind);
  cover_rnr_park :
  cover property (rqc_sch_retire_valid_o && rqc_sch_retire_ready_i && rqc_sch_retire_o.park);
  cover_timeout :
  cover property (rqc_sch_retire_valid_o && rqc_sch_retire_ready_i &&
      rqc_sch_retire_o.kind == AckKindTimeout);
  cover_qp_error :
  cover property (rqc_dbc_err_valid_o && rqc_dbc_err_ready_i);
  cover_read_placement :
  cover property (place_wr_req_valid && rqc_dma_wr_req_valid_o && rqc_dma_wr_req_ready_i);
  cover_atomic_write_back :
  cover property (atomic_req_valid && rqc_dma_wr_req_valid_o && rqc_dma_wr_req_ready_i);
  cover_held_event :
  cover property (wheel_held != '0);
  cover_ahead :
  cover property (rqc_sch_retire_valid_o && rqc_sch_retire_ready_i && rqc_sch_retire_o.ahead);
  cover_both_lanes_busy :
  cover property (lane_idle == '0);

endmodule

bind cps_rqc cps_rqc_chk #(
    .ActEntries(ActEntries)
) u_rqc_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .wheel_bucket           (u_wheel.bucket_q),
    .wheel_due              (u_wheel.due_q),
    .wheel_park             (u_wheel.park_q),
    .wheel_held             (u_wheel.held_q),
    .rxp_rqc_desc_ready_o   (rxp_rqc_desc_ready_o),
    .rqc_rxp_free_valid_o   (rqc_rxp_free_valid_o),
    .ctx_req_valid          (lane_ctx_req_valid),
    .ctx_req_ready          (lane_ctx_req_ready),
    .ctx_req                (lane_ctx_req),
    .ctx_rsp_valid          (lane_ctx_rsp_valid),
    .lane_idle              (lane_idle),
    .lane_qpn               (lane_qpn),
    .exec_grant             (lane_exec_grant),
    .rqc_sch_retire_valid_o (rqc_sch_retire_valid_o),
    .rqc_sch_retire_ready_i (rqc_sch_retire_ready_i),
    .rqc_sch_retire_o       (rqc_sch_retire_o),
    .sch_rqc_rec_valid_i    (sch_rqc_rec_valid_i),
    .sch_rqc_rec_ready_o    (sch_rqc_rec_ready_o),
    .sch_rqc_rec_i          (sch_rqc_rec_i),
    .sch_rqc_cpl_ready_o    (sch_rqc_cpl_ready_o),
    .rqc_cqe_req_valid_o    (rqc_cqe_req_valid_o),
    .rqc_cqe_req_ready_i    (rqc_cqe_req_ready_i),
    .rqc_cqe_req_o          (rqc_cqe_req_o),
    .rqc_dbc_err_valid_o    (rqc_dbc_err_valid_o),
    .rqc_dbc_err_ready_i    (rqc_dbc_err_ready_i),
    .rqc_dbc_err_o          (rqc_dbc_err_o),
    .rqc_epoch_note_valid_o (rqc_epoch_note_valid_o),
    .rqc_epoch_note_o       (rqc_epoch_note_o),
    .rqc_rxp_rd_valid_o     (rqc_rxp_rd_valid_o),
    .rqc_mtt_req_valid_o    (rqc_mtt_req_valid_o),
    .rqc_mtt_req_ready_i    (rqc_mtt_req_ready_i),
    .rqc_mtt_req_o          (rqc_mtt_req_o),
    .rqc_dma_wr_req_valid_o (rqc_dma_wr_req_valid_o),
    .rqc_dma_wr_req_ready_i (rqc_dma_wr_req_ready_i),
    .rqc_dma_wr_req_o       (rqc_dma_wr_req_o),
    .rqc_dma_wr_beat_valid_o(rqc_dma_wr_beat_valid_o),
    .rqc_dma_wr_beat_ready_i(rqc_dma_wr_beat_ready_i),
    .rqc_dma_wr_beat_o      (rqc_dma_wr_beat_o),
    .place_wr_req_valid     (place_wr_req_valid),
    .place_wr_beat_valid    (place_wr_beat_valid),
    .atomic_req_valid       (atomic_req_valid),
    .atomic_beat_valid      (atomic_beat_valid),
    .place_free_valid       (place_free_valid),
    .post_free_valid        (free_valid_q),
    .dma_rqc_wr_done_i      (dma_rqc_wr_done_i),
    .writes_open            (writes_open_q),
    .cqe_push_valid         (cqe_push_valid),
    .cqe_reserve            (reserve_q)
);
