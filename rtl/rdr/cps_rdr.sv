// Read and atomic responder. READ and atomic requests from the responder are
// sorted at intake: READs and atomic answers go into the read-response window
// in arrival order, new requests take their slot of the QP's resource ring,
// and new atomics also go to the execution unit and the replay cache. A new
// READ that finds the window full waits in its ring slot and is read back
// later. The window's segmenter cuts each READ into MTU-sized response
// packets, whose key checks and payload reads are issued in order, so the
// responses of every QP leave in PSN order.
module cps_rdr
  import cps_pkg::*;
  import cps_rdr_pkg::*;
#(
    parameter int unsigned RESP_RESOURCES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [HostAddrW-1:0] cfg_resp_ring_base_i,

    // Requests from the responder
    input  logic         rsp_rdr_req_valid_i,
    output logic         rsp_rdr_req_ready_o,
    input  rsp_rdr_req_t rsp_rdr_req_i,

    // Notes to the responder
    output logic                       rdr_rsp_retire_valid_o,
    output rdr_rsp_retire_t            rdr_rsp_retire_o,
    output logic                       rdr_rsp_atomic_done_valid_o,
    output logic            [QpnW-1:0] rdr_rsp_atomic_done_qpn_o,
    output logic                       rdr_rsp_dup_drop_o,
    output logic                       rdr_rsp_dup_miss_o,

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

  localparam int unsigned MttInFlight = 8;

  // Intake register
  logic in_valid;
  logic in_ready;
  rsp_rdr_req_t in_req;

  cps_skid #(
      .Width($bits(rsp_rdr_req_t))
  ) u_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (rsp_rdr_req_valid_i),
      .in_ready_o (rsp_rdr_req_ready_o),
      .in_data_i  (rsp_rdr_req_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_req)
  );

  // Last PSN of a READ response, less the first
  logic [PsnW-1:0] in_span;

  assign in_span = read_span(in_req.reth.dma_len, in_req.mtu);

  // Sort stage
  logic sort_valid_q;
  rsp_rdr_req_t sort_q;
  logic [PsnW-1:0] sort_span_q;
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
      sort_span_q <= in_span;
    end
  end

  logic is_read;
  logic is_atomic;
  logic is_ack;
  logic misaligned;

  assign is_read = sort_q.opcode == OpReadRequest;
  assign is_ack = sort_q.opcode == OpAcknowledge;
  assign is_atomic = sort_q.opcode == OpCompareSwap || sort_q.opcode == OpFetchAdd;
  assign misaligned = sort_q.atomic_eth.va[2:0] != '0;

  // Replay cache
  logic lookup_hit;
  logic lookup_done;
  logic [AtomicW-1:0] lookup_orig;
  logic [4:0] lookup_code;
  logic [MsnW-1:0] lookup_msn;
  logic alloc_ready;
  logic [ReplayIdxW-1:0] alloc_idx;
  logic alloc_valid;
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

  cps_rdr_replay u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_qpn_i (sort_q.qpn),
      .lookup_psn_i (sort_q.psn),
      .lookup_hit_o (lookup_hit),
      .lookup_done_o(lookup_done),
      .lookup_orig_o(lookup_orig),
      .lookup_code_o(lookup_code),
      .lookup_msn_o (lookup_msn),
      .alloc_ready_o(alloc_ready),
      .alloc_idx_o  (alloc_idx),
      .alloc_valid_i(alloc_valid),
      .alloc_qpn_i  (sort_q.qpn),
      .alloc_psn_i  (sort_q.psn),
      .alloc_msn_i  (sort_q.msn),
      .done_valid_i (atomic_done_valid),
      .done_idx_i   (atomic_done_idx),
      .done_orig_i  (atomic_done_orig),
      .done_code_i  (atomic_done_code),
      .done_qpn_o   (rdr_rsp_atomic_done_qpn_o),
      .rd_idx_i     (replay_rd_idx),
      .rd_done_o    (replay_rd_done),
      .rd_orig_o    (replay_rd_orig),
      .rd_code_o    (replay_rd_code),
      .sent_valid_i (replay_sent_valid),
      .sent_idx_i   (replay_sent_idx),
      .written_i    (slot_written)
  );

  assign rdr_rsp_atomic_done_valid_o = atomic_done_valid;

  // What the sorted request needs
  logic need_win;
  logic need_defer;
  logic need_ack_defer;
  logic need_exec;
  logic need_slot;
  logic need_lookup;
  logic win_room;
  logic hdr_deferred;
  logic op_ready;
  logic slot_ready;
  logic dup_drop;
  logic dup_miss;
  logic ring_valid;
  logic ring_found;
  logic ring_done;
  logic [AtomicW-1:0] ring_orig;
  logic [4:0] ring_code;
  logic [MsnW-1:0] ring_msn;
  logic sort_ready;
  win_entry_t entry;
  win_tag_t tag;
  resp_slot_t slot;
  qp_hdr_t hdr;
  logic hdr_ready;
  logic [HdrIdxW-1:0] hdr_idx;
  logic [HdrEntries-1:0] hdr_match;
  logic [HdrEntries-1:0] hdr_deferred_vec;
  logic [HdrEntries-1:0] ack_free_vec;
  logic ack_room;
  logic [HdrIdxW-1:0] seg_hdr_idx;
  qp_hdr_t seg_hdr;
  logic win_release;

  always_comb begin
    hdr.qpn = sort_q.qpn;
    hdr.epoch = sort_q.epoch;
    hdr.mtu = sort_q.mtu;
    hdr.pkey_index = sort_q.pkey_index;
    hdr.remote_qpn = sort_q.remote_qpn;
    hdr.pd = sort_q.pd;
    hdr.path = sort_q.path;
  end

  always_comb begin
    slot = '0;
    slot.atomic = is_atomic;
    slot.state = RespSlotPending;
    slot.psn = sort_q.psn;
    slot.msn = sort_q.msn;
    if (is_read) begin
      slot.va_orig = sort_q.reth.va;
      slot.rkey = sort_q.reth.rkey;
      slot.len = sort_q.reth.dma_len;
    end
  end

  always_comb begin
    need_win = 1'b0;
    need_defer = 1'b0;
    need_ack_defer = 1'b0;
    need_exec = 1'b0;
    need_slot = 1'b0;
    need_lookup = 1'b0;
    dup_drop = 1'b0;
    dup_miss = 1'b0;
    entry = '0;
    tag = '0;
    entry.duplicate = sort_q.duplicate;
    entry.hdr = hdr_idx;
    entry.psn = sort_q.psn;
    entry.msn = sort_q.msn;
    tag.replay_idx = alloc_idx;
    if (is_ack) begin
      // An ACK owed behind a deferred READ waits with it
      need_ack_defer = hdr_deferred;
      need_win = !need_ack_defer;
      entry.kind = WinNak;
      tag.syndrome = sort_q.syndrome;
    end else if (is_read) begin
      // A new READ behind a deferred one of its QP is deferred too
      need_defer = !sort_q.duplicate && (hdr_deferred || !win_room);
      need_win = !need_defer;
      need_slot = !sort_q.duplicate;
      entry.kind = WinRead;
      entry.va_orig = sort_q.reth.va;
      entry.rkey = sort_q.reth.rkey;
      entry.len = sort_q.reth.dma_len;
    end else if (is_atomic && misaligned) begin
      need_win = 1'b1;
      entry.kind = WinNak;
      tag.syndrome = {AethNak, NakInvalidRequest};
    end else if (is_atomic && !sort_q.duplicate) begin
      need_win   = 1'b1;
      need_exec  = 1'b1;
      need_slot  = 1'b1;
      entry.kind = WinAtomic;
    end else if (is_atomic && lookup_hit && lookup_done) begin
      need_win = 1'b1;
      entry.kind = lookup_code != '0 ? WinNak : WinReplay;
      entry.va_orig = lookup_orig;
      entry.msn = lookup_msn;
      tag.syndrome = {AethNak, lookup_code};
    end else if (is_atomic && lookup_hit) begin
      dup_drop = 1'b1;
    end else if (is_atomic) begin
      // A cache miss is answered from the ring: a done slot like a done
      // entry, a pending one is dropped, and a missing one is reported
      need_lookup = 1'b1;
      need_win = ring_found && ring_done;
      entry.kind = ring_code != '0 ? WinNak : WinReplay;
      entry.va_orig = ring_orig;
      entry.msn = ring_msn;
      tag.syndrome = {AethNak, ring_code};
      dup_drop = ring_found && !ring_done;
      dup_miss = !ring_found;
    end
    if (entry.kind != WinRead) begin
      entry.rkey = KeyW'(tag);
    end
  end

  // Anything else of a QP with deferred READs waits for them to be read back
  assign sort_ready = (!need_win || (win_room && hdr_ready && !hdr_deferred)) &&
      (!need_defer || hdr_ready) && (!need_ack_defer || ack_room) &&
      (!need_exec || (alloc_ready && op_ready)) &&
      (!need_slot || slot_ready) && (!need_lookup || ring_valid);
  assign sort_done = sort_valid_q && sort_ready;
  assign alloc_valid = sort_done && need_exec;
  assign rdr_rsp_dup_drop_o = sort_done && dup_drop;
  assign rdr_rsp_dup_miss_o = sort_done && dup_miss;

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
  atomic_op_t op;

  // Write responses with the ring's cookie bit belong to slot writes
  assign atomic_wr_done = dma_rdr_wr_done_i && !dma_rdr_wr_done_cookie_i[DmaCookieW-1];
  logic atomic_mtt_valid;
  logic atomic_mtt_ready;
  mtt_req_t atomic_mtt_req;
  logic atomic_mtt_rsp_valid;
  logic atomic_mtt_rsp_ready;
  logic [AtomicLockEntries-1:0] lock_valid;
  logic [HostAddrW-1:3] lock_addr[AtomicLockEntries];

  always_comb begin
    op.replay_idx = alloc_idx;
    op.compare_swap = sort_q.opcode == OpCompareSwap;
    op.va = sort_q.atomic_eth.va;
    op.rkey = sort_q.atomic_eth.rkey;
    op.pd = sort_q.pd;
    op.swap_add = sort_q.atomic_eth.swap_add;
    op.compare = sort_q.atomic_eth.compare;
  end

  cps_rdr_atomic u_atomic (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid_i(sort_valid_q && need_exec && sort_ready),
      .op_ready_o(op_ready),
      .op_i(op),
      .mtt_req_valid_o(atomic_mtt_valid),
      .mtt_req_ready_i(atomic_mtt_ready),
      .mtt_req_o(atomic_mtt_req),
      .mtt_rsp_valid_i(atomic_mtt_rsp_valid),
      .mtt_rsp_ready_o(atomic_mtt_rsp_ready),
      .mtt_rsp_i(mtt_rdr_rsp_i),
      .rdr_dma_rd_req_valid_o(atomic_rd_valid),
      .rdr_dma_rd_req_ready_i(atomic_rd_ready),
      .rdr_dma_rd_req_o(atomic_rd_req),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid_i),
      .dma_rd_rsp_i(dma_rd_rsp_i),
      .rdr_dma_wr_req_valid_o(atomic_wr_req_valid),
      .rdr_dma_wr_req_ready_i(atomic_wr_req_ready),
      .rdr_dma_wr_req_o(atomic_wr_req),
      .rdr_dma_wr_beat_valid_o(atomic_wr_beat_valid),
      .rdr_dma_wr_beat_ready_i(atomic_wr_beat_ready),
      .rdr_dma_wr_beat_o(atomic_wr_beat),
      .dma_rdr_wr_done_i(atomic_wr_done),
      .dma_rdr_wr_done_error_i(dma_rdr_wr_done_error_i),
      .dma_rdr_wr_done_cookie_i(dma_rdr_wr_done_cookie_i),
      .done_valid_o(atomic_done_valid),
      .done_idx_o(atomic_done_idx),
      .done_orig_o(atomic_done_orig),
      .done_code_o(atomic_done_code),
      .lock_valid_o(lock_valid),
      .lock_addr_o(lock_addr),
      .xl_drop_o(rdr_mtt_drop_o)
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
      .ring_base_i             (cfg_resp_ring_base_i),
      .accept_valid_i          (sort_valid_q && need_slot && sort_ready),
      .accept_ready_o          (slot_ready),
      .accept_qpn_i            (sort_q.qpn),
      .accept_slot_i           (sort_q.resource_slot),
      .accept_atomic_i         (is_atomic),
      .accept_replay_i         (alloc_idx),
      .accept_entry_i          (slot),
      .done_valid_i            (atomic_done_valid),
      .done_idx_i              (atomic_done_idx),
      .done_orig_i             (atomic_done_orig),
      .done_code_i             (atomic_done_code),
      .written_o               (slot_written),
      .posted_o                (slot_posted),
      .lookup_valid_i          (sort_valid_q && need_lookup),
      .lookup_qpn_i            (sort_q.qpn),
      .lookup_psn_i            (sort_q.psn),
      .result_valid_o          (ring_valid),
      .result_found_o          (ring_found),
      .result_done_o           (ring_done),
      .result_orig_o           (ring_orig),
      .result_code_o           (ring_code),
      .result_msn_o            (ring_msn),
      .result_take_i           (sort_done && need_lookup),
      .atomic_wr_req_valid_i   (atomic_wr_req_valid),
      .atomic_wr_req_ready_o   (atomic_wr_req_ready),
      .atomic_wr_req_i         (atomic_wr_req),
      .atomic_wr_beat_valid_i  (atomic_wr_beat_valid),
      .atomic_wr_beat_ready_o  (atomic_wr_beat_ready),
      .atomic_wr_beat_i        (atomic_wr_beat),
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
  logic refill_valid;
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
      .ring_base_i       (cfg_resp_ring_base_i),
      .sort_hdr_idx_i    (hdr_idx),
      .deferred_o        (hdr_deferred_vec),
      .ack_free_o        (ack_free_vec),
      .ack_valid_i       (sort_done && need_ack_defer),
      .ack_psn_i         (sort_q.psn),
      .ack_msn_i         (sort_q.msn),
      .ack_syndrome_i    (sort_q.syndrome),
      .ack_duplicate_i   (sort_q.duplicate),
      .defer_valid_i     (sort_done && need_defer),
      .defer_slot_i      (sort_q.resource_slot),
      .slot_accept_i     (sort_done && need_slot),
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

  // Only a QP with a header entry can have deferred READs
  assign hdr_deferred = |(hdr_match & hdr_deferred_vec);
  assign ack_room = !(|(hdr_match & ~ack_free_vec));

  // Host reads: atomics, then ring lookups, then slot reads. An offer that
  // was not taken keeps the port.
  typedef enum logic [1:0] {
    RdNone   = 2'd0,
    RdAtomic = 2'd1,
    RdLookup = 2'd2,
    RdRefill = 2'd3
  } rd_source_e;

  rd_source_e rd_hold_q;
  rd_source_e rd_pick;

  always_comb begin
    if (rd_hold_q != RdNone) begin
      rd_pick = rd_hold_q;
    end else if (atomic_rd_valid) begin
      rd_pick = RdAtomic;
    end else if (ring_rd_valid) begin
      rd_pick = RdLookup;
    end else if (refill_rd_valid) begin
      rd_pick = RdRefill;
    end else begin
      rd_pick = RdNone;
    end
  end

  always_comb begin
    unique case (rd_pick)
      RdAtomic: rdr_dma_rd_req_o = atomic_rd_req;
      RdLookup: rdr_dma_rd_req_o = ring_rd_req;
      default:  rdr_dma_rd_req_o = refill_rd_req;
    endcase
  end

  assign rdr_dma_rd_req_valid_o = rd_pick != RdNone;
  assign atomic_rd_ready = rdr_dma_rd_req_ready_i && rd_pick == RdAtomic;
  assign ring_rd_ready = rdr_dma_rd_req_ready_i && rd_pick == RdLookup;
  assign refill_rd_ready = rdr_dma_rd_req_ready_i && rd_pick == RdRefill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hold_q <= RdNone;
    end else begin
      rd_hold_q <= rdr_dma_rd_req_ready_i ? RdNone : rd_pick;
    end
  end

  // Window and segmenter. An atomic's ACK waits for its done slot to be
  // written, so a slot is final before the responder can hand it out again.
  logic pkt_valid;
  logic pkt_ready;
  logic pkt_lookup_ready;
  seg_pkt_t pkt;

  cps_rdr_hdr u_hdr (
      .clk          (clk),
      .rst_n        (rst_n),
      .find_hdr_i   (hdr),
      .find_ready_o (hdr_ready),
      .find_idx_o   (hdr_idx),
      .find_match_o (hdr_match),
      .take_i       (sort_done && (need_win || need_defer || need_ack_defer)),
      .release_i    (win_release),
      .release_idx_i(seg_hdr_idx),
      .rd_idx_i     (seg_hdr_idx),
      .rd_hdr_o     (seg_hdr),
      .issue_idx_i  (issue_hdr_idx),
      .issue_hdr_o  (issue_hdr)
  );

  // Window intake. Read-back READs have room reserved and go first, and the
  // sort stage sees no room while one is offered.
  logic win_push_valid;
  win_entry_t win_push_entry;
  logic [QpnW-1:0] win_push_qpn;
  logic [PsnW-1:0] win_push_end_psn;

  assign win_push_valid = refill_valid || (sort_done && need_win);
  assign win_push_entry = refill_valid ? refill_entry : entry;
  assign win_push_qpn = refill_valid ? refill_qpn : sort_q.qpn;
  assign win_push_end_psn = refill_valid ? refill_end_psn : sort_q.psn + sort_span_q;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_rdr_win u_win (
      .clk                (clk),
      .rst_n              (rst_n),
      .push_valid_i       (win_push_valid),
      .push_ready_o       (),
      .push_entry_i       (win_push_entry),
      .push_qpn_i         (win_push_qpn),
      .push_end_psn_i     (win_push_end_psn),
      .hdr_idx_o          (seg_hdr_idx),
      .hdr_i              (seg_hdr),
      .release_o          (win_release),
      .replay_rd_idx_o    (replay_rd_idx),
      .replay_rd_done_i   (replay_rd_done && slot_written[replay_rd_idx]),
      .replay_rd_orig_i   (replay_rd_orig),
      .replay_rd_code_i   (replay_rd_code),
      .replay_sent_valid_o(replay_sent_valid),
      .replay_sent_idx_o  (replay_sent_idx),
      .pkt_valid_o        (pkt_valid),
      .pkt_ready_i        (pkt_ready),
      .pkt_lookup_ready_i (pkt_lookup_ready),
      .pkt_o              (pkt),
      .count_o            (win_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Key checks: atomics first, and the answers routed back in request order.
  // A packet's request that is already offered keeps the port until taken.
  logic src_push_ready;
  logic atomic_wins;
  logic seg_hold_q;
  logic src_valid;
  logic src_atomic;
  logic seg_mtt_valid;
  logic mtt_fire;
  logic seg_mtt_rsp_ready;
  mtt_req_t seg_mtt_req;

  assign seg_mtt_valid = pkt_valid && pkt.lookup && pkt_ready;
  assign atomic_wins = atomic_mtt_valid && !seg_hold_q;
  assign rdr_mtt_req_valid_o = src_push_ready && (atomic_wins || seg_mtt_valid);
  always_comb begin
    seg_mtt_req = '0;
    seg_mtt_req.key = pkt.rkey;
    seg_mtt_req.va = pkt.va;
    seg_mtt_req.len = pkt.job.pay_len;
    seg_mtt_req.pd = pkt.pd;
    seg_mtt_req.need.remote_read = 1'b1;
    seg_mtt_req.remote = 1'b1;
  end
  assign rdr_mtt_req_o = atomic_wins ? atomic_mtt_req : seg_mtt_req;
  assign mtt_fire = rdr_mtt_req_valid_o && rdr_mtt_req_ready_i;
  assign atomic_mtt_ready = src_push_ready && rdr_mtt_req_ready_i && !seg_hold_q;
  assign pkt_lookup_ready = src_push_ready && rdr_mtt_req_ready_i && !atomic_wins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_hold_q <= 1'b0;
    end else begin
      seg_hold_q <= rdr_mtt_req_valid_o && !rdr_mtt_req_ready_i && !atomic_wins;
    end
  end


  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width(1),
      .Depth(MttInFlight)
  ) u_mtt_src (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(mtt_fire),
      .push_ready_o(src_push_ready),
      .push_data_i (atomic_wins),
      .pop_valid_o (src_valid),
      .pop_ready_i (mtt_rdr_rsp_valid_i && mtt_rdr_rsp_ready_o),
      .pop_data_o  (src_atomic),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign atomic_mtt_rsp_valid = mtt_rdr_rsp_valid_i && src_valid && src_atomic;
  assign mtt_rdr_rsp_ready_o = src_valid && (src_atomic ? atomic_mtt_rsp_ready : seg_mtt_rsp_ready);

  cps_rdr_out u_out (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pkt_valid_i            (pkt_valid && (!pkt.lookup || pkt_lookup_ready)),
      .pkt_ready_o            (pkt_ready),
      .pkt_i                  (pkt),
      .mtt_rsp_valid_i        (mtt_rdr_rsp_valid_i && src_valid && !src_atomic),
      .mtt_rsp_ready_o        (seg_mtt_rsp_ready),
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
      .rdr_rsp_retire_valid_o (rdr_rsp_retire_valid_o),
      .rdr_rsp_retire_o       (rdr_rsp_retire_o)
  );

endmodule
