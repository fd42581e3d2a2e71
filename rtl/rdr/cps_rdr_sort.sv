// Intake and sort stage of the read responder. Each request from the responder
// is registered and then sorted: READs and answers go to the window, new READs
// and atomics also to their ring slot, new atomics to execution and the replay
// cache, and READs and owed ACKs of a QP with deferred READs to the deferral.
// A plain ACK that can be folded into the QP's newest owed ACK takes no entry.
// While a request waits here, the ones behind it go through the deferred
// request ring in host memory.
module cps_rdr_sort
  import cps_pkg::*;
  import cps_rdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [    HostAddrW-1:0] ring_base_i,
    input logic [DeferReadLogW-1:0] ring_log_size_i,

    // Requests from the responder
    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  rsp_rdr_req_t req_i,

    // Requests of a QP still inside this stage
    input  logic [QpnW-1:0] query_qpn_i,
    output logic            query_hit_o,

    // Sorted request
    output rsp_rdr_req_t sort_o,
    output logic         sort_atomic_o,
    output qp_hdr_t      sort_hdr_o,

    // Replay cache
    input  logic                  lookup_hit_i,
    input  logic                  lookup_done_i,
    input  logic [   AtomicW-1:0] lookup_orig_i,
    input  logic [           4:0] lookup_code_i,
    input  logic [      MsnW-1:0] lookup_msn_i,
    input  logic                  alloc_ready_i,
    input  logic [ReplayIdxW-1:0] alloc_idx_i,
    output logic                  alloc_valid_o,

    // Atomic execution
    input  logic       op_ready_i,
    output logic       op_valid_o,
    output atomic_op_t op_o,

    // Resource ring: slot write and lookup of a duplicate atomic
    input  logic                     slot_ready_i,
    output logic                     slot_valid_o,
    output resp_slot_t               slot_o,
    output logic                     ring_lookup_valid_o,
    input  logic                     ring_valid_i,
    input  logic                     ring_found_i,
    input  logic                     ring_done_i,
    input  logic       [AtomicW-1:0] ring_orig_i,
    input  logic       [        4:0] ring_code_i,
    input  logic       [   MsnW-1:0] ring_msn_i,
    output logic                     ring_take_o,

    // QP header table
    input  logic                  hdr_ready_i,
    input  logic [   HdrIdxW-1:0] hdr_idx_i,
    input  logic [HdrEntries-1:0] hdr_match_i,
    output logic                  hdr_take_o,

    // Deferral
    input  logic     [HdrEntries-1:0] deferred_i,
    input  logic     [HdrEntries-1:0] ack_free_i,
    input  logic     [HdrEntries-1:0] ack_fold_i,
    input  logic     [HdrEntries-1:0] second_used_i,
    output logic                      defer_valid_o,
    output logic                      ack_defer_valid_o,
    output logic                      second_defer_valid_o,
    output win_tag_t                  ack_tag_o,

    // Window
    input  logic                        win_room_i,
    input  logic       [HdrEntries-1:0] win_fold_ready_i,
    input  logic                        refill_valid_i,
    output logic                        win_push_valid_o,
    output logic                        win_fold_valid_o,
    output logic                        win_cut_valid_o,
    output win_entry_t                  win_entry_o,
    output logic       [      PsnW-1:0] win_end_psn_o,

    // Duplicate atomics left unanswered
    output logic dup_drop_o,
    output logic dup_miss_o,

    // Deferred request ring
    output logic                          spill_wr_req_valid_o,
    input  logic                          spill_wr_req_ready_i,
    output dma_wr_req_t                   spill_wr_req_o,
    output logic                          spill_wr_beat_valid_o,
    input  logic                          spill_wr_beat_ready_i,
    output dma_wr_beat_t                  spill_wr_beat_o,
    output logic                          spill_rd_req_valid_o,
    input  logic                          spill_rd_req_ready_i,
    output dma_rd_req_t                   spill_rd_req_o,
    input  logic                          dma_rd_rsp_valid_i,
    input  dma_rd_rsp_t                   dma_rd_rsp_i,
    input  logic                          dma_wr_done_i,
    input  logic                          dma_wr_done_error_i,
    input  logic         [DmaCookieW-1:0] dma_wr_done_cookie_i,

    // Lost ring entries
    output logic                              spill_err_valid_o,
    input  logic                              spill_err_ready_i,
    output qp_err_req_t                       spill_err_o,
    output logic                              spill_event_valid_o,
    input  logic                              spill_event_ready_i,
    output logic        [DeferReadLogMax-1:0] spill_event_index_o
);

  // Intake register
  logic skid_valid;
  logic skid_ready;
  rsp_rdr_req_t skid_req;
  logic in_valid;
  logic in_ready;
  rsp_rdr_req_t in_req;
  logic spill_hit;

  cps_skid #(
      .Width($bits(rsp_rdr_req_t))
  ) u_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (req_valid_i),
      .in_ready_o (req_ready_o),
      .in_data_i  (req_i),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_ready),
      .out_data_o (skid_req)
  );

  cps_rdr_spill u_spill (
      .clk               (clk),
      .rst_n             (rst_n),
      .ring_base_i       (ring_base_i),
      .ring_log_size_i   (ring_log_size_i),
      .in_valid_i        (skid_valid),
      .in_ready_o        (skid_ready),
      .in_req_i          (skid_req),
      .out_valid_o       (in_valid),
      .out_ready_i       (in_ready),
      .out_req_o         (in_req),
      .query_qpn_i       (query_qpn_i),
      .query_hit_o       (spill_hit),
      .wr_req_valid_o    (spill_wr_req_valid_o),
      .wr_req_ready_i    (spill_wr_req_ready_i),
      .wr_req_o          (spill_wr_req_o),
      .wr_beat_valid_o   (spill_wr_beat_valid_o),
      .wr_beat_ready_i   (spill_wr_beat_ready_i),
      .wr_beat_o         (spill_wr_beat_o),
      .wr_done_i         (dma_wr_done_i),
      .wr_done_error_i   (dma_wr_done_error_i),
      .wr_done_cookie_i  (dma_wr_done_cookie_i),
      .rd_req_valid_o    (spill_rd_req_valid_o),
      .rd_req_ready_i    (spill_rd_req_ready_i),
      .rd_req_o          (spill_rd_req_o),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid_i),
      .dma_rd_rsp_i      (dma_rd_rsp_i),
      .err_valid_o       (spill_err_valid_o),
      .err_ready_i       (spill_err_ready_i),
      .err_o             (spill_err_o),
      .event_valid_o     (spill_event_valid_o),
      .event_ready_i     (spill_event_ready_i),
      .event_index_o     (spill_event_index_o)
  );

  // Sort register
  logic sort_valid_q;
  rsp_rdr_req_t sort_q;
  logic [PsnW-1:0] sort_span_q;
  logic sort_ready;
  logic sort_done;

  assign in_ready = !sort_valid_q || sort_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_valid_q <= 1'b0;
    end else if (in_ready) begin
      sort_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      sort_q      <= in_req;
      sort_span_q <= read_span(in_req.reth.dma_len, in_req.mtu);
    end
  end

  // QPs of the requests in the intake register, newest first, then the one
  // in the sort register and those in the ring
  localparam int unsigned Inside = 2;

  logic [1:0] inside_count_q;
  logic [QpnW-1:0] inside_q[Inside];
  logic req_fire;
  logic skid_fire;

  assign req_fire  = req_valid_i && req_ready_o;
  assign skid_fire = skid_valid && skid_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_count_q <= '0;
    end else if (req_fire != skid_fire) begin
      inside_count_q <= req_fire ? inside_count_q + 1'b1 : inside_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      inside_q[0] <= req_i.qpn;
      for (int unsigned k = 1; k < Inside; k++) begin
        inside_q[k] <= inside_q[k-1];
      end
    end
  end

  always_comb begin
    query_hit_o = spill_hit || (sort_valid_q && sort_q.qpn == query_qpn_i);
    for (int unsigned k = 0; k < Inside; k++) begin
      if (2'(k) < inside_count_q && inside_q[k] == query_qpn_i) begin
        query_hit_o = 1'b1;
      end
    end
  end

  // Request kinds
  logic is_read;
  logic is_atomic;
  logic is_ack;
  logic plain_ack;
  logic hdr_hit;
  logic hdr_deferred;

  assign is_read = sort_q.opcode == OpReadRequest;
  assign is_ack = sort_q.opcode == OpAcknowledge;
  assign is_atomic = sort_q.opcode == OpCompareSwap || sort_q.opcode == OpFetchAdd;
  assign plain_ack = sort_q.syndrome[7:5] == AethAck;

  // Per-entry flags are taken through the match vector rather than the found
  // index, to keep the encoder off the ready path. A free entry owes nothing.
  logic ack_fold_any;
  logic ack_free_any;
  logic second_used_any;
  logic win_fold_any;

  assign hdr_hit = |hdr_match_i;
  assign hdr_deferred = |(hdr_match_i & deferred_i);
  assign ack_fold_any = |(hdr_match_i & ack_fold_i);
  assign ack_free_any = !hdr_hit || |(hdr_match_i & ack_free_i);
  assign second_used_any = |(hdr_match_i & second_used_i);
  assign win_fold_any = |(hdr_match_i & win_fold_ready_i);

  assign sort_o = sort_q;
  assign sort_atomic_o = is_atomic;

  always_comb begin
    sort_hdr_o.qpn = sort_q.qpn;
    sort_hdr_o.epoch = sort_q.epoch;
    sort_hdr_o.mtu = sort_q.mtu;
    sort_hdr_o.pkey_index = sort_q.pkey_index;
    sort_hdr_o.remote_qpn = sort_q.remote_qpn;
    sort_hdr_o.pd = sort_q.pd;
    sort_hdr_o.path = sort_q.path;
  end

  always_comb begin
    slot_o = '0;
    slot_o.atomic = is_atomic;
    slot_o.state = RespSlotPending;
    slot_o.psn = sort_q.psn;
    slot_o.msn = sort_q.msn;
    if (is_read) begin
      slot_o.va_orig = sort_q.reth.va;
      slot_o.rkey = sort_q.reth.rkey;
      slot_o.len = sort_q.reth.dma_len;
    end
  end

  always_comb begin
    op_o.replay_idx = alloc_idx_i;
    op_o.compare_swap = sort_q.opcode == OpCompareSwap;
    op_o.va = sort_q.atomic_eth.va;
    op_o.rkey = sort_q.atomic_eth.rkey;
    op_o.pd = sort_q.pd;
    op_o.swap_add = sort_q.atomic_eth.swap_add;
    op_o.compare = sort_q.atomic_eth.compare;
  end

  // What the sorted request needs
  logic need_win;
  logic need_fold;
  logic need_defer;
  logic need_ack_defer;
  logic ack_defer_fold;
  logic ack_second;
  logic need_exec;
  logic need_slot;
  logic need_lookup;
  logic dup_drop;
  logic dup_miss;
  win_tag_t tag;

  always_comb begin
    need_win = 1'b0;
    need_fold = 1'b0;
    need_defer = 1'b0;
    need_ack_defer = 1'b0;
    ack_defer_fold = 1'b0;
    ack_second = 1'b0;
    need_exec = 1'b0;
    need_slot = 1'b0;
    need_lookup = 1'b0;
    dup_drop = 1'b0;
    dup_miss = 1'b0;
    win_entry_o = '0;
    tag = '0;
    win_entry_o.duplicate = sort_q.duplicate;
    win_entry_o.hdr = hdr_idx_i;
    win_entry_o.psn = sort_q.psn;
    win_entry_o.msn = sort_q.msn;
    tag.replay_idx = alloc_idx_i;
    if (is_ack) begin
      // An ACK of a QP with deferred READs is owed with them. Otherwise it is
      // folded into the QP's newest window entry if that is a plain ACK, and
      // owed as if deferred when the window is full.
      win_entry_o.kind = WinNak;
      tag.syndrome = sort_q.syndrome;
      // A plain ACK behind an owed NAK, atomic answer or duplicate READ is
      // kept as the second owed answer.
      if (hdr_deferred) begin
        need_ack_defer = 1'b1;
        ack_defer_fold = plain_ack && ack_fold_any;
        ack_second = plain_ack && !ack_fold_any && !ack_free_any;
      end else if (plain_ack && win_fold_any && !refill_valid_i) begin
        need_fold = 1'b1;
      end else if (win_room_i) begin
        need_win = 1'b1;
      end else begin
        need_ack_defer = 1'b1;
      end
    end else if (is_read) begin
      // A new READ behind a deferred one of its QP is deferred too. A
      // duplicate has no slot to wait in, so it is owed like an answer.
      need_defer = !sort_q.duplicate && (hdr_deferred || !win_room_i);
      need_ack_defer = sort_q.duplicate && (hdr_deferred || !win_room_i);
      need_win = !need_defer && !need_ack_defer;
      need_slot = !sort_q.duplicate;
      win_entry_o.kind = WinRead;
      win_entry_o.va_orig = sort_q.reth.va;
      win_entry_o.rkey = sort_q.reth.rkey;
      win_entry_o.len = sort_q.reth.dma_len;
    end else if (is_atomic && !sort_q.duplicate) begin
      // A new atomic executes at once. Its answer is owed like an ACK when
      // its QP has deferred READs or the window is full, and may replace an
      // owed plain ACK.
      need_exec = 1'b1;
      need_slot = 1'b1;
      win_entry_o.kind = WinAtomic;
      if (hdr_deferred || !win_room_i) begin
        need_ack_defer = 1'b1;
        ack_defer_fold = ack_fold_any;
      end else begin
        need_win = 1'b1;
      end
    end else if (is_atomic && lookup_hit_i && lookup_done_i) begin
      need_win = 1'b1;
      win_entry_o.kind = lookup_code_i != '0 ? WinNak : WinReplay;
      win_entry_o.va_orig = lookup_orig_i;
      win_entry_o.msn = lookup_msn_i;
      tag.syndrome = {AethNak, lookup_code_i};
    end else if (is_atomic && lookup_hit_i) begin
      dup_drop = 1'b1;
    end else if (is_atomic) begin
      // A cache miss is answered from the ring: a done slot like a done
      // entry, a pending one is dropped, and a missing one is reported
      need_lookup = 1'b1;
      need_win = ring_found_i && ring_done_i;
      win_entry_o.kind = ring_code_i != '0 ? WinNak : WinReplay;
      win_entry_o.va_orig = ring_orig_i;
      win_entry_o.msn = ring_msn_i;
      tag.syndrome = {AethNak, ring_code_i};
      dup_drop = ring_found_i && !ring_done_i;
      dup_miss = !ring_found_i;
    end
    if (win_entry_o.kind != WinRead) begin
      win_entry_o.rkey = KeyW'(tag);
    end
  end

  assign ack_tag_o = tag;

  // A duplicate atomic of a QP with deferred READs waits for them to be read
  // back, and an owed answer needs its QP's slot for one
  assign sort_ready = (!need_win || (win_room_i && hdr_ready_i && !hdr_deferred)) &&
      (!need_defer || hdr_ready_i) &&
      (!need_ack_defer || ack_defer_fold || ack_second || (hdr_ready_i && ack_free_any)) &&
      (!need_exec || (alloc_ready_i && op_ready_i)) && (!need_slot || slot_ready_i) &&
      (!need_lookup || ring_valid_i);
  assign sort_done = sort_valid_q && sort_ready;

  assign win_end_psn_o = sort_q.psn + sort_span_q;
  assign win_push_valid_o = sort_done && need_win;
  assign win_fold_valid_o = sort_done && need_fold;
  assign win_cut_valid_o = sort_valid_q && is_read && sort_q.duplicate && win_room_i && hdr_ready_i &&
      !hdr_deferred;
  assign defer_valid_o = sort_done && need_defer;
  assign ack_defer_valid_o = sort_done && need_ack_defer && !ack_second;
  assign second_defer_valid_o = sort_done && ack_second;
  assign hdr_take_o = sort_done && (need_win || need_defer ||
                                    (need_ack_defer && !ack_defer_fold && !ack_second) ||
                                    (ack_second && !second_used_any));
  assign alloc_valid_o = sort_done && need_exec;
  assign op_valid_o = sort_done && need_exec;
  assign slot_valid_o = sort_done && need_slot;
  assign ring_lookup_valid_o = sort_valid_q && need_lookup;
  assign ring_take_o = sort_done && need_lookup;
  assign dup_drop_o = sort_done && dup_drop;
  assign dup_miss_o = sort_done && dup_miss;

endmodule
