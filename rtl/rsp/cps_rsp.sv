// Responder (SEND and RDMA WRITE requests of RC, UC and UD QPs).
// Descriptors queue in the prefetch stage while their receive WQEs are read
// and their key checks are asked for, then pass one at a time through the
// lock stage, which checks the PSN,
// updates the QP context under its lock and hands placement, completion and
// ACK work to stages that run outside the lock. The context port is shared
// by the lock stage and the prefetch peeks. Peeks are only let through while
// the lock stage holds no line, because a peek that misses may need the very
// way we hold locked.
module cps_rsp
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter int unsigned InFlight = 32,
    parameter int unsigned RESP_RESOURCES = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Request descriptors
    input  logic                              rxp_rsp_desc_valid_i,
    output logic                              rxp_rsp_desc_ready_o,
    input  rx_desc_t                          rxp_rsp_desc_i,
    // Receive buffer
    output logic                              rsp_rxp_rd_valid_o,
    input  logic                              rsp_rxp_rd_ready_i,
    output rxbuf_rd_req_t                     rsp_rxp_rd_o,
    input  logic            [      DataW-1:0] rxp_rsp_rd_data_i,
    output logic                              rsp_rxp_free_valid_o,
    output logic            [  RxPktIdxW-1:0] rsp_rxp_free_pkt_o,
    // Context cache, client 2
    output logic                              rsp_ctx_req_valid_o,
    input  logic                              rsp_ctx_req_ready_i,
    output ctx_req_t                          rsp_ctx_req_o,
    input  logic                              ctx_rsp_rsp_valid_i,
    input  ctx_rsp_t                          ctx_rsp_rsp_i,
    // Context cache, SRQ lock client
    output logic                              rsp_ctx_srq_req_valid_o,
    input  logic                              rsp_ctx_srq_req_ready_i,
    output ctx_req_t                          rsp_ctx_srq_req_o,
    input  logic                              ctx_rsp_srq_rsp_valid_i,
    input  ctx_rsp_t                          ctx_rsp_srq_rsp_i,
    // Address handle cache
    output logic                              rsp_ctx_ah_req_valid_o,
    input  logic                              rsp_ctx_ah_req_ready_i,
    output ah_req_t                           rsp_ctx_ah_req_o,
    input  logic                              ctx_rsp_ah_rsp_valid_i,
    input  ah_rsp_t                           ctx_rsp_ah_rsp_i,
    // Receive WQE reads
    output logic                              rsp_dma_rd_req_valid_o,
    input  logic                              rsp_dma_rd_req_ready_i,
    output dma_rd_req_t                       rsp_dma_rd_req_o,
    input  logic                              dma_rd_rsp_valid_i,
    input  dma_rd_rsp_t                       dma_rd_rsp_i,
    // Placement writes
    output logic                              rsp_dma_wr_req_valid_o,
    input  logic                              rsp_dma_wr_req_ready_i,
    output dma_wr_req_t                       rsp_dma_wr_req_o,
    output logic                              rsp_dma_wr_beat_valid_o,
    input  logic                              rsp_dma_wr_beat_ready_i,
    output dma_wr_beat_t                      rsp_dma_wr_beat_o,
    input  logic                              dma_rsp_wr_done_i,
    input  logic                              dma_rsp_wr_done_error_i,
    input  logic            [ DmaCookieW-1:0] dma_rsp_wr_done_cookie_i,
    // Key checks
    output logic                              rsp_mtt_req_valid_o,
    input  logic                              rsp_mtt_req_ready_i,
    output mtt_req_t                          rsp_mtt_req_o,
    input  logic                              mtt_rsp_rsp_valid_i,
    output logic                              mtt_rsp_rsp_ready_o,
    input  mtt_rsp_t                          mtt_rsp_rsp_i,
    output logic                              rsp_mtt_used_o,
    output logic            [            1:0] rsp_mtt_drop_o,
    output logic                              rsp_mtt_keep_o,
    output logic                              rsp_mtt_active_o,
    output logic                              rsp_mtt_settle_o,
    input  logic                              mtt_rsp_inv_accept_i,
    input  logic            [    KeyIdxW-1:0] mtt_rsp_inv_idx_i,
    output logic                              rsp_mtt_inv_req_valid_o,
    input  logic                              rsp_mtt_inv_req_ready_i,
    output mtt_inv_req_t                      rsp_mtt_inv_req_o,
    input  logic                              mtt_rsp_inv_rsp_valid_i,
    input  mtt_inv_rsp_t                      mtt_rsp_inv_rsp_i,
    // Transmit ACK queue
    output logic                              rsp_txb_ack_valid_o,
    output tx_job_t                           rsp_txb_ack_job_o,
    // Read and atomic responder
    output logic                              rsp_rdr_req_valid_o,
    input  logic                              rsp_rdr_req_ready_i,
    output rsp_rdr_req_t                      rsp_rdr_req_o,
    output logic            [       QpnW-1:0] rsp_rdr_busy_qpn_o,
    input  logic                              rdr_rsp_busy_i,
    input  logic                              rdr_rsp_retire_valid_i,
    input  logic                              rdr_rsp_atomic_done_valid_i,
    input  logic            [       QpnW-1:0] rdr_rsp_atomic_done_qpn_i,
    /* verilator lint_off UNUSEDSIGNAL */  // PSN not needed, notes come in order
    input  rdr_rsp_retire_t                   rdr_rsp_retire_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Completions
    output logic                              rsp_cqe_req_valid_o,
    input  logic                              rsp_cqe_req_ready_i,
    output cqe_req_t                          rsp_cqe_req_o,
    // Placement progress, for the completion unit's receive flush
    output logic            [    RspSeqW-1:0] rsp_cqe_handed_o,
    output logic            [    RspSeqW-1:0] rsp_cqe_done_o,
    output logic            [            2:0] rsp_cqe_queued_o,
    // Failed placement of every receive CQE number, read by the DMA
    output logic            [    CqeNums-1:0] rsp_dma_cqe_failed_o,
    // SRQ limit events
    output logic                              rsp_cqe_srq_valid_o,
    input  logic                              rsp_cqe_srq_ready_i,
    output logic            [      SrqnW-1:0] rsp_cqe_srq_o,
    // Error requests
    output logic                              rsp_dbc_err_valid_o,
    input  logic                              rsp_dbc_err_ready_i,
    output qp_err_req_t                       rsp_dbc_err_o,
    // Counters
    output logic            [NumCounters-1:0] rsp_cnt_inc_o,
    // QPs given a new epoch, and SRQs destroyed. Any new epoch clears the
    // QP's cache entries, so the epoch itself is not needed.
    input  logic                              dbc_epoch_note_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // QPN only
    input  epoch_note_t                       dbc_epoch_note_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              rqc_epoch_note_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // QPN only
    input  epoch_note_t                       rqc_epoch_note_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              dbc_rsp_srq_gone_valid_i,
    input  logic            [      SrqnW-1:0] dbc_rsp_srq_gone_i
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned InvSlots = 2;
  localparam int unsigned CqeDepth = 2;

  logic inv_room;
  logic cqe_room;
  logic side_hit;
  logic side_taken;
  logic ordered;
  logic inv_push_valid;
  mtt_inv_req_t inv_push;
  logic [QpnW-1:0] inv_check_qpn;
  logic [KeyW-1:0] inv_check_key;
  logic inv_check_hit;
  logic inv_taken;

  /* verilator lint_off UNUSEDSIGNAL */  // The queue count is left to the checker
  logic unused_count;
  logic [JobCountW-1:0] ack_count;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_count = ^ack_count;

  // Prefetch and lock stage
  logic                              head_valid;
  rsp_desc_t                         head_desc;
  logic                              head_wqe_valid;
  rwqe_key_t                         head_wqe_key;
  rwqe_t                             head_wqe;
  logic       [$clog2(InFlight)-1:0] head_slot;
  logic                              head_pop;
  logic                              head_pop_soon;
  logic                              head_walked;
  logic                              head_srq_done;
  logic                              peek_valid;
  logic                              peek_ready;
  logic       [            QpnW-1:0] peek_num;
  logic                              peek_rsp_valid;
  logic                              srq_note_valid;
  logic                              srq_limit_valid;
  logic       [     NumCounters-1:0] ctl_cnt_inc;
  logic       [           SrqnW-1:0] srq_note_num;
  srqc_t                             srq_note_ctx;
  logic                              wqe_req_valid;
  rwqe_key_t                         wqe_req_key;
  ring_loc_t                         wqe_req_loc;
  logic                              wqe_rsp_valid;
  rwqe_t                             wqe_rsp_data;
  logic                              ctl_req_valid;
  logic                              ctl_req_ready;
  ctx_req_t                          ctl_req;
  logic                              ctl_rsp_valid;
  ctx_rsp_t                          ctl_rsp;
  logic                              ctl_idle;
  logic                              early_valid;
  logic                              early_ready;
  mtt_req_t                          early_req;
  logic       [$clog2(InFlight)-1:0] early_slot;
  logic       [            QpnW-1:0] early_qpn;
  logic       [            QpnW-1:0] inv_accept_qpn;

  // Later stages
  logic                              place_push_valid;
  logic                              place_push_ready;
  place_job_t                        place_push;
  logic                              place_pop_valid;
  logic                              place_pop_ready;
  logic                              ack_push_valid;
  logic                              ack_push_ready;
  ack_job_t                          ack_ctl_job;
  ack_job_t                          ack_push;
  logic       [       PlaceSeqW-1:0] place_pushed;
  logic       [         RspSeqW-1:0] place_finished;
  logic       [       PlaceSeqW-1:0] place_mark;
  logic                              place_clear;
  place_job_t                        place_head;
  logic                              ack_pop_valid;
  logic                              ack_pop_ready;
  logic       [$bits(ack_job_t)-1:0] ack_pop_bits;

  // Receive WQE cache entries of a QP die with its epoch, and those of an
  // SRQ with the SRQ. The command unit sends an epoch note or an SRQ destroy
  // in a cycle, never both, so it needs one clear port and requester
  // completion the other.
  logic       [                 1:0] rwqe_clear_valid;
  rq_id_t     [                 1:0] rwqe_clear_ring;

  always_comb begin
    rwqe_clear_valid = {rqc_epoch_note_valid_i, dbc_epoch_note_valid_i || dbc_rsp_srq_gone_valid_i};
    rwqe_clear_ring = '0;
    rwqe_clear_ring[1].num = rqc_epoch_note_i.qpn;
    if (dbc_rsp_srq_gone_valid_i) begin
      rwqe_clear_ring[0].srq = 1'b1;
      rwqe_clear_ring[0].num = QpnW'(dbc_rsp_srq_gone_i);
    end else begin
      rwqe_clear_ring[0].num = dbc_epoch_note_i.qpn;
    end
  end

  cps_rsp_prefetch #(
      .InFlight(InFlight)
  ) u_prefetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .desc_valid_i          (rxp_rsp_desc_valid_i),
      .desc_ready_o          (rxp_rsp_desc_ready_o),
      .desc_i                (rxp_rsp_desc_i),
      .head_valid_o          (head_valid),
      .head_desc_o           (head_desc),
      .head_wqe_valid_o      (head_wqe_valid),
      .head_wqe_key_o        (head_wqe_key),
      .head_wqe_o            (head_wqe),
      .head_slot_o           (head_slot),
      .head_walked_o         (head_walked),
      .head_pop_i            (head_pop),
      .head_pop_soon_i       (head_pop_soon),
      .head_srq_done_i       (head_srq_done),
      .peek_valid_o          (peek_valid),
      .peek_ready_i          (peek_ready),
      .peek_num_o            (peek_num),
      .peek_rsp_valid_i      (peek_rsp_valid),
      .peek_rsp_i            (ctx_rsp_rsp_i),
      .clear_valid_i         (rwqe_clear_valid),
      .clear_ring_i          (rwqe_clear_ring),
      .srq_note_valid_i      (srq_note_valid),
      .srq_note_num_i        (srq_note_num),
      .srq_note_ctx_i        (srq_note_ctx),
      .wqe_req_valid_i       (wqe_req_valid),
      .wqe_req_key_i         (wqe_req_key),
      .wqe_req_loc_i         (wqe_req_loc),
      .wqe_rsp_valid_o       (wqe_rsp_valid),
      .wqe_rsp_data_o        (wqe_rsp_data),
      .rsp_dma_rd_req_valid_o(rsp_dma_rd_req_valid_o),
      .rsp_dma_rd_req_ready_i(rsp_dma_rd_req_ready_i),
      .rsp_dma_rd_req_o      (rsp_dma_rd_req_o),
      .dma_rd_rsp_valid_i    (dma_rd_rsp_valid_i),
      .dma_rd_rsp_i          (dma_rd_rsp_i),
      .early_valid_o         (early_valid),
      .early_ready_i         (early_ready),
      .early_req_o           (early_req),
      .early_slot_o          (early_slot),
      .early_qpn_o           (early_qpn)
  );

  // ---------------------------------------------------------------------------
  // Retire notes. Only those that give back a resource or carry an error
  // need the lock stage. Every note comes from a window entry that this
  // stage handed off, and notes go ahead of packets there, so the queue
  // does not fill.
  // ---------------------------------------------------------------------------
  logic retire_keep;
  logic retire_room;
  logic retire_valid;
  logic retire_pop;
  retire_note_t retire_push;
  logic [$bits(retire_note_t)-1:0] retire_bits;

  assign retire_keep = rdr_rsp_retire_valid_i && (!rdr_rsp_retire_i.duplicate ||
      (rdr_rsp_retire_i.error && rdr_rsp_retire_i.nak_code != '0));
  assign retire_push.qpn = rdr_rsp_retire_i.qpn;
  assign retire_push.duplicate = rdr_rsp_retire_i.duplicate;
  assign retire_push.error = rdr_rsp_retire_i.error && rdr_rsp_retire_i.nak_code != '0;
  assign retire_push.nak_code = rdr_rsp_retire_i.nak_code;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(retire_note_t)),
      .Depth(ReadWindowEntries)
  ) u_retire (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(retire_keep),
      .push_ready_o(retire_room),
      .push_data_i (retire_push),
      .pop_valid_o (retire_valid),
      .pop_ready_i (retire_pop),
      .pop_data_o  (retire_bits),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Atomics open per hold bucket, and the placement queue that holds SENDs and
  // WRITEs behind them
  logic atomic_lock_open;
  logic [HoldIdxW-1:0] atomic_lock_idx;
  logic [HoldCountW-1:0] atomic_lock_target;
  logic atomic_new;
  logic place_done;

  cps_rsp_hold #(
      .Depth(JobDepth)
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .open_valid_i (atomic_new),
      .open_qpn_i   (ack_ctl_job.qpn),
      .done_valid_i (rdr_rsp_atomic_done_valid_i),
      .done_qpn_i   (rdr_rsp_atomic_done_qpn_i),
      .lock_qpn_i   (head_desc.qpn),
      .lock_open_o  (atomic_lock_open),
      .lock_idx_o   (atomic_lock_idx),
      .lock_target_o(atomic_lock_target),
      .push_valid_i (place_push_valid),
      .push_ready_o (place_push_ready),
      .push_job_i   (place_push),
      .pop_valid_o  (place_pop_valid),
      .pop_ready_i  (place_pop_ready),
      .pop_job_o    (place_head),
      .issued_i     (rsp_mtt_used_o),
      .finished_i   (place_done),
      .ack_qpn_i    (rsp_rdr_busy_qpn_o),
      .ack_mark_i   (place_mark),
      .ack_clear_o  (place_clear),
      .pushed_o     (place_pushed),
      .finished_o   (place_finished)
  );

  cps_rsp_ctl #(
      .RESP_RESOURCES(RESP_RESOURCES),
      .SlotW         ($clog2(InFlight))
  ) u_ctl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .retire_valid_i      (retire_valid),
      .retire_i            (retire_note_t'(retire_bits)),
      .retire_pop_o        (retire_pop),
      .atomic_room_i       (1'b1),
      .atomic_open_i       (atomic_lock_open),
      .atomic_idx_i        (atomic_lock_idx),
      .atomic_target_i     (atomic_lock_target),
      .atomic_new_o        (atomic_new),
      .head_valid_i        (head_valid),
      .head_desc_i         (head_desc),
      .head_wqe_valid_i    (head_wqe_valid),
      .head_wqe_key_i      (head_wqe_key),
      .head_wqe_i          (head_wqe),
      .head_slot_i         (head_slot),
      .head_walked_i       (head_walked),
      .head_pop_o          (head_pop),
      .head_pop_soon_o     (head_pop_soon),
      .head_srq_done_o     (head_srq_done),
      .ctl_ctx_req_valid_o (ctl_req_valid),
      .ctl_ctx_req_ready_i (ctl_req_ready),
      .ctl_ctx_req_o       (ctl_req),
      .ctl_ctx_rsp_valid_i (ctl_rsp_valid),
      .ctl_ctx_rsp_i       (ctl_rsp),
      .ctl_idle_o          (ctl_idle),
      .srq_note_valid_o    (srq_note_valid),
      .srq_note_num_o      (srq_note_num),
      .srq_note_ctx_o      (srq_note_ctx),
      .srq_limit_valid_o   (srq_limit_valid),
      .wqe_req_valid_o     (wqe_req_valid),
      .wqe_req_key_o       (wqe_req_key),
      .wqe_req_loc_o       (wqe_req_loc),
      .wqe_rsp_valid_i     (wqe_rsp_valid),
      .wqe_rsp_data_i      (wqe_rsp_data),
      .early_valid_i       (early_valid),
      .early_ready_o       (early_ready),
      .early_req_i         (early_req),
      .early_slot_i        (early_slot),
      .early_qpn_i         (early_qpn),
      .inv_accept_valid_i  (rsp_mtt_inv_req_valid_o && rsp_mtt_inv_req_ready_i),
      .inv_accept_key_i    (rsp_mtt_inv_req_o.key),
      .inv_accept_qpn_i    (inv_accept_qpn),
      .rsp_mtt_req_valid_o (rsp_mtt_req_valid_o),
      .rsp_mtt_req_ready_i (rsp_mtt_req_ready_i),
      .rsp_mtt_req_o       (rsp_mtt_req_o),
      .mtt_rsp_rsp_valid_i (mtt_rsp_rsp_valid_i),
      .mtt_rsp_rsp_ready_o (mtt_rsp_rsp_ready_o),
      .mtt_rsp_rsp_i       (mtt_rsp_rsp_i),
      .rsp_mtt_drop_o      (rsp_mtt_drop_o),
      .rsp_mtt_keep_o      (rsp_mtt_keep_o),
      .rsp_mtt_active_o    (rsp_mtt_active_o),
      .rsp_mtt_settle_o    (rsp_mtt_settle_o),
      .mtt_rsp_inv_accept_i(mtt_rsp_inv_accept_i),
      .mtt_rsp_inv_idx_i   (mtt_rsp_inv_idx_i),
      .inv_room_i          (inv_room),
      .cqe_room_i          (cqe_room),
      .side_hit_i          (side_hit),
      .inv_push_valid_o    (inv_push_valid),
      .inv_push_o          (inv_push),
      .inv_check_qpn_o     (inv_check_qpn),
      .inv_check_key_o     (inv_check_key),
      .inv_check_hit_i     (inv_check_hit),
      .place_room_i        (place_push_ready),
      .place_job_valid_o   (place_push_valid),
      .place_job_o         (place_push),
      .ack_room_i          (ack_push_ready),
      .ack_job_valid_o     (ack_push_valid),
      .ack_job_o           (ack_ctl_job),
      .cnt_inc_o           (ctl_cnt_inc)
  );

  // Invalidations waiting for the translation unit
  cps_rsp_inv #(
      .Slots(InvSlots)
  ) u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid_i(inv_push_valid),
      .push_req_i(inv_push),
      .push_qpn_i(head_desc.qpn),
      .side_push_i            (place_push_valid && place_push_ready && place_push.cqe_valid &&
                               (place_push.inv_wait || place_push.cqe_side)),
      .side_push_qpn_i(place_push.cqe.qpn),
      .side_taken_i(side_taken),
      .inv_taken_i(inv_taken),
      .note_valid_i(dbc_epoch_note_valid_i),
      .ordered_o(ordered),
      .inv_room_o(inv_room),
      .cqe_room_o(cqe_room),
      .side_hit_o(side_hit),
      .check_qpn_i(inv_check_qpn),
      .check_key_i(inv_check_key),
      .check_hit_o(inv_check_hit),
      .rsp_mtt_inv_req_valid_o(rsp_mtt_inv_req_valid_o),
      .rsp_mtt_inv_req_ready_i(rsp_mtt_inv_req_ready_i),
      .rsp_mtt_inv_req_o(rsp_mtt_inv_req_o),
      .rsp_mtt_inv_qpn_o(inv_accept_qpn)
  );

  // SRQ limit events wait here for the completion unit. The lock stage never
  // waits for them, because the completion unit may wait on the command unit,
  // which may wait on this QP's lock, so an event that finds the queue full is
  // dropped and counted.
  logic srq_room;
  logic srq_drop_q;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width(SrqnW),
      .Depth(2)
  ) u_srq_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(srq_limit_valid),
      .push_ready_o(srq_room),
      .push_data_i (srq_note_num),
      .pop_valid_o (rsp_cqe_srq_valid_o),
      .pop_ready_i (rsp_cqe_srq_ready_i),
      .pop_data_o  (rsp_cqe_srq_o),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srq_drop_q <= 1'b0;
    end else begin
      srq_drop_q <= srq_limit_valid & ~srq_room;
    end
  end

  always_comb begin
    rsp_cnt_inc_o = ctl_cnt_inc;
    rsp_cnt_inc_o[CntEventDrops] = ctl_cnt_inc[CntEventDrops] | srq_drop_q;
  end

  // ---------------------------------------------------------------------------
  // Context ports: one request outstanding on each, owner recorded for the
  // response. The SRQ lock goes through its own client because the QP line is
  // still held then, and a client of the context cache holds one line at most.
  // ---------------------------------------------------------------------------
  logic ctl_srq;
  logic ctl_main_valid;
  logic pending_q;
  logic pending_peek_q;
  logic hold_q;
  logic hold_peek_q;
  logic prefer_peek_q;
  logic peek_asks;
  logic grant_peek;
  logic grant_any;
  logic ctx_fire;
  ctx_req_t peek_req;

  assign peek_asks = peek_valid && ctl_idle;
  assign ctl_srq = ctl_req.kind == CtxKindSrq;
  assign ctl_main_valid = ctl_req_valid && !ctl_srq;

  always_comb begin
    grant_any  = 1'b0;
    grant_peek = 1'b0;
    if (!pending_q) begin
      if (hold_q) begin
        grant_any  = 1'b1;
        grant_peek = hold_peek_q;
      end else if (peek_asks && (prefer_peek_q || !ctl_main_valid)) begin
        grant_any  = 1'b1;
        grant_peek = 1'b1;
      end else if (ctl_main_valid) begin
        grant_any = 1'b1;
      end
    end
  end

  always_comb begin
    peek_req      = '0;
    peek_req.op   = CtxOpPeek;
    peek_req.kind = CtxKindQp;
    peek_req.num  = peek_num;
  end

  assign rsp_ctx_req_valid_o = grant_any;
  assign rsp_ctx_req_o = grant_peek ? peek_req : ctl_req;
  assign ctx_fire = grant_any && rsp_ctx_req_ready_i;
  assign rsp_ctx_srq_req_valid_o = ctl_req_valid && ctl_srq;
  assign rsp_ctx_srq_req_o = ctl_req;
  assign ctl_req_ready = (ctx_fire && !grant_peek) ||
                         (rsp_ctx_srq_req_valid_o && rsp_ctx_srq_req_ready_i);
  assign peek_ready = ctx_fire && grant_peek;
  assign ctl_rsp_valid = (ctx_rsp_rsp_valid_i && !pending_peek_q) || ctx_rsp_srq_rsp_valid_i;
  assign ctl_rsp = ctx_rsp_srq_rsp_valid_i ? ctx_rsp_srq_rsp_i : ctx_rsp_rsp_i;
  assign peek_rsp_valid = ctx_rsp_rsp_valid_i && pending_peek_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= 1'b0;
      pending_peek_q <= 1'b0;
      hold_q         <= 1'b0;
      hold_peek_q    <= 1'b0;
      prefer_peek_q  <= 1'b0;
    end else begin
      hold_q      <= grant_any && !rsp_ctx_req_ready_i;
      hold_peek_q <= grant_peek;
      if (ctx_fire) begin
        pending_q      <= 1'b1;
        pending_peek_q <= grant_peek;
        prefer_peek_q  <= !grant_peek;
      end else if (ctx_rsp_rsp_valid_i) begin
        pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Placement. Jobs are numbered as they are pushed, so that a READ or atomic
  // can wait for the earlier ones of its bucket, and a receive flush for every
  // earlier one.
  // ---------------------------------------------------------------------------
  always_comb begin
    ack_push = ack_ctl_job;
    ack_push.place_mark = place_pushed;
  end

  assign rsp_cqe_handed_o = place_pushed[RspSeqW-1:0];
  assign rsp_cqe_done_o   = place_finished;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_rsp_place #(
      .CqeDepth(CqeDepth),
      .InvSlots(InvSlots)
  ) u_place (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_valid_i             (place_pop_valid),
      .job_ready_o             (place_pop_ready),
      .job_i                   (place_head),
      .rsp_rxp_rd_valid_o      (rsp_rxp_rd_valid_o),
      .rsp_rxp_rd_ready_i      (rsp_rxp_rd_ready_i),
      .rsp_rxp_rd_o            (rsp_rxp_rd_o),
      .rxp_rsp_rd_data_i       (rxp_rsp_rd_data_i),
      .rsp_rxp_free_valid_o    (rsp_rxp_free_valid_o),
      .rsp_rxp_free_pkt_o      (rsp_rxp_free_pkt_o),
      .rsp_dma_wr_req_valid_o  (rsp_dma_wr_req_valid_o),
      .rsp_dma_wr_req_ready_i  (rsp_dma_wr_req_ready_i),
      .rsp_dma_wr_req_o        (rsp_dma_wr_req_o),
      .rsp_dma_wr_beat_valid_o (rsp_dma_wr_beat_valid_o),
      .rsp_dma_wr_beat_ready_i (rsp_dma_wr_beat_ready_i),
      .rsp_dma_wr_beat_o       (rsp_dma_wr_beat_o),
      .dma_rsp_wr_done_i       (dma_rsp_wr_done_i),
      .dma_rsp_wr_done_error_i (dma_rsp_wr_done_error_i),
      .dma_rsp_wr_done_cookie_i(dma_rsp_wr_done_cookie_i),
      .note_valid_i            (dbc_epoch_note_valid_i),
      .note_qpn_i              (dbc_epoch_note_i.qpn),
      .cqe_valid_o             (rsp_cqe_req_valid_o),
      .cqe_ready_i             (rsp_cqe_req_ready_i),
      .cqe_o                   (rsp_cqe_req_o),
      .err_valid_o             (rsp_dbc_err_valid_o),
      .err_ready_i             (rsp_dbc_err_ready_i),
      .err_o                   (rsp_dbc_err_o),
      .job_done_o              (place_done),
      .cqe_count_o             (rsp_cqe_queued_o),
      .side_taken_o            (side_taken),
      .ordered_i               (ordered),
      .rsp_cqe_failed_o        (rsp_dma_cqe_failed_o),
      .fail_pending_o          (),
      .rsp_mtt_used_o          (rsp_mtt_used_o),
      .mtt_rsp_inv_rsp_valid_i (mtt_rsp_inv_rsp_valid_i),
      .mtt_rsp_inv_rsp_i       (mtt_rsp_inv_rsp_i),
      .inv_taken_o             (inv_taken)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // ACKs
  // ---------------------------------------------------------------------------
  cps_fifo #(
      .Width($bits(ack_job_t)),
      .Depth(JobDepth)
  ) u_ack_jobs (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(ack_push_valid),
      .push_ready_o(ack_push_ready),
      .push_data_i (ack_push),
      .pop_valid_o (ack_pop_valid),
      .pop_ready_i (ack_pop_ready),
      .pop_data_o  (ack_pop_bits),
      .count_o     (ack_count)
  );

  cps_rsp_ack u_ack (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_valid_i           (ack_pop_valid),
      .job_ready_o           (ack_pop_ready),
      .job_i                 (ack_job_t'(ack_pop_bits)),
      .rsp_ctx_ah_req_valid_o(rsp_ctx_ah_req_valid_o),
      .rsp_ctx_ah_req_ready_i(rsp_ctx_ah_req_ready_i),
      .rsp_ctx_ah_req_o      (rsp_ctx_ah_req_o),
      .ctx_rsp_ah_rsp_valid_i(ctx_rsp_ah_rsp_valid_i),
      .ctx_rsp_ah_rsp_i      (ctx_rsp_ah_rsp_i),
      .place_mark_o          (place_mark),
      .place_clear_i         (place_clear),
      .rsp_txb_ack_valid_o   (rsp_txb_ack_valid_o),
      .rsp_txb_ack_job_o     (rsp_txb_ack_job_o),
      .rsp_rdr_busy_qpn_o    (rsp_rdr_busy_qpn_o),
      .rdr_rsp_busy_i        (rdr_rsp_busy_i),
      .rsp_rdr_req_valid_o   (rsp_rdr_req_valid_o),
      .rsp_rdr_req_ready_i   (rsp_rdr_req_ready_i),
      .rsp_rdr_req_o         (rsp_rdr_req_o)
  );

endmodule
