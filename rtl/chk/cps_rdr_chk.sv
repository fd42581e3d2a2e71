// Checker for cps_rdr: handshakes, window bound, replay reuse, address lock and
// the deferred request ring's failures
module cps_rdr_chk
  import cps_pkg::*;
  import cps_rdr_pkg::*;
#(
    parameter int unsigned RESP_RESOURCES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic rsp_rdr_req_valid_i,
    input logic rsp_rdr_req_ready_o,
    // Only the opcode and slot are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rsp_rdr_req_t rsp_rdr_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rdr_mtt_req_valid_o,
    input logic rdr_mtt_req_ready_i,
    input mtt_req_t rdr_mtt_req_o,
    input logic mtt_rdr_rsp_valid_i,
    input logic mtt_rdr_rsp_ready_o,
    input logic rdr_dma_pay_req_valid_o,
    input logic rdr_dma_pay_req_ready_i,
    input dma_pay_req_t rdr_dma_pay_req_o,
    input logic rdr_dma_rd_req_valid_o,
    input logic rdr_dma_rd_req_ready_i,
    input dma_rd_req_t rdr_dma_rd_req_o,
    input logic rdr_dma_wr_req_valid_o,
    input logic rdr_dma_wr_req_ready_i,
    input dma_wr_req_t rdr_dma_wr_req_o,
    input logic rdr_dma_wr_beat_valid_o,
    input logic rdr_dma_wr_beat_ready_i,
    input dma_wr_beat_t rdr_dma_wr_beat_o,
    input logic rdr_txb_rd_valid_o,
    input logic rdr_txb_rd_ready_i,
    input tx_job_t rdr_txb_rd_job_o,
    input logic rdr_rsp_retire_valid_o,
    input logic rdr_dbc_err_valid_o,
    input logic rdr_dbc_err_ready_i,
    input qp_err_req_t rdr_dbc_err_o,
    input logic rdr_cqe_ring_err_valid_o,
    input logic rdr_cqe_ring_err_ready_i,
    input logic [DeferReadLogMax-1:0] rdr_cqe_ring_err_o,
    input logic [WinCountW-1:0] win_count,
    input logic [ReplayEntries-1:0] replay_valid,
    input logic [ReplayEntries-1:0] replay_done,
    input logic [ReplayEntries-1:0] replay_sent,
    input logic replay_alloc,
    input logic [ReplayIdxW-1:0] replay_alloc_idx,
    input logic [AtomicLockEntries-1:0] lock_valid,
    input logic [HostAddrW-1:3] lock_addr[AtomicLockEntries],
    input logic lock_take,
    input logic rd_return,
    input logic [LockIdxW-1:0] rd_return_idx,
    input logic win_push,
    input logic win_push_ready,
    input logic defer_push,
    input logic sort_push,
    input logic sort_fold,
    input logic sort_cut,
    input logic win_cut,
    input logic push_read_dup,
    input logic defer,
    input logic [HdrEntries-1:0][HdrRefW-1:0] hdr_ref,
    input logic hdr_take,
    input logic [HdrIdxW-1:0] hdr_take_idx,
    input logic hdr_release,
    input logic [HdrIdxW-1:0] hdr_release_idx,
    input logic refill_beat,
    input logic [31:0] spill_pending,
    input logic spill_done,
    input logic [4:0] spill_done_tag,
    input logic spill_drop,
    input logic spill_drop_write,
    input logic [HdrEntries-1:0] list_valid,
    input logic [QpnW-1:0] list_qpn[HdrEntries],
    input logic list_hit_any,
    input logic [HdrEntries-1:0] lane_active,
    input logic [ReadWindowEntries-1:0] win_free,
    input logic seg_fire,
    input logic [HdrIdxW-1:0] seg_lane,
    input logic spill_land_last,
    input logic [1:0] spill_land_idx,
    input logic [1:0] spill_out_land,
    input logic [3:0] spill_landed,
    // Only the kind and state of a landed slot are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input resp_slot_t refill_slot
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions sample the reset synchronously, the design uses it asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Offers hold until taken
  mtt_req_stable :
  assert property (rdr_mtt_req_valid_o && !rdr_mtt_req_ready_i |=> rdr_mtt_req_valid_o && $stable(
      rdr_mtt_req_o
  ));
  pay_req_stable :
  assert property (rdr_dma_pay_req_valid_o && !rdr_dma_pay_req_ready_i |=>
                   rdr_dma_pay_req_valid_o && $stable(
      rdr_dma_pay_req_o
  ));
  rd_req_stable :
  assert property (rdr_dma_rd_req_valid_o && !rdr_dma_rd_req_ready_i |=>
                   rdr_dma_rd_req_valid_o && $stable(
      rdr_dma_rd_req_o
  ));
  wr_req_stable :
  assert property (rdr_dma_wr_req_valid_o && !rdr_dma_wr_req_ready_i |=>
                   rdr_dma_wr_req_valid_o && $stable(
      rdr_dma_wr_req_o
  ));
  wr_beat_stable :
  assert property (rdr_dma_wr_beat_valid_o && !rdr_dma_wr_beat_ready_i |=>
                   rdr_dma_wr_beat_valid_o && $stable(
      rdr_dma_wr_beat_o
  ));
  job_stable :
  assert property (rdr_txb_rd_valid_o && !rdr_txb_rd_ready_i |=> rdr_txb_rd_valid_o && $stable(
      rdr_txb_rd_job_o
  ));

  // Payload requests and jobs of READ responses only
  pay_fits_mtu :
  assert property (rdr_dma_pay_req_valid_o |->
                   rdr_dma_pay_req_o.seg0_len + rdr_dma_pay_req_o.seg1_len <= PktLenW'(MaxMtuBytes));
  job_is_response :
  assert property (rdr_txb_rd_valid_o |-> rdr_txb_rd_job_o.opcode[7:5] == TransRc &&
                   rdr_txb_rd_job_o.opcode[4:0] inside {OpReadRespFirst, OpReadRespMiddle,
                   OpReadRespLast, OpReadRespOnly, OpAcknowledge, OpAtomicAck});
  atomic_len :
  assert property (rdr_dma_rd_req_valid_o && !rdr_dma_rd_req_o.cookie[DmaCookieW-1] &&
                   !rdr_dma_rd_req_o.cookie[DmaCookieW-2] |->
                   rdr_dma_rd_req_o.len == DmaRdLenW'(8) &&
                   rdr_dma_rd_req_o.addr[2:0] == '0);

  // Failures of the deferred request ring are offered until taken, every
  // answer finds its write in flight, and a write failure raises no event
  ring_err_stable :
  assert property (rdr_dbc_err_valid_o && !rdr_dbc_err_ready_i |=> rdr_dbc_err_valid_o && $stable(
      rdr_dbc_err_o
  ));
  ring_err_cause :
  assert property (rdr_dbc_err_valid_o |-> rdr_dbc_err_o.cause == ErrHostBus && !rdr_dbc_err_o.msg_open);
  ring_event_stable :
  assert property (rdr_cqe_ring_err_valid_o && !rdr_cqe_ring_err_ready_i |=>
                   rdr_cqe_ring_err_valid_o && $stable(
      rdr_cqe_ring_err_o
  ));
  ring_done_pending :
  assert property (spill_done |-> spill_pending[spill_done_tag]);
  ring_write_drop_quiet :
  assert property (spill_drop && spill_drop_write |-> !rdr_cqe_ring_err_valid_o);
  ring_land_free :
  assert property (spill_land_last |-> !spill_landed[spill_land_idx]);

  // Deferred request ring entries are two beats, read and written whole
  spill_rd_len :
  assert property (rdr_dma_rd_req_valid_o && !rdr_dma_rd_req_o.cookie[DmaCookieW-1] &&
                   rdr_dma_rd_req_o.cookie[DmaCookieW-2] |->
                   rdr_dma_rd_req_o.len == DmaRdLenW'(2 * BeatBytes) &&
                   rdr_dma_rd_req_o.addr[6:0] == '0);
  spill_wr_len :
  assert property (rdr_dma_wr_req_valid_o && !rdr_dma_wr_req_o.cookie[DmaCookieW-1] &&
                   rdr_dma_wr_req_o.cookie[DmaCookieW-2] |->
                   rdr_dma_wr_req_o.len == DmaRdLenW'(2 * BeatBytes) &&
                   rdr_dma_wr_req_o.addr[6:0] == '0);

  // Requests are READs, atomics, and ACKs owed behind a response, which come as duplicates
  req_opcode :
  assert property (rsp_rdr_req_valid_i |-> rsp_rdr_req_i.opcode inside {OpReadRequest,
                   OpCompareSwap, OpFetchAdd} || (rsp_rdr_req_i.opcode == OpAcknowledge &&
                   rsp_rdr_req_i.duplicate));

  req_slot :
  assert property (rsp_rdr_req_valid_i && !rsp_rdr_req_i.duplicate |->
                   int'(rsp_rdr_req_i.resource_slot) < RESP_RESOURCES);

  window_bound :
  assert property (win_count <= WinCountW'(ReadWindowEntries));

  // Window intake never meets a full window, and read-back READs have the port to themselves
  window_push_room :
  assert property (win_push |-> win_push_ready);
  window_push_single :
  assert property (!(defer_push && sort_push));
  window_cut_is_push :
  assert property (sort_cut == (sort_push && push_read_dup));
  window_cut_on_refill :
  assert property (defer_push |-> win_cut == push_read_dup);
  window_fold_single :
  assert property (sort_fold |-> !defer_push && !sort_push);

  // A new QPN always finds a free list, one list per QPN, and the free mask
  // agrees with the count
  window_list_free :
  assert property (win_push && !list_hit_any |-> list_valid != '1);
  for (genvar a = 0; a < HdrEntries; a++) begin : g_list
    for (genvar b = a + 1; b < HdrEntries; b++) begin : g_pair
      window_list_unique :
      assert property (!(list_valid[a] && list_valid[b] && list_qpn[a] == list_qpn[b]));
    end
  end
  window_free_count :
  assert property (WinCountW'($countones(~win_free)) == win_count);
  window_lane_has_list :
  assert property ((lane_active & ~list_valid) == '0);

  // Every released header entry was taken, and no count wraps
  hdr_release_taken :
  assert property (hdr_release |-> hdr_ref[hdr_release_idx] != '0);
  hdr_take_fits :
  assert property (hdr_take |-> hdr_ref[hdr_take_idx] != '1);

  // The refill reads back only pending READ slots
  refill_reads_read :
  assert property (refill_beat |-> !refill_slot.atomic && refill_slot.state == RespSlotPending);

  // A replay entry is reused only when done and answered
  replay_reuse :
  assert property (replay_alloc |->
                   !replay_valid[replay_alloc_idx] ||
                   (replay_done[replay_alloc_idx] && replay_sent[replay_alloc_idx]));
  sent_after_done :
  assert property ((replay_valid & replay_sent & ~replay_done) == '0);

  // No two atomics hold one address, and every return finds its lock entry
  for (genvar a = 0; a < AtomicLockEntries; a++) begin : g_lock
    for (genvar b = a + 1; b < AtomicLockEntries; b++) begin : g_pair
      lock_unique :
      assert property (!(lock_valid[a] && lock_valid[b] && lock_addr[a] == lock_addr[b]));
    end
  end
  read_has_lock :
  assert property (rd_return |-> lock_valid[rd_return_idx]);

  // Coverage of the main cases
  cover_lock_take_full :
  cover property (lock_take && $countones(lock_valid) == AtomicLockEntries - 1);
  cover_window_full :
  cover property (win_count == WinCountW'(ReadWindowEntries));
  cover_two_segments :
  cover property (rdr_dma_pay_req_valid_o && rdr_dma_pay_req_o.seg1_len != '0);
  cover_retire :
  cover property (rdr_rsp_retire_valid_o);
  cover_defer :
  cover property (defer);
  cover_defer_push :
  cover property (defer_push);
  cover_fold :
  cover property (sort_fold);
  cover_ring_write_drop :
  cover property (spill_drop && spill_drop_write);
  cover_ring_read_drop :
  cover property (spill_drop && !spill_drop_write);
  cover_ring_land_ahead :
  cover property (spill_land_last && spill_land_idx != spill_out_land && !spill_landed[spill_out_land]);
  cover_ring_err :
  cover property (rdr_dbc_err_valid_o && rdr_dbc_err_ready_i);
  cover_lanes_interleave :
  cover property (seg_fire && $past(
      seg_fire
  ) && seg_lane != $past(
      seg_lane
  ) && $countones(
      lane_active
  ) > 1);

  logic unused_ok;
  assign unused_ok = mtt_rdr_rsp_valid_i ^ mtt_rdr_rsp_ready_o ^ rsp_rdr_req_ready_o;

endmodule

bind cps_rdr cps_rdr_chk #(
    .RESP_RESOURCES(RESP_RESOURCES)
) u_rdr_chk (
    .*,
    .win_count(u_win.count_q),
    .replay_valid(u_replay.valid_q),
    .replay_done(u_replay.done_q),
    .replay_sent(u_replay.sent_q),
    .replay_alloc(u_replay.alloc_fire),
    .replay_alloc_idx(u_replay.alloc_idx_o),
    .lock_valid(u_atomic.lock_valid_q),
    .lock_addr(u_atomic.lock_addr_q),
    .lock_take(u_atomic.lock_take),
    .rd_return(u_atomic.rd_valid_q),
    .rd_return_idx(u_atomic.rd_idx_q),
    .win_push(u_win.push_valid_i),
    .win_push_ready(u_win.push_ready_o),
    .defer_push(refill_valid),
    .sort_push(sort_push),
    .sort_fold(sort_fold),
    .sort_cut(sort_cut),
    .win_cut(u_win.push_cut_i),
    .push_read_dup(u_win.push_entry_i.kind == WinRead && u_win.push_entry_i.duplicate),
    .defer(defer_valid),
    .hdr_ref(u_hdr.ref_q),
    .hdr_take(hdr_take),
    .hdr_take_idx(hdr_idx),
    .hdr_release(note_valid),
    .hdr_release_idx(note_hdr_idx),
    .refill_beat(u_defer.beat),
    .spill_pending(u_sort.u_spill.pending_q),
    .spill_done(u_sort.u_spill.ring_done),
    .spill_done_tag(u_sort.u_spill.done_tag),
    .spill_drop(u_sort.u_spill.drop_fire),
    .spill_drop_write(u_sort.u_spill.out_wr_failed),
    .spill_land_last(u_sort.u_spill.land_last),
    .spill_land_idx(u_sort.u_spill.land_idx),
    .spill_out_land(u_sort.u_spill.out_land),
    .spill_landed(u_sort.u_spill.landed_q),
    .refill_slot(u_defer.beat_slot),
    .list_valid(u_win.list_valid_q),
    .list_qpn(u_win.list_qpn_q),
    .list_hit_any(u_win.list_hit_any),
    .lane_active(u_win.lane_active),
    .win_free(u_win.free_q),
    .seg_fire(u_win.pkt_fire),
    .seg_lane(u_win.cur_q)
);
