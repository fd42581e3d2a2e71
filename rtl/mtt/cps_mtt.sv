// Memory translation and protection unit.
// Five lookup ports (two for the scheduler's packets and retransmissions, rsp
// for remote and receive keys, rdr for READ and atomic keys, rqc for the local
// keys of READ responses and atomic results) share one pipeline over a
// 32-entry key cache and a translation cache of
// page-table lines. Key entries and page-table lines are read through the
// DMA as whole 64 B lines. Invalidations from dbc and rsp patch the host key
// entry through the DMA write port and are answered once the accesses
// translated before them are behind a DMA fence.
module cps_mtt
  import cps_pkg::*;
  import cps_mtt_int_pkg::*;
#(
    parameter int unsigned XLATE_ENTRIES = 512
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // Only the key table base is needed here
    input cfg_t dbc_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lookups
    input  logic     sch_mtt_req_valid_i,
    output logic     sch_mtt_req_ready_o,
    input  mtt_req_t sch_mtt_req_i,
    output logic     mtt_sch_rsp_valid_o,
    input  logic     mtt_sch_rsp_ready_i,
    output mtt_rsp_t mtt_sch_rsp_o,
    input  logic     sch_mtt_cancel_i,
    input  logic     sch_mtt_retx_req_valid_i,
    output logic     sch_mtt_retx_req_ready_o,
    input  mtt_req_t sch_mtt_retx_req_i,
    output logic     mtt_sch_retx_rsp_valid_o,
    input  logic     mtt_sch_retx_rsp_ready_i,
    output mtt_rsp_t mtt_sch_retx_rsp_o,
    input  logic     sch_mtt_retx_cancel_i,
    input  logic     rsp_mtt_req_valid_i,
    output logic     rsp_mtt_req_ready_o,
    input  mtt_req_t rsp_mtt_req_i,
    output logic     mtt_rsp_rsp_valid_o,
    input  logic     mtt_rsp_rsp_ready_i,
    output mtt_rsp_t mtt_rsp_rsp_o,
    input  logic     rdr_mtt_req_valid_i,
    output logic     rdr_mtt_req_ready_o,
    input  mtt_req_t rdr_mtt_req_i,
    output logic     mtt_rdr_rsp_valid_o,
    input  logic     mtt_rdr_rsp_ready_i,
    output mtt_rsp_t mtt_rdr_rsp_o,
    input  logic     rqc_mtt_req_valid_i,
    output logic     rqc_mtt_req_ready_o,
    input  mtt_req_t rqc_mtt_req_i,
    output logic     mtt_rqc_rsp_valid_o,
    input  logic     mtt_rqc_rsp_ready_i,
    output mtt_rsp_t mtt_rqc_rsp_o,

    // Invalidation
    input  logic         dbc_mtt_inv_req_valid_i,
    output logic         dbc_mtt_inv_req_ready_o,
    input  mtt_inv_req_t dbc_mtt_inv_req_i,
    output logic         mtt_dbc_inv_rsp_valid_o,
    output mtt_inv_rsp_t mtt_dbc_inv_rsp_o,
    input  logic         rsp_mtt_inv_req_valid_i,
    output logic         rsp_mtt_inv_req_ready_o,
    input  mtt_inv_req_t rsp_mtt_inv_req_i,
    output logic         mtt_rsp_inv_rsp_valid_o,
    output mtt_inv_rsp_t mtt_rsp_inv_rsp_o,
    input  logic         sch_mtt_inv_req_valid_i,
    output logic         sch_mtt_inv_req_ready_o,
    input  mtt_inv_req_t sch_mtt_inv_req_i,
    output logic         mtt_sch_inv_rsp_valid_o,
    output mtt_inv_rsp_t mtt_sch_inv_rsp_o,

    // Translations kept after their answer, reaching the DMA or dropped. The
    // responder also tells whether its key check table holds a lookup of the
    // key under invalidation, and when the last of those has left it.
    output logic               mtt_rsp_inv_accept_o,
    output logic [KeyIdxW-1:0] mtt_rsp_inv_idx_o,
    input  logic               rsp_mtt_active_i,
    input  logic               rsp_mtt_settle_i,
    input  logic               rsp_mtt_keep_i,
    input  logic               rsp_mtt_used_i,
    input  logic [        1:0] rsp_mtt_drop_i,
    input  logic               rdr_mtt_keep_i,
    input  logic               rdr_mtt_used_i,
    input  logic               rdr_mtt_drop_i,
    input  logic               rqc_mtt_keep_i,
    input  logic               rqc_mtt_used_i,

    // DMA
    output logic                          mtt_dma_rd_req_valid_o,
    input  logic                          mtt_dma_rd_req_ready_i,
    output dma_rd_req_t                   mtt_dma_rd_req_o,
    input  logic                          dma_rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // fills are aligned lines, beat and ticket fields idle
    input  dma_rd_rsp_t                   dma_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          mtt_dma_wr_req_valid_o,
    input  logic                          mtt_dma_wr_req_ready_i,
    output dma_wr_req_t                   mtt_dma_wr_req_o,
    output logic                          mtt_dma_wr_beat_valid_o,
    input  logic                          mtt_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  mtt_dma_wr_beat_o,
    input  logic                          dma_mtt_wr_done_i,
    input  logic                          dma_mtt_wr_done_error_i,
    input  logic         [DmaCookieW-1:0] dma_mtt_wr_done_cookie_i,
    output logic                          mtt_dma_fence_valid_o,
    input  logic                          mtt_dma_fence_ready_i,
    input  logic                          dma_mtt_fence_done_i
);

  localparam int unsigned Sets = XLATE_ENTRIES / (Ways * PtesPerLine);
  localparam int unsigned SetW = (Sets > 1) ? $clog2(Sets) : 1;

  typedef struct packed {
    logic [KeySlotW-1:0] slot;
    logic [KeyIdxW-1:0]  idx;
  } key_fill_t;

  typedef struct packed {
    logic [PtFillW-1:0]   id;
    logic [HostAddrW-1:0] base;
    logic [PtLineW-1:0]   line;
  } pt_fill_t;

  typedef struct packed {
    logic                  failed;
    logic [DmaCookieW-1:0] cookie;
    logic [DataW-1:0]      data;
  } fill_data_t;

  // Lookup ports
  logic     [Ports-1:0] req_valid;
  logic     [Ports-1:0] req_ready;
  mtt_req_t [Ports-1:0] req;
  logic     [Ports-1:0] rsp_valid;
  logic     [Ports-1:0] rsp_ready;
  mtt_rsp_t [Ports-1:0] rsp;
  logic     [Ports-1:0] cancel;

  assign req_valid = {
    sch_mtt_retx_req_valid_i,
    rqc_mtt_req_valid_i,
    rdr_mtt_req_valid_i,
    rsp_mtt_req_valid_i,
    sch_mtt_req_valid_i
  };
  assign req = {sch_mtt_retx_req_i, rqc_mtt_req_i, rdr_mtt_req_i, rsp_mtt_req_i, sch_mtt_req_i};
  assign rsp_ready = {
    mtt_sch_retx_rsp_ready_i,
    mtt_rqc_rsp_ready_i,
    mtt_rdr_rsp_ready_i,
    mtt_rsp_rsp_ready_i,
    mtt_sch_rsp_ready_i
  };
  assign cancel = {sch_mtt_retx_cancel_i, 3'b000, sch_mtt_cancel_i};
  assign sch_mtt_req_ready_o = req_ready[PortSch];
  assign sch_mtt_retx_req_ready_o = req_ready[PortRetx];
  assign rsp_mtt_req_ready_o = req_ready[PortRsp];
  assign rdr_mtt_req_ready_o = req_ready[PortRdr];
  assign rqc_mtt_req_ready_o = req_ready[PortRqc];
  assign mtt_sch_rsp_valid_o = rsp_valid[PortSch];
  assign mtt_sch_retx_rsp_valid_o = rsp_valid[PortRetx];
  assign mtt_rsp_rsp_valid_o = rsp_valid[PortRsp];
  assign mtt_rdr_rsp_valid_o = rsp_valid[PortRdr];
  assign mtt_rqc_rsp_valid_o = rsp_valid[PortRqc];
  assign mtt_sch_rsp_o = rsp[PortSch];
  assign mtt_sch_retx_rsp_o = rsp[PortRetx];
  assign mtt_rsp_rsp_o = rsp[PortRsp];
  assign mtt_rdr_rsp_o = rsp[PortRdr];
  assign mtt_rqc_rsp_o = rsp[PortRqc];

  // Key cache wiring
  logic          [ KeyIdxW-1:0] key_lookup_idx;
  logic                         key_lookup_match;
  logic                         key_lookup_busy;
  logic          [KeySlotW-1:0] key_lookup_slot;
  key_fields_t                  key_lookup_fields;
  logic                         key_rd_en;
  logic          [KeySlotW-1:0] key_rd_slot;
  key_body_t                    key_rd_body;
  logic                         key_use_valid;
  logic          [KeySlotW-1:0] key_use_slot;
  logic                         key_drop_valid;
  logic          [KeySlotW-1:0] key_drop_slot;
  logic                         key_pipe_alloc;
  logic          [ KeyIdxW-1:0] key_pipe_alloc_idx;
  logic                         key_inv_alloc;
  logic                         key_victim_valid;
  logic          [KeySlotW-1:0] key_victim_slot;
  logic                         key_install_valid;
  logic          [KeySlotW-1:0] key_install_slot;
  key_entry_t                   key_install_entry;
  logic          [ KeyIdxW-1:0] inv_idx;
  logic                         inv_match;
  logic          [KeySlotW-1:0] inv_match_slot;
  logic          [KeySlotW-1:0] inv_slot;
  slot_status_e                 inv_status;
  key_fields_t                  inv_fields;
  logic                         inv_lock;
  logic                         inv_release;
  logic                         inv_drop;
  logic                         key_event;
  logic                         inv_hold;
  logic          [   Ports-1:0] port_active;
  logic          [ KeyIdxW-1:0] accept_idx;
  logic          [   Ports-1:0] port_take;

  // Translation cache wiring
  logic                         xlate_rd_en;
  logic          [    SetW-1:0] xlate_rd_set;
  xlate_tag_t                   xlate_rd_tag;
  xlate_tag_t                   xlate_cmp_tag;
  logic                         xlate_cmp_hit;
  xlate_frames_t                xlate_cmp_frames;
  logic                         xlate_cmp_pending;
  logic                         xlate_cmp_failed;
  logic                         xlate_alloc_valid;
  logic          [    SetW-1:0] xlate_alloc_set;
  xlate_tag_t                   xlate_alloc_tag;
  logic                         xlate_alloc_ready;
  logic          [ PtFillW-1:0] xlate_alloc_fill;
  logic                         xlate_install_valid;
  logic          [ PtFillW-1:0] xlate_install_fill;
  xlate_frames_t                xlate_install_frames;
  logic                         xlate_install_failed;
  logic                         poison_valid;
  logic          [ KeyIdxW-1:0] poison_idx;
  logic                         flush;
  logic                         xlate_event;

  // Fill queues
  logic                         pipe_key_fill_valid;
  logic          [KeySlotW-1:0] pipe_key_fill_slot;
  logic          [ KeyIdxW-1:0] pipe_key_fill_idx;
  logic                         inv_key_fill_valid;
  logic          [KeySlotW-1:0] inv_key_fill_slot;
  logic                         key_fill_push_ready;
  key_fill_t                    key_fill_push;
  logic                         key_fill_valid;
  logic                         key_fill_pop;
  key_fill_t                    key_fill_head;
  logic                         pt_fill_push_valid;
  logic                         pt_fill_push_ready;
  pt_fill_t                     pt_fill_push;
  logic                         pt_fill_valid;
  logic                         pt_fill_pop;
  pt_fill_t                     pt_fill_head;
  logic                         rd_req_ready;
  logic                         rd_req_push;
  dma_rd_req_t                  rd_req_next;
  logic                         fill_data_valid;
  logic                         fill_data_ready;
  fill_data_t                   fill_data_push;
  fill_data_t                   fill_data_head;

  cps_mtt_keys u_keys (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_idx_i    (key_lookup_idx),
      .lookup_match_o  (key_lookup_match),
      .lookup_busy_o   (key_lookup_busy),
      .lookup_slot_o   (key_lookup_slot),
      .lookup_fields_o (key_lookup_fields),
      .rd_en_i         (key_rd_en),
      .rd_slot_i       (key_rd_slot),
      .rd_body_o       (key_rd_body),
      .use_valid_i     (key_use_valid),
      .use_slot_i      (key_use_slot),
      .drop_valid_i    (key_drop_valid),
      .drop_slot_i     (key_drop_slot),
      .pipe_alloc_i    (key_pipe_alloc),
      .pipe_alloc_idx_i(key_pipe_alloc_idx),
      .inv_alloc_i     (key_inv_alloc),
      .inv_alloc_idx_i (inv_idx),
      .victim_valid_o  (key_victim_valid),
      .victim_slot_o   (key_victim_slot),
      .install_valid_i (key_install_valid),
      .install_slot_i  (key_install_slot),
      .install_entry_i (key_install_entry),
      .inv_idx_i       (inv_idx),
      .inv_match_o     (inv_match),
      .inv_match_slot_o(inv_match_slot),
      .inv_slot_i      (inv_slot),
      .inv_status_o    (inv_status),
      .inv_fields_o    (inv_fields),
      .inv_lock_i      (inv_lock),
      .inv_release_i   (inv_release),
      .inv_drop_i      (inv_drop),
      .event_o         (key_event)
  );

  cps_mtt_xlate #(
      .XLATE_ENTRIES(XLATE_ENTRIES)
  ) u_xlate (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en_i         (xlate_rd_en),
      .rd_set_i        (xlate_rd_set),
      .rd_tag_i        (xlate_rd_tag),
      .cmp_tag_i       (xlate_cmp_tag),
      .cmp_hit_o       (xlate_cmp_hit),
      .cmp_frames_o    (xlate_cmp_frames),
      .cmp_pending_o   (xlate_cmp_pending),
      .cmp_failed_o    (xlate_cmp_failed),
      .alloc_valid_i   (xlate_alloc_valid),
      .alloc_set_i     (xlate_alloc_set),
      .alloc_tag_i     (xlate_alloc_tag),
      .alloc_ready_o   (xlate_alloc_ready),
      .alloc_fill_o    (xlate_alloc_fill),
      .install_valid_i (xlate_install_valid),
      .install_fill_i  (xlate_install_fill),
      .install_frames_i(xlate_install_frames),
      .install_failed_i(xlate_install_failed),
      .poison_valid_i  (poison_valid),
      .poison_idx_i    (poison_idx),
      .flush_i         (flush),
      .event_o         (xlate_event)
  );

  cps_mtt_pipe #(
      .XLATE_ENTRIES(XLATE_ENTRIES)
  ) u_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .req_valid_i           (req_valid),
      .req_ready_o           (req_ready),
      .req_i                 (req),
      .rsp_valid_o           (rsp_valid),
      .rsp_ready_i           (rsp_ready),
      .rsp_o                 (rsp),
      .cancel_i              (cancel),
      .key_lookup_idx_o      (key_lookup_idx),
      .key_lookup_match_i    (key_lookup_match),
      .key_lookup_busy_i     (key_lookup_busy),
      .key_lookup_slot_i     (key_lookup_slot),
      .key_lookup_fields_i   (key_lookup_fields),
      .key_rd_en_o           (key_rd_en),
      .key_rd_slot_o         (key_rd_slot),
      .key_rd_body_i         (key_rd_body),
      .key_use_valid_o       (key_use_valid),
      .key_use_slot_o        (key_use_slot),
      .key_drop_valid_o      (key_drop_valid),
      .key_drop_slot_o       (key_drop_slot),
      .key_alloc_o           (key_pipe_alloc),
      .key_alloc_idx_o       (key_pipe_alloc_idx),
      .key_victim_valid_i    (key_victim_valid),
      .key_victim_slot_i     (key_victim_slot),
      .key_install_valid_o   (key_install_valid),
      .key_install_slot_o    (key_install_slot),
      .key_install_entry_o   (key_install_entry),
      .key_event_i           (key_event),
      .xlate_rd_en_o         (xlate_rd_en),
      .xlate_rd_set_o        (xlate_rd_set),
      .xlate_rd_tag_o        (xlate_rd_tag),
      .xlate_cmp_tag_o       (xlate_cmp_tag),
      .xlate_cmp_hit_i       (xlate_cmp_hit),
      .xlate_cmp_frames_i    (xlate_cmp_frames),
      .xlate_cmp_pending_i   (xlate_cmp_pending),
      .xlate_cmp_failed_i    (xlate_cmp_failed),
      .xlate_alloc_valid_o   (xlate_alloc_valid),
      .xlate_alloc_set_o     (xlate_alloc_set),
      .xlate_alloc_tag_o     (xlate_alloc_tag),
      .xlate_alloc_ready_i   (xlate_alloc_ready),
      .xlate_alloc_fill_i    (xlate_alloc_fill),
      .xlate_install_valid_o (xlate_install_valid),
      .xlate_install_fill_o  (xlate_install_fill),
      .xlate_install_frames_o(xlate_install_frames),
      .xlate_install_failed_o(xlate_install_failed),
      .xlate_event_i         (xlate_event),
      .key_fill_valid_o      (pipe_key_fill_valid),
      .key_fill_ready_i      (key_fill_push_ready),
      .key_fill_slot_o       (pipe_key_fill_slot),
      .key_fill_idx_o        (pipe_key_fill_idx),
      .pt_fill_valid_o       (pt_fill_push_valid),
      .pt_fill_ready_i       (pt_fill_push_ready),
      .pt_fill_id_o          (pt_fill_push.id),
      .pt_fill_base_o        (pt_fill_push.base),
      .pt_fill_line_o        (pt_fill_push.line),
      .hold_i                (inv_hold),
      .hold_idx_i            (inv_idx),
      .active_idx_i          (accept_idx),
      .port_active_o         (port_active),
      .port_take_o           (port_take),
      .fill_valid_i          (fill_data_valid),
      .fill_ready_o          (fill_data_ready),
      .fill_cookie_i         (fill_data_head.cookie),
      .fill_data_i           (fill_data_head.data),
      .fill_failed_i         (fill_data_head.failed)
  );

  cps_mtt_inv u_inv (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dbc_mtt_inv_req_valid_i (dbc_mtt_inv_req_valid_i),
      .dbc_mtt_inv_req_ready_o (dbc_mtt_inv_req_ready_o),
      .dbc_mtt_inv_req_i       (dbc_mtt_inv_req_i),
      .mtt_dbc_inv_rsp_valid_o (mtt_dbc_inv_rsp_valid_o),
      .mtt_dbc_inv_rsp_o       (mtt_dbc_inv_rsp_o),
      .rsp_mtt_inv_req_valid_i (rsp_mtt_inv_req_valid_i),
      .rsp_mtt_inv_req_ready_o (rsp_mtt_inv_req_ready_o),
      .rsp_mtt_inv_req_i       (rsp_mtt_inv_req_i),
      .mtt_rsp_inv_rsp_valid_o (mtt_rsp_inv_rsp_valid_o),
      .mtt_rsp_inv_rsp_o       (mtt_rsp_inv_rsp_o),
      .sch_mtt_inv_req_valid_i (sch_mtt_inv_req_valid_i),
      .sch_mtt_inv_req_ready_o (sch_mtt_inv_req_ready_o),
      .sch_mtt_inv_req_i       (sch_mtt_inv_req_i),
      .mtt_sch_inv_rsp_valid_o (mtt_sch_inv_rsp_valid_o),
      .mtt_sch_inv_rsp_o       (mtt_sch_inv_rsp_o),
      .key_base_i              (dbc_cfg_i.key_base),
      .key_idx_o               (inv_idx),
      .key_match_i             (inv_match),
      .key_match_slot_i        (inv_match_slot),
      .key_slot_o              (inv_slot),
      .key_status_i            (inv_status),
      .key_fields_i            (inv_fields),
      .key_alloc_o             (key_inv_alloc),
      .key_pipe_alloc_i        (key_pipe_alloc),
      .key_victim_valid_i      (key_victim_valid),
      .key_victim_slot_i       (key_victim_slot),
      .key_lock_o              (inv_lock),
      .key_release_o           (inv_release),
      .key_drop_o              (inv_drop),
      .hold_o                  (inv_hold),
      .key_fill_valid_o        (inv_key_fill_valid),
      .key_fill_ready_i        (key_fill_push_ready),
      .key_fill_pipe_i         (pipe_key_fill_valid),
      .key_fill_slot_o         (inv_key_fill_slot),
      .poison_valid_o          (poison_valid),
      .poison_idx_o            (poison_idx),
      .flush_o                 (flush),
      .accept_idx_o            (accept_idx),
      .port_active_i           (port_active),
      .port_take_i             (port_take),
      .accept_o                (mtt_rsp_inv_accept_o),
      .rsp_mtt_active_i        (rsp_mtt_active_i),
      .rsp_mtt_settle_i        (rsp_mtt_settle_i),
      .rsp_mtt_keep_i          (rsp_mtt_keep_i),
      .rsp_mtt_used_i          (rsp_mtt_used_i),
      .rsp_mtt_drop_i          (rsp_mtt_drop_i),
      .rdr_mtt_keep_i          (rdr_mtt_keep_i),
      .rdr_mtt_used_i          (rdr_mtt_used_i),
      .rdr_mtt_drop_i          (rdr_mtt_drop_i),
      .rqc_mtt_keep_i          (rqc_mtt_keep_i),
      .rqc_mtt_used_i          (rqc_mtt_used_i),
      .mtt_dma_wr_req_valid_o  (mtt_dma_wr_req_valid_o),
      .mtt_dma_wr_req_ready_i  (mtt_dma_wr_req_ready_i),
      .mtt_dma_wr_req_o        (mtt_dma_wr_req_o),
      .mtt_dma_wr_beat_valid_o (mtt_dma_wr_beat_valid_o),
      .mtt_dma_wr_beat_ready_i (mtt_dma_wr_beat_ready_i),
      .mtt_dma_wr_beat_o       (mtt_dma_wr_beat_o),
      .dma_mtt_wr_done_i       (dma_mtt_wr_done_i),
      .dma_mtt_wr_done_error_i (dma_mtt_wr_done_error_i),
      .dma_mtt_wr_done_cookie_i(dma_mtt_wr_done_cookie_i),
      .mtt_dma_fence_valid_o   (mtt_dma_fence_valid_o),
      .mtt_dma_fence_ready_i   (mtt_dma_fence_ready_i),
      .dma_mtt_fence_done_i    (dma_mtt_fence_done_i)
  );

  assign mtt_rsp_inv_idx_o  = accept_idx;

  // Fill requests: key entries and page-table lines queue apart
  assign key_fill_push.slot = pipe_key_fill_valid ? pipe_key_fill_slot : inv_key_fill_slot;
  assign key_fill_push.idx  = pipe_key_fill_valid ? pipe_key_fill_idx : inv_idx;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(key_fill_t)),
      .Depth(4)
  ) u_key_fill_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(pipe_key_fill_valid || inv_key_fill_valid),
      .push_ready_o(key_fill_push_ready),
      .push_data_i (key_fill_push),
      .pop_valid_o (key_fill_valid),
      .pop_ready_i (key_fill_pop),
      .pop_data_o  (key_fill_head),
      .count_o     ()
  );

  cps_fifo #(
      .Width($bits(pt_fill_t)),
      .Depth(PtFills)
  ) u_pt_fill_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(pt_fill_push_valid),
      .push_ready_o(pt_fill_push_ready),
      .push_data_i (pt_fill_push),
      .pop_valid_o (pt_fill_valid),
      .pop_ready_i (pt_fill_pop),
      .pop_data_o  (pt_fill_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Key fills go first; there are few of them and lookups wait on them
  assign key_fill_pop = key_fill_valid && rd_req_ready;
  assign pt_fill_pop  = pt_fill_valid && !key_fill_valid && rd_req_ready;
  assign rd_req_push  = key_fill_pop || pt_fill_pop;

  always_comb begin
    rd_req_next = '0;
    rd_req_next.len = DmaRdLenW'(BeatBytes);
    if (key_fill_valid) begin
      rd_req_next.addr = {dbc_cfg_i.key_base[HostAddrW-1:BeatOffW], BeatOffW'(0)} +
          HostAddrW'({key_fill_head.idx, BeatOffW'(0)});
      rd_req_next.cookie = DmaCookieW'(key_fill_head.slot);
    end else begin
      rd_req_next.addr = {pt_fill_head.base[HostAddrW-1:BeatOffW], BeatOffW'(0)} +
          HostAddrW'({pt_fill_head.line, BeatOffW'(0)});
      rd_req_next.cookie = {1'b1, (DmaCookieW - 1)'(pt_fill_head.id)};
    end
  end

  cps_skid #(
      .Width($bits(dma_rd_req_t))
  ) u_rd_req_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (rd_req_push),
      .in_ready_o (rd_req_ready),
      .in_data_i  (rd_req_next),
      .out_valid_o(mtt_dma_rd_req_valid_o),
      .out_ready_i(mtt_dma_rd_req_ready_i),
      .out_data_o (mtt_dma_rd_req_o)
  );

  // Fill data, installed at one line per cycle. A failed read installs as
  // zeros, which a key entry takes as free, and a page-table line is not made
  // valid, so the lookup waiting on it reads it again.
  assign fill_data_push.failed = dma_rd_rsp_i.error;
  assign fill_data_push.cookie = dma_rd_rsp_i.cookie;
  assign fill_data_push.data   = dma_rd_rsp_i.error ? '0 : dma_rd_rsp_i.data;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(fill_data_t)),
      .Depth(2)
  ) u_fill_data_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientKey),
      .push_ready_o(),
      .push_data_i (fill_data_push),
      .pop_valid_o (fill_data_valid),
      .pop_ready_i (fill_data_ready),
      .pop_data_o  (fill_data_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
