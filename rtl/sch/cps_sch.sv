// Send scheduler and WQE fetch.
// QPs with send work hold an entry of the active table while their context
// line is pinned. Each active QP prefetches its WQEs into the shared WQE
// store, and a round robin over ready QPs cuts one packet per turn into a
// self-contained transmit job. WQEs stay in the store until an
// acknowledgement retires them through the retire walker, which also applies
// go-back-N rewinds and parks QPs that wait out an RNR NAK.
module cps_sch
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned CTX_ENTRIES  = 256,
    parameter  int unsigned IssueDepth   = 4,
    parameter  int unsigned RetxDepth    = 1,
    parameter  int unsigned WakeEntries  = 16,
    parameter  int unsigned TxbReqDepth  = 4,
    parameter  int unsigned TxbRetxDepth = 2,
    localparam int unsigned ActEntries   = CTX_ENTRIES / 4,
    localparam int unsigned EntIdxW      = (ActEntries > 1) ? $clog2(ActEntries) : 1
) (
    input logic clk,
    input logic rst_n,

    // Doorbell unit
    input  logic        dbc_sch_note_valid_i,
    output logic        dbc_sch_note_ready_o,
    input  sq_note_t    dbc_sch_note_i,
    output logic        sch_dbc_defer_valid_o,
    input  logic        sch_dbc_defer_ready_i,
    output defer_req_t  sch_dbc_defer_o,
    output logic        sch_dbc_room_o,
    input  logic        dbc_sch_defer_pending_i,
    input  logic        dbc_epoch_note_valid_i,
    input  epoch_note_t dbc_epoch_note_i,

    // Context cache
    output logic     sch_ctx_req_valid_o,
    input  logic     sch_ctx_req_ready_i,
    output ctx_req_t sch_ctx_req_o,
    input  logic     ctx_sch_rsp_valid_i,
    input  ctx_rsp_t ctx_sch_rsp_i,
    output logic     sch_ctx_ah_req_valid_o,
    input  logic     sch_ctx_ah_req_ready_i,
    output ah_req_t  sch_ctx_ah_req_o,
    input  logic     ctx_sch_ah_rsp_valid_i,
    input  ah_rsp_t  ctx_sch_ah_rsp_i,

    // Translation
    output logic         sch_mtt_req_valid_o,
    input  logic         sch_mtt_req_ready_i,
    output mtt_req_t     sch_mtt_req_o,
    input  logic         mtt_sch_rsp_valid_i,
    output logic         mtt_sch_rsp_ready_o,
    input  mtt_rsp_t     mtt_sch_rsp_i,
    output logic         sch_mtt_cancel_o,
    output logic         sch_mtt_retx_req_valid_o,
    input  logic         sch_mtt_retx_req_ready_i,
    output mtt_req_t     sch_mtt_retx_req_o,
    input  logic         mtt_sch_retx_rsp_valid_i,
    output logic         mtt_sch_retx_rsp_ready_o,
    input  mtt_rsp_t     mtt_sch_retx_rsp_i,
    output logic         sch_mtt_retx_cancel_o,
    output logic         sch_mtt_inv_req_valid_o,
    input  logic         sch_mtt_inv_req_ready_i,
    output mtt_inv_req_t sch_mtt_inv_req_o,
    input  logic         mtt_sch_inv_rsp_valid_i,
    input  mtt_inv_rsp_t mtt_sch_inv_rsp_i,

    // DMA
    output logic                          sch_dma_rd_req_valid_o,
    input  logic                          sch_dma_rd_req_ready_i,
    output dma_rd_req_t                   sch_dma_rd_req_o,
    input  logic                          dma_rd_rsp_valid_i,
    input  dma_rd_rsp_t                   dma_rd_rsp_i,
    output logic                          sch_dma_pay_req_valid_o,
    input  logic                          sch_dma_pay_req_ready_i,
    output dma_pay_req_t                  sch_dma_pay_req_o,
    input  logic                          dma_sch_pay_taken_i,
    input  logic         [PayTicketW-1:0] dma_sch_pay_ticket_i,
    output logic                          sch_dma_free_valid_o,
    input  logic                          sch_dma_free_ready_i,
    output logic         [PayTicketW-1:0] sch_dma_free_ticket_o,

    // Packet builder
    output logic            sch_txb_req_valid_o,
    input  logic            sch_txb_req_ready_i,
    output tx_job_t         sch_txb_req_o,
    output logic            sch_txb_retx_valid_o,
    input  logic            sch_txb_retx_ready_i,
    output tx_job_t         sch_txb_retx_o,
    output logic            sch_txb_retire_note_valid_o,
    output sq_retire_note_t sch_txb_retire_note_o,
    input  logic            txb_sch_cpl_valid_i,
    output logic            txb_sch_cpl_ready_o,
    input  sch_cpl_req_t    txb_sch_cpl_i,
    input  logic            txb_sch_cpl_drop_i,
    input  logic            txb_sch_req_pop_i,
    input  logic            txb_sch_retx_pop_i,
    input  logic            txb_sch_drop_i,
    input  logic            txb_sch_sent_i,

    // Requester completion
    input  logic                           rqc_sch_retire_valid_i,
    output logic                           rqc_sch_retire_ready_o,
    input  sch_retire_req_t                rqc_sch_retire_i,
    output logic                           sch_rqc_rec_valid_o,
    input  logic                           sch_rqc_rec_ready_i,
    output sch_retire_rec_t                sch_rqc_rec_o,
    output sch_retire_stop_t               sch_rqc_stop_o,
    output logic                           sch_rqc_cpl_valid_o,
    input  logic                           sch_rqc_cpl_ready_i,
    output sch_cpl_req_t                   sch_rqc_cpl_o,
    input  logic             [ActIdxW-1:0] rqc_sch_psn_idx_i,
    output logic             [   PsnW-1:0] sch_rqc_next_psn_o,
    output logic                           sch_rqc_retx_o,
    output logic             [   PsnW-1:0] sch_rqc_retx_end_o,
    output logic                           sch_rqc_resume_o,
    input  logic                           rqc_epoch_note_valid_i,
    input  epoch_note_t                    rqc_epoch_note_i,
    output logic                           sch_rqc_park_valid_o,
    output logic             [ActIdxW-1:0] sch_rqc_park_idx_o,
    output logic                           sch_rqc_nak_valid_o,
    output logic             [ActIdxW-1:0] sch_rqc_nak_idx_o,
    output logic             [   QpnW-1:0] sch_rqc_nak_qpn_o,
    input  logic                           rqc_sch_wake_valid_i,
    input  logic             [   QpnW-1:0] rqc_sch_wake_qpn_i,
    input  logic                           rqc_sch_wake_held_i,
    input  logic             [ActIdxW-1:0] rqc_sch_wake_idx_i,
    output logic                           sch_rqc_sent_valid_o,
    output sch_sent_note_t                 sch_rqc_sent_o,
    input  logic             [  TimeW-1:0] rqc_sch_tick_i,

    // Completion unit
    output logic            sch_cqe_drained_valid_o,
    input  logic            sch_cqe_drained_ready_i,
    output logic [QpnW-1:0] sch_cqe_drained_qpn_o,
    output logic [CqnW-1:0] sch_cqe_drained_cqn_o
);

  localparam int unsigned SpaceW = $clog2(IssueDepth + 1);
  localparam int unsigned RetxSpaceW = $clog2(RetxDepth + 1);
  // UC and UD completions the builder may hold: its queues, pipeline and report queue
  localparam int unsigned CplOutW = 5;

  // The table counts each entry's queued packets in four bits
  if (IssueDepth > 15) begin : g_issue_depth_check
    $error("IssueDepth must stay below 16");
  end

  // Admission
  logic           [      QpnW-1:0] note_qpn;
  logic                            note_hit;
  logic           [   EntIdxW-1:0] note_hit_idx;
  logic                            note_hit_exit;
  logic                            note_upd_valid;
  logic           [   EntIdxW-1:0] note_upd_idx;
  logic           [  RingIdxW-1:0] note_upd_sq_pi;
  logic                            note_upd_drain;
  logic                            free_any;
  logic           [   EntIdxW-1:0] free_idx;
  logic                            adm_alloc_valid;
  logic           [   EntIdxW-1:0] adm_alloc_idx;
  logic           [      QpnW-1:0] adm_alloc_qpn;
  logic                            adm_load_valid;
  logic           [   EntIdxW-1:0] adm_load_idx;
  sch_adm_load_t                   adm_load;
  logic                            adm_exit_valid;
  logic           [   EntIdxW-1:0] adm_exit_idx;
  logic                            adm_free_valid;
  logic           [   EntIdxW-1:0] adm_free_idx;
  logic           [ActEntries-1:0] exit_want;
  logic           [   EntIdxW-1:0] exit_idx;
  sch_exit_info_t                  exit_info;

  // Segmenter
  logic           [ActEntries-1:0] pick_ready;
  logic                            pick_valid;
  logic           [   EntIdxW-1:0] pick_idx;
  logic           [   EntIdxW-1:0] info_idx;
  sch_pick_info_t                  info;
  logic                            seg_upd_valid;
  sch_seg_upd_t                    seg_upd;
  logic                            seg_rd_en;
  logic           [ StoreIdxW-1:0] seg_rd_addr;
  logic                            issue_push_valid;
  sch_issue_t                      issue_push;
  logic           [      AhnW-1:0] issue_push_ahn;
  mtt_req_t                        issue_push_mtt;
  logic           [    SpaceW-1:0] issue_space;
  logic           [RetxSpaceW-1:0] retx_space;
  logic                            issue_push_retx;

  // Issue
  logic           [   EntIdxW-1:0] view_idx;
  logic           [    EpochW-1:0] view_epoch;
  logic                            view_drop;
  logic           [      PsnW-1:0] view_head_first;
  logic                            job_done_valid;
  logic                            job_done_ready;
  sch_job_done_t                   job_done;
  logic           [ActEntries-1:0] flight;

  // Fetch
  logic           [ActEntries-1:0] fetch_want;
  logic           [   EntIdxW-1:0] fetch_view_idx;
  logic           [ HostAddrW-1:7] fetch_sq_base;
  logic           [           4:0] fetch_sq_log_size;
  logic           [  RingIdxW-1:0] fetch_idx;
  logic           [  RingIdxW-1:0] fetch_sq_pi;
  logic                            store_alloc_any;
  logic                            fetch_start_valid;
  logic           [   EntIdxW-1:0] fetch_start_idx;
  logic                            fetch_alloc_valid;
  logic           [   EntIdxW-1:0] fetch_alloc_idx;
  logic                            fetch_alloc_first;
  logic                            fetch_issue_valid;
  logic           [   EntIdxW-1:0] fetch_issue_idx;
  logic                            fetch_issue_two;
  logic           [   EntIdxW-1:0] land_view_idx;
  logic           [ StoreIdxW-1:0] land_first;
  logic           [ StoreIdxW-1:0] land_second;
  logic                            land_valid;
  logic           [   EntIdxW-1:0] land_idx;
  logic           [ StoreIdxW-1:0] land_store_idx;
  logic                            land_final;
  logic                            land_ticket_held;
  logic           [PayTicketW-1:0] land_ticket;
  logic                            store_wr_en;
  logic           [ StoreIdxW-1:0] store_wr_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // The reserved top bits are not stored
  logic           [     DataW-1:0] store_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tickets
  logic                            tk_table_valid;
  logic           [PayTicketW-1:0] tk_table_ticket;
  logic                            tk_seg_valid;
  logic           [PayTicketW-1:0] tk_seg_ticket;
  logic                            tk_issue_valid;
  logic           [PayTicketW-1:0] tk_issue_ticket;
  logic                            tk_stale_valid;
  logic           [PayTicketW-1:0] tk_stale_ticket;

  // Walker
  logic           [ActEntries-1:0] drain_want;
  logic           [ActEntries-1:0] err_want;
  logic           [   EntIdxW-1:0] walk_idx;
  logic                            walk_valid;
  logic           [      QpnW-1:0] walk_qpn;
  logic                            walk_active;
  logic           [  WqeListW-1:0] walk_list_len;
  logic           [ StoreIdxW-1:0] walk_head;
  logic           [  RingIdxW-1:0] walk_retire_idx;
  logic                            walk_head_sent;
  logic                            walk_head_landed;
  logic                            walk_head_started;
  logic                            walk_head_rdat;
  logic                            walk_head_cut;
  logic                            walk_head_err;
  logic           [      PsnW-1:0] walk_head_last_psn;
  logic                            walk_next_sent;
  logic                            walk_next_rdat;
  logic                            walk_next_cut;
  logic                            walk_next_err;
  logic           [      PsnW-1:0] walk_next_last_psn;
  cqe_status_e                     walk_err_status;
  logic                            walk_una_valid;
  logic           [      PsnW-1:0] walk_una;
  logic                            walk_halt_valid;
  logic                            walk_halt_ahead;
  logic                            walk_free_valid;
  logic                            walk_free_ready;
  logic                            walk_free_retired;
  logic                            walk_free_err;
  logic                            walk_free_unsent;
  logic                            walk_free_sized;
  logic           [      PsnW-1:0] walk_free_last_psn;
  logic                            ahead_end_valid;
  logic           [   EntIdxW-1:0] ahead_end_idx;
  logic                            ahead_end_gap;
  logic                            walk_claim;
  logic                            walk_hold;
  logic                            walk_rd_en;
  logic           [ StoreIdxW-1:0] walk_rd_addr;
  logic                            walk_cpl_valid;
  logic                            walk_cpl_ready;
  sch_cpl_req_t                    walk_cpl;
  logic                            li_cpl_valid;
  logic                            li_cpl_ready;
  sch_cpl_req_t                    li_cpl;
  logic                            li_hold_valid;
  logic           [   EntIdxW-1:0] li_hold_idx;
  logic                            cpl_hold;
  logic           [           4:0] cpl_out_q;
  logic                            cpl_none_out;
  logic                            cpl_issue;
  logic                            cpl_stale;
  logic           [      PsnW-1:0] walk_head_first;
  mtu_code_t                       walk_mtu;
  logic                            walk_quiet;
  logic                            rewind_valid;
  sch_rewind_t                     rewind;

  // Wake list
  logic                            wake_room;
  logic                            wake_valid;
  logic                            wake_ready;
  logic           [      QpnW-1:0] wake_qpn;
  logic                            wake_push;
  logic           [      QpnW-1:0] wake_push_qpn;
  logic           [     TimeW-1:0] wake_push_tick;
  logic           [      QpnW-1:0] wake_find_qpn;
  logic                            wake_found;

  // WQE store
  logic                            store_rd_en;
  logic           [ StoreIdxW-1:0] store_rd_addr;
  logic           [     DataW-1:0] store_rd_data;

  cps_sch_adm #(
      .ActEntries(ActEntries)
  ) u_adm (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dbc_sch_note_valid_i   (dbc_sch_note_valid_i),
      .dbc_sch_note_ready_o   (dbc_sch_note_ready_o),
      .dbc_sch_note_i         (dbc_sch_note_i),
      .sch_dbc_defer_valid_o  (sch_dbc_defer_valid_o),
      .sch_dbc_defer_ready_i  (sch_dbc_defer_ready_i),
      .sch_dbc_defer_o        (sch_dbc_defer_o),
      .sch_dbc_room_o         (sch_dbc_room_o),
      .dbc_sch_defer_pending_i(dbc_sch_defer_pending_i),
      .wake_valid_i           (wake_valid),
      .wake_ready_o           (wake_ready),
      .wake_qpn_i             (wake_qpn),
      .wake_push_o            (wake_push),
      .wake_push_qpn_o        (wake_push_qpn),
      .wake_push_tick_o       (wake_push_tick),
      .wake_room_i            (wake_room),
      .wake_find_qpn_o        (wake_find_qpn),
      .wake_found_i           (wake_found),
      .tick_i                 (rqc_sch_tick_i),
      .sch_ctx_req_valid_o    (sch_ctx_req_valid_o),
      .sch_ctx_req_ready_i    (sch_ctx_req_ready_i),
      .sch_ctx_req_o          (sch_ctx_req_o),
      .ctx_sch_rsp_valid_i    (ctx_sch_rsp_valid_i),
      .ctx_sch_rsp_i          (ctx_sch_rsp_i),
      .note_qpn_o             (note_qpn),
      .note_hit_i             (note_hit),
      .note_hit_idx_i         (note_hit_idx),
      .note_hit_exit_i        (note_hit_exit),
      .note_upd_valid_o       (note_upd_valid),
      .note_upd_idx_o         (note_upd_idx),
      .note_upd_sq_pi_o       (note_upd_sq_pi),
      .note_upd_drain_o       (note_upd_drain),
      .free_any_i             (free_any),
      .free_idx_i             (free_idx),
      .adm_alloc_valid_o      (adm_alloc_valid),
      .adm_alloc_idx_o        (adm_alloc_idx),
      .adm_alloc_qpn_o        (adm_alloc_qpn),
      .adm_load_valid_o       (adm_load_valid),
      .adm_load_idx_o         (adm_load_idx),
      .adm_load_o             (adm_load),
      .adm_exit_valid_o       (adm_exit_valid),
      .adm_exit_idx_o         (adm_exit_idx),
      .adm_free_valid_o       (adm_free_valid),
      .adm_free_idx_o         (adm_free_idx),
      .exit_want_i            (exit_want),
      .exit_idx_o             (exit_idx),
      .exit_info_i            (exit_info),
      .sch_cqe_drained_valid_o(sch_cqe_drained_valid_o),
      .sch_cqe_drained_ready_i(sch_cqe_drained_ready_i),
      .sch_cqe_drained_qpn_o  (sch_cqe_drained_qpn_o),
      .sch_cqe_drained_cqn_o  (sch_cqe_drained_cqn_o)
  );

  cps_sch_table #(
      .ActEntries(ActEntries)
  ) u_table (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .defer_pending_i       (dbc_sch_defer_pending_i),
      .wake_room_i           (wake_room),
      .tick_i                (rqc_sch_tick_i),
      .adm_alloc_valid_i     (adm_alloc_valid),
      .adm_alloc_idx_i       (adm_alloc_idx),
      .adm_alloc_qpn_i       (adm_alloc_qpn),
      .adm_load_valid_i      (adm_load_valid),
      .adm_load_idx_i        (adm_load_idx),
      .adm_load_i            (adm_load),
      .adm_exit_valid_i      (adm_exit_valid),
      .adm_exit_idx_i        (adm_exit_idx),
      .adm_free_valid_i      (adm_free_valid),
      .adm_free_idx_i        (adm_free_idx),
      .free_any_o            (free_any),
      .free_idx_o            (free_idx),
      .exit_want_o           (exit_want),
      .exit_idx_i            (exit_idx),
      .exit_info_o           (exit_info),
      .note_qpn_i            (note_qpn),
      .note_hit_o            (note_hit),
      .note_hit_idx_o        (note_hit_idx),
      .note_hit_exit_o       (note_hit_exit),
      .note_upd_valid_i      (note_upd_valid),
      .note_upd_idx_i        (note_upd_idx),
      .note_upd_sq_pi_i      (note_upd_sq_pi),
      .note_upd_drain_i      (note_upd_drain),
      .dbc_epoch_note_valid_i(dbc_epoch_note_valid_i),
      .dbc_epoch_note_i      (dbc_epoch_note_i),
      .rqc_epoch_note_valid_i(rqc_epoch_note_valid_i),
      .rqc_epoch_note_i      (rqc_epoch_note_i),
      .pick_ready_o          (pick_ready),
      .pick_valid_i          (pick_valid),
      .pick_idx_i            (pick_idx),
      .info_idx_i            (info_idx),
      .info_o                (info),
      .seg_upd_valid_i       (seg_upd_valid),
      .seg_upd_i             (seg_upd),
      .view_idx_i            (view_idx),
      .view_epoch_o          (view_epoch),
      .view_drop_o           (view_drop),
      .view_head_first_o     (view_head_first),
      .retire_note_valid_o   (sch_txb_retire_note_valid_o),
      .retire_note_o         (sch_txb_retire_note_o),
      .job_done_valid_i      (job_done_valid),
      .job_done_ready_o      (job_done_ready),
      .job_done_i            (job_done),
      .fetch_want_o          (fetch_want),
      .fetch_view_idx_i      (fetch_view_idx),
      .fetch_sq_base_o       (fetch_sq_base),
      .fetch_sq_log_size_o   (fetch_sq_log_size),
      .fetch_idx_o           (fetch_idx),
      .fetch_sq_pi_o         (fetch_sq_pi),
      .store_alloc_any_o     (store_alloc_any),
      .fetch_start_valid_i   (fetch_start_valid),
      .fetch_start_idx_i     (fetch_start_idx),
      .fetch_alloc_valid_i   (fetch_alloc_valid),
      .fetch_alloc_idx_i     (fetch_alloc_idx),
      .fetch_alloc_first_i   (fetch_alloc_first),
      .fetch_issue_valid_i   (fetch_issue_valid),
      .fetch_issue_idx_i     (fetch_issue_idx),
      .fetch_issue_two_i     (fetch_issue_two),
      .land_view_idx_i       (land_view_idx),
      .land_first_o          (land_first),
      .land_second_o         (land_second),
      .land_valid_i          (land_valid),
      .land_idx_i            (land_idx),
      .land_store_idx_i      (land_store_idx),
      .land_final_i          (land_final),
      .land_ticket_held_i    (land_ticket_held),
      .land_ticket_i         (land_ticket),
      .drain_want_o          (drain_want),
      .err_want_o            (err_want),
      .walk_idx_i            (walk_idx),
      .walk_valid_o          (walk_valid),
      .walk_qpn_o            (walk_qpn),
      .walk_active_o         (walk_active),
      .walk_list_len_o       (walk_list_len),
      .walk_head_o           (walk_head),
      .walk_retire_idx_o     (walk_retire_idx),
      .walk_head_sent_o      (walk_head_sent),
      .walk_head_landed_o    (walk_head_landed),
      .walk_head_started_o   (walk_head_started),
      .walk_head_rdat_o      (walk_head_rdat),
      .walk_head_cut_o       (walk_head_cut),
      .walk_head_err_o       (walk_head_err),
      .walk_head_last_psn_o  (walk_head_last_psn),
      .walk_next_sent_o      (walk_next_sent),
      .walk_next_rdat_o      (walk_next_rdat),
      .walk_next_cut_o       (walk_next_cut),
      .walk_next_err_o       (walk_next_err),
      .walk_next_last_psn_o  (walk_next_last_psn),
      .walk_err_status_o     (walk_err_status),
      .walk_una_valid_i      (walk_una_valid),
      .walk_una_i            (walk_una),
      .walk_halt_valid_i     (walk_halt_valid),
      .walk_halt_ahead_i     (walk_halt_ahead),
      .walk_free_valid_i     (walk_free_valid),
      .walk_free_ready_o     (walk_free_ready),
      .walk_free_retired_i   (walk_free_retired),
      .walk_free_err_i       (walk_free_err),
      .walk_free_unsent_i    (walk_free_unsent),
      .walk_free_sized_i     (walk_free_sized),
      .walk_free_last_psn_i  (walk_free_last_psn),
      .ahead_end_valid_i     (ahead_end_valid),
      .ahead_end_idx_i       (ahead_end_idx),
      .ahead_end_gap_i       (ahead_end_gap),
      .walk_head_first_o     (walk_head_first),
      .walk_mtu_o            (walk_mtu),
      .walk_quiet_o          (walk_quiet),
      .rewind_valid_i        (rewind_valid),
      .rewind_i              (rewind),
      .wake_valid_i          (rqc_sch_wake_valid_i & rqc_sch_wake_held_i),
      .wake_idx_i            (rqc_sch_wake_idx_i),
      .tk_free_valid_o       (tk_table_valid),
      .tk_free_ticket_o      (tk_table_ticket),
      .psn_idx_i             (rqc_sch_psn_idx_i),
      .next_psn_o            (sch_rqc_next_psn_o),
      .retx_o                (sch_rqc_retx_o),
      .retx_end_o            (sch_rqc_retx_end_o),
      .resume_o              (sch_rqc_resume_o),
      .flight_i              (flight),
      .park_valid_o          (sch_rqc_park_valid_o),
      .park_idx_o            (sch_rqc_park_idx_o),
      .nak_valid_o           (sch_rqc_nak_valid_o),
      .nak_idx_o             (sch_rqc_nak_idx_o),
      .nak_qpn_o             (sch_rqc_nak_qpn_o)
  );

  cps_sch_fetch #(
      .ActEntries(ActEntries)
  ) u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fetch_want_i          (fetch_want),
      .fetch_view_idx_o      (fetch_view_idx),
      .sq_base_i             (fetch_sq_base),
      .sq_log_size_i         (fetch_sq_log_size),
      .fetch_idx_i           (fetch_idx),
      .sq_pi_i               (fetch_sq_pi),
      .store_alloc_any_i     (store_alloc_any),
      .fetch_start_valid_o   (fetch_start_valid),
      .fetch_start_idx_o     (fetch_start_idx),
      .fetch_alloc_valid_o   (fetch_alloc_valid),
      .fetch_alloc_idx_o     (fetch_alloc_idx),
      .fetch_alloc_first_o   (fetch_alloc_first),
      .fetch_issue_valid_o   (fetch_issue_valid),
      .fetch_issue_idx_o     (fetch_issue_idx),
      .fetch_issue_two_o     (fetch_issue_two),
      .sch_dma_rd_req_valid_o(sch_dma_rd_req_valid_o),
      .sch_dma_rd_req_ready_i(sch_dma_rd_req_ready_i),
      .sch_dma_rd_req_o      (sch_dma_rd_req_o),
      .dma_rd_rsp_valid_i    (dma_rd_rsp_valid_i),
      .dma_rd_rsp_i          (dma_rd_rsp_i),
      .land_view_idx_o       (land_view_idx),
      .land_first_i          (land_first),
      .land_second_i         (land_second),
      .land_valid_o          (land_valid),
      .land_idx_o            (land_idx),
      .land_store_idx_o      (land_store_idx),
      .land_final_o          (land_final),
      .land_ticket_held_o    (land_ticket_held),
      .land_ticket_o         (land_ticket),
      .store_wr_en_o         (store_wr_en),
      .store_wr_addr_o       (store_wr_addr),
      .store_wr_data_o       (store_wr_data),
      .tk_table_valid_i      (tk_table_valid),
      .tk_table_ticket_i     (tk_table_ticket),
      .tk_seg_valid_i        (tk_seg_valid),
      .tk_seg_ticket_i       (tk_seg_ticket),
      .tk_issue_valid_i      (tk_issue_valid),
      .tk_issue_ticket_i     (tk_issue_ticket),
      .tk_stale_valid_i      (tk_stale_valid),
      .tk_stale_ticket_i     (tk_stale_ticket),
      .sch_dma_free_valid_o  (sch_dma_free_valid_o),
      .sch_dma_free_ready_i  (sch_dma_free_ready_i),
      .sch_dma_free_ticket_o (sch_dma_free_ticket_o)
  );

  cps_sch_seg #(
      .ActEntries(ActEntries),
      .IssueDepth(IssueDepth),
      .RetxDepth (RetxDepth)
  ) u_seg (
      .clk               (clk),
      .rst_n             (rst_n),
      .pick_ready_i      (pick_ready & ~(ActEntries'(walk_hold) << walk_idx)),
      .walk_claim_i      (walk_claim),
      .issue_space_i     (issue_space),
      .retx_space_i      (retx_space),
      .li_hold_valid_i   (li_hold_valid),
      .li_hold_idx_i     (li_hold_idx),
      .retx_mark_valid_i (rewind_valid & ~rewind.park),
      .retx_mark_idx_i   (walk_idx),
      .pick_valid_o      (pick_valid),
      .pick_idx_o        (pick_idx),
      .info_idx_o        (info_idx),
      .info_i            (info),
      .store_rd_en_o     (seg_rd_en),
      .store_rd_addr_o   (seg_rd_addr),
      .store_rd_data_i   (store_rd_data),
      .seg_upd_valid_o   (seg_upd_valid),
      .seg_upd_o         (seg_upd),
      .issue_push_valid_o(issue_push_valid),
      .issue_push_retx_o (issue_push_retx),
      .issue_push_o      (issue_push),
      .issue_push_ahn_o  (issue_push_ahn),
      .issue_push_mtt_o  (issue_push_mtt),
      .tk_free_valid_o   (tk_seg_valid),
      .tk_free_ticket_o  (tk_seg_ticket)
  );

  cps_sch_issue #(
      .ActEntries(ActEntries),
      .IssueDepth(IssueDepth),
      .RetxDepth   (RetxDepth),
      .TxbReqDepth (TxbReqDepth),
      .TxbRetxDepth(TxbRetxDepth)
  ) u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .push_valid_i            (issue_push_valid),
      .push_retx_i             (issue_push_retx),
      .push_i                  (issue_push),
      .push_ahn_i              (issue_push_ahn),
      .push_mtt_i              (issue_push_mtt),
      .space_o                 (issue_space),
      .retx_space_o            (retx_space),
      .sch_ctx_ah_req_valid_o  (sch_ctx_ah_req_valid_o),
      .sch_ctx_ah_req_ready_i  (sch_ctx_ah_req_ready_i),
      .sch_ctx_ah_req_o        (sch_ctx_ah_req_o),
      .ctx_sch_ah_rsp_valid_i  (ctx_sch_ah_rsp_valid_i),
      .ctx_sch_ah_rsp_i        (ctx_sch_ah_rsp_i),
      .sch_mtt_req_valid_o     (sch_mtt_req_valid_o),
      .sch_mtt_req_ready_i     (sch_mtt_req_ready_i),
      .sch_mtt_req_o           (sch_mtt_req_o),
      .mtt_sch_rsp_valid_i     (mtt_sch_rsp_valid_i),
      .mtt_sch_rsp_ready_o     (mtt_sch_rsp_ready_o),
      .mtt_sch_rsp_i           (mtt_sch_rsp_i),
      .sch_mtt_cancel_o        (sch_mtt_cancel_o),
      .sch_mtt_retx_req_valid_o(sch_mtt_retx_req_valid_o),
      .sch_mtt_retx_req_ready_i(sch_mtt_retx_req_ready_i),
      .sch_mtt_retx_req_o      (sch_mtt_retx_req_o),
      .mtt_sch_retx_rsp_valid_i(mtt_sch_retx_rsp_valid_i),
      .mtt_sch_retx_rsp_ready_o(mtt_sch_retx_rsp_ready_o),
      .mtt_sch_retx_rsp_i      (mtt_sch_retx_rsp_i),
      .sch_mtt_retx_cancel_o   (sch_mtt_retx_cancel_o),
      .sch_dma_pay_req_valid_o (sch_dma_pay_req_valid_o),
      .sch_dma_pay_req_ready_i (sch_dma_pay_req_ready_i),
      .sch_dma_pay_req_o       (sch_dma_pay_req_o),
      .dma_sch_pay_taken_i     (dma_sch_pay_taken_i),
      .dma_sch_pay_ticket_i    (dma_sch_pay_ticket_i),
      .sch_txb_req_valid_o     (sch_txb_req_valid_o),
      .sch_txb_req_ready_i     (sch_txb_req_ready_i),
      .sch_txb_req_o           (sch_txb_req_o),
      .sch_txb_retx_valid_o    (sch_txb_retx_valid_o),
      .sch_txb_retx_ready_i    (sch_txb_retx_ready_i),
      .sch_txb_retx_o          (sch_txb_retx_o),
      .sch_rqc_sent_valid_o    (sch_rqc_sent_valid_o),
      .sch_rqc_sent_o          (sch_rqc_sent_o),
      .txb_sch_req_pop_i       (txb_sch_req_pop_i),
      .txb_sch_retx_pop_i      (txb_sch_retx_pop_i),
      .txb_sch_drop_i          (txb_sch_drop_i),
      .txb_sch_sent_i          (txb_sch_sent_i),
      .flight_o                (flight),
      .cpl_hold_i              (cpl_hold),
      .cpl_issue_o             (cpl_issue),
      .cpl_stale_o             (cpl_stale),
      .sch_mtt_inv_req_valid_o (sch_mtt_inv_req_valid_o),
      .sch_mtt_inv_req_ready_i (sch_mtt_inv_req_ready_i),
      .sch_mtt_inv_req_o       (sch_mtt_inv_req_o),
      .mtt_sch_inv_rsp_valid_i (mtt_sch_inv_rsp_valid_i),
      .mtt_sch_inv_rsp_i       (mtt_sch_inv_rsp_i),
      .li_cpl_valid_o          (li_cpl_valid),
      .li_cpl_ready_i          (li_cpl_ready),
      .li_cpl_o                (li_cpl),
      .li_hold_valid_o         (li_hold_valid),
      .li_hold_idx_o           (li_hold_idx),
      .dbc_epoch_note_valid_i  (dbc_epoch_note_valid_i),
      .dbc_epoch_note_i        (dbc_epoch_note_i),
      .rqc_epoch_note_valid_i  (rqc_epoch_note_valid_i),
      .rqc_epoch_note_i        (rqc_epoch_note_i),
      .view_idx_o              (view_idx),
      .view_epoch_i            (view_epoch),
      .view_drop_i             (view_drop),
      .view_head_first_i       (view_head_first),
      .retire_valid_i          (sch_txb_retire_note_valid_o),
      .retire_i                (sch_txb_retire_note_o),
      .job_done_valid_o        (job_done_valid),
      .job_done_ready_i        (job_done_ready),
      .job_done_o              (job_done),
      .tk_free_valid_o         (tk_issue_valid),
      .tk_free_ticket_o        (tk_issue_ticket),
      .tk_stale_valid_o        (tk_stale_valid),
      .tk_stale_ticket_o       (tk_stale_ticket)
  );

  cps_sch_walk #(
      .ActEntries(ActEntries)
  ) u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rqc_sch_retire_valid_i(rqc_sch_retire_valid_i),
      .rqc_sch_retire_ready_o(rqc_sch_retire_ready_o),
      .rqc_sch_retire_i      (rqc_sch_retire_i),
      .sch_rqc_rec_valid_o   (sch_rqc_rec_valid_o),
      .sch_rqc_rec_ready_i   (sch_rqc_rec_ready_i),
      .sch_rqc_rec_o         (sch_rqc_rec_o),
      .sch_rqc_stop_o        (sch_rqc_stop_o),
      .cpl_valid_o           (walk_cpl_valid),
      .cpl_ready_i           (walk_cpl_ready),
      .cpl_o                 (walk_cpl),
      .drain_want_i          (drain_want),
      .err_want_i            (err_want & {ActEntries{cpl_none_out}}),
      .walk_idx_o            (walk_idx),
      .walk_valid_i          (walk_valid),
      .walk_qpn_i            (walk_qpn),
      .walk_active_i         (walk_active),
      .walk_list_len_i       (walk_list_len),
      .walk_head_first_i     (walk_head_first),
      .walk_mtu_i            (walk_mtu),
      .walk_quiet_i          (walk_quiet),
      .tick_i                (rqc_sch_tick_i),
      .rewind_valid_o        (rewind_valid),
      .rewind_o              (rewind),
      .walk_head_i           (walk_head),
      .walk_retire_idx_i     (walk_retire_idx),
      .walk_head_sent_i      (walk_head_sent),
      .walk_head_landed_i    (walk_head_landed),
      .walk_head_started_i   (walk_head_started),
      .walk_head_rdat_i      (walk_head_rdat),
      .walk_head_cut_i       (walk_head_cut),
      .walk_head_err_i       (walk_head_err),
      .walk_head_last_psn_i  (walk_head_last_psn),
      .walk_next_sent_i      (walk_next_sent),
      .walk_next_rdat_i      (walk_next_rdat),
      .walk_next_cut_i       (walk_next_cut),
      .walk_next_err_i       (walk_next_err),
      .walk_next_last_psn_i  (walk_next_last_psn),
      .walk_err_status_i     (walk_err_status),
      .walk_una_valid_o      (walk_una_valid),
      .walk_una_o            (walk_una),
      .walk_halt_valid_o     (walk_halt_valid),
      .walk_halt_ahead_o     (walk_halt_ahead),
      .walk_free_valid_o     (walk_free_valid),
      .walk_free_ready_i     (walk_free_ready),
      .walk_free_retired_o   (walk_free_retired),
      .walk_free_err_o       (walk_free_err),
      .walk_free_unsent_o    (walk_free_unsent),
      .walk_free_sized_o     (walk_free_sized),
      .walk_free_last_psn_o  (walk_free_last_psn),
      .ahead_end_valid_o     (ahead_end_valid),
      .ahead_end_idx_o       (ahead_end_idx),
      .ahead_end_gap_o       (ahead_end_gap),
      .walk_claim_o          (walk_claim),
      .walk_hold_o           (walk_hold),
      .store_rd_en_o         (walk_rd_en),
      .store_rd_addr_o       (walk_rd_addr),
      .store_rd_data_i       (store_rd_data)
  );

  // WQE store: the walker reads only in a cycle the segmenter leaves free
  assign store_rd_en   = seg_rd_en | walk_rd_en;
  assign store_rd_addr = walk_rd_en ? walk_rd_addr : seg_rd_addr;

  // The 160 entries sit in a bank of 128 and a bank of 32, so that each bank
  // fills whole macros of its own shape. One bank of 160 would take three
  // rows of the 64-deep macro, 16 Kbit more.
  localparam int unsigned StoreLowEntries = 128;
  localparam int unsigned StoreHighEntries = WqeStoreEntries - StoreLowEntries;
  localparam int unsigned StoreLowW = $clog2(StoreLowEntries);
  localparam int unsigned StoreHighW = $clog2(StoreHighEntries);
  // The WQE's top 16 bits are reserved (rsvd0), so the store leaves them out,
  // and the high bank takes eleven of the 46-bit macros instead of twelve
  localparam int unsigned StoreW = DataW - 16;

  logic                  store_wr_high;
  logic                  store_rd_high;
  logic                  store_rd_high_q;
  logic [StoreHighW-1:0] store_wr_high_addr;
  logic [StoreHighW-1:0] store_rd_high_addr;
  logic [    StoreW-1:0] store_low_rd_data;
  logic [    StoreW-1:0] store_high_rd_data;

  assign store_wr_high      = (store_wr_addr >= StoreIdxW'(StoreLowEntries));
  assign store_rd_high      = (store_rd_addr >= StoreIdxW'(StoreLowEntries));
  assign store_wr_high_addr = StoreHighW'(store_wr_addr - StoreIdxW'(StoreLowEntries));
  assign store_rd_high_addr = StoreHighW'(store_rd_addr - StoreIdxW'(StoreLowEntries));

  cps_ram_1r1w #(
      .Depth(StoreLowEntries),
      .Width(StoreW)
  ) u_store_low (
      .clk      (clk),
      .wr_en_i  (store_wr_en & ~store_wr_high),
      .wr_addr_i(store_wr_addr[StoreLowW-1:0]),
      .wr_data_i(store_wr_data[StoreW-1:0]),
      .rd_en_i  (store_rd_en & ~store_rd_high),
      .rd_addr_i(store_rd_addr[StoreLowW-1:0]),
      .rd_data_o(store_low_rd_data)
  );

  cps_ram_1r1w #(
      .Depth(StoreHighEntries),
      .Width(StoreW)
  ) u_store_high (
      .clk      (clk),
      .wr_en_i  (store_wr_en & store_wr_high),
      .wr_addr_i(store_wr_high_addr),
      .wr_data_i(store_wr_data[StoreW-1:0]),
      .rd_en_i  (store_rd_en & store_rd_high),
      .rd_addr_i(store_rd_high_addr),
      .rd_data_o(store_high_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_rd_high_q <= 1'b0;
    end else if (store_rd_en) begin
      store_rd_high_q <= store_rd_high;
    end
  end

  assign store_rd_data = DataW'(store_rd_high_q ? store_high_rd_data : store_low_rd_data);

  // Completions for requester completion. A UC or UD send completes in the
  // builder once its packet is out, so an error completion of the walker,
  // which follows it in SQ order, waits until every such completion handed
  // out has come back. New ones are held meanwhile, so the wait is short.
  logic         cpl_in_valid;
  logic         cpl_in_ready;
  sch_cpl_req_t cpl_in;
  logic         cpl_back;

  // An early error completion of a UC message was never handed out
  assign cpl_back = txb_sch_cpl_valid_i & txb_sch_cpl_ready_o & ~txb_sch_cpl_i.early;

  // The walker starts an error walk only when none is out, and no new one is
  // handed out while an error waits, so the walker never waits on the builder
  // with a walk in hand, where a retire request from requester completion
  // could be waiting on it.
  assign cpl_hold = |err_want;
  assign cpl_none_out = (cpl_out_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_out_q <= '0;
    end else if (cpl_issue || cpl_stale || cpl_back || txb_sch_cpl_drop_i) begin
      cpl_out_q <= cpl_out_q + CplOutW'(cpl_issue) - CplOutW'(cpl_stale) - CplOutW'(cpl_back) -
          CplOutW'(txb_sch_cpl_drop_i);
    end
  end

  // A local invalidate completes from the issue stage with the same wait
  assign cpl_in_valid = txb_sch_cpl_valid_i | ((walk_cpl_valid | li_cpl_valid) & (cpl_out_q == '0));
  assign cpl_in = txb_sch_cpl_valid_i ? txb_sch_cpl_i : li_cpl_valid ? li_cpl : walk_cpl;
  assign txb_sch_cpl_ready_o = cpl_in_ready;
  assign li_cpl_ready = cpl_in_ready & ~txb_sch_cpl_valid_i & (cpl_out_q == '0);
  assign walk_cpl_ready = cpl_in_ready & ~txb_sch_cpl_valid_i & ~li_cpl_valid & (cpl_out_q == '0);

  cps_skid #(
      .Width($bits(sch_cpl_req_t))
  ) u_cpl_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (cpl_in_valid),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_in),
      .out_valid_o(sch_rqc_cpl_valid_o),
      .out_ready_i(sch_rqc_cpl_ready_i),
      .out_data_o (sch_rqc_cpl_o)
  );

  cps_sch_wake #(
      .Entries(WakeEntries)
  ) u_wake (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick_i       (rqc_sch_tick_i),
      .room_o       (wake_room),
      .push_valid_i (wake_push),
      .push_qpn_i   (wake_push_qpn),
      .push_tick_i  (wake_push_tick),
      .find_qpn_i   (wake_find_qpn),
      .found_o      (wake_found),
      .early_valid_i(rqc_sch_wake_valid_i),
      .early_qpn_i  (rqc_sch_wake_qpn_i),
      .wake_valid_o (wake_valid),
      .wake_ready_i (wake_ready),
      .wake_qpn_o   (wake_qpn)
  );

endmodule
