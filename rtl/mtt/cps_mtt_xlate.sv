// Translation cache: page frames in lines of eight, four ways per set.
// Each way is a one-port RAM holding the line's tag (key index, key
// generation, line number) and its eight frames. Valid and pending flags
// are flops, so a lookup compares against the current state even when the
// RAM word was read a cycle earlier. A miss allocates a way and a pending
// fill; an invalidation of the key poisons its pending fills, whose data is
// then dropped, and the new generation keeps old lines from ever hitting.
module cps_mtt_xlate
  import cps_pkg::*;
  import cps_mtt_int_pkg::*;
#(
    parameter  int unsigned XLATE_ENTRIES = 512,
    localparam int unsigned Sets          = XLATE_ENTRIES / (Ways * PtesPerLine),
    localparam int unsigned SetW          = (Sets > 1) ? $clog2(Sets) : 1
) (
    input logic clk,
    input logic rst_n,

    // Tag and frame read
    input logic            rd_en_i,
    input logic [SetW-1:0] rd_set_i,

    // Compare, the cycle after the read
    input  logic          [SetW-1:0] cmp_set_i,
    input  xlate_tag_t               cmp_tag_i,
    output logic                     cmp_hit_o,
    output xlate_frames_t            cmp_frames_o,
    output logic                     cmp_pending_o,

    // Allocation of a pending fill
    input  logic                     alloc_valid_i,
    input  logic       [   SetW-1:0] alloc_set_i,
    input  xlate_tag_t               alloc_tag_i,
    output logic                     alloc_ready_o,
    output logic       [PtFillW-1:0] alloc_fill_o,

    // Fill install
    input logic                        install_valid_i,
    input logic          [PtFillW-1:0] install_fill_i,
    input xlate_frames_t               install_frames_i,

    // Invalidation
    input logic               poison_valid_i,
    input logic [KeyIdxW-1:0] poison_idx_i,
    input logic               flush_i,

    output logic event_o
);

  typedef struct packed {
    xlate_tag_t      tag;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic            poisoned;
  } fill_t;

  logic        [   Sets-1:0][Ways-1:0] valid_q;
  logic        [   Sets-1:0][Ways-1:0] pending_q;
  logic        [   Sets-1:0][WayW-1:0] victim_ptr_q;
  fill_t       [PtFills-1:0]           fill_q;
  logic        [PtFills-1:0]           fill_valid_q;

  xlate_line_t [   Ways-1:0]           way_rd_line;
  logic        [   Ways-1:0]           way_hit;
  logic        [PtFills-1:0]           fill_match;
  logic                                fill_free_any;
  logic        [PtFillW-1:0]           fill_free;
  logic                                victim_any;
  logic        [   WayW-1:0]           victim_way;
  logic                                alloc;
  fill_t                               install_fill;
  xlate_line_t                         install_line;

  // Ways
  assign install_fill = fill_q[install_fill_i];
  assign install_line.tag = install_fill.tag;
  assign install_line.frames = install_frames_i;

  for (genvar way = 0; way < Ways; way++) begin : g_way
    logic way_write;

    assign way_write = install_valid_i && install_fill.way == WayW'(way);

    cps_ram_sp #(
        .Depth(Sets),
        .Width($bits(xlate_line_t))
    ) u_way_ram (
        .clk    (clk),
        .en_i   (rd_en_i || way_write),
        .we_i   (way_write),
        .addr_i (way_write ? install_fill.set : rd_set_i),
        .wdata_i(install_line),
        .rdata_o(way_rd_line[way])
    );

    assign way_hit[way] = valid_q[cmp_set_i][way] && (way_rd_line[way].tag == cmp_tag_i);
  end

  // Hit
  always_comb begin
    cmp_hit_o    = 1'b0;
    cmp_frames_o = way_rd_line[0].frames;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (way_hit[way]) begin
        cmp_hit_o    = 1'b1;
        cmp_frames_o = way_rd_line[way].frames;
      end
    end
  end

  // Pending fills of the same line
  always_comb begin
    for (int unsigned fill = 0; fill < PtFills; fill++) begin
      fill_match[fill] = fill_valid_q[fill] && fill_q[fill].tag == cmp_tag_i;
    end
  end

  assign cmp_pending_o = (fill_match != '0);

  // Allocation
  always_comb begin
    fill_free_any = 1'b0;
    fill_free     = '0;
    for (int fill = PtFills - 1; fill >= 0; fill--) begin
      if (!fill_valid_q[fill]) begin
        fill_free_any = 1'b1;
        fill_free     = PtFillW'(fill);
      end
    end
  end

  always_comb begin
    victim_any = 1'b0;
    victim_way = '0;
    for (int step = Ways - 1; step >= 0; step--) begin
      if (!pending_q[alloc_set_i][WayW'(victim_ptr_q[alloc_set_i]+WayW'(step))]) begin
        victim_any = 1'b1;
        victim_way = WayW'(victim_ptr_q[alloc_set_i] + WayW'(step));
      end
    end
  end

  assign alloc_ready_o = fill_free_any && victim_any;
  assign alloc_fill_o  = fill_free;
  assign alloc         = alloc_valid_i && alloc_ready_o;

  // Way flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      pending_q    <= '0;
      victim_ptr_q <= '0;
    end else begin
      if (flush_i) begin
        valid_q <= '0;
      end
      if (alloc) begin
        valid_q[alloc_set_i][victim_way]   <= 1'b0;
        pending_q[alloc_set_i][victim_way] <= 1'b1;
        victim_ptr_q[alloc_set_i]          <= victim_way + 1'b1;
      end
      if (install_valid_i) begin
        pending_q[install_fill.set][install_fill.way] <= 1'b0;
        if (!install_fill.poisoned && !flush_i) begin
          valid_q[install_fill.set][install_fill.way] <= 1'b1;
        end
      end
    end
  end

  // Pending fills
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= '0;
    end else begin
      for (int unsigned fill = 0; fill < PtFills; fill++) begin
        if (alloc && fill_free == PtFillW'(fill)) begin
          fill_valid_q[fill] <= 1'b1;
        end else if (install_valid_i && install_fill_i == PtFillW'(fill)) begin
          fill_valid_q[fill] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned fill = 0; fill < PtFills; fill++) begin
      if (alloc && fill_free == PtFillW'(fill)) begin
        fill_q[fill].tag      <= alloc_tag_i;
        fill_q[fill].set      <= alloc_set_i;
        fill_q[fill].way      <= victim_way;
        fill_q[fill].poisoned <= 1'b0;
      end else if ((poison_valid_i && fill_q[fill].tag.key_idx == poison_idx_i) || flush_i) begin
        fill_q[fill].poisoned <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_o <= 1'b0;
    end else begin
      event_o <= install_valid_i;
    end
  end

endmodule
