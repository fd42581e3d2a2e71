// Read and atomic responder. READ and atomic requests from the responder are
// sorted at intake: READs and atomic answers go into the read-response window
// in arrival order, new requests take their slot of the QP's resource ring,
// and new atomics also go to the execution unit and the replay cache. A new
// READ that finds the window full waits in its ring slot and is read back
// later. The window's segmenter cuts each READ into MTU-sized response
// packets, one QP after another in round robin, and the entries of each QP
// in arrival order, so the responses of every QP leave in PSN order. A duplicate READ that finds the
// window full is kept with its QP's header entry until there is room, and a
// request that cannot be sorted at all waits while later ones go through a
// ring in host memory. The responder asks whether a QP has responses here,
// and if so queues its ACKs behind them.
module cps_rdr
  import cps_pkg::*;
  import cps_rdr_pkg::*;
#(
    parameter int unsigned RESP_RESOURCES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [    HostAddrW-1:0] cfg_resp_ring_base_i,
    input logic [    HostAddrW-1:0] cfg_defer_read_base_i,
    input logic [DeferReadLogW-1:0] cfg_defer_read_log_size_i,

    // Requests from the responder
    input  logic         rsp_rdr_req_valid_i,
    output logic         rsp_rdr_req_ready_o,
    input  rsp_rdr_req_t rsp_rdr_req_i,

    // QP with responses not yet taken by the builder
    input  logic [QpnW-1:0] rsp_rdr_busy_qpn_i,
    output logic            rdr_rsp_busy_o,

    // QPs whose epoch the command unit moved
    input logic        dbc_epoch_note_valid_i,
    input epoch_note_t dbc_epoch_note_i,

    // Notes to the responder
    output logic                       rdr_rsp_retire_valid_o,
    output rdr_rsp_retire_t            rdr_rsp_retire_o,
    output logic                       rdr_rsp_atomic_done_valid_o,
    output logic            [QpnW-1:0] rdr_rsp_atomic_done_qpn_o,
    output logic                       rdr_rsp_dup_drop_o,
    output logic                       rdr_rsp_dup_miss_o,

    // QPs of lost deferred request ring entries, to ERR
    output logic        rdr_dbc_err_valid_o,
    input  logic        rdr_dbc_err_ready_i,
    output qp_err_req_t rdr_dbc_err_o,

    // Ring indices of failed deferred request ring reads
    output logic                       rdr_cqe_ring_err_valid_o,
    input  logic                       rdr_cqe_ring_err_ready_i,
    output logic [DeferReadLogMax-1:0] rdr_cqe_ring_err_o,

    // Key checks
    output logic     rdr_mtt_req_valid_o,
    input  logic     rdr_mtt_req_ready_i,
    output mtt_req_t rdr_mtt_req_o,
    input  logic     mtt_rdr_rsp_valid_i,
    output logic     mtt_rdr_rsp_ready_o,
    input  mtt_rsp_t mtt_rdr_rsp_i,
    // Atomic translations kept, written and given up, for the invalidation drain
    output logic     rdr_mtt_keep_o,
    output logic     rdr_mtt_used_o,
    output logic     rdr_mtt_drop_o,

    // Payload reads
    output logic                          rdr_dma_pay_req_valid_o,
    input  logic                          rdr_dma_pay_req_ready_i,
    output dma_pay_req_t                  rdr_dma_pay_req_o,
    input  logic         [PayTicketW-1:0] dma_rdr_pay_ticket_i,

    // Atomic reads and writes
    output logic                          rdr_dma_rd_req_valid_o,
    input  logic                          rdr_dma_rd_req_ready_i,
    output dma_rd_req_t                   rdr_dma_rd_req_o,
    input  logic                          dma_rd_rsp_valid_i,
    input  dma_rd_rsp_t                   dma_rd_rsp_i,
    output logic                          rdr_dma_wr_req_valid_o,
    input  logic                          rdr_dma_wr_req_ready_i,
    output dma_wr_req_t                   rdr_dma_wr_req_o,
    output logic                          rdr_dma_wr_beat_valid_o,
    input  logic                          rdr_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  rdr_dma_wr_beat_o,
    input  logic                          dma_rdr_wr_done_i,
    input  logic                          dma_rdr_wr_done_error_i,
    input  logic         [DmaCookieW-1:0] dma_rdr_wr_done_cookie_i,

    // Read-response queue of the builder
    output logic    rdr_txb_rd_valid_o,
    input  logic    rdr_txb_rd_ready_i,
    output tx_job_t rdr_txb_rd_job_o,
    input  logic    txb_rdr_rd_pop_i
);

  // Ring settings
  // Software sets these up before the engine takes requests, so they are used a cycle
  // late. The ring address adders then start from flops instead of the border.
  logic [HostAddrW-1:0] resp_ring_base_q;
  logic [HostAddrW-1:0] defer_read_base_q;
  logic [DeferReadLogW-1:0] defer_read_log_size_q;

  always_ff @(posedge clk) begin
    resp_ring_base_q <= cfg_resp_ring_base_i;
    defer_read_base_q <= cfg_defer_read_base_i;
    defer_read_log_size_q <= cfg_defer_read_log_size_i;
  end

  // Intake and sort stage
  // The sort stage keeps the fields that the window and execution use
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_rdr_req_t sort_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sort_atomic;
  qp_hdr_t hdr;
  logic lookup_hit;
  logic lookup_done;
  logic [AtomicW-1:0] lookup_orig;
  logic [4:0] lookup_code;
  logic [MsnW-1:0] lookup_msn;
  logic alloc_ready;
  logic [ReplayIdxW-1:0] alloc_idx;
  logic alloc_valid;
  logic op_ready;
  logic op_valid;
  atomic_op_t op;
  logic slot_ready;
  logic slot_valid;
  resp_slot_t slot;
  logic ring_lookup_valid;
  logic ring_valid;
  logic ring_found;
  logic ring_done;
  logic [AtomicW-1:0] ring_orig;
  logic [4:0] ring_code;
  logic [MsnW-1:0] ring_msn;
  logic ring_take;
  logic hdr_ready;
  logic [HdrIdxW-1:0] hdr_idx;
  logic [HdrEntries-1:0] hdr_match;
  logic hdr_take;
  logic [HdrEntries-1:0] hdr_deferred_vec;
  logic [HdrEntries-1:0] ack_free_vec;
  logic [HdrEntries-1:0] ack_fold_vec;
  logic [HdrEntries-1:0] second_used_vec;
  logic defer_valid;
  logic second_defer_valid;
  logic ack_defer_valid;
  // The tag's spare bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  win_tag_t ack_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic win_room;
  logic [HdrEntries-1:0] win_fold_ready;
  logic refill_valid;
  logic sort_push;
  logic sort_fold;
  logic sort_cut;
  win_entry_t entry;
  logic [PsnW-1:0] entry_end_psn;
  logic sort_busy;
  logic hdr_busy;
  logic spill_wr_req_valid;
  logic spill_wr_req_ready;
  dma_wr_req_t spill_wr_req;
  logic spill_wr_beat_valid;
  logic spill_wr_beat_ready;
  dma_wr_beat_t spill_wr_beat;
  logic spill_rd_valid;
  logic spill_rd_ready;
  dma_rd_req_t spill_rd_req;

  cps_rdr_sort u_sort (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ring_base_i          (defer_read_base_q),
      .ring_log_size_i      (defer_read_log_size_q),
      .req_valid_i          (rsp_rdr_req_valid_i),
      .req_ready_o          (rsp_rdr_req_ready_o),
      .req_i                (rsp_rdr_req_i),
      .query_qpn_i          (rsp_rdr_busy_qpn_i),
      .query_hit_o          (sort_busy),
      .sort_o               (sort_req),
      .sort_atomic_o        (sort_atomic),
      .sort_hdr_o           (hdr),
      .lookup_hit_i         (lookup_hit),
      .lookup_done_i        (lookup_done),
      .lookup_orig_i        (lookup_orig),
      .lookup_code_i        (lookup_code),
      .lookup_msn_i         (lookup_msn),
      .alloc_ready_i        (alloc_ready),
      .alloc_idx_i          (alloc_idx),
      .alloc_valid_o        (alloc_valid),
      .op_ready_i           (op_ready),
      .op_valid_o           (op_valid),
      .op_o                 (op),
      .slot_ready_i         (slot_ready),
      .slot_valid_o         (slot_valid),
      .slot_o               (slot),
      .ring_lookup_valid_o  (ring_lookup_valid),
      .ring_valid_i         (ring_valid),
      .ring_found_i         (ring_found),
      .ring_done_i          (ring_done),
      .ring_orig_i          (ring_orig),
      .ring_code_i          (ring_code),
      .ring_msn_i           (ring_msn),
      .ring_take_o          (ring_take),
      .hdr_ready_i          (hdr_ready),
      .hdr_idx_i            (hdr_idx),
      .hdr_match_i          (hdr_match),
      .hdr_take_o           (hdr_take),
      .deferred_i           (hdr_deferred_vec),
      .ack_free_i           (ack_free_vec),
      .ack_fold_i           (ack_fold_vec),
      .second_used_i        (second_used_vec),
      .defer_valid_o        (defer_valid),
      .ack_defer_valid_o    (ack_defer_valid),
      .second_defer_valid_o (second_defer_valid),
      .ack_tag_o            (ack_tag),
      .win_room_i           (win_room),
      .win_fold_ready_i     (win_fold_ready),
      .refill_valid_i       (refill_valid),
      .win_push_valid_o     (sort_push),
      .win_fold_valid_o     (sort_fold),
      .win_cut_valid_o      (sort_cut),
      .win_entry_o          (entry),
      .win_end_psn_o        (entry_end_psn),
      .dup_drop_o           (rdr_rsp_dup_drop_o),
      .dup_miss_o           (rdr_rsp_dup_miss_o),
      .spill_wr_req_valid_o (spill_wr_req_valid),
      .spill_wr_req_ready_i (spill_wr_req_ready),
      .spill_wr_req_o       (spill_wr_req),
      .spill_wr_beat_valid_o(spill_wr_beat_valid),
      .spill_wr_beat_ready_i(spill_wr_beat_ready),
      .spill_wr_beat_o      (spill_wr_beat),
      .spill_rd_req_valid_o (spill_rd_valid),
      .spill_rd_req_ready_i (spill_rd_ready),
      .spill_rd_req_o       (spill_rd_req),
      .dma_rd_rsp_valid_i   (dma_rd_rsp_valid_i),
      .dma_rd_rsp_i         (dma_rd_rsp_i),
      .dma_wr_done_i        (dma_rdr_wr_done_i),
      .dma_wr_done_error_i  (dma_rdr_wr_done_error_i),
      .dma_wr_done_cookie_i (dma_rdr_wr_done_cookie_i),
      .spill_err_valid_o    (rdr_dbc_err_valid_o),
      .spill_err_ready_i    (rdr_dbc_err_ready_i),
      .spill_err_o          (rdr_dbc_err_o),
      .spill_event_valid_o  (rdr_cqe_ring_err_valid_o),
      .spill_event_ready_i  (rdr_cqe_ring_err_ready_i),
      .spill_event_index_o  (rdr_cqe_ring_err_o)
  );

  assign rdr_rsp_busy_o = sort_busy || hdr_busy;

  // Replay cache
  logic atomic_done_valid;
  logic [ReplayIdxW-1:0] atomic_done_idx;
  logic [AtomicW-1:0] atomic_done_orig;
  logic [4:0] atomic_done_code;
  logic [ReplayIdxW-1:0] replay_rd_idx;
  logic replay_rd_done;
  logic [AtomicW-1:0] replay_rd_orig;
  logic [4:0] replay_rd_code;
  logic replay_sent_valid;
  logic [ReplayEntries-1:0] slot_written;
  logic [ReplayIdxW-1:0] replay_sent_idx;
  logic [QpnW-1:0] atomic_done_qpn;

  cps_rdr_replay u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_qpn_i (sort_req.qpn),
      .lookup_psn_i (sort_req.psn),
      .lookup_hit_o (lookup_hit),
      .lookup_done_o(lookup_done),
      .lookup_orig_o(lookup_orig),
      .lookup_code_o(lookup_code),
      .lookup_msn_o (lookup_msn),
      .alloc_ready_o(alloc_ready),
      .alloc_idx_o  (alloc_idx),
      .alloc_valid_i(alloc_valid),
      .alloc_qpn_i  (sort_req.qpn),
      .alloc_psn_i  (sort_req.psn),
      .alloc_msn_i  (sort_req.msn),
      .done_valid_i (atomic_done_valid),
      .done_idx_i   (atomic_done_idx),
      .done_orig_i  (atomic_done_orig),
      .done_code_i  (atomic_done_code),
      .done_qpn_o   (atomic_done_qpn),
      .rd_idx_i     (replay_rd_idx),
      .rd_done_o    (replay_rd_done),
      .rd_orig_o    (replay_rd_orig),
      .rd_code_o    (replay_rd_code),
      .sent_valid_i (replay_sent_valid),
      .sent_idx_i   (replay_sent_idx),
      .written_i    (slot_written)
  );

  // The done note leaves from a flop, because its QPN is looked up through the write
  // response's cookie. A note a cycle late only holds the responder's jobs a cycle longer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdr_rsp_atomic_done_valid_o <= 1'b0;
    end else begin
      rdr_rsp_atomic_done_valid_o <= atomic_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (atomic_done_valid) begin
      rdr_rsp_atomic_done_qpn_o <= atomic_done_qpn;
    end
  end

  // Atomic execution
  logic atomic_rd_valid;
  logic atomic_rd_ready;
  dma_rd_req_t atomic_rd_req;
  logic atomic_wr_req_valid;
  logic atomic_wr_req_ready;
  dma_wr_req_t atomic_wr_req;
  logic atomic_wr_beat_valid;
  logic atomic_wr_beat_ready;
  dma_wr_beat_t atomic_wr_beat;
  logic atomic_wr_done;
  logic atomic_mtt_valid;
  logic atomic_mtt_ready;
  mtt_req_t atomic_mtt_req;
  logic atomic_mtt_rsp_valid;
  logic atomic_mtt_rsp_ready;
  logic [AtomicLockEntries-1:0] lock_valid;
  logic [HostAddrW-1:3] lock_addr[AtomicLockEntries];

  // Write responses with bit 11 belong to slot writes, and with bit 10 alone
  // to the deferred request ring
  assign atomic_wr_done = dma_rdr_wr_done_i && !dma_rdr_wr_done_cookie_i[DmaCookieW-1] &&
      !dma_rdr_wr_done_cookie_i[DmaCookieW-2];

  cps_rdr_atomic u_atomic (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .op_valid_i              (op_valid),
      .op_ready_o              (op_ready),
      .op_i                    (op),
      .mtt_req_valid_o         (atomic_mtt_valid),
      .mtt_req_ready_i         (atomic_mtt_ready),
      .mtt_req_o               (atomic_mtt_req),
      .mtt_rsp_valid_i         (atomic_mtt_rsp_valid),
      .mtt_rsp_ready_o         (atomic_mtt_rsp_ready),
      .mtt_rsp_i               (mtt_rdr_rsp_i),
      .rdr_dma_rd_req_valid_o  (atomic_rd_valid),
      .rdr_dma_rd_req_ready_i  (atomic_rd_ready),
      .rdr_dma_rd_req_o        (atomic_rd_req),
      .dma_rd_rsp_valid_i      (dma_rd_rsp_valid_i),
      .dma_rd_rsp_i            (dma_rd_rsp_i),
      .rdr_dma_wr_req_valid_o  (atomic_wr_req_valid),
      .rdr_dma_wr_req_ready_i  (atomic_wr_req_ready),
      .rdr_dma_wr_req_o        (atomic_wr_req),
      .rdr_dma_wr_beat_valid_o (atomic_wr_beat_valid),
      .rdr_dma_wr_beat_ready_i (atomic_wr_beat_ready),
      .rdr_dma_wr_beat_o       (atomic_wr_beat),
      .dma_rdr_wr_done_i       (atomic_wr_done),
      .dma_rdr_wr_done_error_i (dma_rdr_wr_done_error_i),
      .dma_rdr_wr_done_cookie_i(dma_rdr_wr_done_cookie_i),
      .done_valid_o            (atomic_done_valid),
      .done_idx_o              (atomic_done_idx),
      .done_orig_o             (atomic_done_orig),
      .done_code_o             (atomic_done_code),
      .lock_valid_o            (lock_valid),
      .lock_addr_o             (lock_addr),
      .xl_drop_o               (rdr_mtt_drop_o)
  );

  // A READ's translation goes to the DMA as its answer is taken, an atomic's
  // only with its write
  assign rdr_mtt_keep_o = atomic_mtt_rsp_valid && atomic_mtt_rsp_ready &&
      mtt_rdr_rsp_i.status == KeyOk;
  assign rdr_mtt_used_o = atomic_wr_req_valid && atomic_wr_req_ready;

  // Resource ring
  logic ring_rd_valid;
  logic ring_rd_ready;
  dma_rd_req_t ring_rd_req;
  logic slot_posted;

  cps_rdr_ring #(
      .RESP_RESOURCES(RESP_RESOURCES)
  ) u_ring (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ring_base_i             (resp_ring_base_q),
      .accept_valid_i          (slot_valid),
      .accept_ready_o          (slot_ready),
      .accept_qpn_i            (sort_req.qpn),
      .accept_slot_i           (sort_req.resource_slot),
      .accept_atomic_i         (sort_atomic),
      .accept_replay_i         (alloc_idx),
      .accept_entry_i          (slot),
      .done_valid_i            (atomic_done_valid),
      .done_idx_i              (atomic_done_idx),
      .done_orig_i             (atomic_done_orig),
      .done_code_i             (atomic_done_code),
      .written_o               (slot_written),
      .posted_o                (slot_posted),
      .lookup_valid_i          (ring_lookup_valid),
      .lookup_qpn_i            (sort_req.qpn),
      .lookup_psn_i            (sort_req.psn),
      .result_valid_o          (ring_valid),
      .result_found_o          (ring_found),
      .result_done_o           (ring_done),
      .result_orig_o           (ring_orig),
      .result_code_o           (ring_code),
      .result_msn_o            (ring_msn),
      .result_take_i           (ring_take),
      .atomic_wr_req_valid_i   (atomic_wr_req_valid),
      .atomic_wr_req_ready_o   (atomic_wr_req_ready),
      .atomic_wr_req_i         (atomic_wr_req),
      .atomic_wr_beat_valid_i  (atomic_wr_beat_valid),
      .atomic_wr_beat_ready_o  (atomic_wr_beat_ready),
      .atomic_wr_beat_i        (atomic_wr_beat),
      .spill_wr_req_valid_i    (spill_wr_req_valid),
      .spill_wr_req_ready_o    (spill_wr_req_ready),
      .spill_wr_req_i          (spill_wr_req),
      .spill_wr_beat_valid_i   (spill_wr_beat_valid),
      .spill_wr_beat_ready_o   (spill_wr_beat_ready),
      .spill_wr_beat_i         (spill_wr_beat),
      .rdr_dma_rd_req_valid_o  (ring_rd_valid),
      .rdr_dma_rd_req_ready_i  (ring_rd_ready),
      .rdr_dma_rd_req_o        (ring_rd_req),
      .dma_rd_rsp_valid_i      (dma_rd_rsp_valid_i),
      .dma_rd_rsp_i            (dma_rd_rsp_i),
      .rdr_dma_wr_req_valid_o  (rdr_dma_wr_req_valid_o),
      .rdr_dma_wr_req_ready_i  (rdr_dma_wr_req_ready_i),
      .rdr_dma_wr_req_o        (rdr_dma_wr_req_o),
      .rdr_dma_wr_beat_valid_o (rdr_dma_wr_beat_valid_o),
      .rdr_dma_wr_beat_ready_i (rdr_dma_wr_beat_ready_i),
      .rdr_dma_wr_beat_o       (rdr_dma_wr_beat_o),
      .dma_rdr_wr_done_i       (dma_rdr_wr_done_i),
      .dma_rdr_wr_done_cookie_i(dma_rdr_wr_done_cookie_i)
  );

  // Deferred READs
  logic refill_rd_valid;
  logic refill_rd_ready;
  dma_rd_req_t refill_rd_req;
  win_entry_t refill_entry;
  logic [QpnW-1:0] refill_qpn;
  logic [PsnW-1:0] refill_end_psn;
  logic [HdrIdxW-1:0] issue_hdr_idx;
  qp_hdr_t issue_hdr;
  logic [WinCountW-1:0] win_count;

  cps_rdr_defer #(
      .RESP_RESOURCES(RESP_RESOURCES)
  ) u_defer (
      .clk               (clk),
      .rst_n             (rst_n),
      .ring_base_i       (resp_ring_base_q),
      .sort_hdr_idx_i    (hdr_idx),
      .deferred_o        (hdr_deferred_vec),
      .ack_free_o        (ack_free_vec),
      .ack_fold_o        (ack_fold_vec),
      .second_used_o     (second_used_vec),
      .ack_valid_i       (ack_defer_valid),
      .second_valid_i    (second_defer_valid),
      .ack_kind_i        (entry.kind),
      .ack_psn_i         (sort_req.psn),
      .ack_msn_i         (entry.msn),
      .ack_syndrome_i    (ack_tag.syndrome),
      .ack_replay_i      (ack_tag.replay_idx),
      .ack_slot_i        (sort_req.resource_slot),
      .ack_duplicate_i   (sort_req.duplicate),
      .ack_va_i          (entry.va_orig),
      .ack_rkey_i        (entry.rkey),
      .ack_len_i         (entry.len),
      .defer_valid_i     (defer_valid),
      .defer_slot_i      (sort_req.resource_slot),
      .slot_accept_i     (slot_valid),
      .slot_posted_i     (slot_posted),
      .win_count_i       (win_count),
      .room_o            (win_room),
      .issue_hdr_idx_o   (issue_hdr_idx),
      .issue_hdr_i       (issue_hdr),
      .rd_req_valid_o    (refill_rd_valid),
      .rd_req_ready_i    (refill_rd_ready),
      .rd_req_o          (refill_rd_req),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid_i),
      .dma_rd_rsp_i      (dma_rd_rsp_i),
      .push_valid_o      (refill_valid),
      .push_entry_o      (refill_entry),
      .push_qpn_o        (refill_qpn),
      .push_end_psn_o    (refill_end_psn)
  );

  // QP header table. An entry is released when the builder has taken the
  // last response of a request that names it.
  logic [HdrIdxW-1:0] seg_hdr_idx;
  qp_hdr_t seg_hdr;
  logic [HdrIdxW-1:0] load_hdr_idx;
  mtu_code_t load_mtu;
  logic note_valid;
  logic [HdrIdxW-1:0] note_hdr_idx;

  cps_rdr_hdr u_hdr (
      .clk          (clk),
      .rst_n        (rst_n),
      .find_hdr_i   (hdr),
      .find_ready_o (hdr_ready),
      .find_idx_o   (hdr_idx),
      .find_match_o (hdr_match),
      .take_i       (hdr_take),
      .release_i    (note_valid),
      .release_idx_i(note_hdr_idx),
      .note_valid_i (dbc_epoch_note_valid_i),
      .note_i       (dbc_epoch_note_i),
      .query_qpn_i  (rsp_rdr_busy_qpn_i),
      .query_hit_o  (hdr_busy),
      .rd_idx_i     (seg_hdr_idx),
      .rd_hdr_o     (seg_hdr),
      .issue_idx_i  (issue_hdr_idx),
      .issue_hdr_o  (issue_hdr),
      .load_idx_i   (load_hdr_idx),
      .load_mtu_o   (load_mtu)
  );

  // Window intake. Read-back READs have room reserved and go first, and the
  // sort stage sees no room while one is offered. An atomic's ACK waits for
  // its done slot to be written, so a slot is final before the responder can
  // hand it out again. An owed duplicate READ cuts its QP's older READs as it
  // lands, like one from the sort stage.
  logic win_push_valid;
  logic win_push_cut;
  win_entry_t win_push_entry;
  logic [QpnW-1:0] win_push_qpn;
  logic [PsnW-1:0] win_push_end_psn;
  logic pkt_valid;
  logic pkt_ready;
  logic pkt_lookup_ready;
  logic pkt_pay_room;
  seg_pkt_t pkt;

  assign win_push_valid = refill_valid || sort_push;
  assign win_push_entry = refill_valid ? refill_entry : entry;
  assign win_push_qpn = refill_valid ? refill_qpn : sort_req.qpn;
  assign win_push_end_psn = refill_valid ? refill_end_psn : entry_end_psn;
  assign win_push_cut = refill_valid ? refill_entry.kind == WinRead && refill_entry.duplicate : sort_cut;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_rdr_win u_win (
      .clk                (clk),
      .rst_n              (rst_n),
      .push_valid_i       (win_push_valid),
      .push_ready_o       (),
      .push_entry_i       (win_push_entry),
      .push_cut_i         (win_push_cut),
      .push_qpn_i         (win_push_qpn),
      .push_end_psn_i     (win_push_end_psn),
      .fold_ready_o       (win_fold_ready),
      .fold_valid_i       (sort_fold),
      .fold_entry_i       (entry),
      .hdr_idx_o          (seg_hdr_idx),
      .hdr_i              (seg_hdr),
      .load_hdr_idx_o     (load_hdr_idx),
      .load_mtu_i         (load_mtu),
      .replay_rd_idx_o    (replay_rd_idx),
      .replay_rd_done_i   (replay_rd_done && slot_written[replay_rd_idx]),
      .replay_rd_orig_i   (replay_rd_orig),
      .replay_rd_code_i   (replay_rd_code),
      .replay_sent_valid_o(replay_sent_valid),
      .replay_sent_idx_o  (replay_sent_idx),
      .pkt_valid_o        (pkt_valid),
      .pkt_ready_i        (pkt_ready),
      .pkt_lookup_ready_i (pkt_lookup_ready),
      .pkt_pay_room_i     (pkt_pay_room),
      .pkt_o              (pkt),
      .count_o            (win_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Host reads and key checks
  mtt_req_t pkt_mtt_req;
  logic pkt_mtt_rsp_valid;
  logic pkt_mtt_rsp_ready;

  always_comb begin
    pkt_mtt_req = '0;
    pkt_mtt_req.key = pkt.rkey;
    pkt_mtt_req.va = pkt.va;
    pkt_mtt_req.len = pkt.job.pay_len;
    pkt_mtt_req.pd = pkt.pd;
    pkt_mtt_req.need.remote_read = 1'b1;
    pkt_mtt_req.remote = 1'b1;
  end

  cps_rdr_arb u_arb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .atomic_rd_valid_i     (atomic_rd_valid),
      .atomic_rd_ready_o     (atomic_rd_ready),
      .atomic_rd_req_i       (atomic_rd_req),
      .lookup_rd_valid_i     (ring_rd_valid),
      .lookup_rd_ready_o     (ring_rd_ready),
      .lookup_rd_req_i       (ring_rd_req),
      .refill_rd_valid_i     (refill_rd_valid),
      .refill_rd_ready_o     (refill_rd_ready),
      .refill_rd_req_i       (refill_rd_req),
      .spill_rd_valid_i      (spill_rd_valid),
      .spill_rd_ready_o      (spill_rd_ready),
      .spill_rd_req_i        (spill_rd_req),
      .rdr_dma_rd_req_valid_o(rdr_dma_rd_req_valid_o),
      .rdr_dma_rd_req_ready_i(rdr_dma_rd_req_ready_i),
      .rdr_dma_rd_req_o      (rdr_dma_rd_req_o),
      .atomic_mtt_valid_i    (atomic_mtt_valid),
      .atomic_mtt_ready_o    (atomic_mtt_ready),
      .atomic_mtt_req_i      (atomic_mtt_req),
      .pkt_mtt_valid_i       (pkt_valid && pkt.lookup && pkt_ready),
      .pkt_mtt_ready_o       (pkt_lookup_ready),
      .pkt_mtt_req_i         (pkt_mtt_req),
      .rdr_mtt_req_valid_o   (rdr_mtt_req_valid_o),
      .rdr_mtt_req_ready_i   (rdr_mtt_req_ready_i),
      .rdr_mtt_req_o         (rdr_mtt_req_o),
      .mtt_rsp_valid_i       (mtt_rdr_rsp_valid_i),
      .mtt_rsp_ready_o       (mtt_rdr_rsp_ready_o),
      .atomic_rsp_valid_o    (atomic_mtt_rsp_valid),
      .atomic_rsp_ready_i    (atomic_mtt_rsp_ready),
      .pkt_rsp_valid_o       (pkt_mtt_rsp_valid),
      .pkt_rsp_ready_i       (pkt_mtt_rsp_ready)
  );

  // Key check answers, payload reads and jobs
  cps_rdr_out u_out (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pkt_valid_i            (pkt_valid && (!pkt.lookup || pkt_lookup_ready)),
      .pkt_ready_o            (pkt_ready),
      .pkt_i                  (pkt),
      .pay_room_o             (pkt_pay_room),
      .mtt_rsp_valid_i        (pkt_mtt_rsp_valid),
      .mtt_rsp_ready_o        (pkt_mtt_rsp_ready),
      .mtt_rsp_i              (mtt_rdr_rsp_i),
      .lock_valid_i           (lock_valid),
      .lock_addr_i            (lock_addr),
      .rdr_dma_pay_req_valid_o(rdr_dma_pay_req_valid_o),
      .rdr_dma_pay_req_ready_i(rdr_dma_pay_req_ready_i),
      .rdr_dma_pay_req_o      (rdr_dma_pay_req_o),
      .dma_rdr_pay_ticket_i   (dma_rdr_pay_ticket_i),
      .rdr_txb_rd_valid_o     (rdr_txb_rd_valid_o),
      .rdr_txb_rd_ready_i     (rdr_txb_rd_ready_i),
      .rdr_txb_rd_job_o       (rdr_txb_rd_job_o),
      .txb_rdr_rd_pop_i       (txb_rdr_rd_pop_i),
      .rdr_rsp_retire_valid_o (note_valid),
      .rdr_rsp_retire_o       (rdr_rsp_retire_o),
      .release_hdr_o          (note_hdr_idx)
  );

  assign rdr_rsp_retire_valid_o = note_valid;

endmodule
