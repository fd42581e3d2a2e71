// Deferred request ring of the read responder. Requests pass straight from
// the intake register to the sort stage while it takes them. Once the sort
// stage has refused one for a few cycles, every request is written to a ring
// in host memory in arrival order instead, and the sort stage is fed from the
// ring until it is empty, so intake waits only for host memory.
module cps_rdr_spill
  import cps_pkg::*;
  import cps_rdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [    HostAddrW-1:0] ring_base_i,
    input logic [DeferReadLogW-1:0] ring_log_size_i,

    // Requests from the intake register
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  rsp_rdr_req_t in_req_i,

    // Requests to the sort stage
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output rsp_rdr_req_t out_req_o,

    // Requests of a QP in the ring, by QPN bucket
    /* verilator lint_off UNUSEDSIGNAL */  // only the bucket bits are compared
    input  logic [QpnW-1:0] query_qpn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            query_hit_o,

    // Ring writes
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output dma_wr_req_t  wr_req_o,
    output logic         wr_beat_valid_o,
    input  logic         wr_beat_ready_i,
    output dma_wr_beat_t wr_beat_o,

    // Ring reads
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output dma_rd_req_t rd_req_o,
    input  logic        dma_rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // ring beats need no ticket, beat number or error
    input  dma_rd_rsp_t dma_rd_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ReqW = $bits(rsp_rdr_req_t);
  localparam int unsigned HighW = ReqW - DataW;
  localparam int unsigned EntryShift = $clog2(2 * BeatBytes);
  localparam int unsigned PtrW = DeferReadLogMax + 1;
  // Four entries in flight keep the landing rows in 4 Kbit of flops. Eight
  // took 17 Kbit of register-file macros, which the SRAM budget has no room for.
  localparam int unsigned LandEntries = 4;
  localparam int unsigned LandIdxW = $clog2(LandEntries);
  localparam int unsigned StallCycles = 8;
  localparam int unsigned StallW = $clog2(StallCycles + 1);
  localparam int unsigned Buckets = 16;
  localparam int unsigned BucketW = $clog2(Buckets);

  // Bit 10 without bit 11 marks the ring, apart from atomics and slot traffic
  localparam logic [DmaCookieW-1:0] RingCookie = DmaCookieW'(1) << (DmaCookieW - 2);

  // Entries taken from intake and written, whose reads are issued, and handed on
  logic [PtrW-1:0] take_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] out_ptr_q;
  logic [PtrW-1:0] land_ptr_q;
  logic [PtrW-1:0] ring_used;
  logic [PtrW-1:0] ring_size;
  logic [PtrW-1:0] ring_mask;
  logic ring_active;
  logic ring_full;

  assign ring_used   = take_ptr_q - out_ptr_q;
  assign ring_size   = PtrW'(1) << ring_log_size_i;
  assign ring_mask   = ring_size - 1'b1;
  assign ring_active = ring_used != '0;
  assign ring_full   = ring_used == ring_size;

  // Mode
  logic [StallW-1:0] stall_q;
  logic wr_active_q;
  logic wr_start;
  logic wr_finish;
  logic spill;
  logic out_valid_land;

  assign spill = ring_active || wr_active_q || stall_q == StallW'(StallCycles);
  assign wr_start = spill && in_valid_i && !wr_active_q && !ring_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (!spill) begin
      stall_q <= (in_valid_i && !out_ready_i) ? stall_q + 1'b1 : '0;
    end else if (!ring_active && !wr_active_q && !wr_start) begin
      stall_q <= '0;
    end
  end

  assign in_ready_o  = spill ? wr_finish : out_ready_i;
  assign out_valid_o = spill ? out_valid_land : in_valid_i;

  // Writer. The request stays in the intake register until both beats are
  // taken, so it needs no copy here.
  logic [HostAddrW-1:0] wr_addr_q;
  logic wr_req_sent_q;
  logic wr_beat_q;
  logic wr_last_sent_q;
  logic wr_req_fire;
  logic wr_beat_fire;
  logic [ReqW-1:0] in_bits;

  assign in_bits = in_req_i;
  assign wr_req_fire = wr_req_valid_o && wr_req_ready_i;
  assign wr_beat_fire = wr_beat_valid_o && wr_beat_ready_i;
  assign wr_finish = wr_active_q && (wr_req_sent_q || wr_req_fire) &&
      (wr_last_sent_q || (wr_beat_q && wr_beat_fire));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q <= 1'b0;
      wr_req_sent_q <= 1'b0;
      wr_beat_q <= 1'b0;
      wr_last_sent_q <= 1'b0;
    end else if (wr_finish) begin
      wr_active_q <= 1'b0;
      wr_req_sent_q <= 1'b0;
      wr_beat_q <= 1'b0;
      wr_last_sent_q <= 1'b0;
    end else if (wr_start) begin
      wr_active_q <= 1'b1;
    end else begin
      wr_req_sent_q <= wr_req_sent_q || wr_req_fire;
      wr_beat_q <= wr_beat_q || wr_beat_fire;
      wr_last_sent_q <= wr_last_sent_q || (wr_beat_q && wr_beat_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_start) begin
      wr_addr_q <= ring_base_i + (HostAddrW'(take_ptr_q & ring_mask) << EntryShift);
    end
  end

  assign wr_req_valid_o  = wr_active_q && !wr_req_sent_q;
  assign wr_beat_valid_o = wr_active_q && !wr_last_sent_q;

  always_comb begin
    wr_req_o = '0;
    wr_req_o.addr = wr_addr_q;
    wr_req_o.len = DmaRdLenW'(2 * BeatBytes);
    wr_req_o.cookie = RingCookie;
    wr_beat_o = '0;
    wr_beat_o.data = wr_beat_q ? DataW'(in_bits[ReqW-1:DataW]) : in_bits[DataW-1:0];
    wr_beat_o.last = wr_beat_q;
  end

  // Reader. An entry is read only once both its beats are taken by the write
  // port, and while the landing RAM has an entry for it.
  logic rd_valid_q;
  logic [HostAddrW-1:0] rd_addr_q;
  logic rd_issue;
  logic [PtrW-1:0] land_used;

  assign land_used = read_ptr_q - out_ptr_q;
  assign rd_issue = read_ptr_q != take_ptr_q && land_used < PtrW'(LandEntries) &&
      (!rd_valid_q || rd_req_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else if (rd_issue) begin
      rd_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      rd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      rd_addr_q <= ring_base_i + (HostAddrW'(read_ptr_q & ring_mask) << EntryShift);
    end
  end

  assign rd_req_valid_o = rd_valid_q;
  always_comb begin
    rd_req_o = '0;
    rd_req_o.addr = rd_addr_q;
    rd_req_o.len = DmaRdLenW'(2 * BeatBytes);
    rd_req_o.cookie = RingCookie;
  end

  // Landing RAM, two rows an entry. Reads come back in issue order.
  logic land_beat;
  logic [LandIdxW:0] land_wr_row;
  logic [LandIdxW:0] land_rd_row;
  logic land_rd_en;
  logic [DataW-1:0] land_rd_data;

  assign land_beat = dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientRdr &&
      !dma_rd_rsp_i.cookie[DmaCookieW-1] && dma_rd_rsp_i.cookie[DmaCookieW-2];
  assign land_wr_row = {land_ptr_q[LandIdxW-1:0], dma_rd_rsp_i.last};

  cps_ram_1r1w #(
      .Depth(2 * LandEntries),
      .Width(DataW)
  ) u_land (
      .clk      (clk),
      .wr_en_i  (land_beat),
      .wr_addr_i(land_wr_row),
      .wr_data_i(dma_rd_rsp_i.data),
      .rd_en_i  (land_rd_en),
      .rd_addr_i(land_rd_row),
      .rd_data_o(land_rd_data)
  );

  // Handing on: read the upper row, then the lower one, then offer the entry
  typedef enum logic [1:0] {
    OutIdle  = 2'd0,
    OutUpper = 2'd1,
    OutOffer = 2'd2
  } out_state_e;

  out_state_e out_state_q;
  logic [HighW-1:0] out_high_q;

  assign out_valid_land = out_state_q == OutOffer;
  assign land_rd_en = out_state_q != OutIdle || land_ptr_q != out_ptr_q;
  assign land_rd_row = {out_ptr_q[LandIdxW-1:0], out_state_q == OutIdle};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q <= OutIdle;
    end else begin
      unique case (out_state_q)
        OutIdle: begin
          if (land_ptr_q != out_ptr_q) begin
            out_state_q <= OutUpper;
          end
        end
        OutUpper: out_state_q <= OutOffer;
        default: begin
          if (out_ready_i) begin
            out_state_q <= OutIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (out_state_q == OutUpper) begin
      out_high_q <= land_rd_data[HighW-1:0];
    end
  end

  assign out_req_o = spill ? rsp_rdr_req_t'({out_high_q, land_rd_data}) : in_req_i;

  // Pointers
  logic out_fire;

  assign out_fire = out_valid_land && out_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_ptr_q <= '0;
      read_ptr_q <= '0;
      out_ptr_q  <= '0;
      land_ptr_q <= '0;
    end else begin
      if (wr_finish) begin
        take_ptr_q <= take_ptr_q + 1'b1;
      end
      if (rd_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (land_beat && dma_rd_rsp_i.last) begin
        land_ptr_q <= land_ptr_q + 1'b1;
      end
      if (out_fire) begin
        out_ptr_q <= out_ptr_q + 1'b1;
      end
    end
  end

  // Requests in the ring by the low QPN bits, for the busy query. The write
  // port's ready comes late, so a finished write is counted a cycle later,
  // and the query covers it meanwhile. Its entry cannot be read back and
  // handed on in that cycle.
  logic [Buckets-1:0][PtrW-1:0] bucket_q;
  logic [BucketW-1:0] in_bucket;
  logic [BucketW-1:0] out_bucket;
  logic added_q;
  logic [BucketW-1:0] added_bucket_q;

  assign in_bucket  = in_req_i.qpn[BucketW-1:0];
  assign out_bucket = out_req_o.qpn[BucketW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_q        <= 1'b0;
      added_bucket_q <= '0;
    end else begin
      added_q        <= wr_finish;
      added_bucket_q <= in_bucket;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Buckets; b++) begin
        logic add;
        logic remove;
        add = added_q && added_bucket_q == BucketW'(b);
        remove = out_fire && out_bucket == BucketW'(b);
        if (add != remove) begin
          bucket_q[b] <= add ? bucket_q[b] + 1'b1 : bucket_q[b] - 1'b1;
        end
      end
    end
  end

  assign query_hit_o = bucket_q[query_qpn_i[BucketW-1:0]] != '0 ||
      (added_q && added_bucket_q == query_qpn_i[BucketW-1:0]);

endmodule
