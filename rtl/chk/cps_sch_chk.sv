// Checker for the send scheduler
module cps_sch_chk
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned AhOutstanding = 1,
    parameter  int unsigned ActEntries    = 64,
    localparam int unsigned EntIdxW       = (ActEntries > 1) ? $clog2(ActEntries) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                             dbc_sch_note_ready_o,
    input logic                             sch_dbc_defer_valid_o,
    input logic                             sch_dbc_defer_ready_i,
    input defer_req_t                       sch_dbc_defer_o,
    input logic                             sch_ctx_req_valid_o,
    input logic                             sch_ctx_req_ready_i,
    input ctx_req_t                         sch_ctx_req_o,
    input logic                             ctx_sch_rsp_valid_i,
    input logic                             sch_ctx_ah_req_valid_o,
    input logic                             sch_ctx_ah_req_ready_i,
    input ah_req_t                          sch_ctx_ah_req_o,
    input logic                             ctx_sch_ah_rsp_valid_i,
    input logic                             sch_mtt_req_valid_o,
    input logic                             sch_mtt_req_ready_i,
    input mtt_req_t                         sch_mtt_req_o,
    input logic                             mtt_sch_rsp_ready_o,
    input logic                             sch_dma_rd_req_valid_o,
    input logic                             sch_dma_rd_req_ready_i,
    input dma_rd_req_t                      sch_dma_rd_req_o,
    input logic                             sch_dma_pay_req_valid_o,
    input logic                             sch_dma_pay_req_ready_i,
    input logic                             dma_sch_pay_taken_i,
    input dma_pay_req_t                     sch_dma_pay_req_o,
    input logic                             sch_dma_free_valid_o,
    input logic                             sch_dma_free_ready_i,
    input logic            [PayTicketW-1:0] sch_dma_free_ticket_o,
    input logic                             sch_txb_req_valid_o,
    input logic                             sch_txb_req_ready_i,
    input tx_job_t                          sch_txb_req_o,
    input logic                             sch_txb_retx_valid_o,
    input logic                             sch_txb_retx_ready_i,
    input tx_job_t                          sch_txb_retx_o,
    input logic                             sch_rqc_sent_valid_o,
    /* verilator lint_off UNUSEDSIGNAL */  // The checks read the QPN and the queue of a note
    input sch_sent_note_t                   sch_rqc_sent_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             rqc_sch_retire_ready_o,
    input logic                             sch_rqc_rec_valid_o,
    input logic                             sch_rqc_rec_ready_i,
    input sch_retire_rec_t                  sch_rqc_rec_o,
    input logic                             sch_rqc_cpl_valid_o,
    input logic                             sch_rqc_cpl_ready_i,
    input sch_cpl_req_t                     sch_rqc_cpl_o,
    input logic                             sch_mtt_inv_req_valid_o,
    input logic                             sch_mtt_inv_req_ready_i,
    input mtt_inv_req_t                     sch_mtt_inv_req_o,
    input logic                             sch_rqc_park_valid_o,
    input logic            [   ActIdxW-1:0] sch_rqc_park_idx_o,
    input logic            [ActEntries-1:0] entry_valid,
    input logic            [ActEntries-1:0] entry_park,
    input logic                             sch_rqc_nak_valid_o,
    input logic            [   ActIdxW-1:0] sch_rqc_nak_idx_o,
    input logic            [ActEntries-1:0] entry_held,

    // Internal
    input logic seg_rd_en,
    input logic walk_rd_en,
    input logic store_wr_en,
    input logic walk_claim,
    input logic pick_valid,
    input logic rewind_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the kind of a rewind is checked
    input sch_rewind_t rewind,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic wake_push,
    input logic wake_room,
    input logic [EntIdxW-1:0] walk_idx,
    input logic [ActEntries-1:0][WqeListW-1:0] list_len,
    input logic [ActEntries-1:0][WqeListW-1:0] unsent,

    // WQE store entry numbers
    input logic                 store_rd_en,
    input logic [StoreIdxW-1:0] store_rd_addr,
    input logic [StoreIdxW-1:0] store_wr_addr,
    input logic                 store_free_valid,
    input logic [StoreIdxW-1:0] store_free_idx,
    input logic                 store_seg_valid,
    input logic [StoreIdxW-1:0] store_seg_idx,
    input logic                 store_land_valid,
    input logic [StoreIdxW-1:0] store_land_idx,
    input logic                 store_link_valid,
    input logic [StoreIdxW-1:0] store_link_prev,
    input logic                 store_alloc_valid,
    input logic [StoreIdxW-1:0] store_alloc_idx,
    input logic [          4:0] cpl_out,
    input logic                 cpl_issue,
    input logic                 cpl_stale,
    input logic                 cpl_back,
    input logic                 cpl_drop,
    input logic                 walk_cpl_valid,
    input logic                 walk_cpl_ready,
    input logic                 li_cpl_valid,
    input logic                 li_cpl_ready,
    input logic                 pay_stale_free,
    input logic                 pay_kept,
    input logic                 note_upd,
    input logic [  EntIdxW-1:0] note_upd_idx,
    input logic [  EntIdxW-1:0] pick_idx,
    input logic                 li_hold,
    input logic [  EntIdxW-1:0] li_hold_idx,
    input logic                 li_waiting
);

  // Quiet in reset
  outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(dbc_sch_note_ready_o | sch_dbc_defer_valid_o |
      sch_ctx_req_valid_o | sch_ctx_ah_req_valid_o | sch_mtt_req_valid_o | mtt_sch_rsp_ready_o |
      sch_dma_rd_req_valid_o | sch_dma_pay_req_valid_o | sch_dma_free_valid_o |
      sch_txb_req_valid_o | sch_txb_retx_valid_o | rqc_sch_retire_ready_o |
      sch_rqc_rec_valid_o | sch_rqc_cpl_valid_o));

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Held offers
  defer_held :
  assert property (sch_dbc_defer_valid_o && !sch_dbc_defer_ready_i |=>
      sch_dbc_defer_valid_o && $stable(
      sch_dbc_defer_o
  ));
  ctx_held :
  assert property (sch_ctx_req_valid_o && !sch_ctx_req_ready_i |=> sch_ctx_req_valid_o && $stable(
      sch_ctx_req_o
  ));
  ah_held :
  assert property (sch_ctx_ah_req_valid_o && !sch_ctx_ah_req_ready_i |=>
      sch_ctx_ah_req_valid_o && $stable(
      sch_ctx_ah_req_o
  ));
  mtt_held :
  assert property (sch_mtt_req_valid_o && !sch_mtt_req_ready_i |=> sch_mtt_req_valid_o && $stable(
      sch_mtt_req_o
  ));
  rd_held :
  assert property (sch_dma_rd_req_valid_o && !sch_dma_rd_req_ready_i |=>
      sch_dma_rd_req_valid_o && $stable(
      sch_dma_rd_req_o
  ));
  // A payload request may give way to a retransmission until the DMA takes it,
  // and from then on stays offered unchanged until its ready, whatever
  // becomes of its item
  pay_kept_while_taken :
  assert property (dma_sch_pay_taken_i |-> sch_dma_pay_req_valid_o);
  pay_held :
  assert property (dma_sch_pay_taken_i && !sch_dma_pay_req_ready_i ##1 dma_sch_pay_taken_i |->
      $stable(
      sch_dma_pay_req_o
  ));
  free_held :
  assert property (sch_dma_free_valid_o && !sch_dma_free_ready_i |=>
      sch_dma_free_valid_o && $stable(
      sch_dma_free_ticket_o
  ));
  job_held :
  assert property (sch_txb_req_valid_o && !sch_txb_req_ready_i |=> sch_txb_req_valid_o && $stable(
      sch_txb_req_o
  ));
  retx_held :
  assert property (sch_txb_retx_valid_o && !sch_txb_retx_ready_i |=>
      sch_txb_retx_valid_o && $stable(
      sch_txb_retx_o
  ));
  rec_held :
  assert property (sch_rqc_rec_valid_o && !sch_rqc_rec_ready_i |=> sch_rqc_rec_valid_o && $stable(
      sch_rqc_rec_o
  ));
  cpl_held :
  assert property (sch_rqc_cpl_valid_o && !sch_rqc_cpl_ready_i |=> sch_rqc_cpl_valid_o && $stable(
      sch_rqc_cpl_o
  ));

  // One request in flight on each single-outstanding port
  logic       ctx_outstanding_q;
  logic [7:0] ah_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_outstanding_q <= 1'b0;
      ah_outstanding_q  <= '0;
    end else begin
      if (sch_ctx_req_valid_o && sch_ctx_req_ready_i) begin
        ctx_outstanding_q <= 1'b1;
      end else if (ctx_sch_rsp_valid_i) begin
        ctx_outstanding_q <= 1'b0;
      end
      ah_outstanding_q <= ah_outstanding_q +
          8'(sch_ctx_ah_req_valid_o && sch_ctx_ah_req_ready_i) - 8'(ctx_sch_ah_rsp_valid_i);
    end
  end

  ctx_one_outstanding :
  assert property (ctx_outstanding_q |-> !sch_ctx_req_valid_o);
  ctx_rsp_expected :
  assert property (ctx_sch_rsp_valid_i |-> ctx_outstanding_q);
  ah_within_limit :
  assert property (32'(ah_outstanding_q) >= AhOutstanding |-> !sch_ctx_ah_req_valid_o);
  ah_rsp_expected :
  assert property (ctx_sch_ah_rsp_valid_i |-> ah_outstanding_q != '0);

  // Requests as the ports define them
  ctx_qp_only :
  assert property (sch_ctx_req_valid_o |-> sch_ctx_req_o.kind == CtxKindQp);
  ctx_ops :
  assert property (sch_ctx_req_valid_o |-> sch_ctx_req_o.op inside
      {CtxOpPin, CtxOpLock, CtxOpWriteUnlock, CtxOpUnlock, CtxOpUnpin});
  ctx_writes_req_bank :
  assert property (sch_ctx_req_valid_o &&
      sch_ctx_req_o.op == CtxOpWriteUnlock |-> sch_ctx_req_o.wr_banks == 3'b010);
  wqe_read_shape :
  assert property (sch_dma_rd_req_valid_o |-> sch_dma_rd_req_o.land_odd &&
      sch_dma_rd_req_o.addr[6:0] == '0 &&
      (sch_dma_rd_req_o.len == DmaRdLenW'(128) || sch_dma_rd_req_o.len == DmaRdLenW'(256)));
  pay_length :
  assert property (sch_dma_pay_req_valid_o |->
      sch_dma_pay_req_o.seg0_len != '0 &&
      32'(sch_dma_pay_req_o.seg0_len) + 32'(sch_dma_pay_req_o.seg1_len) <= MaxMtuBytes);
  job_length :
  assert property (sch_txb_req_valid_o |->
      32'(sch_txb_req_o.pay_len) <= MaxMtuBytes &&
      ((sch_txb_req_o.pay_src == PaySrcNone) == (sch_txb_req_o.pay_len == '0)));
  mtt_length :
  assert property (sch_mtt_req_valid_o |->
      sch_mtt_req_o.len != '0 && 32'(sch_mtt_req_o.len) <= MaxMtuBytes);
  retx_length :
  assert property (sch_txb_retx_valid_o |->
      32'(sch_txb_retx_o.pay_len) <= MaxMtuBytes &&
      ((sch_txb_retx_o.pay_src == PaySrcNone) == (sch_txb_retx_o.pay_len == '0)));

  // One job offer at a time, and a sent note only for a job taken
  one_job_port :
  assert property (!(sch_txb_req_valid_o && sch_txb_retx_valid_o));
  sent_note_taken :
  assert property (sch_rqc_sent_valid_o |->
      (sch_txb_req_valid_o && sch_txb_req_ready_i && !sch_rqc_sent_o.retx) ||
      (sch_txb_retx_valid_o && sch_txb_retx_ready_i && sch_rqc_sent_o.retx));
  sent_note_qpn :
  assert property (sch_rqc_sent_valid_o |-> sch_rqc_sent_o.qpn ==
      (sch_rqc_sent_o.retx ? sch_txb_retx_o.qpn : sch_txb_req_o.qpn));

  // A rewind lands while no packet of any entry is being picked, and a push
  // into the wake list always finds a slot
  rewind_no_pick :
  assert property (rewind_valid |-> !pick_valid);
  // The SQD boundary of a doorbell note has no term for a pick in its cycle
  no_pick_at_note :
  assert property (pick_valid && note_upd |-> pick_idx != note_upd_idx);
  rewind_hold_or_park :
  assert property (rewind_valid |-> !(rewind.hold && rewind.park));
  push_has_room :
  assert property (wake_push |-> wake_room);

  // A request to park on the transport timer names an entry in the table
  // that is not parked already
  park_request_entry :
  assert property (sch_rqc_park_valid_o |-> sch_rqc_park_idx_o < ActIdxW'(ActEntries) &&
      entry_valid[EntIdxW'(sch_rqc_park_idx_o)] && !entry_park[EntIdxW'(sch_rqc_park_idx_o)]);

  // A held error NAK is asked for by an entry in the table, and an entry
  // that holds one cuts nothing
  nak_request_entry :
  assert property (sch_rqc_nak_valid_o |-> sch_rqc_nak_idx_o < ActIdxW'(ActEntries) &&
      entry_valid[EntIdxW'(sch_rqc_nak_idx_o)]);
  held_not_picked :
  assert property (pick_valid |-> !entry_held[pick_idx]);

  // An entry lists at most its sent WQEs, its READs and atomics and one
  // prefetch, also after a rewind, and a rewind leaves every listed WQE unsent
  logic list_over;

  always_comb begin
    list_over = 1'b0;
    for (int e = 0; e < ActEntries; e++) begin
      if (32'(list_len[e]) > SentWqeLimit + MaxRdAtomic + PrefetchWqes) begin
        list_over = 1'b1;
      end
    end
  end

  list_bound :
  assert property (!list_over);
  rewind_all_unsent :
  assert property (rewind_valid |=> unsent[$past(walk_idx)] == list_len[$past(walk_idx)]);

  // The WQE store read port is shared without collision
  store_read_once :
  assert property (!(seg_rd_en && walk_rd_en));
  claim_blocks_pick :
  assert property (walk_claim |-> !pick_valid);

  // Every WQE store entry number in use names one of the 160 entries, so no
  // read of the store or its bookkeeping falls past the end
  store_write_in_range :
  assert property (store_wr_en |-> 32'(store_wr_addr) < WqeStoreEntries);
  store_read_in_range :
  assert property (store_rd_en |-> 32'(store_rd_addr) < WqeStoreEntries);
  store_free_in_range :
  assert property (store_free_valid |-> 32'(store_free_idx) < WqeStoreEntries);
  store_seg_in_range :
  assert property (store_seg_valid |-> 32'(store_seg_idx) < WqeStoreEntries);
  store_land_in_range :
  assert property (store_land_valid |-> 32'(store_land_idx) < WqeStoreEntries);
  store_link_in_range :
  assert property (store_link_valid |-> 32'(store_link_prev) < WqeStoreEntries);
  store_alloc_in_range :
  assert property (store_alloc_valid |-> 32'(store_alloc_idx) < WqeStoreEntries);

  // Coverage of the interesting paths
  cover_two_segments :
  cover property (sch_dma_pay_req_valid_o && sch_dma_pay_req_ready_i &&
      sch_dma_pay_req_o.seg1_len != '0);
  cover_empty_record :
  cover property (sch_rqc_rec_valid_o && sch_rqc_rec_ready_i && sch_rqc_rec_o.empty);
  cover_error_cpl :
  cover property (sch_rqc_cpl_valid_o && sch_rqc_cpl_ready_i && sch_rqc_cpl_o.status != StSuccess);
  cover_store_write_read :
  cover property (store_wr_en && (seg_rd_en || walk_rd_en));
  cover_rewind_mid_wqe :
  cover property (rewind_valid && rewind.send_offset != '0);
  cover_park :
  cover property (wake_push);
  cover_held_nak :
  cover property (sch_rqc_nak_valid_o);
  inv_held :
  assert property (sch_mtt_inv_req_valid_o && !sch_mtt_inv_req_ready_i |=>
      sch_mtt_inv_req_valid_o && $stable(
      sch_mtt_inv_req_o
  ));

  // Completions handed to the builder come back once each, and the walker's
  // and a local invalidate's completions leave only when none is out
  cpl_out_no_underflow :
  assert property (32'(cpl_out) + 32'(cpl_issue) >= 32'(cpl_stale) + 32'(cpl_back) + 32'(cpl_drop));
  cpl_out_no_overflow :
  assert property (!(cpl_out == '1 && cpl_issue));
  walk_cpl_in_order :
  assert property (walk_cpl_valid && walk_cpl_ready |-> cpl_out == '0);
  li_cpl_in_order :
  assert property (li_cpl_valid && li_cpl_ready |-> cpl_out == '0);
  cover_local_invalidate :
  cover property (li_cpl_valid && li_cpl_ready);

  // The WQEs behind a local invalidate wait for it, and other QPs send meanwhile
  no_pick_behind_li :
  assert property (pick_valid && li_hold |-> pick_idx != li_hold_idx);
  cover_job_during_li :
  cover property (li_waiting && sch_txb_req_valid_o && sch_txb_req_ready_i);
  cover_rnr_hold :
  cover property (rewind_valid && rewind.hold);
  cover_pay_stale_after_take :
  cover property (pay_stale_free);
  cover_pay_kept_through_hold :
  cover property (pay_kept);
  cover_retx_payload :
  cover property (sch_dma_pay_req_valid_o && sch_dma_pay_req_ready_i && sch_dma_pay_req_o.retx);

endmodule

bind cps_sch cps_sch_chk #(
    .AhOutstanding(1),
    .ActEntries   (ActEntries)
) u_sch_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dbc_sch_note_ready_o   (dbc_sch_note_ready_o),
    .sch_dbc_defer_valid_o  (sch_dbc_defer_valid_o),
    .sch_dbc_defer_ready_i  (sch_dbc_defer_ready_i),
    .sch_dbc_defer_o        (sch_dbc_defer_o),
    .sch_ctx_req_valid_o    (sch_ctx_req_valid_o),
    .sch_ctx_req_ready_i    (sch_ctx_req_ready_i),
    .sch_ctx_req_o          (sch_ctx_req_o),
    .ctx_sch_rsp_valid_i    (ctx_sch_rsp_valid_i),
    .sch_ctx_ah_req_valid_o (sch_ctx_ah_req_valid_o),
    .sch_ctx_ah_req_ready_i (sch_ctx_ah_req_ready_i),
    .sch_ctx_ah_req_o       (sch_ctx_ah_req_o),
    .ctx_sch_ah_rsp_valid_i (ctx_sch_ah_rsp_valid_i),
    .sch_mtt_req_valid_o    (sch_mtt_req_valid_o),
    .sch_mtt_req_ready_i    (sch_mtt_req_ready_i),
    .sch_mtt_req_o          (sch_mtt_req_o),
    .mtt_sch_rsp_ready_o    (mtt_sch_rsp_ready_o),
    .sch_dma_rd_req_valid_o (sch_dma_rd_req_valid_o),
    .sch_dma_rd_req_ready_i (sch_dma_rd_req_ready_i),
    .sch_dma_rd_req_o       (sch_dma_rd_req_o),
    .sch_dma_pay_req_valid_o(sch_dma_pay_req_valid_o),
    .sch_dma_pay_req_ready_i(sch_dma_pay_req_ready_i),
    .dma_sch_pay_taken_i    (dma_sch_pay_taken_i),
    .sch_dma_pay_req_o      (sch_dma_pay_req_o),
    .sch_dma_free_valid_o   (sch_dma_free_valid_o),
    .sch_dma_free_ready_i   (sch_dma_free_ready_i),
    .sch_dma_free_ticket_o  (sch_dma_free_ticket_o),
    .sch_txb_req_valid_o    (sch_txb_req_valid_o),
    .sch_txb_req_ready_i    (sch_txb_req_ready_i),
    .sch_txb_req_o          (sch_txb_req_o),
    .sch_txb_retx_valid_o   (sch_txb_retx_valid_o),
    .sch_txb_retx_ready_i   (sch_txb_retx_ready_i),
    .sch_txb_retx_o         (sch_txb_retx_o),
    .sch_rqc_sent_valid_o   (sch_rqc_sent_valid_o),
    .sch_rqc_sent_o         (sch_rqc_sent_o),
    .rqc_sch_retire_ready_o (rqc_sch_retire_ready_o),
    .sch_rqc_rec_valid_o    (sch_rqc_rec_valid_o),
    .sch_rqc_rec_ready_i    (sch_rqc_rec_ready_i),
    .sch_rqc_rec_o          (sch_rqc_rec_o),
    .sch_rqc_cpl_valid_o    (sch_rqc_cpl_valid_o),
    .sch_rqc_cpl_ready_i    (sch_rqc_cpl_ready_i),
    .sch_rqc_cpl_o          (sch_rqc_cpl_o),
    .seg_rd_en              (seg_rd_en),
    .walk_rd_en             (walk_rd_en),
    .store_wr_en            (store_wr_en),
    .walk_claim             (walk_claim),
    .pick_valid             (pick_valid),
    .rewind_valid           (rewind_valid),
    .rewind                 (rewind),
    .wake_push              (wake_push),
    .wake_room              (wake_room),
    .walk_idx               (walk_idx),
    .list_len               (u_table.list_len),
    .unsent                 (u_table.unsent),
    .store_rd_en            (store_rd_en),
    .store_rd_addr          (store_rd_addr),
    .store_wr_addr          (store_wr_addr),
    .store_free_valid       (u_table.u_list.u_store.free_valid_i),
    .store_free_idx         (u_table.u_list.u_store.free_idx_i),
    .store_seg_valid        (u_table.u_list.u_store.seg_valid_i),
    .store_seg_idx          (u_table.u_list.u_store.seg_idx_i),
    .store_land_valid       (u_table.u_list.u_store.land_valid_i),
    .store_land_idx         (u_table.u_list.u_store.land_idx_i),
    .store_link_valid       (u_table.u_list.u_store.link_valid_i),
    .store_link_prev        (u_table.u_list.u_store.link_prev_i),
    .store_alloc_valid      (u_table.u_list.u_store.alloc_fire),
    .store_alloc_idx        (u_table.u_list.u_store.alloc_idx_o),
    .sch_mtt_inv_req_valid_o(sch_mtt_inv_req_valid_o),
    .sch_mtt_inv_req_ready_i(sch_mtt_inv_req_ready_i),
    .sch_mtt_inv_req_o      (sch_mtt_inv_req_o),
    .sch_rqc_park_valid_o   (sch_rqc_park_valid_o),
    .sch_rqc_park_idx_o     (sch_rqc_park_idx_o),
    .entry_valid            (u_table.valid),
    .entry_park             (u_table.park),
    .sch_rqc_nak_valid_o    (sch_rqc_nak_valid_o),
    .sch_rqc_nak_idx_o      (sch_rqc_nak_idx_o),
    .entry_held             (u_table.u_residency.held_q),
    .cpl_out                (cpl_out_q),
    .cpl_issue              (cpl_issue),
    .cpl_stale              (cpl_stale),
    .cpl_back               (cpl_back),
    .cpl_drop               (txb_sch_cpl_drop_i),
    .walk_cpl_valid         (walk_cpl_valid),
    .walk_cpl_ready         (walk_cpl_ready),
    .li_cpl_valid           (li_cpl_valid),
    .li_cpl_ready           (li_cpl_ready),
    .pay_stale_free         (u_issue.tk_free_valid_o & u_issue.pay_owed),
    .pay_kept               (u_issue.pay_got_q),
    .note_upd               (u_table.note_upd_q),
    .note_upd_idx           (u_table.note_upd_idx_q),
    .pick_idx               (pick_idx),
    .li_hold                (li_hold_valid),
    .li_hold_idx            (li_hold_idx),
    .li_waiting             (u_issue.li_state_q == 3'd2)
);
