// Read burst splitter and AR issue.
// One accepted job at a time is cut into bursts of at most 64 beats that
// never cross a 4 KB boundary, segment 0 first and then segment 1. The first
// burst takes a free tag and writes its tag entry; every later burst of the
// job reuses that tag as its AXI ID, so the slave returns the job's beats in
// request order and the response path never has to reorder them.
module cps_dma_rd_issue
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    job_valid_i,
    output logic    job_ready_o,
    input  rd_job_t job_i,

    // Tag table
    input  logic       [ReadTags-1:0] tag_free_i,
    output logic                      alloc_valid_o,
    output logic       [    TagW-1:0] alloc_tag_o,
    output tag_entry_t                alloc_entry_o,

    // Ticket of a new payload
    output logic                  ticket_init_valid_o,
    output logic [PayTicketW-1:0] ticket_init_ticket_o,
    output logic [  BeatCntW-1:0] ticket_init_beats_o,

    // A job is held that has no tag yet
    output logic untagged_o,

    // AXI read address
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    output logic [   AxiIdW-1:0] m_axi_arid_o,
    output logic [HostAddrW-1:0] m_axi_araddr_o,
    output logic [  AxiLenW-1:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic [          3:0] m_axi_arcache_o,
    output logic [          2:0] m_axi_arprot_o
);

  typedef struct packed {
    logic [AxiIdW-1:0]  id;
    logic [LineW-1:0]   line;
    logic [AxiLenW-1:0] len;
  } ar_t;

  // Job state
  logic                   busy_q;
  /* verilator lint_off UNUSEDSIGNAL */  // segment 0's line copied at load
  rd_job_t                job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [   LineW-1:0] line_q;
  logic    [   LineW-7:0] page_next_q;
  logic    [         6:0] offset_sum;
  logic    [BeatCntW-1:0] seg_left_q;
  logic                   in_seg1_q;
  logic                   first_burst_q;
  logic    [    TagW-1:0] tag_q;

  // Burst of this cycle
  logic    [BeatCntW-1:0] to_boundary;
  logic    [BeatCntW-1:0] burst_beats;
  logic                   seg_done;
  logic                   job_done;
  logic                   tag_any;
  logic    [    TagW-1:0] tag_pick;
  logic    [    TagW-1:0] tag_now;
  logic                   ar_ready;
  ar_t                    ar_data;
  ar_t                    ar_out;
  logic                   issue;

  assign job_ready_o = !busy_q;
  assign untagged_o = busy_q && first_burst_q;

  // Lines up to the next 4 KB boundary; 64 at a boundary
  assign to_boundary = BeatCntW'(7'd64 - 7'(line_q[5:0]));
  assign burst_beats = (seg_left_q < to_boundary) ? seg_left_q : to_boundary;
  assign seg_done = (burst_beats == seg_left_q);
  assign job_done = seg_done && (in_seg1_q || job_q.seg1_lines == '0);

  // Lowest free tag
  always_comb begin
    tag_any  = 1'b0;
    tag_pick = '0;
    for (int tag = ReadTags - 1; tag >= 0; tag--) begin
      if (tag_free_i[tag]) begin
        tag_any  = 1'b1;
        tag_pick = TagW'(tag);
      end
    end
  end

  assign tag_now = first_burst_q ? tag_pick : tag_q;
  assign issue   = busy_q && ar_ready && (!first_burst_q || tag_any);

  // Job progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (job_valid_i && !busy_q) begin
      busy_q <= 1'b1;
    end else if (issue && job_done) begin
      busy_q <= 1'b0;
    end
  end

  // A burst never crosses 4 KB, so it steps the line within its page or onto
  // the next page exactly. The next page number is kept ready a cycle ahead,
  // which keeps the long carry off the burst path.
  assign offset_sum = {1'b0, line_q[5:0]} + 7'(burst_beats);

  // While idle the job registers follow the offered job, so the accept does
  // not have to enable them
  always_ff @(posedge clk) begin
    if (!busy_q) begin
      job_q         <= job_i;
      line_q        <= job_i.seg0_line;
      page_next_q   <= job_i.seg0_line[LineW-1:6] + 1'b1;
      seg_left_q    <= job_i.seg0_lines;
      in_seg1_q     <= 1'b0;
      first_burst_q <= 1'b1;
    end else if (issue) begin
      first_burst_q <= 1'b0;
      tag_q         <= tag_now;
      if (seg_done && !job_done) begin
        line_q      <= job_q.seg1_line;
        page_next_q <= job_q.seg1_line[LineW-1:6] + 1'b1;
        seg_left_q  <= job_q.seg1_lines;
        in_seg1_q   <= 1'b1;
      end else begin
        line_q     <= {offset_sum[6] ? page_next_q : line_q[LineW-1:6], offset_sum[5:0]};
        seg_left_q <= seg_left_q - burst_beats;
        if (offset_sum[6]) begin
          page_next_q <= page_next_q + 1'b1;
        end
      end
    end
  end

  // First beat of the last burst: the last 4 KB piece of the last segment
  // (offsets are in lines within a 4 KB page)
  logic [BeatCntW-1:0] tail_prefix;
  logic [         5:0] tail_offset;
  logic [BeatCntW-1:0] tail_lines;
  logic [  BeatCntW:0] tail_end;
  logic [  BeatCntW:0] tail_page;
  logic [BeatCntW-1:0] tail_from;

  assign tail_prefix = (job_q.seg1_lines != '0) ? job_q.seg0_lines : '0;
  assign tail_offset = (job_q.seg1_lines != '0) ? job_q.seg1_line[5:0] : job_q.seg0_line[5:0];
  assign tail_lines = (job_q.seg1_lines != '0) ? job_q.seg1_lines : job_q.seg0_lines;
  assign tail_end = (BeatCntW + 1)'(tail_offset) + (BeatCntW + 1)'(tail_lines) - 1'b1;
  assign tail_page = tail_end & ~(BeatCntW + 1)'(63);
  assign tail_from = tail_prefix +
      ((tail_page == '0) ? '0 : BeatCntW'(tail_page - (BeatCntW + 1)'(tail_offset)));

  // Tag entry at the first burst
  assign alloc_valid_o = issue && first_burst_q;
  assign alloc_tag_o = tag_pick;

  always_comb begin
    alloc_entry_o           = '0;
    alloc_entry_o.client    = job_q.client;
    alloc_entry_o.cookie    = job_q.cookie;
    alloc_entry_o.beat_next = '0;
    alloc_entry_o.beat_end  = job_q.seg0_lines + job_q.seg1_lines - 1'b1;
    alloc_entry_o.land_odd  = job_q.land_odd;
    alloc_entry_o.payload   = job_q.payload;
    alloc_entry_o.retx      = job_q.retx;
    alloc_entry_o.tail_from = tail_from;
    alloc_entry_o.ticket    = job_q.ticket;
  end

  // Ticket table entry of a new payload
  assign ticket_init_valid_o = issue && first_burst_q && job_q.payload;
  assign ticket_init_ticket_o = job_q.ticket;
  assign ticket_init_beats_o = job_q.seg0_lines + job_q.seg1_lines;

  // AR slice
  assign ar_data.id = AxiIdW'(tag_now);
  assign ar_data.line = line_q;
  assign ar_data.len = AxiLenW'(burst_beats - 1'b1);

  cps_skid #(
      .Width($bits(ar_t))
  ) u_ar_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (issue),
      .in_ready_o (ar_ready),
      .in_data_i  (ar_data),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_out)
  );

  assign m_axi_arid_o    = ar_out.id;
  assign m_axi_araddr_o  = {ar_out.line, BeatOffW'(0)};
  assign m_axi_arlen_o   = ar_out.len;
  assign m_axi_arsize_o  = AxiSizeLine;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arcache_o = AxiCacheBufferable;
  assign m_axi_arprot_o  = AxiProtData;

endmodule
