// Active table of the send scheduler.
// Each active entry keeps its QP's send state, counters and a linked list of
// WQE store entries in SQ order: head is the oldest unretired WQE, send_ptr
// the first unsent one and tail the last fetched one. The other scheduler
// blocks send events here and read the entries through index ports, so every
// per-entry flop has exactly one writer. A rewind moves send_ptr back to the
// head, which the retire walker has left holding the rewound PSN.
module cps_sch_table
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries = 64,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic             defer_pending_i,
    input logic             wake_room_i,
    input logic [TimeW-1:0] tick_i,

    // Admission and exit
    input  logic                            adm_alloc_valid_i,
    input  logic           [   EntIdxW-1:0] adm_alloc_idx_i,
    input  logic           [      QpnW-1:0] adm_alloc_qpn_i,
    input  logic                            adm_load_valid_i,
    input  logic           [   EntIdxW-1:0] adm_load_idx_i,
    input  sch_adm_load_t                   adm_load_i,
    input  logic                            adm_exit_valid_i,
    input  logic           [   EntIdxW-1:0] adm_exit_idx_i,
    input  logic                            adm_free_valid_i,
    input  logic           [   EntIdxW-1:0] adm_free_idx_i,
    output logic                            free_any_o,
    output logic           [   EntIdxW-1:0] free_idx_o,
    output logic           [ActEntries-1:0] exit_want_o,
    input  logic           [   EntIdxW-1:0] exit_idx_i,
    output sch_exit_info_t                  exit_info_o,

    // Doorbell notes
    input  logic [    QpnW-1:0] note_qpn_i,
    output logic                note_hit_o,
    output logic [ EntIdxW-1:0] note_hit_idx_o,
    output logic                note_hit_exit_o,
    input  logic                note_upd_valid_i,
    input  logic [ EntIdxW-1:0] note_upd_idx_i,
    input  logic [RingIdxW-1:0] note_upd_sq_pi_i,
    input  logic                note_upd_drain_i,

    // Epoch changes
    input logic        dbc_epoch_note_valid_i,
    input epoch_note_t dbc_epoch_note_i,
    input logic        rqc_epoch_note_valid_i,
    input epoch_note_t rqc_epoch_note_i,

    // Segmenter
    output logic           [ActEntries-1:0] pick_ready_o,
    input  logic                            pick_valid_i,
    input  logic           [   EntIdxW-1:0] pick_idx_i,
    input  logic           [   EntIdxW-1:0] info_idx_i,
    output sch_pick_info_t                  info_o,
    input  logic                            seg_upd_valid_i,
    input  sch_seg_upd_t                    seg_upd_i,

    // Issue stage
    input  logic            [EntIdxW-1:0] view_idx_i,
    output logic            [ EpochW-1:0] view_epoch_o,
    output logic                          view_drop_o,
    output logic            [   PsnW-1:0] view_head_first_o,
    output logic                          retire_note_valid_o,
    output sq_retire_note_t               retire_note_o,
    input  logic                          job_done_valid_i,
    output logic                          job_done_ready_o,
    input  sch_job_done_t                 job_done_i,
    input  logic          [ActEntries-1:0] flight_i,

    // Fetch
    output logic [ActEntries-1:0] fetch_want_o,
    input  logic [   EntIdxW-1:0] fetch_view_idx_i,
    output logic [ HostAddrW-1:7] fetch_sq_base_o,
    output logic [           4:0] fetch_sq_log_size_o,
    output logic [  RingIdxW-1:0] fetch_idx_o,
    output logic [  RingIdxW-1:0] fetch_sq_pi_o,
    output logic                  store_alloc_any_o,
    input  logic                  fetch_start_valid_i,
    input  logic [   EntIdxW-1:0] fetch_start_idx_i,
    input  logic                  fetch_alloc_valid_i,
    input  logic [   EntIdxW-1:0] fetch_alloc_idx_i,
    input  logic                  fetch_alloc_first_i,
    input  logic                  fetch_issue_valid_i,
    input  logic [   EntIdxW-1:0] fetch_issue_idx_i,
    input  logic                  fetch_issue_two_i,
    input  logic [   EntIdxW-1:0] land_view_idx_i,
    output logic [ StoreIdxW-1:0] land_first_o,
    output logic [ StoreIdxW-1:0] land_second_o,
    input  logic                  land_valid_i,
    input  logic [   EntIdxW-1:0] land_idx_i,
    input  logic [ StoreIdxW-1:0] land_store_idx_i,
    input  logic                  land_final_i,
    input  logic                  land_ticket_held_i,
    input  logic [PayTicketW-1:0] land_ticket_i,

    // Retire walker
    output logic        [ActEntries-1:0] drain_want_o,
    output logic        [ActEntries-1:0] err_want_o,
    input  logic        [   EntIdxW-1:0] walk_idx_i,
    output logic                         walk_valid_o,
    output logic        [      QpnW-1:0] walk_qpn_o,
    output logic                         walk_active_o,
    output logic        [  WqeListW-1:0] walk_list_len_o,
    output logic        [ StoreIdxW-1:0] walk_head_o,
    output logic        [  RingIdxW-1:0] walk_retire_idx_o,
    output logic                         walk_head_sent_o,
    output logic                         walk_head_landed_o,
    output logic                         walk_head_started_o,
    output logic                         walk_head_rdat_o,
    output logic                         walk_head_cut_o,
    output logic                         walk_head_err_o,
    output logic        [      PsnW-1:0] walk_head_last_psn_o,
    output logic                         walk_next_sent_o,
    output logic                         walk_next_rdat_o,
    output logic                         walk_next_cut_o,
    output logic                         walk_next_err_o,
    output logic        [      PsnW-1:0] walk_next_last_psn_o,
    output cqe_status_e                  walk_err_status_o,
    input  logic                         walk_una_valid_i,
    input  logic        [      PsnW-1:0] walk_una_i,
    input  logic                         walk_halt_valid_i,
    input  logic                         walk_halt_ahead_i,
    input  logic                         walk_free_valid_i,
    output logic                         walk_free_ready_o,
    input  logic                         walk_free_retired_i,
    input  logic                         walk_free_err_i,
    input  logic                         walk_free_unsent_i,
    input  logic                         walk_free_sized_i,
    input  logic        [      PsnW-1:0] walk_free_last_psn_i,
    input  logic                         ahead_end_valid_i,
    input  logic        [   EntIdxW-1:0] ahead_end_idx_i,
    input  logic                         ahead_end_gap_i,
    output logic        [      PsnW-1:0] walk_head_first_o,
    output mtu_code_t                    walk_mtu_o,
    output logic                         walk_quiet_o,
    input  logic                         rewind_valid_i,
    input  sch_rewind_t                  rewind_i,

    // Early wake of an entry held in place by a timer park
    input logic               wake_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // Upper index bits unused in a smaller table
    input logic [ActIdxW-1:0] wake_idx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Inline tickets released by the table
    output logic                  tk_free_valid_o,
    output logic [PayTicketW-1:0] tk_free_ticket_o,

    // Live PSN for requester completion; the index field is sized for the
    // largest table
    /* verilator lint_off UNUSEDSIGNAL */  // Upper index bits unused in a smaller table
    input  logic [ActIdxW-1:0] psn_idx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [   PsnW-1:0] next_psn_o,
    output logic               retx_o,
    output logic [   PsnW-1:0] retx_end_o,
    output logic               resume_o,

    // Park requests to the timer wheel
    output logic               park_valid_o,
    output logic [ActIdxW-1:0] park_idx_o,

    // Entries that hold an error NAK and have fetched their WQEs
    output logic               nak_valid_o,
    output logic [ActIdxW-1:0] nak_idx_o,
    output logic [   QpnW-1:0] nak_qpn_o
);

  localparam int unsigned StoreCountW = $clog2(WqeStoreEntries + 1);

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  logic           [ActEntries-1:0][     QpnW-1:0] qpn_q;
  sch_qp_static_t [ActEntries-1:0]                fixed_q;
  logic           [ActEntries-1:0][   EpochW-1:0] epoch_q;
  logic           [ActEntries-1:0]                epoch_moved_q;
  logic           [ActEntries-1:0][ RingIdxW-1:0] sq_pi_q;
  logic           [ActEntries-1:0][ RingIdxW-1:0] fetch_idx_q;
  logic           [ActEntries-1:0][ RingIdxW-1:0] retire_idx_q;
  logic           [ActEntries-1:0][ RingIdxW-1:0] send_idx_q;
  logic           [ActEntries-1:0][  MsgLenW-2:0] send_offset_q;
  logic           [ActEntries-1:0][     PsnW-1:0] next_psn_q;
  logic           [ActEntries-1:0][     PsnW-1:0] una_psn_q;
  logic           [ActEntries-1:0][ RingIdxW-1:0] drain_idx_q;

  // The walker's una_psn reaches the table a cycle late. It comes from two
  // list lookups and the PSN compares, and only the PSN window reads it.
  logic                 walk_una_valid_q;
  logic [  EntIdxW-1:0] walk_una_idx_q;
  logic [     PsnW-1:0] walk_una_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_una_valid_q <= 1'b0;
    end else begin
      walk_una_valid_q <= walk_una_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    walk_una_idx_q <= walk_idx_i;
    walk_una_q     <= walk_una_i;
  end

  // Residency flags
  logic           [ActEntries-1:0]                valid;
  logic           [ActEntries-1:0]                admitted;
  logic           [ActEntries-1:0]                exiting;
  logic           [ActEntries-1:0]                requeue;
  logic           [ActEntries-1:0]                drain;
  logic           [ActEntries-1:0]                mid_wqe;
  logic           [ActEntries-1:0]                busy;
  logic           [ActEntries-1:0]                cool;
  logic           [ActEntries-1:0]                err_wait;
  logic           [ActEntries-1:0]                err_merge;
  logic           [ActEntries-1:0][StoreIdxW-1:0] err_idx;
  cqe_status_e    [ActEntries-1:0]                err_status;
  logic           [ActEntries-1:0]                rewind_wait;
  logic           [ActEntries-1:0]                park;
  logic           [ActEntries-1:0]                rnr_wait;
  logic           [   EntIdxW-1:0]                park_idx;
  logic           [   EntIdxW-1:0]                nak_idx;
  logic           [ActEntries-1:0]                retx_active;
  logic           [ActEntries-1:0][ WqeListW-1:0] retx_started;

  // ---------------------------------------------------------------------------
  // Event decode
  // ---------------------------------------------------------------------------
  logic           [   EntIdxW-1:0]                seg_idx;
  logic           [   EntIdxW-1:0]                done_idx;
  logic                                           seg_packet;
  logic                                           seg_consume;

  // Head frees: the issue stage (UC and UD sends) wins over the walker
  logic                                           free_head_valid;
  logic           [   EntIdxW-1:0]                free_head_idx;
  logic                                           free_retired;
  logic                                           free_err;
  logic                                           done_free;
  logic           [      PsnW-1:0]                retire_psn;
  logic           [      PsnW-1:0]                head_free_last_psn;

  assign seg_idx           = seg_upd_i.idx[EntIdxW-1:0];
  assign done_idx          = job_done_i.idx[EntIdxW-1:0];
  assign seg_packet        = seg_upd_valid_i & (seg_upd_i.action == SegPacket);
  assign seg_consume       = seg_packet & seg_upd_i.last;

  assign job_done_ready_o  = 1'b1;
  assign done_free         = job_done_valid_i & job_done_i.free_head & ~job_done_i.error;
  assign walk_free_ready_o = ~done_free;
  assign free_head_valid   = done_free | walk_free_valid_i;
  assign free_head_idx     = done_free ? done_idx : walk_idx_i;
  assign free_retired      = ~done_free & walk_free_retired_i;
  assign free_err          = ~done_free & walk_free_err_i;

  // WQE lists
  logic                                  rewind_valid;
  logic [    EntIdxW-1:0]                rewind_idx;
  logic [StoreCountW-1:0]                free_count;
  logic [       PsnW-1:0]                free_last_psn;
  logic [  StoreIdxW-1:0]                info_ptr;
  logic [  StoreIdxW-1:0]                walk_head;
  logic [  StoreIdxW-1:0]                walk_next;
  logic [ ActEntries-1:0][ WqeListW-1:0] list_len;
  logic [ ActEntries-1:0][ WqeListW-1:0] unsent;
  logic [ ActEntries-1:0][ WqeListW-1:0] landed;
  logic [ ActEntries-1:0][ WqeListW-1:0] started_unretired;
  logic [ ActEntries-1:0][ WqeListW-1:0] rd_out;
  logic [ ActEntries-1:0][          4:0] started_total;
  logic [ ActEntries-1:0]                fetch_busy;
  logic [ ActEntries-1:0][          3:0] jobs;
  logic [ ActEntries-1:0][StoreIdxW-1:0] head;
  logic [ ActEntries-1:0][StoreIdxW-1:0] send_ptr;

  assign rewind_valid = rewind_valid_i;
  assign rewind_idx   = walk_idx_i;

  cps_sch_list #(
      .ActEntries(ActEntries)
  ) u_list (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_valid_i       (adm_alloc_valid_i),
      .alloc_idx_i         (adm_alloc_idx_i),
      .load_valid_i        (adm_load_valid_i),
      .load_idx_i          (adm_load_idx_i),
      .load_resumed_i      (adm_load_i.send_offset != '0),
      .seg_valid_i         (seg_packet),
      .seg_idx_i           (seg_idx),
      .seg_first_i         (seg_upd_i.first),
      .seg_last_i          (seg_upd_i.last),
      .seg_counted_i       (seg_upd_i.counted),
      .seg_rd_atomic_i     (seg_upd_i.rd_atomic),
      .seg_last_psn_i      (seg_upd_i.last_psn),
      .seg_ticket_taken_i  (seg_upd_i.ticket_taken),
      .done_valid_i        (job_done_valid_i),
      .done_idx_i          (done_idx),
      .fetch_start_valid_i (fetch_start_valid_i),
      .fetch_start_idx_i   (fetch_start_idx_i),
      .fetch_alloc_valid_i (fetch_alloc_valid_i),
      .fetch_alloc_idx_i   (fetch_alloc_idx_i),
      .fetch_alloc_first_i (fetch_alloc_first_i),
      .alloc_any_o         (store_alloc_any_o),
      .free_count_o        (free_count),
      .land_valid_i        (land_valid_i),
      .land_idx_i          (land_idx_i),
      .land_store_idx_i    (land_store_idx_i),
      .land_final_i        (land_final_i),
      .land_ticket_held_i  (land_ticket_held_i),
      .land_ticket_i       (land_ticket_i),
      .land_view_idx_i     (land_view_idx_i),
      .land_first_o        (land_first_o),
      .land_second_o       (land_second_o),
      .free_valid_i        (free_head_valid),
      .free_idx_i          (free_head_idx),
      .free_last_psn_o     (free_last_psn),
      .tk_free_valid_o     (tk_free_valid_o),
      .tk_free_ticket_o    (tk_free_ticket_o),
      .retire_valid_i      (walk_free_valid_i & free_retired),
      .free_unsent_i       (~done_free & walk_free_unsent_i),
      .rewind_valid_i      (rewind_valid),
      .rewind_resumed_i    (rewind_i.send_offset != '0),
      .list_len_o          (list_len),
      .unsent_o            (unsent),
      .landed_o            (landed),
      .started_unretired_o (started_unretired),
      .rd_out_o            (rd_out),
      .started_total_o     (started_total),
      .fetch_busy_o        (fetch_busy),
      .jobs_o              (jobs),
      .head_o              (head),
      .send_ptr_o          (send_ptr),
      .info_idx_i          (info_idx_i),
      .info_ptr_o          (info_ptr),
      .info_tk_held_o      (info_o.ticket_held),
      .info_ticket_o       (info_o.ticket),
      .walk_idx_i          (walk_idx_i),
      .walk_head_o         (walk_head),
      .walk_next_o         (walk_next),
      .walk_head_rdat_o    (walk_head_rdat_o),
      .walk_head_cut_o     (walk_head_cut_o),
      .walk_head_last_psn_o(walk_head_last_psn_o),
      .walk_next_rdat_o    (walk_next_rdat_o),
      .walk_next_cut_o     (walk_next_cut_o),
      .walk_next_last_psn_o(walk_next_last_psn_o)
  );

  // Epoch note lookups
  logic [ActEntries-1:0] dbc_epoch_hit;
  logic [ActEntries-1:0] rqc_epoch_hit;
  logic [ActEntries-1:0] note_hit_vec;

  always_comb begin
    for (int e = 0; e < ActEntries; e++) begin
      dbc_epoch_hit[e] = dbc_epoch_note_valid_i & valid[e] & (qpn_q[e] == dbc_epoch_note_i.qpn);
      rqc_epoch_hit[e] = rqc_epoch_note_valid_i & valid[e] & (qpn_q[e] == rqc_epoch_note_i.qpn);
      note_hit_vec[e]  = valid[e] & (qpn_q[e] == note_qpn_i);
    end
  end

  always_comb begin
    note_hit_o      = |note_hit_vec;
    note_hit_idx_o  = '0;
    note_hit_exit_o = 1'b0;
    for (int e = ActEntries - 1; e >= 0; e--) begin
      if (note_hit_vec[e]) begin
        note_hit_idx_o  = EntIdxW'(e);
        note_hit_exit_o = exiting[e];
      end
    end
  end

  // The segmenter reads an entry's epoch the cycle after its pick, so a pick
  // made in the cycle of an epoch note would be cut with the new epoch from
  // the old send position. The flag marks such a packet for the issue stage
  // to drop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_moved_q <= '0;
    end else begin
      epoch_moved_q <= dbc_epoch_hit | rqc_epoch_hit;
    end
  end

  // Doorbell notes reach an entry's producer index a cycle late, which keeps
  // the QPN lookup behind them off the per-entry enables. An entry with a
  // note pending is not idle, so it cannot leave on the old index.
  logic                note_upd_q;
  logic [ EntIdxW-1:0] note_upd_idx_q;
  logic [RingIdxW-1:0] note_upd_sq_pi_q;
  logic                note_upd_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_upd_q <= 1'b0;
    end else begin
      note_upd_q <= note_upd_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (note_upd_valid_i) begin
      note_upd_idx_q   <= note_upd_idx_i;
      note_upd_sq_pi_q <= note_upd_sq_pi_i;
      note_upd_drain_q <= note_upd_drain_i;
    end
  end

  cps_sch_residency #(
      .ActEntries(ActEntries)
  ) u_residency (
      .clk                (clk),
      .rst_n              (rst_n),
      .defer_pending_i    (defer_pending_i),
      .wake_room_i        (wake_room_i),
      .adm_alloc_valid_i  (adm_alloc_valid_i),
      .adm_alloc_idx_i    (adm_alloc_idx_i),
      .adm_load_valid_i   (adm_load_valid_i),
      .adm_load_idx_i     (adm_load_idx_i),
      .adm_load_drain_i   (adm_load_i.drain),
      .adm_load_woken_i   (adm_load_i.woken),
      .adm_load_held_i    (adm_load_i.held),
      .adm_exit_valid_i   (adm_exit_valid_i),
      .adm_exit_idx_i     (adm_exit_idx_i),
      .adm_free_valid_i   (adm_free_valid_i),
      .adm_free_idx_i     (adm_free_idx_i),
      .free_any_o         (free_any_o),
      .free_idx_o         (free_idx_o),
      .valid_o            (valid),
      .admitted_o         (admitted),
      .exiting_o          (exiting),
      .requeue_o          (requeue),
      .note_upd_valid_i   (note_upd_q),
      .note_upd_idx_i     (note_upd_idx_q),
      .note_upd_drain_i   (note_upd_drain_q),
      .drain_o            (drain),
      .dbc_epoch_hit_i    (dbc_epoch_hit),
      .pick_valid_i       (pick_valid_i),
      .pick_idx_i         (pick_idx_i),
      .seg_upd_valid_i    (seg_upd_valid_i),
      .seg_upd_i          (seg_upd_i),
      .job_done_valid_i   (job_done_valid_i),
      .job_done_i         (job_done_i),
      .walk_idx_i         (walk_idx_i),
      .walk_halt_valid_i  (walk_halt_valid_i),
      .ahead_end_valid_i  (ahead_end_valid_i),
      .ahead_end_idx_i    (ahead_end_idx_i),
      .ahead_end_gap_i    (ahead_end_gap_i),
      .rewind_valid_i     (rewind_valid),
      .retired_valid_i    (free_head_valid & (free_retired | free_err | done_free)),
      .retired_idx_i      (free_head_idx),
      .fixed_i            (fixed_q),
      .sq_pi_i            (sq_pi_q),
      .fetch_idx_i        (fetch_idx_q),
      .retire_idx_i       (retire_idx_q),
      .send_idx_i         (send_idx_q),
      .drain_idx_i        (drain_idx_q),
      .send_offset_i      (send_offset_q),
      .next_psn_i         (next_psn_q),
      .una_psn_i          (una_psn_q),
      .free_count_i       (free_count),
      .list_len_i         (list_len),
      .unsent_i           (unsent),
      .landed_i           (landed),
      .started_unretired_i(started_unretired),
      .rd_out_i           (rd_out),
      .started_total_i    (started_total),
      .fetch_busy_i       (fetch_busy),
      .jobs_i             (jobs),
      .head_i             (head),
      .send_ptr_i         (send_ptr),
      .rewind_wait_i      (rewind_wait),
      .park_i             (park),
      .flight_i           (flight_i),
      .rnr_wait_i         (rnr_wait),
      .mid_wqe_o          (mid_wqe),
      .busy_o             (busy),
      .cool_o             (cool),
      .err_wait_o         (err_wait),
      .err_merge_o        (err_merge),
      .err_idx_o          (err_idx),
      .err_status_o       (err_status),
      .pick_ready_o       (pick_ready_o),
      .fetch_want_o       (fetch_want_o),
      .exit_want_o        (exit_want_o),
      .drain_want_o       (drain_want_o),
      .err_want_o         (err_want_o),
      .park_valid_o       (park_valid_o),
      .park_idx_o         (park_idx),
      .nak_valid_o        (nak_valid_o),
      .nak_idx_o          (nak_idx)
  );

  assign park_idx_o = ActIdxW'(park_idx);
  assign nak_idx_o  = ActIdxW'(nak_idx);
  // A held entry sends nothing, so requester completion learns its QPN here
  assign nak_qpn_o  = qpn_q[nak_idx];

  // SQD boundary of a note that comes during a retransmission: the send index
  // reached before the rewind, so that every WQE started then is finished
  logic [ActEntries-1:0] in_progress_vec;
  logic [  RingIdxW-1:0] note_started_idx;
  logic [  RingIdxW-1:0] note_next_idx;
  logic [  RingIdxW-1:0] note_gap;
  logic                  note_retx_later;

  assign note_started_idx = retire_idx_q[note_upd_idx_q] + RingIdxW'(retx_started[note_upd_idx_q]);
  assign note_next_idx = send_idx_q[note_upd_idx_q] + RingIdxW'(in_progress_vec[note_upd_idx_q]);
  assign note_gap = note_started_idx - note_next_idx;
  assign note_retx_later = retx_active[note_upd_idx_q] & (note_gap != '0) & ~note_gap[RingIdxW-1];

  // ---------------------------------------------------------------------------
  // Per-entry update
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < ActEntries; e++) begin : g_entry
    logic alloc_here;
    logic load_here;
    logic note_here;
    logic in_progress;
    logic [RingIdxW-1:0] drain_next;
    logic seg_here;
    logic fissue_here;
    logic walk_here;
    logic head_free_here;
    logic consume_here;
    logic rewind_here;

    assign alloc_here = adm_alloc_valid_i & (adm_alloc_idx_i == EntIdxW'(e));
    assign load_here = adm_load_valid_i & (adm_load_idx_i == EntIdxW'(e));
    assign note_here = note_upd_q & (note_upd_idx_q == EntIdxW'(e));
    // An entry is not picked in the cycle of its note, so the boundary needs
    // no pick term, and the pick arbiter stays off the path into drain_idx_q
    assign in_progress = mid_wqe[e] | busy[e];
    assign in_progress_vec[e] = in_progress;
    assign drain_next = send_idx_q[e] + RingIdxW'(in_progress);
    assign seg_here = seg_upd_valid_i & (seg_idx == EntIdxW'(e));
    assign fissue_here = fetch_issue_valid_i & (fetch_issue_idx_i == EntIdxW'(e));
    assign walk_here = (walk_idx_i == EntIdxW'(e));
    assign head_free_here = free_head_valid & (free_head_idx == EntIdxW'(e));
    assign consume_here = seg_consume & (seg_idx == EntIdxW'(e));
    assign rewind_here = rewind_valid & (rewind_idx == EntIdxW'(e));


    // Context fields
    always_ff @(posedge clk) begin
      if (alloc_here) begin
        qpn_q[e] <= adm_alloc_qpn_i;
      end
      if (load_here) begin
        fixed_q[e] <= adm_load_i.fixed;
      end
    end

    always_ff @(posedge clk) begin
      if (dbc_epoch_hit[e]) begin
        epoch_q[e] <= dbc_epoch_note_i.epoch;
      end else if (rqc_epoch_hit[e]) begin
        epoch_q[e] <= rqc_epoch_note_i.epoch;
      end else if (load_here) begin
        epoch_q[e] <= adm_load_i.epoch;
      end
    end

    // Ring indices
    always_ff @(posedge clk) begin
      if (note_here) begin
        drain_idx_q[e] <= note_retx_later ? note_started_idx : drain_next;
      end else if (load_here) begin
        drain_idx_q[e] <= adm_load_i.drain_idx;
      end

      if (note_here) begin
        sq_pi_q[e] <= note_upd_sq_pi_q;
      end else if (load_here) begin
        sq_pi_q[e] <= adm_load_i.sq_pi;
      end

      if (load_here) begin
        fetch_idx_q[e] <= adm_load_i.sq_ci;
      end else if (fissue_here) begin
        fetch_idx_q[e] <= fetch_idx_q[e] + (fetch_issue_two_i ? RingIdxW'(2) : RingIdxW'(1));
      end

      if (load_here) begin
        retire_idx_q[e] <= adm_load_i.sq_ci;
      end else if (head_free_here && (free_retired || free_err || done_free)) begin
        retire_idx_q[e] <= retire_idx_q[e] + 1'b1;
      end

      if (load_here) begin
        send_idx_q[e] <= adm_load_i.sq_ci;
      end else if (rewind_here) begin
        send_idx_q[e] <= retire_idx_q[e];
      end else if (consume_here) begin
        send_idx_q[e] <= send_idx_q[e] + 1'b1;
      end
    end

    // Send position and PSNs
    always_ff @(posedge clk) begin
      if (load_here) begin
        send_offset_q[e] <= adm_load_i.send_offset;
        next_psn_q[e]    <= adm_load_i.next_psn;
      end else if (rewind_here) begin
        send_offset_q[e] <= rewind_i.send_offset;
        next_psn_q[e]    <= rewind_i.psn;
      end else if (seg_here && seg_packet) begin
        send_offset_q[e] <= seg_upd_i.send_offset;
        next_psn_q[e]    <= seg_upd_i.next_psn;
      end else if (walk_here && walk_halt_valid_i && !walk_halt_ahead_i) begin
        // A WQE that failed its local checks gives back the PSNs cut for it and
        // behind it, none of which were sent, so a UC or UD QP that returns from
        // SQE goes on from the failed WQE's first PSN. The WQE that an error
        // NAK fails ahead may not have been sent in this residency, and the
        // send point stays where it is.
        next_psn_q[e] <= walk_head_first_o;
      end

      // Every rewind goes back to the oldest unacknowledged PSN
      if (load_here) begin
        una_psn_q[e] <= adm_load_i.una_psn;
      end else if (walk_una_valid_q && walk_una_idx_q == EntIdxW'(e)) begin
        una_psn_q[e] <= walk_una_q;
      end else if (rewind_here) begin
        una_psn_q[e] <= rewind_i.psn;
      end
    end

  end

  // Go-back-N state
  logic [   TimeW-1:0] exit_wake_tick;
  logic [         3:0] exit_started;
  logic [ ActIdxW-1:0] exit_retx_left;
  logic [WqeListW-1:0] rewind_started;

  assign rewind_started = WqeListW'(send_idx_q[rewind_idx] - retire_idx_q[rewind_idx]) +
      WqeListW'(mid_wqe[rewind_idx]);

  logic            psn_retx;
  logic [PsnW-1:0] psn_retx_end;
  logic            psn_resume;

  cps_sch_recov #(
      .ActEntries(ActEntries)
  ) u_recov (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tick_i              (tick_i),
      .alloc_valid_i       (adm_alloc_valid_i),
      .alloc_idx_i         (adm_alloc_idx_i),
      .load_valid_i        (adm_load_valid_i),
      .load_idx_i          (adm_load_idx_i),
      .load_send_offset_i  (adm_load_i.send_offset),
      .load_mtu_i          (adm_load_i.fixed.mtu),
      .load_next_psn_i     (adm_load_i.next_psn),
      .load_retx_left_i    (adm_load_i.retx_left),
      .load_started_i      (adm_load_i.retx_started),
      .head_free_valid_i   (free_head_valid),
      .head_free_idx_i     (free_head_idx),
      .head_free_last_psn_i(head_free_last_psn),
      .retire_valid_i      (free_head_valid & (free_retired | free_err | done_free)),
      .epoch_hit_i         (rqc_epoch_hit),
      .rewind_valid_i      (rewind_valid),
      .rewind_idx_i        (rewind_idx),
      .rewind_i            (rewind_i),
      .rewind_next_psn_i   (next_psn_q[rewind_idx]),
      .psn_idx_i           (psn_idx_i[EntIdxW-1:0]),
      .psn_retx_o          (psn_retx),
      .psn_retx_end_o      (psn_retx_end),
      .psn_resume_o        (psn_resume),
      .wake_valid_i        (wake_valid_i),
      .wake_idx_i          (wake_idx_i[EntIdxW-1:0]),
      .rewind_started_i    (rewind_started),
      .seg_valid_i         (seg_packet),
      .seg_idx_i           (seg_idx),
      .seg_retx_i          (seg_upd_i.retx),
      .seg_next_psn_i      (seg_upd_i.next_psn),
      .rewind_wait_o       (rewind_wait),
      .park_o              (park),
      .rnr_wait_o          (rnr_wait),
      .info_idx_i          (info_idx_i),
      .info_retx_active_o  (info_o.retx_active),
      .info_retx_end_o     (info_o.retx_end),
      .walk_idx_i          (walk_idx_i),
      .walk_head_first_o   (walk_head_first_o),
      .view_idx_i          (view_idx_i),
      .view_head_first_o   (view_head_first_o),
      .head_free_first_o   (retire_psn),
      .exit_idx_i          (exit_idx_i),
      .exit_next_psn_i     (next_psn_q[exit_idx_i]),
      .exit_wake_tick_o    (exit_wake_tick),
      .exit_started_o      (exit_started),
      .exit_retx_left_o    (exit_retx_left),
      .retx_active_o       (retx_active),
      .started_o           (retx_started)
  );

  // A head that was never cut holds a stale last PSN in the store, so the
  // walker gives the one it worked out from the WQE's length
  assign head_free_last_psn = (~done_free & walk_free_sized_i) ? walk_free_last_psn_i :
      free_last_psn;

  // A WQE that the walker retires may still have packets queued or waiting
  // for their payload, so we name its QP and the PSN after it to the issue
  // stage and the builder, which drop them. The note leaves a cycle after the
  // free, when the issue stage's view of the list head moves on too.
  logic [QpnW-1:0] retire_qpn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_note_valid_o <= 1'b0;
    end else begin
      retire_note_valid_o <= free_head_valid & free_retired;
    end
  end

  always_ff @(posedge clk) begin
    if (free_head_valid && free_retired) begin
      retire_qpn_q <= qpn_q[walk_idx_i];
    end
  end

  assign retire_note_o = '{qpn: retire_qpn_q, psn: retire_psn};

  // ---------------------------------------------------------------------------
  // Read views
  // ---------------------------------------------------------------------------
  always_comb begin
    info_o.qpn               = qpn_q[info_idx_i];
    info_o.fixed             = fixed_q[info_idx_i];
    info_o.epoch             = epoch_q[info_idx_i];
    info_o.epoch_moved       = epoch_moved_q[info_idx_i];
    info_o.send_ptr          = info_ptr;
    info_o.send_offset       = send_offset_q[info_idx_i];
    info_o.next_psn          = next_psn_q[info_idx_i];
    info_o.send_idx          = send_idx_q[info_idx_i];
    info_o.started_unretired = started_unretired[info_idx_i];
    info_o.rd_out            = rd_out[info_idx_i];
  end

  assign view_epoch_o = epoch_q[view_idx_i];
  assign view_drop_o  = err_wait[view_idx_i] & err_merge[view_idx_i];

  always_comb begin
    exit_info_o.qpn         = qpn_q[exit_idx_i];
    exit_info_o.send_idx    = send_idx_q[exit_idx_i];
    exit_info_o.send_offset = send_offset_q[exit_idx_i];
    exit_info_o.next_psn    = next_psn_q[exit_idx_i];
    exit_info_o.requeue     = requeue[exit_idx_i];
    exit_info_o.park        = park[exit_idx_i];
    exit_info_o.started     = exit_started;
    exit_info_o.drained     = drain[exit_idx_i];
    exit_info_o.epoch       = epoch_q[exit_idx_i];
    exit_info_o.wake_tick   = exit_wake_tick;
    exit_info_o.retx_left   = exit_retx_left;
  end

  assign fetch_sq_base_o     = fixed_q[fetch_view_idx_i].sq_base;
  assign fetch_sq_log_size_o = fixed_q[fetch_view_idx_i].sq_log_size;
  assign fetch_idx_o         = fetch_idx_q[fetch_view_idx_i];
  assign fetch_sq_pi_o       = sq_pi_q[fetch_view_idx_i];


  // Sent and started WQEs are the ones ahead of send_ptr, plus a head that
  // is part way through its message.
  logic [WqeListW-1:0] walk_sent;

  assign walk_sent = list_len[walk_idx_i] - unsent[walk_idx_i];
  assign walk_valid_o = valid[walk_idx_i];
  assign walk_qpn_o = qpn_q[walk_idx_i];
  assign walk_active_o = admitted[walk_idx_i];
  assign walk_list_len_o = list_len[walk_idx_i];
  assign walk_head_o = walk_head;
  assign walk_retire_idx_o = retire_idx_q[walk_idx_i];
  assign walk_head_sent_o = (walk_sent != '0);
  // WQEs land in list order, so an unsent head has landed once any unsent one has
  assign walk_head_landed_o = (walk_sent != '0) | (landed[walk_idx_i] != '0);
  assign walk_head_started_o = (walk_sent != '0) |
      ((list_len[walk_idx_i] != '0) & mid_wqe[walk_idx_i]);
  assign walk_head_err_o = err_wait[walk_idx_i] & (err_idx[walk_idx_i] == walk_head);
  assign walk_next_sent_o = (walk_sent > WqeListW'(1));
  assign walk_next_err_o = err_wait[walk_idx_i] & (err_idx[walk_idx_i] == walk_next);
  assign walk_err_status_o = err_status[walk_idx_i];
  assign walk_mtu_o = fixed_q[walk_idx_i].mtu;
  assign walk_quiet_o = ~busy[walk_idx_i] & ~cool[walk_idx_i];

  // Live next PSN, and the end of a retransmission in progress
  always_ff @(posedge clk) begin
    next_psn_o <= next_psn_q[psn_idx_i[EntIdxW-1:0]];
    retx_o     <= psn_retx;
    retx_end_o <= psn_retx_end;
    resume_o   <= psn_resume;
  end

endmodule
