// Write-back buffer of the context cache.
// Two entries, taken in order by victim write-backs and by flushes. An entry
// reads its line out of the banks, a bank at a time if need be, and then goes
// to the DMA write port as one request (96 B for a QP, 32 B otherwise). Every
// request sent is tracked by context until its done pulse, so that a flush
// which misses can wait for a write-back of its context still on the way.
module cps_ctx_wb
  import cps_pkg::*;
  import cps_ctx_pkg::*;
#(
    parameter int unsigned LineW = 8,
    localparam int unsigned Requesters = MshrCount + 1
) (
    input logic clk,
    input logic rst_n,

    input ctx_bases_t bases_i,

    // Requesters: the miss entries' victims, then the flush
    input  logic      [Requesters-1:0]            alloc_req_i,
    input  logic      [Requesters-1:0][LineW-1:0] alloc_line_i,
    input  ctx_kind_e [Requesters-1:0]            alloc_kind_i,
    input  logic      [Requesters-1:0][ QpnW-1:0] alloc_num_i,
    output logic      [Requesters-1:0]            alloc_gnt_o,

    // Bank reads
    output logic [WbEntries-1:0][ CtxRams-1:0] ram_needs_o,
    output logic [WbEntries-1:0][   LineW-1:0] ram_line_o,
    input  logic [WbEntries-1:0][ CtxRams-1:0] ram_gnt_i,
    input  logic [WbEntries-1:0][ CtxRams-1:0] ram_back_i,
    input  logic [  CtxRams-1:0][CtxBankW-1:0] ram_rdata_i,

    // Nothing read out or waiting for the DMA to take it
    output logic wb_idle_o,

    // DMA write port
    output logic                          ctx_dma_wr_req_valid_o,
    input  logic                          ctx_dma_wr_req_ready_i,
    output dma_wr_req_t                   ctx_dma_wr_req_o,
    output logic                          ctx_dma_wr_beat_valid_o,
    input  logic                          ctx_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  ctx_dma_wr_beat_o,
    input  logic                          dma_ctx_wr_done_i,
    input  logic                          dma_ctx_wr_done_error_i,
    input  logic         [DmaCookieW-1:0] dma_ctx_wr_done_cookie_i,

    output logic          flush_done_o,
    output logic          wb_error_valid_o,
    output ctx_host_err_t wb_error_o,
    input  logic          wb_error_take_i,

    // Is a write-back of this context under way?
    input  ctx_kind_e            query_kind_i,
    input  logic      [QpnW-1:0] query_num_i,
    output logic                 query_pending_o
);

  localparam int unsigned FlushRequester = MshrCount;

  typedef enum logic [1:0] {
    WbFree = 2'd0,
    WbRead = 2'd1,
    WbReq  = 2'd2,
    WbData = 2'd3
  } wb_state_e;

  wb_state_e [  WbEntries-1:0]                              state_q;
  logic      [  WbEntries-1:0][    LineW-1:0]               line_q;
  logic      [  WbEntries-1:0]                              cq_q;
  ctx_kind_e [  WbEntries-1:0]                              kind_q;
  logic      [  WbEntries-1:0][     QpnW-1:0]               num_q;
  logic      [  WbEntries-1:0]                              flush_q;
  logic      [  WbEntries-1:0][HostAddrW-1:0]               addr_q;
  logic      [  WbEntries-1:0][  CtxRams-1:0]               needs_q;
  logic      [  WbEntries-1:0][ CtxBanks-1:0][CtxBankW-1:0] data_q;
  logic      [  WbEntries-1:0]                              second_beat_q;

  logic      [     WbIdxW-1:0]                              alloc_ptr_q;
  logic      [     WbIdxW-1:0]                              send_ptr_q;
  logic                                                     alloc_any;
  logic      [ Requesters-1:0]                              alloc_pick;
  logic      [      LineW-1:0]                              pick_line;
  ctx_kind_e                                                pick_kind;
  logic      [       QpnW-1:0]                              pick_num;
  logic                                                     beat_last;
  logic                                                     beat_done;

  logic      [ WbTrackers-1:0]                              tracker_valid_q;
  ctx_kind_e [ WbTrackers-1:0]                              tracker_kind_q;
  logic      [ WbTrackers-1:0][     QpnW-1:0]               tracker_num_q;
  logic      [TrackerIdxW-1:0]                              tracker_idx_q;
  logic                                                     tracker_ok_q;
  logic      [ WbTrackers-1:0]                              tracker_free;
  logic      [ WbTrackers-1:0]                              tracker_failed_q;
  logic      [TrackerIdxW-1:0]                              free_idx;
  logic                                                     free_found;
  logic                                                     req_sent;
  logic      [TrackerIdxW-1:0]                              done_idx;

  // Flush first, then the lowest miss entry
  always_comb begin
    alloc_pick = '0;
    pick_line  = alloc_line_i[FlushRequester];
    pick_kind  = alloc_kind_i[FlushRequester];
    pick_num   = alloc_num_i[FlushRequester];
    if (alloc_req_i[FlushRequester]) begin
      alloc_pick[FlushRequester] = 1'b1;
    end else begin
      for (int i = MshrCount - 1; i >= 0; i--) begin
        if (alloc_req_i[i]) begin
          alloc_pick = '0;
          alloc_pick[i] = 1'b1;
          pick_line = alloc_line_i[i];
          pick_kind = alloc_kind_i[i];
          pick_num = alloc_num_i[i];
        end
      end
    end
  end

  assign alloc_any   = (state_q[alloc_ptr_q] == WbFree) && (alloc_req_i != '0);
  assign alloc_gnt_o = alloc_any ? alloc_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
    end else if (alloc_any) begin
      alloc_ptr_q <= alloc_ptr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  for (genvar entry = 0; entry < WbEntries; entry++) begin : g_entry
    logic alloc_here;
    logic sending;
    logic req_taken;
    logic data_taken;

    assign alloc_here = alloc_any && alloc_ptr_q == WbIdxW'(entry);
    assign sending    = send_ptr_q == WbIdxW'(entry);
    assign req_taken  = sending && ctx_dma_wr_req_valid_o && ctx_dma_wr_req_ready_i;
    assign data_taken = sending && (state_q[entry] == WbData) && ctx_dma_wr_beat_ready_i;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[entry]       <= WbFree;
        second_beat_q[entry] <= 1'b0;
      end else begin
        case (state_q[entry])
          WbFree: begin
            if (alloc_here) begin
              state_q[entry] <= WbRead;
            end
          end
          WbRead: begin
            // The last bank read lands in this cycle
            if (needs_q[entry] == '0) begin
              state_q[entry] <= WbReq;
            end
          end
          WbReq: begin
            if (req_taken) begin
              state_q[entry]       <= WbData;
              second_beat_q[entry] <= 1'b0;
            end
          end
          WbData: begin
            if (data_taken) begin
              if (beat_last) begin
                state_q[entry] <= WbFree;
              end else begin
                second_beat_q[entry] <= 1'b1;
              end
            end
          end
          default: state_q[entry] <= WbFree;
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_q[entry]  <= '0;
        cq_q[entry]    <= 1'b0;
        kind_q[entry]  <= CtxKindQp;
        num_q[entry]   <= '0;
        flush_q[entry] <= 1'b0;
        addr_q[entry]  <= '0;
      end else if (alloc_here) begin
        line_q[entry]  <= pick_line;
        cq_q[entry]    <= (pick_kind != CtxKindQp);
        kind_q[entry]  <= pick_kind;
        num_q[entry]   <= pick_num;
        flush_q[entry] <= alloc_pick[FlushRequester];
        addr_q[entry]  <= ctx_host_addr(bases_i, pick_kind, pick_num);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        needs_q[entry] <= '0;
      end else if (alloc_here) begin
        needs_q[entry] <= (pick_kind != CtxKindQp) ? CqRams : QpRams;
      end else begin
        needs_q[entry] <= needs_q[entry] & ~ram_gnt_i[entry];
      end
    end

    // Read data; the CQ bank lands in the first slot
    always_ff @(posedge clk) begin
      if (ram_back_i[entry][RamCommon]) begin
        data_q[entry][RamCommon] <= ram_rdata_i[RamCommon];
      end else if (ram_back_i[entry][RamCq]) begin
        data_q[entry][RamCommon] <= ram_rdata_i[RamCq];
      end
    end

    always_ff @(posedge clk) begin
      if (ram_back_i[entry][RamReq]) begin
        data_q[entry][RamReq] <= ram_rdata_i[RamReq];
      end
    end

    always_ff @(posedge clk) begin
      if (ram_back_i[entry][RamResp]) begin
        data_q[entry][RamResp] <= ram_rdata_i[RamResp];
      end
    end

    assign ram_needs_o[entry] = (state_q[entry] == WbRead) ? needs_q[entry] : '0;
    assign ram_line_o[entry]  = line_q[entry];
  end

  always_comb begin
    wb_idle_o = 1'b1;
    for (int unsigned entry = 0; entry < WbEntries; entry++) begin
      if (state_q[entry] == WbRead || state_q[entry] == WbReq) begin
        wb_idle_o = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DMA write
  // ---------------------------------------------------------------------------
  assign ctx_dma_wr_req_valid_o = (state_q[send_ptr_q] == WbReq) && tracker_ok_q;
  assign ctx_dma_wr_req_o.addr = addr_q[send_ptr_q];
  assign ctx_dma_wr_req_o.len           = cq_q[send_ptr_q] ? DmaRdLenW'(SmallFillBytes) :
      DmaRdLenW'(QpFillBytes);
  assign ctx_dma_wr_req_o.src_off = '0;
  assign ctx_dma_wr_req_o.fence = 1'b0;
  assign ctx_dma_wr_req_o.cookie = DmaCookieW'({flush_q[send_ptr_q], 1'b0, tracker_idx_q});

  assign beat_last = cq_q[send_ptr_q] || second_beat_q[send_ptr_q];
  assign beat_done = (state_q[send_ptr_q] == WbData) && ctx_dma_wr_beat_ready_i && beat_last;

  assign ctx_dma_wr_beat_valid_o = (state_q[send_ptr_q] == WbData);
  assign ctx_dma_wr_beat_o.last = beat_last;
  assign ctx_dma_wr_beat_o.data = second_beat_q[send_ptr_q] ?
      {{(DataW - CtxBankW) {1'b0}}, data_q[send_ptr_q][RamResp]} :
      cq_q[send_ptr_q] ? {{(DataW - CtxBankW) {1'b0}}, data_q[send_ptr_q][0]} :
      {data_q[send_ptr_q][RamReq], data_q[send_ptr_q][RamCommon]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_ptr_q <= '0;
    end else if (beat_done) begin
      send_ptr_q <= send_ptr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Trackers, from the request to its done pulse
  // ---------------------------------------------------------------------------

  assign req_sent = ctx_dma_wr_req_valid_o && ctx_dma_wr_req_ready_i;
  assign done_idx = dma_ctx_wr_done_cookie_i[TrackerIdxW-1:0];

  always_comb begin
    tracker_free = ~tracker_valid_q & ~tracker_failed_q;
    if (req_sent) begin
      tracker_free[tracker_idx_q] = 1'b0;
    end
    free_found = 1'b0;
    free_idx   = '0;
    for (int i = WbTrackers - 1; i >= 0; i--) begin
      if (tracker_free[i]) begin
        free_found = 1'b1;
        free_idx   = TrackerIdxW'(i);
      end
    end
  end

  // The tracker is picked ahead, so the request stays stable while it waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_ok_q  <= 1'b0;
      tracker_idx_q <= '0;
    end else if (!ctx_dma_wr_req_valid_o || req_sent) begin
      tracker_ok_q  <= free_found;
      tracker_idx_q <= free_idx;
    end
  end

  for (genvar tracker = 0; tracker < WbTrackers; tracker++) begin : g_tracker
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracker_valid_q[tracker] <= 1'b0;
        tracker_kind_q[tracker]  <= CtxKindQp;
        tracker_num_q[tracker]   <= '0;
      end else if (req_sent && tracker_idx_q == TrackerIdxW'(tracker)) begin
        tracker_valid_q[tracker] <= 1'b1;
        tracker_kind_q[tracker]  <= kind_q[send_ptr_q];
        tracker_num_q[tracker]   <= num_q[send_ptr_q];
      end else if (dma_ctx_wr_done_i && done_idx == TrackerIdxW'(tracker)) begin
        tracker_valid_q[tracker] <= 1'b0;
      end
    end
  end

  assign flush_done_o = dma_ctx_wr_done_i && dma_ctx_wr_done_cookie_i[CookieFlushBit];

  // A QP or CQ write-back that failed keeps its tracker, with the kind and
  // number, out of use until the completion unit has taken the failure. The
  // tracker no longer counts as a write-back under way.
  logic [TrackerIdxW-1:0] failed_pick;

  always_comb begin
    failed_pick = '0;
    for (int i = WbTrackers - 1; i >= 0; i--) begin
      if (tracker_failed_q[i]) begin
        failed_pick = TrackerIdxW'(i);
      end
    end
  end

  for (genvar tracker = 0; tracker < WbTrackers; tracker++) begin : g_failed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracker_failed_q[tracker] <= 1'b0;
      end else if (dma_ctx_wr_done_i && dma_ctx_wr_done_error_i &&
                   done_idx == TrackerIdxW'(tracker) &&
                   (tracker_kind_q[tracker] == CtxKindQp || tracker_kind_q[tracker] == CtxKindCq)) begin
        tracker_failed_q[tracker] <= 1'b1;
      end else if (wb_error_take_i && failed_pick == TrackerIdxW'(tracker)) begin
        tracker_failed_q[tracker] <= 1'b0;
      end
    end
  end

  assign wb_error_valid_o = tracker_failed_q != '0;
  assign wb_error_o = '{kind: tracker_kind_q[failed_pick], num: tracker_num_q[failed_pick]};

  always_comb begin
    query_pending_o = 1'b0;
    for (int unsigned entry = 0; entry < WbEntries; entry++) begin
      if (state_q[entry] != WbFree && kind_q[entry] == query_kind_i &&
          num_q[entry] == query_num_i) begin
        query_pending_o = 1'b1;
      end
    end
    for (int unsigned tracker = 0; tracker < WbTrackers; tracker++) begin
      if (tracker_valid_q[tracker] && tracker_kind_q[tracker] == query_kind_i &&
          tracker_num_q[tracker] == query_num_i) begin
        query_pending_o = 1'b1;
      end
    end
  end

endmodule
