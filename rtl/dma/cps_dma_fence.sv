// Invalidation fence.
// A fence snapshots the reads and writes that the DMA has accepted so far and
// answers with one done pulse once all of them have finished: every read tag
// busy at the fence has had its last R beat, and every write has had its last
// B response. One fence is held at a time. A read accepted before the fence
// that has not taken its tag yet is caught when its first burst allocates one,
// and fenced writes still parked are caught as they take fenced ring entries,
// which they do in acceptance order. A parked MSI dropped at its release only
// counts down.
module cps_dma_fence
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic fence_valid_i,
    output logic fence_ready_o,
    output logic fence_done_o,

    // Reads
    input logic [ReadTags-1:0] tag_free_i,
    input logic                rd_untagged_i,
    input logic                alloc_valid_i,
    input logic [    TagW-1:0] alloc_tag_i,

    // Writes
    input logic [WrEntries-1:0] plain_busy_i,
    input logic [WrEntries-1:0] plain_retire_i,
    input logic [WrEntries-1:0] fenced_busy_i,
    input logic [WrEntries-1:0] fenced_retire_i,
    input logic [ ParkIdxW+1:0] fenced_waiting_i,
    input logic                 fenced_alloc_i,
    input logic                 fenced_drop_i,
    input logic [ WrEntryW-1:0] fenced_entry_i
);

  logic                 alive_q;
  logic                 busy_q;
  logic                 done_q;
  logic                 wait_alloc_q;
  logic [ ReadTags-1:0] rd_wait_q;
  logic [WrEntries-1:0] plain_wait_q;
  logic [WrEntries-1:0] fenced_wait_q;
  logic [ ParkIdxW+1:0] parked_wait_q;
  logic [WrEntries-1:0] fenced_onehot;
  logic [ ReadTags-1:0] alloc_onehot;
  logic                 accept;
  logic                 finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign fence_ready_o = alive_q && !busy_q;
  assign accept = fence_valid_i && fence_ready_o;
  assign alloc_onehot = alloc_valid_i ? (ReadTags'(1) << alloc_tag_i) : '0;
  assign fenced_onehot = fenced_alloc_i ? (WrEntries'(1) << fenced_entry_i) : '0;
  assign finished = busy_q && !wait_alloc_q && (rd_wait_q == '0) && (plain_wait_q == '0) &&
      (fenced_wait_q == '0) && (parked_wait_q == '0);

  // A tag allocated this cycle still shows free, so the allocation wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      done_q        <= 1'b0;
      wait_alloc_q  <= 1'b0;
      rd_wait_q     <= '0;
      plain_wait_q  <= '0;
      fenced_wait_q <= '0;
      parked_wait_q <= '0;
    end else begin
      done_q <= finished;
      if (accept) begin
        busy_q        <= 1'b1;
        wait_alloc_q  <= rd_untagged_i && !alloc_valid_i;
        rd_wait_q     <= ~tag_free_i | alloc_onehot;
        plain_wait_q  <= plain_busy_i & ~plain_retire_i;
        fenced_wait_q <= (fenced_busy_i & ~fenced_retire_i) | fenced_onehot;
        parked_wait_q <= fenced_waiting_i - (ParkIdxW + 2)'(fenced_alloc_i || fenced_drop_i);
      end else if (busy_q) begin
        busy_q <= !finished;
        wait_alloc_q <= wait_alloc_q && !alloc_valid_i;
        rd_wait_q <= (rd_wait_q & ~tag_free_i) | (wait_alloc_q ? alloc_onehot : '0);
        plain_wait_q <= plain_wait_q & ~plain_retire_i;
        fenced_wait_q <= (fenced_wait_q & ~fenced_retire_i) |
            ((parked_wait_q != '0) ? fenced_onehot : '0);
        parked_wait_q <= parked_wait_q -
            (ParkIdxW + 2)'((fenced_alloc_i || fenced_drop_i) && parked_wait_q != '0);
      end
    end
  end

  assign fence_done_o = done_q;

endmodule
