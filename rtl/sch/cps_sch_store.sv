// WQE store bookkeeping of the send scheduler.
// Each of the 160 store entries keeps its list link, inline ticket and the
// few facts the retire walker needs once the WQE has been sent. The table
// owns the per-QP list pointers and names the entries it touches; every
// lookup here is done once per cycle and shared by all active entries.
module cps_sch_store
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    localparam int unsigned StoreEntries = WqeStoreEntries,
    localparam int unsigned StoreCountW  = $clog2(StoreEntries + 1)
) (
    input logic clk,
    input logic rst_n,

    // Allocation at prefetch
    input  logic                   alloc_valid_i,
    output logic                   alloc_any_o,
    output logic [  StoreIdxW-1:0] alloc_idx_o,
    output logic [StoreCountW-1:0] free_count_o,
    input  logic                   link_valid_i,
    input  logic [  StoreIdxW-1:0] link_prev_i,

    // Release of a list head
    input  logic                  free_valid_i,
    input  logic [ StoreIdxW-1:0] free_idx_i,
    output logic [ StoreIdxW-1:0] free_next_o,
    output logic                  free_tk_held_o,
    output logic [PayTicketW-1:0] free_ticket_o,
    output logic [      PsnW-1:0] free_last_psn_o,

    // Segmenter result for the entry at send_ptr
    input  logic                 seg_valid_i,
    input  logic [StoreIdxW-1:0] seg_idx_i,
    input  logic                 seg_first_i,
    input  logic                 seg_last_i,
    input  logic                 seg_rd_atomic_i,
    input  logic [     PsnW-1:0] seg_last_psn_i,
    input  logic                 seg_ticket_taken_i,
    output logic [StoreIdxW-1:0] seg_next_o,

    // WQE landing
    input  logic                  land_valid_i,
    input  logic [ StoreIdxW-1:0] land_idx_i,
    input  logic                  land_ticket_held_i,
    input  logic [PayTicketW-1:0] land_ticket_i,
    input  logic [ StoreIdxW-1:0] land_first_i,
    output logic [ StoreIdxW-1:0] land_second_o,

    // Segmenter snapshot
    input  logic [ StoreIdxW-1:0] info_idx_i,
    output logic                  info_tk_held_o,
    output logic [PayTicketW-1:0] info_ticket_o,

    // Retire walker view of a list head and the entry behind it
    input  logic [StoreIdxW-1:0] walk_head_i,
    output logic                 walk_head_rdat_o,
    output logic                 walk_head_cut_o,
    output logic [     PsnW-1:0] walk_head_last_psn_o,
    output logic [StoreIdxW-1:0] walk_next_o,
    output logic                 walk_next_rdat_o,
    output logic                 walk_next_cut_o,
    output logic [     PsnW-1:0] walk_next_last_psn_o
);

  logic [StoreEntries-1:0][ StoreIdxW-1:0] next_q;
  logic [StoreEntries-1:0]                 rdat_q;
  logic [StoreEntries-1:0][      PsnW-1:0] last_psn_q;
  logic [StoreEntries-1:0]                 cut_q;
  logic [StoreEntries-1:0][PayTicketW-1:0] ticket_q;
  logic [StoreEntries-1:0]                 tk_held_q;
  logic [StoreEntries-1:0]                 free_q;
  logic [ StoreCountW-1:0]                 free_count_q;
  logic                                    alloc_fire;

  // Lowest free entry, found in groups of 16 and then across the groups. A
  // single loop over all 160 entries synthesizes to a chain that misses the
  // clock on the way to the entry enables.
  localparam int unsigned GroupSize = 16;
  localparam int unsigned Groups = (StoreEntries + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupOffW = $clog2(GroupSize);

  logic [Groups-1:0]                group_any;
  logic [Groups-1:0][GroupOffW-1:0] group_offset;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    always_comb begin
      group_any[g]    = 1'b0;
      group_offset[g] = '0;
      for (int i = GroupSize - 1; i >= 0; i--) begin
        if (g * GroupSize + i < StoreEntries && free_q[g*GroupSize+i]) begin
          group_any[g]    = 1'b1;
          group_offset[g] = GroupOffW'(i);
        end
      end
    end
  end

  always_comb begin
    alloc_any_o = 1'b0;
    alloc_idx_o = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        alloc_any_o = 1'b1;
        alloc_idx_o = StoreIdxW'(g * GroupSize) + StoreIdxW'(group_offset[g]);
      end
    end
  end

  assign alloc_fire = alloc_valid_i & alloc_any_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= StoreCountW'(StoreEntries);
    end else begin
      free_count_q <= free_count_q - StoreCountW'(alloc_fire) + StoreCountW'(free_valid_i);
    end
  end

  assign free_count_o = free_count_q;

  for (genvar s = 0; s < StoreEntries; s++) begin : g_entry
    logic alloc_s;
    logic free_s;
    logic seg_s;
    logic land_s;

    assign alloc_s = alloc_fire & (alloc_idx_o == StoreIdxW'(s));
    assign free_s  = free_valid_i & (free_idx_i == StoreIdxW'(s));
    assign seg_s   = seg_valid_i & (seg_idx_i == StoreIdxW'(s));
    assign land_s  = land_valid_i & (land_idx_i == StoreIdxW'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[s]    <= 1'b1;
        tk_held_q[s] <= 1'b0;
        cut_q[s]     <= 1'b0;
      end else begin
        if (alloc_s) begin
          free_q[s] <= 1'b0;
        end else if (free_s) begin
          free_q[s] <= 1'b1;
        end

        // The last PSN holds the previous WQE's value until the last packet
        // is cut, so the walker must not judge the entry by it before then.
        // A rewind cuts the same PSNs again and leaves the flag set.
        if (alloc_s) begin
          cut_q[s] <= 1'b0;
        end else if (seg_s && seg_last_i) begin
          cut_q[s] <= 1'b1;
        end

        if (alloc_s || free_s) begin
          tk_held_q[s] <= 1'b0;
        end else if (land_s) begin
          tk_held_q[s] <= land_ticket_held_i;
        end else if (seg_s && seg_ticket_taken_i) begin
          tk_held_q[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_s) begin
        rdat_q[s] <= 1'b0;
      end else if (seg_s && (seg_first_i || seg_rd_atomic_i)) begin
        // A READ resumed after a park is cut from its middle
        rdat_q[s] <= seg_rd_atomic_i;
      end

      if (seg_s && seg_last_i) begin
        last_psn_q[s] <= seg_last_psn_i;
      end
      if (land_s) begin
        ticket_q[s] <= land_ticket_i;
      end
      if (link_valid_i && link_prev_i == StoreIdxW'(s)) begin
        next_q[s] <= alloc_idx_o;
      end
    end
  end

  // Shared lookups
  // Indices are entry numbers, but their width reaches past the last entry.
  // A read out of range gives zero, so that simulation and netlist agree;
  // the scheduler's checker asserts that none happens.
  function automatic logic in_range(logic [StoreIdxW-1:0] idx);
    return 32'(idx) < StoreEntries;
  endfunction

  logic [StoreIdxW-1:0] walk_next;

  assign free_next_o          = in_range(free_idx_i) ? next_q[free_idx_i] : '0;
  assign free_tk_held_o       = in_range(free_idx_i) ? tk_held_q[free_idx_i] : 1'b0;
  assign free_ticket_o        = in_range(free_idx_i) ? ticket_q[free_idx_i] : '0;
  assign free_last_psn_o      = in_range(free_idx_i) ? last_psn_q[free_idx_i] : '0;
  assign seg_next_o           = in_range(seg_idx_i) ? next_q[seg_idx_i] : '0;
  assign land_second_o        = in_range(land_first_i) ? next_q[land_first_i] : '0;
  assign info_tk_held_o       = in_range(info_idx_i) ? tk_held_q[info_idx_i] : 1'b0;
  assign info_ticket_o        = in_range(info_idx_i) ? ticket_q[info_idx_i] : '0;

  assign walk_next            = in_range(walk_head_i) ? next_q[walk_head_i] : '0;
  assign walk_next_o          = walk_next;
  assign walk_head_rdat_o     = in_range(walk_head_i) ? rdat_q[walk_head_i] : 1'b0;
  assign walk_head_cut_o      = in_range(walk_head_i) ? cut_q[walk_head_i] : 1'b0;
  assign walk_head_last_psn_o = in_range(walk_head_i) ? last_psn_q[walk_head_i] : '0;
  assign walk_next_rdat_o     = in_range(walk_next) ? rdat_q[walk_next] : 1'b0;
  assign walk_next_cut_o      = in_range(walk_next) ? cut_q[walk_next] : 1'b0;
  assign walk_next_last_psn_o = in_range(walk_next) ? last_psn_q[walk_next] : '0;

endmodule
