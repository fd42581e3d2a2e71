// Go-back-N state of the active entries.
// An entry stops cutting packets from requester completion's epoch note until
// its rewind lands. The rewind keeps the PSN the entry had reached, below
// which the packets cut again are retransmissions, and may start an RNR wait
// in place or a park. An entry readmitted in the middle of a retransmission
// gets that PSN back from the context and only uses it for the NAK rule. The
// first PSN of each list head is kept here so that a rewind finds its byte
// offset with one subtraction.
module cps_sch_recov
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries = 64,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [TimeW-1:0] tick_i,

    // Entry life
    input logic               alloc_valid_i,
    input logic [EntIdxW-1:0] alloc_idx_i,
    input logic               load_valid_i,
    input logic [EntIdxW-1:0] load_idx_i,
    input logic [MsgLenW-2:0] load_send_offset_i,
    input mtu_code_t          load_mtu_i,
    input logic [   PsnW-1:0] load_next_psn_i,
    input logic [ActIdxW-1:0] load_retx_left_i,
    input logic [        3:0] load_started_i,
    input logic               head_free_valid_i,
    input logic [EntIdxW-1:0] head_free_idx_i,
    input logic [   PsnW-1:0] head_free_last_psn_i,
    input logic               retire_valid_i,

    // Epoch notes, rewinds and cut packets
    input logic        [ActEntries-1:0] epoch_hit_i,
    input logic                         rewind_valid_i,
    input logic        [   EntIdxW-1:0] rewind_idx_i,
    /* verilator lint_off UNUSEDSIGNAL */  // The send position of a rewind is the table's
    input sch_rewind_t                  rewind_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [      PsnW-1:0] rewind_next_psn_i,
    input logic                         wake_valid_i,
    input logic        [   EntIdxW-1:0] wake_idx_i,
    input logic        [  WqeListW-1:0] rewind_started_i,
    input logic                         seg_valid_i,
    input logic        [   EntIdxW-1:0] seg_idx_i,
    input logic                         seg_retx_i,
    input logic        [      PsnW-1:0] seg_next_psn_i,

    // Holds
    output logic [ActEntries-1:0] rewind_wait_o,
    output logic [ActEntries-1:0] park_o,
    output logic [ActEntries-1:0] rnr_wait_o,

    // Views
    input  logic [EntIdxW-1:0] info_idx_i,
    output logic               info_retx_active_o,
    output logic [   PsnW-1:0] info_retx_end_o,
    input  logic [EntIdxW-1:0] walk_idx_i,
    output logic [   PsnW-1:0] walk_head_first_o,
    input  logic [EntIdxW-1:0] view_idx_i,
    output logic [   PsnW-1:0] view_head_first_o,
    output logic [   PsnW-1:0] head_free_first_o,
    input  logic [EntIdxW-1:0] psn_idx_i,
    output logic               psn_retx_o,
    output logic [   PsnW-1:0] psn_retx_end_o,
    output logic               psn_resume_o,
    input  logic [EntIdxW-1:0] exit_idx_i,
    input  logic [   PsnW-1:0] exit_next_psn_i,
    output logic [  TimeW-1:0] exit_wake_tick_o,
    output logic [        3:0] exit_started_o,
    output logic [ActIdxW-1:0] exit_retx_left_o,

    // Retransmissions in progress, for the SQD boundary
    output logic [ActEntries-1:0]               retx_active_o,
    output logic [ActEntries-1:0][WqeListW-1:0] started_o
);

  logic [ActEntries-1:0][    PsnW-1:0] head_first_q;
  logic [ActEntries-1:0]               retx_active_q;
  logic [ActEntries-1:0]               resume_q;
  logic [ActEntries-1:0][    PsnW-1:0] retx_end_q;
  logic [ActEntries-1:0][   TimeW-1:0] wake_tick_q;
  logic [ActEntries-1:0][WqeListW-1:0] started_q;
  logic [ActEntries-1:0]               woken_q;
  logic [     TimeW-1:0]               tick_q;

  // Loads and head frees reach the entries a cycle late, which keeps the
  // admission arithmetic, the store lookup and the increment off the
  // per-entry enables. Both keep their order, and the walker's view takes a
  // pending value.
  logic                                load_q;
  logic [   EntIdxW-1:0]               load_idx_q;
  logic [      PsnW-1:0]               load_next_q;
  logic [   MsgLenW-2:0]               load_offset_q;
  mtu_code_t                           load_mtu_q;
  logic [   ActIdxW-1:0]               load_retx_left_q;
  logic [      PsnW-1:0]               load_first;
  logic [      PsnW-1:0]               load_retx_end;
  logic                                load_resume_q;
  logic [           3:0]               load_started_q;
  logic                                head_free_q;
  logic [   EntIdxW-1:0]               head_free_idx_q;
  logic [      PsnW-1:0]               head_free_last_q;
  logic [      PsnW-1:0]               head_free_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q      <= 1'b0;
      head_free_q <= 1'b0;
    end else begin
      load_q      <= load_valid_i;
      head_free_q <= head_free_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid_i) begin
      load_idx_q       <= load_idx_i;
      load_next_q      <= load_next_psn_i;
      load_offset_q    <= load_send_offset_i;
      load_mtu_q       <= load_mtu_i;
      load_retx_left_q <= load_retx_left_i;
      load_resume_q    <= (load_retx_left_i != '0);
      load_started_q   <= load_started_i;
    end
    if (head_free_valid_i) begin
      head_free_idx_q  <= head_free_idx_i;
      head_free_last_q <= head_free_last_psn_i;
    end
  end

  // The head's first PSN and the end of a resumed retransmission, from the
  // registered load, so that the context's answer only meets registers
  assign load_first = load_next_q - PsnW'(load_offset_q >> mtu_shift(load_mtu_q));
  assign load_retx_end = load_next_q + PsnW'(load_retx_left_q);

  assign head_free_first = head_free_last_q + 1'b1;

  // The cut packet against the end of its entry's retransmission, looked up
  // once for all entries
  logic [PsnW-1:0] seg_end_distance;
  logic            seg_reached;

  assign seg_end_distance = seg_next_psn_i - retx_end_q[seg_idx_i];
  assign seg_reached = ~seg_end_distance[PsnW-1];

  // Wheel tick, registered once for the per-entry wake compares
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_i;
    end
  end

  for (genvar e = 0; e < ActEntries; e++) begin : g_entry
    logic alloc_here;
    logic load_here;
    logic rewind_here;
    logic seg_here;
    logic wake_here;

    assign alloc_here  = alloc_valid_i & (alloc_idx_i == EntIdxW'(e));
    assign load_here   = load_q & (load_idx_q == EntIdxW'(e));
    assign rewind_here = rewind_valid_i & (rewind_idx_i == EntIdxW'(e));
    assign seg_here    = seg_valid_i & (seg_idx_i == EntIdxW'(e));
    assign wake_here   = wake_valid_i & (wake_idx_i == EntIdxW'(e));

    // WQEs from the head that were started before the first rewind of a
    // retransmission, for the drain of a parked QP that enters SQD
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q[e] <= '0;
      end else if (alloc_here) begin
        started_q[e] <= '0;
      end else if (load_here) begin
        started_q[e] <= WqeListW'(load_started_q);
      end else if (rewind_here && !retx_active_q[e] && !resume_q[e]) begin
        started_q[e] <= rewind_started_i;
      end else if (retire_valid_i && head_free_idx_i == EntIdxW'(e) && started_q[e] != '0) begin
        started_q[e] <= started_q[e] - 1'b1;
      end
    end

    // A newer epoch note wins over a rewind landing in the same cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rewind_wait_o[e] <= 1'b0;
        park_o[e]        <= 1'b0;
        rnr_wait_o[e]    <= 1'b0;
        retx_active_q[e] <= 1'b0;
        resume_q[e]      <= 1'b0;
        woken_q[e]       <= 1'b0;
      end else if (alloc_here) begin
        rewind_wait_o[e] <= 1'b0;
        park_o[e]        <= 1'b0;
        rnr_wait_o[e]    <= 1'b0;
        retx_active_q[e] <= 1'b0;
        resume_q[e]      <= 1'b0;
        woken_q[e]       <= 1'b0;
      end else begin
        if (epoch_hit_i[e]) begin
          rewind_wait_o[e] <= 1'b1;
        end else if (rewind_here) begin
          rewind_wait_o[e] <= 1'b0;
        end

        // The peer of a QP held in place by a timer park has answered. The
        // wake can come before the park's rewind lands, so it is kept until then.
        if (rewind_here) begin
          park_o[e]     <= rewind_i.park;
          rnr_wait_o[e] <= rewind_i.hold & ~woken_q[e] & ~wake_here;
        end else if (wake_here || (rnr_wait_o[e] && tick_q == wake_tick_q[e])) begin
          rnr_wait_o[e] <= 1'b0;
        end

        if (rewind_here) begin
          woken_q[e] <= 1'b0;
        end else if (wake_here && rewind_wait_o[e]) begin
          woken_q[e] <= 1'b1;
        end

        // The packet that resends the last PSN sent before the rewind ends
        // the retransmission. A readmitted entry holds no last PSN for the
        // WQEs it sent before it left, so its rewinds keep the range check
        // at what it has cut since, and only the NAK rule runs to the end.
        if (rewind_here) begin
          retx_active_q[e] <= ~resume_q[e];
        end else if (seg_here && (!seg_retx_i || seg_reached)) begin
          retx_active_q[e] <= 1'b0;
        end

        if (load_here) begin
          resume_q[e] <= load_resume_q;
        end else if (seg_here && seg_reached) begin
          resume_q[e] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (load_q && load_idx_q == EntIdxW'(e)) begin
        head_first_q[e] <= load_first;
      end else if (head_free_q && head_free_idx_q == EntIdxW'(e)) begin
        head_first_q[e] <= head_free_first;
      end

      // A second rewind during a retransmission keeps the first one's end
      if (load_here) begin
        retx_end_q[e] <= load_retx_end;
      end else if (rewind_here && !retx_active_q[e] && !resume_q[e]) begin
        retx_end_q[e] <= rewind_next_psn_i;
      end
      if (rewind_here) begin
        wake_tick_q[e] <= rewind_i.wake_tick;
      end
    end
  end

  assign info_retx_active_o = retx_active_q[info_idx_i];
  assign info_retx_end_o = retx_end_q[info_idx_i];
  assign exit_wake_tick_o = wake_tick_q[exit_idx_i];

  // A rewind is in progress from its epoch note until the retransmission
  // ends. The range of a readmitted entry does not reach back to its end.
  assign psn_retx_o = (rewind_wait_o[psn_idx_i] & ~resume_q[psn_idx_i]) | retx_active_q[psn_idx_i];
  assign psn_retx_end_o = retx_end_q[psn_idx_i];
  assign psn_resume_o = resume_q[psn_idx_i];
  // The context keeps four bits, so a longer count saturates
  assign exit_started_o = (started_q[exit_idx_i] > WqeListW'(15)) ? 4'd15 :
      started_q[exit_idx_i][3:0];

  // PSNs left to resend, for the context's act_idx while the QP holds no
  // entry. A longer rest saturates, which ends the NAK rule early.
  logic [PsnW-1:0] exit_left;

  assign exit_left = retx_end_q[exit_idx_i] - exit_next_psn_i;
  always_comb begin
    exit_retx_left_o = '0;
    if ((retx_active_q[exit_idx_i] || resume_q[exit_idx_i]) && !exit_left[PsnW-1]) begin
      exit_retx_left_o = (exit_left > PsnW'({ActIdxW{1'b1}})) ? '1 : ActIdxW'(exit_left);
    end
  end
  assign retx_active_o = retx_active_q;
  assign started_o = started_q;

  // Walker's view, with a pending load or head free first
  always_comb begin
    if (load_q && load_idx_q == walk_idx_i) begin
      walk_head_first_o = load_first;
    end else if (head_free_q && head_free_idx_q == walk_idx_i) begin
      walk_head_first_o = head_free_first;
    end else begin
      walk_head_first_o = head_first_q[walk_idx_i];
    end
  end

  // Issue stage's view, which the retire note covers in the cycle before
  // a head free lands
  assign view_head_first_o = head_first_q[view_idx_i];
  assign head_free_first_o = head_free_first;

endmodule
