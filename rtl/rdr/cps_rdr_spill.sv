// Deferred request ring of the read responder. Requests pass straight from
// the intake register to the sort stage while it takes them. Once the sort
// stage has refused one for a few cycles, every request is written to a ring
// in host memory in arrival order instead, and the sort stage is fed from the
// ring until it is empty, so intake waits only for host memory. An entry is
// handed on only after its own write is answered, and one whose write or read
// failed is dropped: a failed write moves the QP to ERR, a failed read raises
// an event with the ring index, and moves the QP of a new atomic to ERR.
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
    output logic                          wr_req_valid_o,
    input  logic                          wr_req_ready_i,
    output dma_wr_req_t                   wr_req_o,
    output logic                          wr_beat_valid_o,
    input  logic                          wr_beat_ready_i,
    output dma_wr_beat_t                  wr_beat_o,
    input  logic                          wr_done_i,
    input  logic                          wr_done_error_i,
    input  logic         [DmaCookieW-1:0] wr_done_cookie_i,

    // Ring reads
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output dma_rd_req_t rd_req_o,
    input  logic        dma_rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // ring beats need no ticket or beat number
    input  dma_rd_rsp_t dma_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // QPs of lost entries, to ERR
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output qp_err_req_t err_o,

    // Ring indices of failed entry reads
    output logic                       event_valid_o,
    input  logic                       event_ready_i,
    output logic [DeferReadLogMax-1:0] event_index_o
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
  // The DMA holds 32 plain writes, so 32 tags never make the writer wait
  // unless a failed entry holds its tag
  localparam int unsigned WrTags = 32;
  localparam int unsigned WrTagW = $clog2(WrTags);
  localparam int unsigned AtomicRecords = 8;

  // Bit 10 without bit 11 marks the ring, apart from atomics and slot traffic.
  // Writes carry their tag in the low bits.
  localparam logic [DmaCookieW-1:0] RingCookie = DmaCookieW'(1) << (DmaCookieW - 2);

  // Entries taken from intake and written, whose reads are issued, and handed on
  logic [PtrW-1:0] take_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] out_ptr_q;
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

  logic tag_free;
  logic atomic_room;

  assign spill = ring_active || wr_active_q || stall_q == StallW'(StallCycles);
  assign wr_start = spill && in_valid_i && !wr_active_q && !ring_full && tag_free && atomic_room;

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

  logic [WrTagW-1:0] wr_tag_q;

  always_ff @(posedge clk) begin
    if (wr_start) begin
      wr_addr_q <= ring_base_i + (HostAddrW'(take_ptr_q & ring_mask) << EntryShift);
      wr_tag_q  <= take_ptr_q[WrTagW-1:0];
    end
  end

  // Tags of ring writes in flight. A failed write keeps its tag until its
  // entry is dropped and its error is posted.
  logic [WrTagW-1:0] take_tag;
  logic [WrTags-1:0] pending_q;
  logic [WrTags-1:0] failed_q;
  logic [WrTags-1:0] post_q;
  logic ring_done;
  logic [WrTagW-1:0] done_tag;
  logic [WrTags-1:0] post_clear;
  logic [WrTags-1:0] failed_clear;

  assign take_tag = take_ptr_q[WrTagW-1:0];
  assign tag_free = !pending_q[take_tag] && !failed_q[take_tag] && !post_q[take_tag];
  assign ring_done = wr_done_i && !wr_done_cookie_i[DmaCookieW-1] && wr_done_cookie_i[DmaCookieW-2];
  assign done_tag = wr_done_cookie_i[WrTagW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      failed_q  <= '0;
      post_q    <= '0;
    end else begin
      for (int unsigned t = 0; t < WrTags; t++) begin
        if (wr_start && take_tag == WrTagW'(t)) begin
          pending_q[t] <= 1'b1;
        end else if (ring_done && done_tag == WrTagW'(t)) begin
          pending_q[t] <= 1'b0;
        end
        if (ring_done && wr_done_error_i && done_tag == WrTagW'(t)) begin
          failed_q[t] <= 1'b1;
          post_q[t]   <= 1'b1;
        end else begin
          if (failed_clear[t]) begin
            failed_q[t] <= 1'b0;
          end
          if (post_clear[t]) begin
            post_q[t] <= 1'b0;
          end
        end
      end
    end
  end

  // QPN of each tag's request, for the error of a failed write
  logic post_pick_valid;
  logic [WrTagW-1:0] post_pick_tag;
  logic [QpnW-1:0] post_qpn;

  cps_ram_1r1w #(
      .Depth(WrTags),
      .Width(QpnW)
  ) u_tag_qpn (
      .clk      (clk),
      .wr_en_i  (wr_start),
      .wr_addr_i(take_tag),
      .wr_data_i(in_req_i.qpn),
      .rd_en_i  (post_pick_valid),
      .rd_addr_i(post_pick_tag),
      .rd_data_o(post_qpn)
  );

  // New atomics in the ring, so that a failed read can name the QP
  typedef struct packed {
    logic [PtrW-1:0] ptr;
    logic [QpnW-1:0] qpn;
  } atomic_record_t;

  logic in_new_atomic;
  logic record_push_ready;
  atomic_record_t record_in;
  logic record_valid;
  logic record_pop;
  atomic_record_t record_head;
  /* verilator lint_off UNUSEDSIGNAL */  // the push ready tells room
  logic [$clog2(AtomicRecords+1)-1:0] record_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_new_atomic = !in_req_i.duplicate &&
      (in_req_i.opcode == OpCompareSwap || in_req_i.opcode == OpFetchAdd);
  assign atomic_room = !in_new_atomic || record_push_ready;
  assign record_in.ptr = take_ptr_q;
  assign record_in.qpn = in_req_i.qpn;

  cps_fifo #(
      .Width($bits(atomic_record_t)),
      .Depth(AtomicRecords)
  ) u_atomic_records (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(wr_start && in_new_atomic),
      .push_ready_o(record_push_ready),
      .push_data_i (record_in),
      .pop_valid_o (record_valid),
      .pop_ready_i (record_pop),
      .pop_data_o  (record_head),
      .count_o     (record_count)
  );

  assign wr_req_valid_o  = wr_active_q && !wr_req_sent_q;
  assign wr_beat_valid_o = wr_active_q && !wr_last_sent_q;

  always_comb begin
    wr_req_o = '0;
    wr_req_o.addr = wr_addr_q;
    wr_req_o.len = DmaRdLenW'(2 * BeatBytes);
    wr_req_o.cookie = RingCookie | DmaCookieW'(wr_tag_q);
    wr_beat_o = '0;
    wr_beat_o.data = wr_beat_q ? DataW'(in_bits[ReqW-1:DataW]) : in_bits[DataW-1:0];
    wr_beat_o.last = wr_beat_q;
  end

  // Reader. An entry is read only once both its beats are taken by the write
  // port, and while the landing RAM has an entry for it.
  logic rd_valid_q;
  logic [HostAddrW-1:0] rd_addr_q;
  logic [LandIdxW-1:0] rd_land_q;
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
      rd_land_q <= read_ptr_q[LandIdxW-1:0];
    end
  end

  assign rd_req_valid_o = rd_valid_q;
  always_comb begin
    rd_req_o = '0;
    rd_req_o.addr = rd_addr_q;
    rd_req_o.len = DmaRdLenW'(2 * BeatBytes);
    rd_req_o.cookie = RingCookie | DmaCookieW'(rd_land_q);
  end

  // Landing RAM, two rows an entry. Each read has its own AXI ID, so reads
  // may come back in any order, and a beat lands in the entry that its
  // cookie names.
  logic land_beat;
  logic [LandIdxW-1:0] land_idx;
  logic [LandIdxW:0] land_wr_row;
  logic [LandIdxW:0] land_rd_row;
  logic land_rd_en;
  logic [DataW-1:0] land_rd_data;

  assign land_beat = dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientRdr &&
      !dma_rd_rsp_i.cookie[DmaCookieW-1] && dma_rd_rsp_i.cookie[DmaCookieW-2];
  assign land_idx = dma_rd_rsp_i.cookie[LandIdxW-1:0];
  assign land_wr_row = {land_idx, dma_rd_rsp_i.last};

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

  // Landed entries and their read errors. The DMA flags every beat from
  // the failing one on, so the last beat tells.
  logic [LandIdxW-1:0] out_land;
  logic [LandEntries-1:0] landed_q;
  logic [LandEntries-1:0] land_error_q;
  logic land_last;
  logic out_done;

  assign out_land  = out_ptr_q[LandIdxW-1:0];
  assign land_last = land_beat && dma_rd_rsp_i.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else begin
      for (int unsigned e = 0; e < LandEntries; e++) begin
        if (land_last && land_idx == LandIdxW'(e)) begin
          landed_q[e] <= 1'b1;
        end else if (out_done && out_land == LandIdxW'(e)) begin
          landed_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_error_q <= '0;
    end else if (land_last) begin
      land_error_q[land_idx] <= dma_rd_rsp_i.error;
    end
  end

  // Whether the entry to hand on had its write answered, and how. A tag is
  // reused only once its last entry's write is answered and any failure
  // dropped, so the entry at the head owns its tag while it is one of the
  // last 32 issued.
  logic [WrTagW-1:0] out_tag;
  logic [PtrW-1:0] issue_ptr;
  logic [PtrW-1:0] out_age;
  logic out_owns_tag;
  logic out_wr_waiting;
  logic out_wr_failed;

  assign out_tag = out_ptr_q[WrTagW-1:0];
  assign issue_ptr = take_ptr_q + PtrW'(wr_active_q);
  assign out_age = issue_ptr - out_ptr_q;
  assign out_owns_tag = out_age <= PtrW'(WrTags);
  assign out_wr_waiting = out_owns_tag && pending_q[out_tag];
  assign out_wr_failed = out_owns_tag && failed_q[out_tag];

  // Handing on: read the upper row, then the lower one, then offer the entry
  typedef enum logic [1:0] {
    OutIdle  = 2'd0,
    OutUpper = 2'd1,
    OutOffer = 2'd2
  } out_state_e;

  out_state_e out_state_q;
  logic [HighW-1:0] out_high_q;
  logic out_drop;
  logic out_event;
  logic out_error;
  logic out_atomic;
  logic event_sent_q;
  logic drop_error_valid;
  logic drop_error_fire;
  logic drop_fire;
  logic out_fire;

  // A failed write drops the entry whatever was read. A failed read drops
  // it, raises the event and then, for a new atomic, the QP's error, so the
  // event entry comes first.
  assign out_atomic = record_valid && record_head.ptr == out_ptr_q;
  assign out_drop = out_wr_failed || land_error_q[out_land];
  assign out_event = !out_wr_failed && land_error_q[out_land];
  assign out_error = out_event && out_atomic;

  assign event_valid_o = out_state_q == OutOffer && out_event && !event_sent_q;
  assign event_index_o = DeferReadLogMax'(out_ptr_q & ring_mask);
  assign drop_error_valid = out_state_q == OutOffer && out_error && event_sent_q;
  assign drop_fire = out_state_q == OutOffer && out_drop && (!out_event || event_sent_q) &&
      (!out_error || drop_error_fire);

  assign out_valid_land = out_state_q == OutOffer && !out_drop;
  assign out_fire = out_valid_land && out_ready_i;
  assign out_done = out_fire || drop_fire;
  assign record_pop = out_done && out_atomic;
  assign land_rd_en = out_state_q != OutIdle || landed_q[out_land];
  assign land_rd_row = {out_land, out_state_q == OutIdle};

  always_comb begin
    failed_clear = '0;
    failed_clear[out_tag] = drop_fire && out_wr_failed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q  <= OutIdle;
      event_sent_q <= 1'b0;
    end else begin
      unique case (out_state_q)
        OutIdle: begin
          if (landed_q[out_land] && !out_wr_waiting) begin
            out_state_q <= OutUpper;
          end
        end
        OutUpper: out_state_q <= OutOffer;
        default: begin
          if (out_done) begin
            out_state_q <= OutIdle;
          end
        end
      endcase
      if (out_done) begin
        event_sent_q <= 1'b0;
      end else if (event_valid_o && event_ready_i) begin
        event_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_state_q == OutUpper) begin
      out_high_q <= land_rd_data[HighW-1:0];
    end
  end

  assign out_req_o = spill ? rsp_rdr_req_t'({out_high_q, land_rd_data}) : in_req_i;

  // Error requests: a dropped atomic's at once, failed writes' by tag. A
  // picked tag's QPN is read in the cycle it is picked.
  logic err_valid_q;
  logic [QpnW-1:0] err_qpn_q;
  logic err_load;
  logic post_read_q;

  assign err_load = !err_valid_q || err_ready_i;
  assign drop_error_fire = drop_error_valid && err_load;

  always_comb begin
    post_pick_valid = 1'b0;
    post_pick_tag   = '0;
    for (int t = WrTags - 1; t >= 0; t--) begin
      if (post_q[t]) begin
        post_pick_valid = 1'b1;
        post_pick_tag   = WrTagW'(t);
      end
    end
    if (post_read_q && !(err_load && !drop_error_valid)) begin
      post_pick_valid = 1'b0;
    end
    post_clear = '0;
    post_clear[post_pick_tag] = post_pick_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      post_read_q <= 1'b0;
    end else begin
      if (err_load) begin
        err_valid_q <= drop_error_valid || post_read_q;
      end
      if (post_pick_valid) begin
        post_read_q <= 1'b1;
      end else if (err_load && !drop_error_valid) begin
        post_read_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (err_load) begin
      err_qpn_q <= drop_error_valid ? record_head.qpn : post_qpn;
    end
  end

  always_comb begin
    err_o = '0;
    err_o.qpn = err_qpn_q;
    err_o.cause = ErrHostBus;
  end
  assign err_valid_o = err_valid_q;

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_ptr_q <= '0;
      read_ptr_q <= '0;
      out_ptr_q  <= '0;
    end else begin
      if (wr_finish) begin
        take_ptr_q <= take_ptr_q + 1'b1;
      end
      if (rd_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (out_done) begin
        out_ptr_q <= out_ptr_q + 1'b1;
      end
    end
  end

  // Requests in the ring by the low QPN bits, for the busy query. The write
  // port's ready comes late, so a finished write is counted a cycle later,
  // and the query covers it meanwhile. Its entry cannot be read back and
  // handed on in that cycle. A dropped entry's QPN is not known, so after a
  // drop every QP is reported busy until the ring is empty and the counts
  // start again from zero.
  logic [Buckets-1:0][PtrW-1:0] bucket_q;
  logic [BucketW-1:0] in_bucket;
  logic [BucketW-1:0] out_bucket;
  logic added_q;
  logic [BucketW-1:0] added_bucket_q;
  logic unsure_q;
  logic recount;

  assign in_bucket  = in_req_i.qpn[BucketW-1:0];
  assign out_bucket = out_req_o.qpn[BucketW-1:0];
  assign recount    = unsure_q && !ring_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_q        <= 1'b0;
      added_bucket_q <= '0;
      unsure_q       <= 1'b0;
    end else begin
      added_q        <= wr_finish;
      added_bucket_q <= in_bucket;
      if (drop_fire) begin
        unsure_q <= 1'b1;
      end else if (recount) begin
        unsure_q <= 1'b0;
      end
    end
  end

  logic [Buckets-1:0][PtrW-1:0] bucket_next;
  logic [Buckets-1:0] bucket_add;
  logic [Buckets-1:0] bucket_remove;
  logic [Buckets-1:0] bucket_busy_q;

  always_comb begin
    for (int unsigned b = 0; b < Buckets; b++) begin
      bucket_add[b] = added_q && added_bucket_q == BucketW'(b);
      bucket_remove[b] = out_fire && out_bucket == BucketW'(b);
      bucket_next[b] = bucket_q[b];
      if (recount) begin
        bucket_next[b] = '0;
      end else if (bucket_add[b] != bucket_remove[b]) begin
        bucket_next[b] = bucket_add[b] ? bucket_q[b] + 1'b1 : bucket_q[b] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_q <= '0;
    end else begin
      bucket_q <= bucket_next;
    end
  end

  // Busy buckets, a write finished last cycle included, are kept decoded in flops, so the
  // query is a mux on its QPN bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_busy_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Buckets; b++) begin
        bucket_busy_q[b] <= bucket_next[b] != '0 || (wr_finish && in_bucket == BucketW'(b));
      end
    end
  end

  assign query_hit_o = unsure_q || bucket_busy_q[query_qpn_i[BucketW-1:0]];

endmodule
