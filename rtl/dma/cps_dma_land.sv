// Landing buffer for payload and inline WQE slots.
// 384 slots of 64 B hold payload from its read until the builder sends it.
// Free slots and free tickets come from pools that hand out never-used
// entries first and then recycled ones, and credits count what is neither
// in use nor reserved, so a read is only issued once its room is promised.
// A ticket's slots form a linked list. The read engine walks it one slot per
// cycle, streaming the beat (or dropping it on discard) and freeing the slot
// at once. A ticket marked early may be walked while its last beats still
// land; the walk then never reads a slot, or the link out of a slot, that
// has not been written yet, and waits instead.
module cps_dma_land
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Credits and reservation
    output logic [  SlotCntW-1:0] slot_free_o,
    output logic [TicketCntW-1:0] ticket_free_o,
    output logic                  pay_ticket_valid_o,
    output logic [PayTicketW-1:0] pay_ticket_o,
    input  logic                  reserve_valid_i,
    input  logic [  BeatCntW-1:0] reserve_slots_i,
    input  logic [  BeatCntW-1:0] reserve_tickets_i,
    input  logic                  reserve_pay_ticket_i,

    // Slot and ticket pops from the response path
    input  logic                  route_slot_pop_i,
    output logic [ LandSlotW-1:0] slot_pop_slot_o,
    input  logic                  route_ticket_pop_i,
    output logic [PayTicketW-1:0] ticket_pop_ticket_o,

    // Ticket table writes
    input logic                  ticket_init_valid_i,
    input logic [PayTicketW-1:0] ticket_init_ticket_i,
    input logic [  BeatCntW-1:0] ticket_init_beats_i,
    input logic                  ticket_head_valid_i,
    input logic [PayTicketW-1:0] ticket_head_ticket_i,
    input logic [ LandSlotW-1:0] ticket_head_slot_i,
    input logic                  ticket_beat_valid_i,
    input logic [PayTicketW-1:0] ticket_beat_ticket_i,
    input logic                  ticket_odd_valid_i,
    input logic [PayTicketW-1:0] ticket_odd_ticket_i,
    input logic                  ticket_early_valid_i,
    input logic [PayTicketW-1:0] ticket_early_ticket_i,
    input logic                  ticket_error_valid_i,
    input logic [PayTicketW-1:0] ticket_error_ticket_i,

    // Landing writes
    input logic                 land_wr_valid_i,
    input logic [LandSlotW-1:0] land_wr_slot_i,
    input logic [    DataW-1:0] land_wr_data_i,
    input logic                 link_wr_valid_i,
    input logic [LandSlotW-1:0] link_wr_slot_i,
    input logic [LandSlotW-1:0] link_wr_next_i,

    // Builder
    output logic          [PayTickets-1:0] dma_txb_landed_o,
    output logic          [PayTickets-1:0] dma_txb_early_o,
    input  logic                           txb_dma_pay_rd_valid_i,
    output logic                           txb_dma_pay_rd_ready_o,
    input  dma_pay_rd_t                    txb_dma_pay_rd_i,
    output logic                           dma_txb_pay_beat_valid_o,
    input  logic                           dma_txb_pay_beat_ready_i,
    output dma_pay_beat_t                  dma_txb_pay_beat_o,

    // Unused inline tickets
    input  logic                  sch_dma_free_valid_i,
    output logic                  sch_dma_free_ready_o,
    input  logic [PayTicketW-1:0] sch_dma_free_ticket_i
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam logic [SlotCntW-1:0] AllSlots = SlotCntW'(LandSlots);
  localparam logic [TicketCntW-1:0] AllTickets = TicketCntW'(PayTickets);

  // Slot pool
  logic [  SlotCntW-1:0]                slot_fresh_q;
  logic                                 slot_fresh_left;
  logic                                 slot_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // flags read by the bound checker
  logic                                 slot_recycled_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ LandSlotW-1:0]                slot_recycled;
  logic                                 slot_push;
  logic [ LandSlotW-1:0]                slot_push_slot;
  logic [  SlotCntW-1:0]                slot_free_q;

  // Ticket pool
  logic [TicketCntW-1:0]                ticket_fresh_q;
  logic                                 ticket_fresh_left;
  logic                                 ticket_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic                                 ticket_recycled_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PayTicketW-1:0]                ticket_recycled;
  logic [PayTicketW-1:0]                ticket_pop_value;
  logic                                 ticket_push;
  logic [PayTicketW-1:0]                ticket_push_ticket;
  logic [TicketCntW-1:0]                ticket_free_q;
  logic                                 stage_valid_q;
  logic [PayTicketW-1:0]                stage_ticket_q;
  logic                                 stage_fill;

  // Ticket table
  logic [PayTickets-1:0][LandSlotW-1:0] ticket_head_q;
  logic [PayTickets-1:0][ BeatCntW-1:0] ticket_beats_q;
  logic [PayTickets-1:0][ BeatCntW-1:0] ticket_left_q;
  logic [PayTickets-1:0]                landed_q;
  logic [PayTickets-1:0]                early_q;
  logic [PayTickets-1:0]                error_q;

  // Read engine
  logic                                 take_txb;
  logic                                 take_free;
  logic                                 take;
  logic [PayTicketW-1:0]                take_ticket;
  logic                                 take_discard;
  logic                                 prefer_free_q;
  logic                                 walk_active_q;
  logic                                 walk_first_q;
  logic                                 walk_discard_q;
  logic [ LandSlotW-1:0]                walk_head_q;
  logic [ LandSlotW-1:0]                walk_slot_q;
  logic [  BeatCntW-1:0]                walk_left_q;
  logic                                 walk_next_fresh_q;
  logic [PayTicketW-1:0]                walk_ticket_q;
  logic [  BeatCntW-1:0]                walk_unlanded_q;
  logic                                 walk_error_q;
  logic                                 walk_landed_ok;
  logic                                 walk_beat_lands;
  logic                                 take_beat_lands;
  logic                                 step;
  logic                                 step_last;
  logic [ LandSlotW-1:0]                step_slot;
  logic [ LandSlotW-1:0]                next_rd_data;
  logic [     DataW-1:0]                land_rd_data;
  logic                                 out_pending_q;
  logic                                 out_last_q;
  logic                                 out_error_q;
  logic [   OutCntW-1:0]                out_used_q;
  /* verilator lint_off UNUSEDSIGNAL */  // output credits keep room
  logic                                 out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 out_pop;

  // -------------------------------------------------------------------------
  // Slot pool
  // -------------------------------------------------------------------------
  assign slot_fresh_left = (slot_fresh_q != AllSlots);
  assign slot_pop = route_slot_pop_i;
  assign slot_pop_slot_o = slot_fresh_left ? LandSlotW'(slot_fresh_q) : slot_recycled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_fresh_q <= '0;
    end else if (slot_pop && slot_fresh_left) begin
      slot_fresh_q <= slot_fresh_q + 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The pool never overflows: it only holds slots that were handed out
  cps_fifo #(
      .Width(LandSlotW),
      .Depth(LandSlots)
  ) u_slot_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(slot_push),
      .push_ready_o(),
      .push_data_i (slot_push_slot),
      .pop_valid_o (slot_recycled_valid),
      .pop_ready_i (slot_pop && !slot_fresh_left),
      .pop_data_o  (slot_recycled),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The reservation comes late in the cycle, so both sums are ready and it
  // only picks one
  logic [SlotCntW-1:0] slot_kept;
  logic [SlotCntW-1:0] slot_reserved;

  assign slot_kept = slot_free_q + SlotCntW'(slot_push);
  assign slot_reserved = slot_kept - SlotCntW'(reserve_slots_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q <= AllSlots;
    end else begin
      slot_free_q <= reserve_valid_i ? slot_reserved : slot_kept;
    end
  end

  assign slot_free_o = slot_free_q;

  // -------------------------------------------------------------------------
  // Ticket pool and the staged ticket shown to the scheduler
  // -------------------------------------------------------------------------
  assign ticket_fresh_left = (ticket_fresh_q != AllTickets);
  assign ticket_pop_value = ticket_fresh_left ? PayTicketW'(ticket_fresh_q) : ticket_recycled;
  assign stage_fill = !stage_valid_q && (ticket_free_q != '0) && !route_ticket_pop_i;
  assign ticket_pop = route_ticket_pop_i || stage_fill;
  assign ticket_pop_ticket_o = ticket_pop_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticket_fresh_q <= '0;
    end else if (ticket_pop && ticket_fresh_left) begin
      ticket_fresh_q <= ticket_fresh_q + 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width(PayTicketW),
      .Depth(PayTickets)
  ) u_ticket_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(ticket_push),
      .push_ready_o(),
      .push_data_i (ticket_push_ticket),
      .pop_valid_o (ticket_recycled_valid),
      .pop_ready_i (ticket_pop && !ticket_fresh_left),
      .pop_data_o  (ticket_recycled),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [TicketCntW-1:0] ticket_kept;
  logic [TicketCntW-1:0] ticket_reserved;

  assign ticket_kept = ticket_free_q + TicketCntW'(ticket_push) - TicketCntW'(stage_fill);
  assign ticket_reserved = ticket_kept - TicketCntW'(reserve_tickets_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticket_free_q <= AllTickets;
    end else begin
      ticket_free_q <= reserve_valid_i ? ticket_reserved : ticket_kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (stage_fill) begin
      stage_valid_q <= 1'b1;
    end else if (reserve_pay_ticket_i) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_fill) begin
      stage_ticket_q <= ticket_pop_value;
    end
  end

  assign ticket_free_o = ticket_free_q;
  assign pay_ticket_valid_o = stage_valid_q;
  assign pay_ticket_o = stage_ticket_q;

  // -------------------------------------------------------------------------
  // Ticket table and landed flags
  // -------------------------------------------------------------------------
  // A payload's size is set at its first AR and its head at its first beat;
  // an inline slot is one beat, head and size at once
  always_ff @(posedge clk) begin
    for (int unsigned ticket = 0; ticket < PayTickets; ticket++) begin
      if (ticket_head_valid_i && ticket_head_ticket_i == PayTicketW'(ticket)) begin
        ticket_head_q[ticket] <= ticket_head_slot_i;
      end
      if (ticket_init_valid_i && ticket_init_ticket_i == PayTicketW'(ticket)) begin
        ticket_beats_q[ticket] <= ticket_init_beats_i;
      end else if (ticket_odd_valid_i && ticket_odd_ticket_i == PayTicketW'(ticket)) begin
        ticket_beats_q[ticket] <= BeatCntW'(1);
      end
    end
  end

  // Beats still to land; the init and the first beat are cycles apart
  always_ff @(posedge clk) begin
    for (int unsigned ticket = 0; ticket < PayTickets; ticket++) begin
      if (ticket_init_valid_i && ticket_init_ticket_i == PayTicketW'(ticket)) begin
        ticket_left_q[ticket] <= ticket_init_beats_i;
      end else if (ticket_beat_valid_i && ticket_beat_ticket_i == PayTicketW'(ticket)) begin
        ticket_left_q[ticket] <= ticket_left_q[ticket] - 1'b1;
      end
    end
  end

  // A ticket taken early sees its last beats land during the walk, so both
  // flags are cleared again when the walk ends and the ticket goes back to
  // the pool
  logic walk_end;

  assign walk_end = step && step_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else begin
      for (int unsigned ticket = 0; ticket < PayTickets; ticket++) begin
        if ((take && take_ticket == PayTicketW'(ticket)) ||
            (walk_end && walk_ticket_q == PayTicketW'(ticket))) begin
          landed_q[ticket] <= 1'b0;
        end else if (ticket_odd_valid_i && ticket_odd_ticket_i == PayTicketW'(ticket)) begin
          landed_q[ticket] <= 1'b1;
        end else if (ticket_beat_valid_i && ticket_beat_ticket_i == PayTicketW'(ticket) &&
                     ticket_left_q[ticket] == BeatCntW'(1)) begin
          landed_q[ticket] <= 1'b1;
        end
      end
    end
  end

  assign dma_txb_landed_o = landed_q;

  // Early start, set by the response path and cleared like landed. Every beat
  // past the threshold sets it again, which the walk's end undoes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= '0;
    end else begin
      for (int unsigned ticket = 0; ticket < PayTickets; ticket++) begin
        if ((take && take_ticket == PayTicketW'(ticket)) ||
            (walk_end && walk_ticket_q == PayTicketW'(ticket))) begin
          early_q[ticket] <= 1'b0;
        end else if (ticket_early_valid_i && ticket_early_ticket_i == PayTicketW'(ticket)) begin
          early_q[ticket] <= 1'b1;
        end
      end
    end
  end

  assign dma_txb_early_o = early_q | landed_q;

  // Host errors of a ticket's beats, kept until the ticket is used again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      for (int unsigned ticket = 0; ticket < PayTickets; ticket++) begin
        if (ticket_error_valid_i && ticket_error_ticket_i == PayTicketW'(ticket)) begin
          error_q[ticket] <= 1'b1;
        end else if ((ticket_init_valid_i && ticket_init_ticket_i == PayTicketW'(ticket)) ||
                     (ticket_odd_valid_i && ticket_odd_ticket_i == PayTicketW'(ticket))) begin
          error_q[ticket] <= 1'b0;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Read engine
  // -------------------------------------------------------------------------
  // Reads and frees enter through register slices, so both readies come from
  // flops, and a request waits in its slice until its ticket has landed
  logic                         rd_valid;
  dma_pay_rd_t                  rd;
  logic                         free_valid;
  logic        [PayTicketW-1:0] free_ticket;

  cps_skid #(
      .Width($bits(dma_pay_rd_t))
  ) u_rd_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (txb_dma_pay_rd_valid_i),
      .in_ready_o (txb_dma_pay_rd_ready_o),
      .in_data_i  (txb_dma_pay_rd_i),
      .out_valid_o(rd_valid),
      .out_ready_i(take_txb),
      .out_data_o (rd)
  );

  cps_skid #(
      .Width(PayTicketW)
  ) u_free_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (sch_dma_free_valid_i),
      .in_ready_o (sch_dma_free_ready_o),
      .in_data_i  (sch_dma_free_ticket_i),
      .out_valid_o(free_valid),
      .out_ready_i(take_free),
      .out_data_o (free_ticket)
  );

  // The next ticket is taken in the cycle the current one issues its last
  // beat, so tickets stream back to back.
  logic can_take;
  logic txb_wants;
  logic free_wants;

  // Beat k may be read once beat k+1 has landed, which wrote k's link, or
  // once every beat has landed
  assign walk_landed_ok = (walk_unlanded_q == '0) ||
      ((BeatCntW + 1)'(walk_left_q) >= (BeatCntW + 1)'(walk_unlanded_q) + (BeatCntW + 1)'(2));
  assign step = walk_active_q && walk_landed_ok &&
      (walk_discard_q || out_used_q != OutCntW'(OutDepth));
  assign step_last = (walk_left_q == BeatCntW'(1));
  assign can_take = !walk_active_q || (step && step_last);
  assign txb_wants = rd_valid && (landed_q[rd.ticket] || early_q[rd.ticket]);
  assign free_wants = free_valid && landed_q[free_ticket];
  assign take_txb = can_take && txb_wants && (!free_wants || !prefer_free_q);
  assign take_free = can_take && free_wants && !take_txb;
  assign take = take_txb || take_free;
  assign take_ticket = take_txb ? rd.ticket : free_ticket;
  assign take_discard = take_free || rd.discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_free_q <= 1'b0;
    end else if (take) begin
      prefer_free_q <= take_txb;
    end
  end

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q     <= 1'b0;
      walk_next_fresh_q <= 1'b0;
    end else begin
      walk_next_fresh_q <= step && !step_last;
      if (take) begin
        walk_active_q <= 1'b1;
      end else if (step && step_last) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  assign take_beat_lands = ticket_beat_valid_i && ticket_beat_ticket_i == take_ticket;
  assign walk_beat_lands = ticket_beat_valid_i && ticket_beat_ticket_i == walk_ticket_q;

  always_ff @(posedge clk) begin
    if (take) begin
      walk_first_q   <= 1'b1;
      walk_discard_q <= take_discard;
      walk_ticket_q  <= take_ticket;
      walk_head_q    <= ticket_head_q[take_ticket];
      walk_left_q    <= ticket_beats_q[take_ticket];
    end else if (step) begin
      walk_first_q <= 1'b0;
      walk_left_q  <= walk_left_q - 1'b1;
    end
  end

  // Beats of the walked ticket still to land, and its host errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_unlanded_q <= '0;
      walk_error_q    <= 1'b0;
    end else if (take) begin
      walk_unlanded_q <= landed_q[take_ticket] ? '0 :
          ticket_left_q[take_ticket] - BeatCntW'(take_beat_lands);
      walk_error_q <= error_q[take_ticket] ||
          (ticket_error_valid_i && ticket_error_ticket_i == take_ticket);
    end else begin
      walk_unlanded_q <= walk_unlanded_q - BeatCntW'(walk_active_q && walk_beat_lands);
      walk_error_q <= walk_error_q ||
          (ticket_error_valid_i && ticket_error_ticket_i == walk_ticket_q);
    end
  end

  // The next pointer of a slot read last cycle arrives now
  assign step_slot = walk_first_q ? walk_head_q : (walk_next_fresh_q ? next_rd_data : walk_slot_q);

  always_ff @(posedge clk) begin
    if (walk_next_fresh_q) begin
      walk_slot_q <= next_rd_data;
    end
  end

  assign slot_push = step;
  assign slot_push_slot = step_slot;
  // A ticket is recycled only once its walk is over, when all its beats have
  // landed
  assign ticket_push = walk_end;
  assign ticket_push_ticket = walk_ticket_q;

  // Storage
  cps_ram_1r1w #(
      .Depth(LandSlots),
      .Width(DataW)
  ) u_land_ram (
      .clk      (clk),
      .wr_en_i  (land_wr_valid_i),
      .wr_addr_i(land_wr_slot_i),
      .wr_data_i(land_wr_data_i),
      .rd_en_i  (step && !walk_discard_q),
      .rd_addr_i(step_slot),
      .rd_data_o(land_rd_data)
  );

  cps_ram_1r1w #(
      .Depth(LandSlots),
      .Width(LandSlotW)
  ) u_link_ram (
      .clk      (clk),
      .wr_en_i  (link_wr_valid_i),
      .wr_addr_i(link_wr_slot_i),
      .wr_data_i(link_wr_next_i),
      .rd_en_i  (step),
      .rd_addr_i(step_slot),
      .rd_data_o(next_rd_data)
  );

  // Output queue; out_used counts beats read and not yet taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pending_q <= 1'b0;
      out_used_q    <= '0;
    end else begin
      out_pending_q <= step && !walk_discard_q;
      out_used_q    <= out_used_q + OutCntW'(step && !walk_discard_q) - OutCntW'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      out_last_q  <= step_last;
      out_error_q <= walk_error_q;
    end
  end

  dma_pay_beat_t out_push_beat;

  assign out_push_beat.data = land_rd_data;
  assign out_push_beat.last = out_last_q;
  assign out_push_beat.error = out_error_q;
  assign out_pop = dma_txb_pay_beat_valid_o && dma_txb_pay_beat_ready_i;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(dma_pay_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(out_pending_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_push_beat),
      .pop_valid_o (dma_txb_pay_beat_valid_o),
      .pop_ready_i (dma_txb_pay_beat_ready_i),
      .pop_data_o  (dma_txb_pay_beat_o),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
