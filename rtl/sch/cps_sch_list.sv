// WQE lists of the active entries.
// Each entry's WQEs are linked in SQ order through the store: head is the
// oldest unretired WQE, send_ptr the first unsent one and tail the last
// fetched one. The counters beside the pointers say how many WQEs are listed,
// unsent, landed, started and unretired, and how many packets of the entry
// are still in the issue queue. A rewind moves send_ptr back to the head and
// makes every listed WQE unsent again.
module cps_sch_list
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries  = 64,
    localparam int unsigned EntIdxW     = (ActEntries > 1) ? $clog2(ActEntries) : 1,
    localparam int unsigned StoreCountW = $clog2(WqeStoreEntries + 1)
) (
    input logic clk,
    input logic rst_n,

    // Entry life
    input logic               alloc_valid_i,
    input logic [EntIdxW-1:0] alloc_idx_i,
    input logic               load_valid_i,
    input logic [EntIdxW-1:0] load_idx_i,
    input logic               load_resumed_i,

    // Segmenter packets
    input logic               seg_valid_i,
    input logic [EntIdxW-1:0] seg_idx_i,
    input logic               seg_first_i,
    input logic               seg_last_i,
    input logic               seg_counted_i,
    input logic               seg_rd_atomic_i,
    input logic [   PsnW-1:0] seg_last_psn_i,
    input logic               seg_ticket_taken_i,
    input logic               done_valid_i,
    input logic [EntIdxW-1:0] done_idx_i,

    // Prefetch
    input  logic                   fetch_start_valid_i,
    input  logic [    EntIdxW-1:0] fetch_start_idx_i,
    input  logic                   fetch_alloc_valid_i,
    input  logic [    EntIdxW-1:0] fetch_alloc_idx_i,
    input  logic                   fetch_alloc_first_i,
    output logic                   alloc_any_o,
    output logic [StoreCountW-1:0] free_count_o,
    input  logic                   land_valid_i,
    input  logic [    EntIdxW-1:0] land_idx_i,
    input  logic [  StoreIdxW-1:0] land_store_idx_i,
    input  logic                   land_final_i,
    input  logic                   land_ticket_held_i,
    input  logic [ PayTicketW-1:0] land_ticket_i,
    input  logic [    EntIdxW-1:0] land_view_idx_i,
    output logic [  StoreIdxW-1:0] land_first_o,
    output logic [  StoreIdxW-1:0] land_second_o,

    // Head release, retirement and rewind; the last two are the walker's
    input  logic                  free_valid_i,
    input  logic [   EntIdxW-1:0] free_idx_i,
    output logic [      PsnW-1:0] free_last_psn_o,
    output logic                  tk_free_valid_o,
    output logic [PayTicketW-1:0] tk_free_ticket_o,
    input  logic                  retire_valid_i,
    input  logic                  free_unsent_i,
    input  logic                  rewind_valid_i,
    input  logic                  rewind_resumed_i,

    // Per-entry state
    output logic [ActEntries-1:0][ WqeListW-1:0] list_len_o,
    output logic [ActEntries-1:0][ WqeListW-1:0] unsent_o,
    output logic [ActEntries-1:0][ WqeListW-1:0] landed_o,
    output logic [ActEntries-1:0][ WqeListW-1:0] started_unretired_o,
    output logic [ActEntries-1:0][ WqeListW-1:0] rd_out_o,
    output logic [ActEntries-1:0][          4:0] started_total_o,
    output logic [ActEntries-1:0]                fetch_busy_o,
    output logic [ActEntries-1:0][          3:0] jobs_o,
    output logic [ActEntries-1:0][StoreIdxW-1:0] head_o,
    output logic [ActEntries-1:0][StoreIdxW-1:0] send_ptr_o,

    // Views
    input  logic [   EntIdxW-1:0] info_idx_i,
    output logic [ StoreIdxW-1:0] info_ptr_o,
    output logic                  info_tk_held_o,
    output logic [PayTicketW-1:0] info_ticket_o,
    input  logic [   EntIdxW-1:0] walk_idx_i,
    output logic [ StoreIdxW-1:0] walk_head_o,
    output logic [ StoreIdxW-1:0] walk_next_o,
    output logic                  walk_head_rdat_o,
    output logic                  walk_head_cut_o,
    output logic [      PsnW-1:0] walk_head_last_psn_o,
    output logic                  walk_next_rdat_o,
    output logic                  walk_next_cut_o,
    output logic [      PsnW-1:0] walk_next_last_psn_o
);

  logic [ActEntries-1:0][StoreIdxW-1:0] tail_q;
  logic [ActEntries-1:0][StoreIdxW-1:0] fetch_first_q;

  logic                                 alloc_fire;
  logic [ StoreIdxW-1:0]                alloc_idx;
  logic [ StoreIdxW-1:0]                free_store_idx;
  logic [ StoreIdxW-1:0]                free_next;
  logic                                 free_tk_held;
  logic [ StoreIdxW-1:0]                seg_store_idx;
  logic [ StoreIdxW-1:0]                seg_next;
  logic                                 append_link;

  assign alloc_fire = fetch_alloc_valid_i & alloc_any_o;
  assign free_store_idx = head_o[free_idx_i];
  assign seg_store_idx = send_ptr_o[seg_idx_i];
  assign info_ptr_o = send_ptr_o[info_idx_i];
  assign walk_head_o = head_o[walk_idx_i];
  assign land_first_o = fetch_first_q[land_view_idx_i];

  // Link behind the tail only when the tail stays in the list this cycle
  assign append_link = alloc_fire & (list_len_o[fetch_alloc_idx_i] !=
      WqeListW'(free_valid_i & (free_idx_i == fetch_alloc_idx_i)));

  for (genvar e = 0; e < ActEntries; e++) begin : g_entry
    logic                alloc_here;
    logic                load_here;
    logic                seg_here;
    logic                consume_here;
    logic                done_here;
    logic                fstart_here;
    logic                fappend_here;
    logic                land_here;
    logic                walk_here;
    logic                free_here;
    logic                retire_here;
    logic                rewind_here;
    logic                start_counted;
    logic                start_rd;
    logic                unsent_free;
    logic                started_retire;
    logic [WqeListW-1:0] len_after_free;
    logic [WqeListW-1:0] unsent_base;
    logic [WqeListW-1:0] landed_base;

    assign alloc_here = alloc_valid_i & (alloc_idx_i == EntIdxW'(e));
    assign load_here = load_valid_i & (load_idx_i == EntIdxW'(e));
    assign seg_here = seg_valid_i & (seg_idx_i == EntIdxW'(e));
    assign consume_here = seg_here & seg_last_i;
    assign done_here = done_valid_i & (done_idx_i == EntIdxW'(e));
    assign fstart_here = fetch_start_valid_i & (fetch_start_idx_i == EntIdxW'(e));
    assign fappend_here = alloc_fire & (fetch_alloc_idx_i == EntIdxW'(e));
    assign land_here = land_valid_i & (land_idx_i == EntIdxW'(e));
    assign walk_here = (walk_idx_i == EntIdxW'(e));
    assign free_here = free_valid_i & (free_idx_i == EntIdxW'(e));
    assign retire_here = walk_here & retire_valid_i;
    assign rewind_here = walk_here & rewind_valid_i;
    assign start_counted = seg_here & seg_first_i & seg_counted_i;
    // A READ or atomic is one request packet, counted again when it is resumed
    assign start_rd = seg_here & seg_rd_atomic_i;
    assign len_after_free = list_len_o[e] - WqeListW'(free_here);
    // A WQE sent before a rewind and retired before its resend has landed
    // and counts as unsent. Only a head resumed part way counts as started.
    assign unsent_free = free_here & free_unsent_i;
    assign started_retire = retire_here & (~unsent_free | (started_unretired_o[e] != '0));

    // A rewind makes every listed WQE unsent again, and the sent ones have
    // landed already.
    assign unsent_base = rewind_here ? list_len_o[e] :
        unsent_o[e] - WqeListW'(consume_here) - WqeListW'(unsent_free);
    assign landed_base = rewind_here ? landed_o[e] + (list_len_o[e] - unsent_o[e]) :
        landed_o[e] - WqeListW'(consume_here) - WqeListW'(unsent_free);

    // Counters
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_len_o[e]          <= '0;
        unsent_o[e]            <= '0;
        landed_o[e]            <= '0;
        started_unretired_o[e] <= '0;
        rd_out_o[e]            <= '0;
        started_total_o[e]     <= '0;
        fetch_busy_o[e]        <= 1'b0;
        jobs_o[e]              <= '0;
      end else if (alloc_here) begin
        list_len_o[e]          <= '0;
        unsent_o[e]            <= '0;
        landed_o[e]            <= '0;
        started_unretired_o[e] <= '0;
        rd_out_o[e]            <= '0;
        started_total_o[e]     <= '0;
        fetch_busy_o[e]        <= 1'b0;
        jobs_o[e]              <= '0;
      end else begin
        list_len_o[e] <= len_after_free + WqeListW'(fappend_here);
        unsent_o[e]   <= unsent_base + WqeListW'(fappend_here);
        landed_o[e]   <= landed_base + WqeListW'(land_here);

        if (seg_here && seg_first_i && started_total_o[e] != '1) begin
          started_total_o[e] <= started_total_o[e] + 1'b1;
        end

        // After a rewind or a wake only a head resumed in the middle counts
        // as started
        if (load_here) begin
          started_unretired_o[e] <= WqeListW'(load_resumed_i);
        end else if (rewind_here) begin
          started_unretired_o[e] <= WqeListW'(rewind_resumed_i);
          rd_out_o[e]            <= '0;
        end else begin
          started_unretired_o[e] <= started_unretired_o[e] +
              WqeListW'(start_counted) - WqeListW'(started_retire);
          rd_out_o[e] <= rd_out_o[e] + WqeListW'(start_rd) -
              WqeListW'(retire_here & walk_head_rdat_o);
        end

        jobs_o[e] <= jobs_o[e] + 4'(seg_here) - 4'(done_here);

        if (fstart_here) begin
          fetch_busy_o[e] <= 1'b1;
        end else if (land_here && land_final_i) begin
          fetch_busy_o[e] <= 1'b0;
        end
      end
    end

    // Pointers
    always_ff @(posedge clk) begin
      if (fappend_here && len_after_free == '0) begin
        head_o[e] <= alloc_idx;
      end else if (free_here) begin
        head_o[e] <= free_next;
      end

      if (fappend_here) begin
        tail_q[e] <= alloc_idx;
      end

      if (fappend_here && unsent_base == '0) begin
        send_ptr_o[e] <= alloc_idx;
      end else if (rewind_here) begin
        send_ptr_o[e] <= head_o[e];
      end else if (consume_here) begin
        send_ptr_o[e] <= seg_next;
      end else if (unsent_free && send_ptr_o[e] == head_o[e]) begin
        send_ptr_o[e] <= free_next;
      end

      if (fappend_here && fetch_alloc_first_i) begin
        fetch_first_q[e] <= alloc_idx;
      end
    end
  end

  cps_sch_store u_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_valid_i       (fetch_alloc_valid_i),
      .alloc_any_o         (alloc_any_o),
      .alloc_idx_o         (alloc_idx),
      .free_count_o        (free_count_o),
      .link_valid_i        (append_link),
      .link_prev_i         (tail_q[fetch_alloc_idx_i]),
      .free_valid_i        (free_valid_i),
      .free_idx_i          (free_store_idx),
      .free_next_o         (free_next),
      .free_tk_held_o      (free_tk_held),
      .free_ticket_o       (tk_free_ticket_o),
      .free_last_psn_o     (free_last_psn_o),
      .seg_valid_i         (seg_valid_i),
      .seg_idx_i           (seg_store_idx),
      .seg_first_i         (seg_first_i),
      .seg_last_i          (seg_last_i),
      .seg_rd_atomic_i     (seg_rd_atomic_i),
      .seg_last_psn_i      (seg_last_psn_i),
      .seg_ticket_taken_i  (seg_ticket_taken_i),
      .seg_next_o          (seg_next),
      .land_valid_i        (land_valid_i),
      .land_idx_i          (land_store_idx_i),
      .land_ticket_held_i  (land_ticket_held_i),
      .land_ticket_i       (land_ticket_i),
      .land_first_i        (land_first_o),
      .land_second_o       (land_second_o),
      .info_idx_i          (info_ptr_o),
      .info_tk_held_o      (info_tk_held_o),
      .info_ticket_o       (info_ticket_o),
      .walk_head_i         (walk_head_o),
      .walk_head_rdat_o    (walk_head_rdat_o),
      .walk_head_cut_o     (walk_head_cut_o),
      .walk_head_last_psn_o(walk_head_last_psn_o),
      .walk_next_o         (walk_next_o),
      .walk_next_rdat_o    (walk_next_rdat_o),
      .walk_next_cut_o     (walk_next_cut_o),
      .walk_next_last_psn_o(walk_next_last_psn_o)
  );

  assign tk_free_valid_o = free_valid_i & free_tk_held;

endmodule
