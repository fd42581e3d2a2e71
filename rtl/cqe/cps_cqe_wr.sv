// Host writes of the completion unit: CQEs, event entries and MSIs.
// Items leave the queue in order. Every write is fenced, so the DMA holds it
// behind the placement data written before it. A CQE carries a tag in its
// cookie that stays busy until its B response. An event moves to one of two
// event slots with a mask of the tags busy at that moment, and its entry is
// written at its event queue's producer index once those CQEs have landed,
// while later CQEs go on. Every queue owes its own MSI after an entry, and the
// owed MSIs go out one at a time once no event is waiting and every entry
// written has had its B response. An MSI request carries only its queue in the
// cookie, and the DMA looks up the queue's enables, address and data here when
// it loads the MSI's AW into its empty AW register. Failed CQE writes and failed context accesses take
// event slots ahead of the queue. A failed entry write stops its queue until
// software enables it again, and a failed MSI is only flagged.
module cps_cqe_wr
  import cps_pkg::*;
  import cps_cqe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event queue and MSI settings
    input logic [NumEqs-1:0][ HostAddrW-1:4] eq_base_i,
    input logic [NumEqs-1:0][EqLogSizeW-1:0] eq_log_size_i,
    input logic [NumEqs-1:0][  RingIdxW-1:0] eq_ci_i,
    input logic [NumEqs-1:0]                 eq_enable_i,
    input logic [NumEqs-1:0]                 msi_enable_i,
    input logic [NumEqs-1:0][ HostAddrW-1:2] msi_addr_i,
    input logic [NumEqs-1:0][          31:0] msi_data_i,

    // Items from the CQ stage
    input  logic      item_valid_i,
    output logic      item_ready_o,
    input  cqe_item_t item_i,
    output logic      events_full_o,

    // Failed context accesses, taken ahead of the item queue
    input  logic          ctx_fail_valid_i,
    output logic          ctx_fail_ready_o,
    input  ctx_host_err_t ctx_fail_i,

    // DMA write port
    output logic                          cqe_dma_wr_req_valid_o,
    input  logic                          cqe_dma_wr_req_ready_i,
    output dma_wr_req_t                   cqe_dma_wr_req_o,
    output logic                          cqe_dma_wr_beat_valid_o,
    input  logic                          cqe_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  cqe_dma_wr_beat_o,
    input  logic                          dma_cqe_wr_done_i,
    input  logic                          dma_cqe_wr_done_error_i,
    input  logic         [DmaCookieW-1:0] dma_cqe_wr_done_cookie_i,

    // MSI values for the cookie of the DMA's released fenced write
    input  logic     [DmaCookieW-1:0] msi_cookie_i,
    output dma_msi_t                  msi_o,

    // Failed entry and MSI writes, per queue, until EQ_EN is cleared
    output logic [NumEqs-1:0] eq_err_o,
    output logic [NumEqs-1:0] msi_err_o,

    output logic event_drop_o
);

  localparam int unsigned ItemW = $bits(cqe_item_t);
  localparam int unsigned TagW = 5;
  localparam int unsigned Tags = 1 << TagW;
  localparam int unsigned EventSlots = 2;
  localparam int unsigned EqSizeW = RingIdxW + 1;
  localparam int unsigned MsiStride = 4;
  // A CQE's cookie is its tag. An entry or MSI write sets the untagged bit and
  // names its queue, with the MSI bit above the queue number.
  localparam logic [DmaCookieW-1:0] UntaggedCookie = DmaCookieW'(Tags);
  localparam int unsigned CookieMsiBit = EqnW;

  typedef enum logic [2:0] {
    WsIdle   = 3'd0,
    WsCqe    = 3'd1,
    WsDecide = 3'd2,
    WsEntry  = 3'd3,
    WsMsi    = 3'd4
  } write_state_e;

  typedef struct packed {
    event_type_e event_type;
    qp_err_e cause;
    logic [QpnW-1:0] number;
    logic [EqnW-1:0] eqn;
  } event_note_t;

  // Item queue
  logic            head_valid;
  logic            head_pop;
  cqe_item_t       head;
  /* verilator lint_off UNUSEDSIGNAL */  // queue depth is not needed here
  logic      [1:0] item_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cps_fifo #(
      .Width(ItemW),
      .Depth(2)
  ) u_item_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(item_valid_i),
      .push_ready_o(item_ready_o),
      .push_data_i (item_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (item_count)
  );

  // Write state
  write_state_e                  state_q;
  logic                          req_sent_q;
  logic                          write_done;
  logic                          req_taken;
  logic                          cqe_write_done;
  logic         [    NumEqs-1:0] msi_owed_q;
  logic         [    NumEqs-1:0] msi_clear;
  logic         [      EqnW-1:0] msi_pick;
  logic         [      EqnW-1:0] msi_queue_q;
  logic                          msi_due;
  logic                          event_ready;
  logic                          event_pop;
  logic                          cqe_due;
  logic                          eq_open;
  logic         [      TagW-1:0] entry_open_q;
  logic                          entry_sent;
  logic                          entry_back;
  logic                          entry_full;

  // CQE tags
  logic         [      Tags-1:0] tag_busy_q;
  logic         [      TagW-1:0] tag_next_q;
  logic         [      Tags-1:0] tag_set;
  logic         [      Tags-1:0] tag_clear;
  /* verilator lint_off UNUSEDSIGNAL */  // cookie bits above the untagged flag carry nothing
  logic         [DmaCookieW-1:0] done_cookie;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_taken = cqe_dma_wr_req_valid_o && cqe_dma_wr_req_ready_i;
  assign write_done = cqe_dma_wr_beat_valid_o && cqe_dma_wr_beat_ready_i;
  assign cqe_write_done = (state_q == WsCqe) && write_done;
  assign done_cookie = dma_cqe_wr_done_cookie_i;

  always_comb begin
    tag_set   = '0;
    tag_clear = '0;
    if (state_q == WsCqe && req_taken) begin
      tag_set[tag_next_q] = 1'b1;
    end
    if (dma_cqe_wr_done_i && !done_cookie[TagW]) begin
      tag_clear[done_cookie[TagW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else if (tag_set != '0 || tag_clear != '0) begin
      tag_busy_q <= (tag_busy_q & ~tag_clear) | tag_set;
    end
  end

  // CQN and event queue of each tag's CQE, so a failed write can name its CQ
  logic [Tags-1:0][CqnW-1:0] tag_cqn_q;
  logic [Tags-1:0][EqnW-1:0] tag_eqn_q;

  always_ff @(posedge clk) begin
    if (state_q == WsCqe && req_taken) begin
      tag_cqn_q[tag_next_q] <= CqnW'(head.number);
      tag_eqn_q[tag_next_q] <= head.eqn;
    end
  end

  // A failed CQE write raises a CQ error event. Its tag stays marked until the
  // event has a slot, and a marked tag is not given to a new CQE, so every
  // failure keeps its own CQN and queue.
  logic [Tags-1:0] tag_failed_q;
  logic [Tags-1:0] tag_failed_set;
  logic [Tags-1:0] tag_failed_clear;
  logic [TagW-1:0] fail_tag;
  logic            fail_valid;
  logic            fail_push;

  always_comb begin
    tag_failed_set = '0;
    if (dma_cqe_wr_done_i && dma_cqe_wr_done_error_i && !done_cookie[TagW]) begin
      tag_failed_set[done_cookie[TagW-1:0]] = 1'b1;
    end
  end

  always_comb begin
    fail_tag = '0;
    for (int t = Tags - 1; t >= 0; t--) begin
      if (tag_failed_q[t]) begin
        fail_tag = TagW'(t);
      end
    end
  end

  assign fail_valid = tag_failed_q != '0;

  always_comb begin
    tag_failed_clear = '0;
    if (fail_push) begin
      tag_failed_clear[fail_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_failed_q <= '0;
    end else if (tag_failed_set != '0 || fail_push) begin
      tag_failed_q <= (tag_failed_q & ~tag_failed_clear) | tag_failed_set;
    end
  end

  // Failed entry and MSI writes
  logic [NumEqs-1:0] eq_err_q;
  logic [NumEqs-1:0] msi_err_q;
  logic [  EqnW-1:0] done_queue;
  logic              untagged_error;

  assign done_queue = done_cookie[EqnW-1:0];
  assign untagged_error = dma_cqe_wr_done_i && dma_cqe_wr_done_error_i && done_cookie[TagW];

  for (genvar q = 0; q < NumEqs; q++) begin : g_eq_err
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eq_err_q[q]  <= 1'b0;
        msi_err_q[q] <= 1'b0;
      end else if (!eq_enable_i[q]) begin
        eq_err_q[q]  <= 1'b0;
        msi_err_q[q] <= 1'b0;
      end else if (untagged_error && done_queue == EqnW'(q)) begin
        eq_err_q[q]  <= eq_err_q[q] || !done_cookie[CookieMsiBit];
        msi_err_q[q] <= msi_err_q[q] || done_cookie[CookieMsiBit];
      end
    end
  end

  assign eq_err_o  = eq_err_q;
  assign msi_err_o = msi_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_next_q <= '0;
    end else if (state_q == WsCqe && req_taken) begin
      tag_next_q <= tag_next_q + 1'b1;
    end
  end

  // Event slots, slot 0 the oldest. Each waits on the CQE tags that were busy
  // when it left the item queue.
  logic        [EventSlots-1:0]           slot_valid_q;
  event_note_t [EventSlots-1:0]           slot_event_q;
  logic        [EventSlots-1:0][Tags-1:0] slot_wait_q;
  logic                                   event_room;
  logic                                   event_push;
  logic                                   cqe_done_q;
  event_note_t                            head_event;
  event_note_t                            fail_event;
  event_note_t                            ctx_event;
  logic                                   ctx_push;

  assign fail_event = '{
          event_type: EvCqError,
          cause: ErrHostBus,
          number: QpnW'(tag_cqn_q[fail_tag]),
          eqn: tag_eqn_q[fail_tag]
      };

  assign event_room = !slot_valid_q[EventSlots-1];
  assign event_ready = slot_valid_q[0] && (slot_wait_q[0] == '0) && !entry_full;
  assign head_event = '{
          event_type: head.event_type,
          cause: head.cause,
          number: head.number,
          eqn: head.eqn
      };
  assign ctx_event = '{
          event_type: (ctx_fail_i.kind == CtxKindCq) ? EvCqError : EvQpFatal,
          cause: ErrHostBus,
          number: ctx_fail_i.num,
          eqn: '0
      };

  // Failures go first, so a stream of events cannot hold them back. A failed
  // context skips the item queue because the cache keeps its miss entry or
  // tracker until we take it, and the CQ stage may be waiting for that very
  // entry to lock a CQ.
  assign fail_push = fail_valid && event_room;
  assign ctx_push = ctx_fail_valid_i && event_room && !fail_valid;
  assign ctx_fail_ready_o = ctx_push;

  // An item leaves once its CQE is written and its event has a slot
  assign event_push = head_valid && head.event_valid && event_room && !fail_valid &&
      !ctx_fail_valid_i && (!head.cqe_valid || cqe_done_q || cqe_write_done);
  assign head_pop = event_push || (cqe_write_done && !head.event_valid);
  assign events_full_o = head_valid && head.event_valid && !event_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_done_q <= 1'b0;
    end else if (head_pop) begin
      cqe_done_q <= 1'b0;
    end else if (cqe_write_done) begin
      cqe_done_q <= 1'b1;
    end
  end

  // Slots stay packed from slot 0, so a push goes to the first free one
  logic        [EventSlots-1:0]           slot_valid_d;
  event_note_t [EventSlots-1:0]           slot_event_d;
  logic        [EventSlots-1:0][Tags-1:0] slot_wait_d;
  logic                                   slot_found;

  always_comb begin
    slot_valid_d = slot_valid_q;
    slot_event_d = slot_event_q;
    slot_found   = 1'b0;
    for (int s = 0; s < EventSlots; s++) begin
      slot_wait_d[s] = slot_wait_q[s] & ~tag_clear;
    end
    if (event_pop) begin
      for (int s = 0; s < EventSlots - 1; s++) begin
        slot_valid_d[s] = slot_valid_d[s+1];
        slot_event_d[s] = slot_event_d[s+1];
        slot_wait_d[s]  = slot_wait_d[s+1];
      end
      slot_valid_d[EventSlots-1] = 1'b0;
    end
    for (int s = 0; s < EventSlots; s++) begin
      if ((event_push || fail_push || ctx_push) && !slot_found && !slot_valid_d[s]) begin
        slot_found      = 1'b1;
        slot_valid_d[s] = 1'b1;
        slot_event_d[s] = event_push ? head_event : (fail_push ? fail_event : ctx_event);
        slot_wait_d[s]  = tag_busy_q & ~tag_clear;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_event_q <= '0;
      slot_wait_q  <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_event_q <= slot_event_d;
      slot_wait_q  <= slot_wait_d;
    end
  end

  // Event queue position, registered ahead of use: the queue is that of the
  // oldest slot, pi moves only when an entry is written, and the slot's address
  // follows two cycles later, still before the next entry is decided
  logic [   NumEqs-1:0][RingIdxW-1:0] eq_pi_q;
  logic [     EqnW-1:0]               eq_sel;
  logic [ RingIdxW-1:0]               eq_used;
  logic [  EqSizeW-1:0]               eq_size;
  logic [ RingIdxW-1:0]               eq_slot_q;
  logic [     EqnW-1:0]               eq_slot_sel_q;
  logic                               eq_full_q;
  logic                               eq_owner_q;
  logic [HostAddrW-1:4]               eq_addr_q;

  assign eq_sel  = slot_event_q[0].eqn;
  assign eq_used = eq_pi_q[eq_sel] - eq_ci_i[eq_sel];
  assign eq_size = EqSizeW'(1) << eq_log_size_i[eq_sel];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_full_q     <= 1'b0;
      eq_owner_q    <= 1'b0;
      eq_slot_q     <= '0;
      eq_slot_sel_q <= '0;
      eq_addr_q     <= '0;
    end else begin
      eq_full_q     <= {1'b0, eq_used} == eq_size;
      eq_owner_q    <= !eq_pi_q[eq_sel][eq_log_size_i[eq_sel]];
      eq_slot_q     <= eq_pi_q[eq_sel] & RingIdxW'(eq_size - 1'b1);
      eq_slot_sel_q <= eq_sel;
      eq_addr_q     <= eq_base_i[eq_slot_sel_q] + (HostAddrW - 4)'(eq_slot_q);
    end
  end

  for (genvar q = 0; q < NumEqs; q++) begin : g_eq_pi
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eq_pi_q[q] <= '0;
      end else if (!eq_enable_i[q]) begin
        eq_pi_q[q] <= '0;
      end else if (state_q == WsEntry && write_done && eq_sel == EqnW'(q)) begin
        eq_pi_q[q] <= eq_pi_q[q] + 1'b1;
      end
    end
  end

  // Ready events go first, then an owed MSI, then CQEs. An MSI waits while
  // another event is queued, so back-to-back events share one.
  assign msi_due = (msi_owed_q != '0) && !slot_valid_q[0] && !(head_valid && head.event_valid) &&
      (entry_open_q == '0);
  assign cqe_due = head_valid && head.cqe_valid && !cqe_done_q && !tag_busy_q[tag_next_q] &&
      !tag_failed_q[tag_next_q];
  assign eq_open = eq_enable_i[eq_sel] && !eq_full_q && !eq_err_q[eq_sel];
  assign event_pop = (state_q == WsDecide && !eq_open) || (state_q == WsEntry && write_done);

  always_comb begin
    msi_pick = '0;
    for (int q = NumEqs - 1; q >= 0; q--) begin
      if (msi_owed_q[q]) begin
        msi_pick = EqnW'(q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WsIdle;
    end else begin
      case (state_q)
        WsIdle: begin
          if (event_ready) begin
            state_q <= WsDecide;
          end else if (msi_due) begin
            state_q <= WsMsi;
          end else if (cqe_due) begin
            state_q <= WsCqe;
          end
        end
        WsDecide: state_q <= eq_open ? WsEntry : WsIdle;
        WsCqe, WsEntry, WsMsi: begin
          if (write_done) begin
            state_q <= WsIdle;
          end
        end
        default:  state_q <= WsIdle;
      endcase
    end
  end

  // Owed MSIs
  always_comb begin
    msi_clear = '0;
    if (state_q == WsMsi && write_done) begin
      msi_clear[msi_queue_q] = 1'b1;
    end
  end

  for (genvar q = 0; q < NumEqs; q++) begin : g_msi_owed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        msi_owed_q[q] <= 1'b0;
      end else if (state_q == WsEntry && write_done && eq_sel == EqnW'(q)) begin
        msi_owed_q[q] <= 1'b1;
      end else if (msi_clear[q]) begin
        msi_owed_q[q] <= 1'b0;
      end
    end
  end

  // Entries still waiting for their B response. The DMA orders a fenced write
  // only behind placement data, so an MSI waits here until its entries have
  // landed.
  assign entry_sent = (state_q == WsEntry) && write_done;
  assign entry_back = dma_cqe_wr_done_i && done_cookie[TagW] && !done_cookie[CookieMsiBit];

  // A new entry waits while the count is at its top, so it cannot wrap
  assign entry_full  = (entry_open_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_open_q <= '0;
    end else if (entry_sent != entry_back) begin
      entry_open_q <= entry_sent ? entry_open_q + 1'b1 : entry_open_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msi_queue_q <= '0;
    end else if (state_q == WsIdle && !event_ready && msi_due) begin
      msi_queue_q <= msi_pick;
    end
  end

  // MSI values at the DMA's AW. A queue that software has disabled by then
  // has its MSI dropped there.
  logic [EqnW-1:0] look_queue;

  assign look_queue = msi_cookie_i[EqnW-1:0];
  assign msi_o.msi  = msi_cookie_i[TagW] && msi_cookie_i[CookieMsiBit];
  assign msi_o.live = msi_enable_i[look_queue] && eq_enable_i[look_queue];
  assign msi_o.addr = msi_addr_i[look_queue];
  assign msi_o.data = msi_data_i[look_queue];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_sent_q <= 1'b0;
    end else if (req_taken) begin
      req_sent_q <= 1'b1;
    end else if (write_done) begin
      req_sent_q <= 1'b0;
    end
  end

  assign event_drop_o = (state_q == WsDecide) && eq_enable_i[eq_sel] &&
      (eq_full_q || eq_err_q[eq_sel]);

  // Request and beat of the write in progress
  event_t              entry;
  logic                writing;
  dma_wr_req_t         out_req;
  logic        [255:0] out_data;

  always_comb begin
    entry            = '0;
    entry.owner      = eq_owner_q;
    entry.cause      = slot_event_q[0].cause;
    entry.number     = 24'(slot_event_q[0].number);
    entry.event_type = slot_event_q[0].event_type;
  end

  assign writing = (state_q == WsCqe) || (state_q == WsEntry) || (state_q == WsMsi);

  always_comb begin
    out_req        = '0;
    out_req.addr   = head.cqe_addr;
    out_req.len    = DmaRdLenW'(CqeStride);
    out_req.fence  = 1'b1;
    out_req.cookie = DmaCookieW'(tag_next_q);
    out_data       = head.cqe;
    if (state_q == WsEntry) begin
      out_req.addr   = {eq_addr_q, 4'b0};
      out_req.len    = DmaRdLenW'(EventStride);
      out_req.cookie = UntaggedCookie | DmaCookieW'(eq_sel);
      out_data       = 256'(entry);
    end else if (state_q == WsMsi) begin
      out_req.addr   = '0;
      out_req.len    = DmaRdLenW'(MsiStride);
      out_req.cookie = UntaggedCookie | DmaCookieW'({1'b1, msi_queue_q});
      out_data       = '0;
    end
  end

  assign cqe_dma_wr_req_valid_o  = writing && !req_sent_q;
  assign cqe_dma_wr_req_o        = out_req;
  assign cqe_dma_wr_beat_valid_o = writing && req_sent_q;
  assign cqe_dma_wr_beat_o.data  = DataW'(out_data);
  assign cqe_dma_wr_beat_o.last  = 1'b1;

endmodule
