// Deferred READs. A new READ that finds no room in the read-response window,
// or whose QP already has a deferred READ, is not written to the window. Its
// slot in the QP's resource ring holds everything the window needs, so we
// only count it against the QP's header table entry and queue that entry.
// An ACK, NAK, atomic answer or duplicate READ owed behind a deferred READ,
// or one that finds the window full, is kept in the entry at its place among
// the READs, and a later answer of the QP replaces a plain ACK kept there. A
// plain ACK behind any other owed answer is kept as a second one. The refill
// reads deferred slots back, a QP at a time and oldest first, with window
// room reserved for every read it has issued.
module cps_rdr_defer
  import cps_pkg::*;
  import cps_rdr_pkg::*;
#(
    parameter int unsigned RESP_RESOURCES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [HostAddrW-1:0] ring_base_i,

    // Sort stage
    input  logic [     HdrIdxW-1:0] sort_hdr_idx_i,
    output logic [  HdrEntries-1:0] deferred_o,
    input  logic                    defer_valid_i,
    input  logic [RespSlotIdxW-1:0] defer_slot_i,

    // Owed ACKs, NAKs and atomic answers
    output logic      [  HdrEntries-1:0] ack_free_o,
    output logic      [  HdrEntries-1:0] ack_fold_o,
    output logic      [  HdrEntries-1:0] second_used_o,
    input  logic                         ack_valid_i,
    input  logic                         second_valid_i,
    input  win_kind_e                    ack_kind_i,
    input  logic      [        PsnW-1:0] ack_psn_i,
    input  logic      [        MsnW-1:0] ack_msn_i,
    input  logic      [             7:0] ack_syndrome_i,
    input  logic      [  ReplayIdxW-1:0] ack_replay_i,
    input  logic      [RespSlotIdxW-1:0] ack_slot_i,
    input  logic                         ack_duplicate_i,
    input  logic      [            63:0] ack_va_i,
    input  logic      [        KeyW-1:0] ack_rkey_i,
    input  logic      [     MsgLenW-1:0] ack_len_i,

    // Slot writes of the resource ring, accepted and posted to the write port
    input logic slot_accept_i,
    input logic slot_posted_i,

    // Window room
    input  logic [WinCountW-1:0] win_count_i,
    output logic                 room_o,

    // Header of the QP whose slots are read, of which the QPN and MTU are used
    output logic    [HdrIdxW-1:0] issue_hdr_idx_o,
    /* verilator lint_off UNUSEDSIGNAL */  // QPN and MTU only
    input  qp_hdr_t               issue_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slot reads
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output dma_rd_req_t rd_req_o,
    input  logic        dma_rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // Ticket fields are idle for slot reads
    input  dma_rd_rsp_t dma_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Window entries, taken whenever offered
    output logic                  push_valid_o,
    output win_entry_t            push_entry_o,
    output logic       [QpnW-1:0] push_qpn_o,
    output logic       [PsnW-1:0] push_end_psn_o
);

  localparam int unsigned RefillReads = 4;
  localparam int unsigned PendCountW = $clog2(RefillReads + 1);
  localparam int unsigned DeferCountW = $clog2(RESP_RESOURCES + 1);
  // Wide enough for the ring's four queued slot writes and the one being written
  localparam int unsigned WriteSeqW = 4;
  localparam int unsigned ReserveW = WinCountW + 1;
  localparam logic [RespSlotIdxW-1:0] LastSlot = RespSlotIdxW'(RESP_RESOURCES - 1);

  // Cookie of a slot read: the ring bit and bit 10, which ring lookups leave clear
  localparam logic [DmaCookieW-1:0] ReadCookie = DmaCookieW'(3) << (DmaCookieW - 2);

  localparam int unsigned RefillIdxW = $clog2(RefillReads);

  typedef struct packed {
    logic [HdrIdxW-1:0] hdr;
    logic [QpnW-1:0] qpn;
    mtu_code_t mtu;
    logic [RefillIdxW-1:0] idx;
  } refill_rd_t;

  // Per header entry: deferred READs not yet read, not yet in the window, the
  // slot to read next, and the slot write the refill must wait for
  logic [HdrEntries-1:0][DeferCountW-1:0] unread_q;
  logic [HdrEntries-1:0][DeferCountW-1:0] owed_q;
  logic [RespSlotIdxW-1:0] next_slot_q[HdrEntries];
  logic [HdrEntries-1:0] wr_wait_q;
  logic [WriteSeqW-1:0] wr_seq_q[HdrEntries];

  typedef struct packed {
    win_kind_e kind;
    logic [PsnW-1:0] psn;
    logic [MsnW-1:0] msn;
    logic [7:0] syndrome;
    logic [ReplayIdxW-1:0] replay_idx;
    logic [RespSlotIdxW-1:0] slot;
    logic duplicate;
    logic [63:0] va;
    logic [KeyW-1:0] rkey;
    logic [MsgLenW-1:0] len;
  } owed_ack_t;

  // Per header entry: an owed ACK, and how many deferred READs still go out
  // ahead of it
  logic [HdrEntries-1:0] ack_valid_q;
  logic [HdrEntries-1:0][DeferCountW-1:0] ack_after_q;
  owed_ack_t ack_q[HdrEntries];

  // Per header entry: a plain ACK owed behind the first owed answer, with its
  // own count of deferred READs ahead of it
  typedef struct packed {
    logic [PsnW-1:0] psn;
    logic [MsnW-1:0] msn;
    logic [7:0] syndrome;
  } second_ack_t;

  logic [HdrEntries-1:0] second_valid_q;
  logic [HdrEntries-1:0][DeferCountW-1:0] second_after_q;
  second_ack_t second_q[HdrEntries];

  logic issue;
  logic ack_issue;
  logic [HdrIdxW-1:0] cur_hdr_q;
  logic cur_valid_q;
  logic land_valid_q;
  logic land_ack_q;
  // The slot's state bits, the half it came from and an owed atomic's slot
  // are not needed once landed
  /* verilator lint_off UNUSEDSIGNAL */
  owed_ack_t land_ack_fields_q;
  refill_rd_t land_rd_q;
  resp_slot_t land_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // A plain owed ACK is replaced by the QP's next ACK, NAK or atomic answer,
  // even past READs deferred after it, because their responses acknowledge
  // everything before them. A NAK or atomic answer is never replaced, so the
  // next one waits at intake until it is in the window. An owed answer on its
  // way to the window is left alone.
  logic ack_step;

  for (genvar h = 0; h < HdrEntries; h++) begin : g_deferred
    assign deferred_o[h] = owed_q[h] != '0;
    assign ack_fold_o[h] = ack_valid_q[h] && ack_q[h].kind == WinNak &&
        ack_q[h].syndrome[7:5] == AethAck &&
        !(cur_valid_q && cur_hdr_q == HdrIdxW'(h) && ack_step);
  end
  assign ack_free_o = ~ack_valid_q;
  assign second_used_o = second_valid_q;

  // Slot write order. A slot is read only once its write is posted, because
  // the DMA orders a read behind writes it has already taken, and no others.
  logic [WriteSeqW-1:0] accept_seq_q;
  logic [WriteSeqW-1:0] posted_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seq_q <= '0;
      posted_seq_q <= '0;
    end else begin
      if (slot_accept_i) begin
        accept_seq_q <= accept_seq_q + 1'b1;
      end
      if (slot_posted_i) begin
        posted_seq_q <= posted_seq_q + 1'b1;
      end
    end
  end

  // Per-entry counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_q       <= '0;
      owed_q         <= '0;
      wr_wait_q      <= '0;
      ack_valid_q    <= '0;
      ack_after_q    <= '0;
      second_valid_q <= '0;
      second_after_q <= '0;
    end else begin
      for (int unsigned h = 0; h < HdrEntries; h++) begin
        logic add;
        logic store;
        logic store_second;
        logic read;
        logic land;
        logic sent;
        logic [DeferCountW-1:0] after_now;
        add = defer_valid_i && sort_hdr_idx_i == HdrIdxW'(h);
        store = ack_valid_i && sort_hdr_idx_i == HdrIdxW'(h);
        store_second = second_valid_i && sort_hdr_idx_i == HdrIdxW'(h);
        read = issue && cur_hdr_q == HdrIdxW'(h);
        land = land_valid_q && land_rd_q.hdr == HdrIdxW'(h);
        sent = ack_issue && cur_hdr_q == HdrIdxW'(h);
        after_now = read ? unread_q[h] - 1'b1 : unread_q[h];
        if (add != read) begin
          unread_q[h] <= add ? unread_q[h] + 1'b1 : unread_q[h] - 1'b1;
        end
        if ((add || (store && !ack_valid_q[h]) || (store_second && !second_valid_q[h])) != land) begin
          owed_q[h] <= land ? owed_q[h] - 1'b1 : owed_q[h] + 1'b1;
        end

        // The second ACK moves up when the first answer goes, or comes straight
        // to the first place if it arrives in that cycle
        if (store) begin
          ack_valid_q[h] <= 1'b1;
        end else if (sent) begin
          ack_valid_q[h] <= second_valid_q[h] || store_second;
        end
        if (store) begin
          ack_after_q[h] <= after_now;
        end else if (sent && store_second) begin
          ack_after_q[h] <= after_now;
        end else if (sent) begin
          ack_after_q[h] <= second_after_q[h];
        end else if (read && ack_after_q[h] != '0) begin
          ack_after_q[h] <= ack_after_q[h] - 1'b1;
        end
        if (sent) begin
          second_valid_q[h] <= 1'b0;
        end else if (store_second) begin
          second_valid_q[h] <= 1'b1;
        end
        if (store_second) begin
          second_after_q[h] <= after_now;
        end else if (read && second_after_q[h] != '0) begin
          second_after_q[h] <= second_after_q[h] - 1'b1;
        end
        if (add) begin
          wr_wait_q[h] <= 1'b1;
        end else if (slot_posted_i && posted_seq_q == wr_seq_q[h]) begin
          wr_wait_q[h] <= 1'b0;
        end
      end
    end
  end

  // Next slot, write sequence and ACK fields need no reset, a deferral sets
  // them first
  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HdrEntries; h++) begin
      if (second_valid_i && sort_hdr_idx_i == HdrIdxW'(h)) begin
        second_q[h].psn      <= ack_psn_i;
        second_q[h].msn      <= ack_msn_i;
        second_q[h].syndrome <= ack_syndrome_i;
      end
      if (ack_issue && cur_hdr_q == HdrIdxW'(h)) begin
        ack_q[h].kind <= WinNak;
        ack_q[h].psn       <= second_valid_i && sort_hdr_idx_i == HdrIdxW'(h) ?
            ack_psn_i : second_q[h].psn;
        ack_q[h].msn       <= second_valid_i && sort_hdr_idx_i == HdrIdxW'(h) ?
            ack_msn_i : second_q[h].msn;
        ack_q[h].syndrome  <= second_valid_i && sort_hdr_idx_i == HdrIdxW'(h) ?
            ack_syndrome_i : second_q[h].syndrome;
        ack_q[h].duplicate <= 1'b1;
      end
      if (ack_valid_i && sort_hdr_idx_i == HdrIdxW'(h)) begin
        ack_q[h].kind       <= ack_kind_i;
        ack_q[h].psn        <= ack_psn_i;
        ack_q[h].msn        <= ack_msn_i;
        ack_q[h].syndrome   <= ack_syndrome_i;
        ack_q[h].replay_idx <= ack_replay_i;
        ack_q[h].slot       <= ack_slot_i;
        ack_q[h].duplicate  <= ack_duplicate_i;
        ack_q[h].va         <= ack_va_i;
        ack_q[h].rkey       <= ack_rkey_i;
        ack_q[h].len        <= ack_len_i;
      end
      if (defer_valid_i && sort_hdr_idx_i == HdrIdxW'(h)) begin
        wr_seq_q[h] <= accept_seq_q;
        if (unread_q[h] == '0) begin
          next_slot_q[h] <= defer_slot_i;
        end
      end
      if (issue && cur_hdr_q == HdrIdxW'(h)) begin
        next_slot_q[h] <= next_slot_q[h] == LastSlot ? '0 : next_slot_q[h] + 1'b1;
      end
      // An owed atomic's slot lies between the deferred READs before and after
      // it, so the refill steps over it as the answer goes
      if (ack_issue && cur_hdr_q == HdrIdxW'(h) && ack_q[h].kind == WinAtomic &&
          next_slot_q[h] == ack_q[h].slot &&
          !(defer_valid_i && sort_hdr_idx_i == HdrIdxW'(h) && unread_q[h] == '0)) begin
        next_slot_q[h] <= next_slot_q[h] == LastSlot ? '0 : next_slot_q[h] + 1'b1;
      end
    end
  end

  // Entries with READs to read or an ACK to send, in the order they were first
  // deferred. An entry is queued exactly while it has either and it is not the
  // current one.
  logic queue_push;
  logic queue_valid;
  logic queue_pop;
  logic [HdrIdxW-1:0] queue_head;
  logic cur_add;
  logic cur_leave;

  assign queue_push = (defer_valid_i || ack_valid_i) && unread_q[sort_hdr_idx_i] == '0 &&
      !ack_valid_q[sort_hdr_idx_i] && !(cur_valid_q && cur_hdr_q == sort_hdr_idx_i);

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width(HdrIdxW),
      .Depth(HdrEntries)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(queue_push),
      .push_ready_o(),
      .push_data_i (sort_hdr_idx_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign queue_pop = !cur_valid_q;
  assign cur_add = (defer_valid_i || ack_valid_i || second_valid_i) && sort_hdr_idx_i == cur_hdr_q;
  assign cur_leave = (issue && unread_q[cur_hdr_q] == DeferCountW'(1) && !ack_valid_q[cur_hdr_q] &&
                      !cur_add) || (ack_issue && unread_q[cur_hdr_q] == '0 && !cur_add &&
                                    !second_valid_q[cur_hdr_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (!cur_valid_q) begin
      cur_valid_q <= queue_valid;
    end else if (cur_leave) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!cur_valid_q && queue_valid) begin
      cur_hdr_q <= queue_head;
    end
  end

  // Window reservation: every issued or offered read, and the landed slot
  logic rd_valid_q;
  logic [PendCountW-1:0] pend_count;
  logic [ReserveW-1:0] reserved;

  assign reserved = ReserveW'(win_count_i) + ReserveW'(pend_count) + ReserveW'(rd_valid_q) +
      ReserveW'(land_valid_q);
  // The owed ACK goes once every READ ahead of it is in the window
  assign ack_step = ack_valid_q[cur_hdr_q] && ack_after_q[cur_hdr_q] == '0;
  assign issue = cur_valid_q && !ack_step && unread_q[cur_hdr_q] != '0 && !wr_wait_q[cur_hdr_q] &&
      !rd_valid_q && reserved < ReserveW'(ReadWindowEntries) &&
      pend_count < PendCountW'(RefillReads);
  assign ack_issue = cur_valid_q && ack_step && !rd_valid_q && pend_count == '0 &&
      reserved < ReserveW'(ReadWindowEntries);
  assign room_o = !land_valid_q &&
      reserved + ReserveW'(issue) + ReserveW'(ack_issue) < ReserveW'(ReadWindowEntries);
  assign issue_hdr_idx_o = cur_hdr_q;

  // Slot read, offered from a register
  refill_rd_t rd_q;
  logic [HostAddrW-1:0] rd_addr_q;
  logic rd_fire;
  logic [HostAddrW-1:0] issue_addr;

  assign issue_addr = resp_slot_addr(
      ring_base_i, issue_hdr_i.qpn, next_slot_q[cur_hdr_q], RESP_RESOURCES
  );
  assign rd_fire = rd_valid_q && rd_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else if (issue) begin
      rd_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      rd_valid_q <= 1'b0;
    end
  end

  // Reads in flight take buffer indices in issue order. At most RefillReads
  // are issued or offered at once, so an index is free again when taken.
  logic [RefillIdxW-1:0] next_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_idx_q <= '0;
    end else if (issue) begin
      next_idx_q <= next_idx_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rd_addr_q <= issue_addr;
      rd_q.hdr  <= cur_hdr_q;
      rd_q.qpn  <= issue_hdr_i.qpn;
      rd_q.mtu  <= issue_hdr_i.mtu;
      rd_q.idx  <= next_idx_q;
    end
  end

  assign rd_req_valid_o = rd_valid_q;
  always_comb begin
    rd_req_o        = '0;
    rd_req_o.addr   = rd_addr_q;
    rd_req_o.len    = DmaRdLenW'(RespRingStride);
    rd_req_o.cookie = ReadCookie | DmaCookieW'(rd_q.idx);
  end

  // Reads in flight. Reads on different AXI IDs can pass each other, so each
  // slot lands at its own index and is handed on in issue order.
  logic rsp_beat;
  logic [RefillIdxW-1:0] rsp_idx;
  logic beat;
  refill_rd_t pend_head;
  logic pend_valid;
  logic [RefillReads-1:0] landed_q;
  resp_slot_t [RefillReads-1:0] landed_slot_q;

  assign rsp_beat = dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientRdr &&
      dma_rd_rsp_i.cookie[DmaCookieW-1] && dma_rd_rsp_i.cookie[DmaCookieW-2];
  assign rsp_idx = dma_rd_rsp_i.cookie[RefillIdxW-1:0];
  assign beat = pend_valid && landed_q[pend_head.idx];

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(refill_rd_t)),
      .Depth(RefillReads)
  ) u_pend (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(rd_fire),
      .push_ready_o(),
      .push_data_i (rd_q),
      .pop_valid_o (pend_valid),
      .pop_ready_i (beat),
      .pop_data_o  (pend_head),
      .count_o     (pend_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Landed slot or owed ACK, written to the window in the next cycle. A failed
  // slot read is used as it is (a known issue), unlike the engine's other reads.
  resp_slot_t rsp_slot;
  resp_slot_t beat_slot;

  logic [RefillReads-1:0] upper_half_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      upper_half_q[next_idx_q] <= issue_addr[5];
    end
  end

  assign rsp_slot = upper_half_q[rsp_idx] ? dma_rd_rsp_i.data[RespRingStride*8+:$bits(
      resp_slot_t
  )] : dma_rd_rsp_i.data[$bits(
      resp_slot_t
  )-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < RefillReads; i++) begin
        if (rsp_beat && rsp_idx == RefillIdxW'(i)) begin
          landed_q[i] <= 1'b1;
        end else if (beat && pend_head.idx == RefillIdxW'(i)) begin
          landed_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_beat) begin
      landed_slot_q[rsp_idx] <= rsp_slot;
    end
  end

  assign beat_slot = landed_slot_q[pend_head.idx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= beat || ack_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_issue) begin
      land_ack_q        <= 1'b1;
      land_ack_fields_q <= ack_q[cur_hdr_q];
      land_rd_q.hdr     <= cur_hdr_q;
      land_rd_q.qpn     <= issue_hdr_i.qpn;
      land_rd_q.mtu     <= issue_hdr_i.mtu;
    end else if (beat) begin
      land_ack_q  <= 1'b0;
      land_rd_q   <= pend_head;
      land_slot_q <= beat_slot;
    end
  end

  win_tag_t land_tag;

  always_comb begin
    land_tag = '0;
    land_tag.syndrome = land_ack_fields_q.syndrome;
    land_tag.replay_idx = land_ack_fields_q.replay_idx;
    push_entry_o = '0;
    push_entry_o.hdr = land_rd_q.hdr;
    if (land_ack_q) begin
      push_entry_o.kind = land_ack_fields_q.kind;
      push_entry_o.duplicate = land_ack_fields_q.duplicate;
      push_entry_o.psn = land_ack_fields_q.psn;
      push_entry_o.msn = land_ack_fields_q.msn;
      push_entry_o.rkey = KeyW'(land_tag);
      if (land_ack_fields_q.kind == WinRead) begin
        push_entry_o.va_orig = land_ack_fields_q.va;
        push_entry_o.rkey = land_ack_fields_q.rkey;
        push_entry_o.len = land_ack_fields_q.len;
      end
    end else begin
      push_entry_o.kind = WinRead;
      push_entry_o.psn = land_slot_q.psn;
      push_entry_o.msn = land_slot_q.msn;
      push_entry_o.va_orig = land_slot_q.va_orig;
      push_entry_o.rkey = land_slot_q.rkey;
      push_entry_o.len = land_slot_q.len;
    end
  end

  assign push_valid_o   = land_valid_q;
  assign push_qpn_o     = land_rd_q.qpn;
  assign push_end_psn_o = push_entry_o.psn + read_span(push_entry_o.len, land_rd_q.mtu);

endmodule
