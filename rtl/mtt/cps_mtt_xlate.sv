// Translation cache: page frames in lines of eight, four ways per set.
// Tags, valid and pending flags are flops and are compared in the cycle of
// the read, so the frame RAM holds all four ways of every set as one word per
// way and reads only the way that hit. A line's set is its low bits XOR its
// key's, so a stored tag leaves those line bits out. A miss allocates a way
// and a pending fill; an invalidation of the key poisons its pending fills,
// whose data is then dropped, and the new generation keeps old lines from
// ever hitting.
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

    // Tag compare and frame read
    input logic                  rd_en_i,
    input logic       [SetW-1:0] rd_set_i,
    /* verilator lint_off UNUSEDSIGNAL */  // line bits under the set follow from the set
    input xlate_tag_t            rd_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Result, the cycle after the read
    input  xlate_tag_t    cmp_tag_i,
    output logic          cmp_hit_o,
    output xlate_frames_t cmp_frames_o,
    output logic          cmp_pending_o,
    output logic          cmp_failed_o,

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
    input logic                        install_failed_i,

    // Invalidation
    input logic               poison_valid_i,
    input logic [KeyIdxW-1:0] poison_idx_i,
    input logic               flush_i,

    output logic event_o
);

  localparam int unsigned Entries = Sets * Ways;
  localparam int unsigned EntryW = SetW + WayW;
  localparam int unsigned TagW = $bits(xlate_tag_t);
  localparam int unsigned StoredTagW = TagW - SetW;

  typedef struct packed {
    xlate_tag_t      tag;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic            poisoned;
  } fill_t;

  logic  [   Sets-1:0][Ways-1:0][StoredTagW-1:0] tag_q;
  logic  [   Sets-1:0][Ways-1:0]                 valid_q;
  logic  [   Sets-1:0][Ways-1:0]                 pending_q;
  logic  [   Sets-1:0][Ways-1:0]                 failed_q;
  logic  [   Sets-1:0][WayW-1:0]                 victim_ptr_q;
  fill_t [PtFills-1:0]                           fill_q;
  logic  [PtFills-1:0]                           fill_valid_q;

  logic  [   Ways-1:0]                           rd_way_hit;
  logic                                          rd_hit;
  logic  [   WayW-1:0]                           rd_way;
  logic                                          hit_q;
  logic                                          failed_hit_q;
  logic                                          rd_failed;
  logic  [   Ways-1:0]                           rd_failed_way;
  logic  [PtFills-1:0]                           fill_match;
  logic                                          fill_free_any;
  logic  [PtFillW-1:0]                           fill_free;
  logic                                          victim_any;
  logic  [   WayW-1:0]                           victim_way;
  logic                                          alloc;
  logic  [   SetW-1:0]                           install_set;
  logic  [   WayW-1:0]                           install_way;
  logic                                          install_poisoned;
  logic  [ EntryW-1:0]                           ram_addr;

  // Tag compare, one hit at most since a line is allocated only on a miss
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      rd_way_hit[way] = valid_q[rd_set_i][way] && (tag_q[rd_set_i][way] == rd_tag_i[TagW-1:SetW]);
    end
  end

  always_comb begin
    rd_way = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      rd_way = rd_way | ({WayW{rd_way_hit[way]}} & WayW'(way));
    end
  end

  assign rd_hit = (rd_way_hit != '0);

  // Failed ways are found beside the hit, not through the way index, to keep
  // the compare path short
  assign rd_failed_way = rd_en_i ? (rd_way_hit & failed_q[rd_set_i]) : '0;
  assign rd_failed = (rd_failed_way != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q        <= 1'b0;
      failed_hit_q <= 1'b0;
    end else begin
      hit_q        <= rd_en_i && rd_hit;
      failed_hit_q <= rd_failed;
    end
  end

  assign cmp_hit_o    = hit_q;
  assign cmp_failed_o = failed_hit_q;

  // Frames of every way, one word per way. Installs and reads share the
  // port; the pipeline never has both in one cycle.
  assign install_set = fill_q[install_fill_i].set;
  assign install_way = fill_q[install_fill_i].way;
  assign install_poisoned = fill_q[install_fill_i].poisoned;
  assign ram_addr = install_valid_i ? {install_set, install_way} : {rd_set_i, rd_way};

  cps_ram_sp #(
      .Depth(Entries),
      .Width($bits(xlate_frames_t))
  ) u_frame_ram (
      .clk    (clk),
      .en_i   (install_valid_i || (rd_en_i && rd_hit)),
      .we_i   (install_valid_i),
      .addr_i (ram_addr),
      .wdata_i(install_frames_i),
      .rdata_o(cmp_frames_o)
  );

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

  // Way flags. A failed page-table line is installed marked, so that the
  // lookups that waited for it fail. The first hit drops it again, and a later
  // lookup reads the line anew instead of failing on an old error.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      pending_q    <= '0;
      victim_ptr_q <= '0;
    end else begin
      if (flush_i) begin
        valid_q <= '0;
      end
      for (int unsigned way = 0; way < Ways; way++) begin
        if (rd_failed_way[way]) begin
          valid_q[rd_set_i][way] <= 1'b0;
        end
      end
      if (alloc) begin
        valid_q[alloc_set_i][victim_way]   <= 1'b0;
        pending_q[alloc_set_i][victim_way] <= 1'b1;
        victim_ptr_q[alloc_set_i]          <= victim_way + 1'b1;
      end
      if (install_valid_i) begin
        pending_q[install_set][install_way] <= 1'b0;
        if (!install_poisoned && !flush_i) begin
          valid_q[install_set][install_way] <= 1'b1;
        end
      end
    end
  end

  // Tags are written at allocation and read only while valid
  always_ff @(posedge clk) begin
    if (alloc) begin
      tag_q[alloc_set_i][victim_way] <= alloc_tag_i[TagW-1:SetW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
    end else if (install_valid_i) begin
      failed_q[install_set][install_way] <= install_failed_i;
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
