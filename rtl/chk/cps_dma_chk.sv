// Checker for the DMA engine's landing, ordering and read rules
module cps_dma_chk
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI
    input logic               m_axi_rready,
    input logic               m_axi_bready,
    input logic               m_axi_arvalid,
    input logic               m_axi_arready,
    input logic [ AxiIdW-1:0] m_axi_arid,
    input logic [AxiLenW-1:0] m_axi_arlen,
    input logic               m_axi_awvalid,
    input logic               m_axi_awready,
    input logic [ AxiIdW-1:0] m_axi_awid,
    input logic [ AxiIdW-1:0] m_axi_bid,
    input logic [AxiLenW-1:0] m_axi_awlen,
    input logic               m_axi_bvalid,

    // Landing credits and pools
    input logic                  reserve_valid,
    input logic [  BeatCntW-1:0] reserve_slots,
    input logic [  BeatCntW-1:0] reserve_tickets,
    input logic [  SlotCntW-1:0] slot_free,
    input logic [TicketCntW-1:0] ticket_free,
    input logic                  slot_pop,
    input logic                  slot_fresh_left,
    input logic                  slot_recycled_valid,
    input logic                  ticket_pop,
    input logic                  ticket_fresh_left,
    input logic                  ticket_recycled_valid,
    input logic                  out_push,
    input logic                  out_push_ready,

    // Tags and landing writes
    input logic                      land_write,
    input logic       [ReadTags-1:0] tag_free,
    input tag_entry_t [ReadTags-1:0] tag_table,

    // Response path
    input logic                  beat_valid,
    input logic       [TagW-1:0] beat_tag,
    input logic                  beat_last,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the beat counters of the entry are checked
    input tag_entry_t            beat_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Client-side valid and ready outputs
    input logic [19:0] client_outputs,

    // Write ordering
    input logic                 write_start,
    input logic                 write_fence,
    input logic [WrClientW-1:0] write_client,
    input logic [ BeatOffW-1:0] write_offset,
    input logic [DmaRdLenW-1:0] write_len,
    input logic [ BeatCntW-1:0] write_lines,
    input logic                 write_consume,
    input logic [ BeatCntW-1:0] write_in_left,
    input logic                 write_in_last,

    // Invalidation fence
    input logic fence_valid,
    input logic fence_ready,
    input logic fence_done,

    // One-hot client selects
    input logic [RdClients-1:0] read_pick,
    input logic [WrClients-1:0] write_grant,
    input logic [WrClients-1:0] write_client_onehot,
    input logic                 write_active,

    // A job in the splitter without its tag
    input logic rd_untagged,

    // Park release
    input logic              park_waiting,
    input logic [WrSeqW-1:0] park_mark,
    input logic [WrSeqW-1:0] plain_tail,
    input logic [WrSeqW-1:0] data_head,

    // Fenced writes leaving the park, to AW or dropped
    input logic park_go,
    input logic park_drop,
    input logic park_go_msi
);

  default clocking @(posedge clk);
  endclocking

  // The properties sample the reset that the design's flops use asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Sampled at every edge while reset is asserted
  /* verilator lint_off SYNCASYNCNET */
  quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> client_outputs == '0);
  /* verilator lint_on SYNCASYNCNET */

  // RREADY and BREADY stay high from the first cycle after reset
  rready_never_low :
  assert property (out_of_reset_q |-> m_axi_rready);

  bready_never_low :
  assert property (out_of_reset_q |-> m_axi_bready);

  // Landing room is promised before anything is issued
  reserve_within_credit :
  assert property (reserve_valid |-> SlotCntW'(reserve_slots) <= slot_free &&
                   TicketCntW'(reserve_tickets) <= ticket_free);

  // Reserved landing beats not yet landed cover every payload burst at AR
  // and every landing write
  int unsigned reserved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= 0;
    end else begin
      reserved_q <= reserved_q + (reserve_valid ? int'(reserve_slots) : 0) - (land_write ? 1 : 0);
    end
  end

  payload_ar_reserved :
  assert property (m_axi_arvalid && m_axi_arready && tag_table[TagW'(m_axi_arid)].payload |->
                   reserved_q >= int'(m_axi_arlen) + 1);

  landing_write_reserved :
  assert property (land_write |-> reserved_q != 0);

  slot_pool_never_dry :
  assert property (slot_pop && !slot_fresh_left |-> slot_recycled_valid);

  ticket_pool_never_dry :
  assert property (ticket_pop && !ticket_fresh_left |-> ticket_recycled_valid);

  credits_bounded :
  assert property (slot_free <= SlotCntW'(LandSlots) && ticket_free <= TicketCntW'(PayTickets));

  stream_queue_has_room :
  assert property (out_push |-> out_push_ready);

  // Tags
  ar_tag_allocated :
  assert property (m_axi_arvalid && m_axi_arready |-> !tag_free[TagW'(m_axi_arid)]);

  beat_for_busy_tag :
  assert property (beat_valid |-> !tag_free[beat_tag]);

  request_ends_with_burst :
  assert property (beat_valid && beat_entry.beat_next == beat_entry.beat_end |-> beat_last);

  // A fenced write fits in one aligned half line
  fenced_write_in_half_line :
  assert property (write_start && write_fence |-> write_len != '0 &&
                   int'(write_offset) % HalfBytes + int'(write_len) <= HalfBytes);

  // Fenced writes reach AW only after the last B of every placement write
  // accepted before them. We follow plain requests from acceptance through
  // their bursts, and match B responses to bursts by ID in AW order, without
  // looking at the design's rings. A dropped MSI takes its mark with it, and it
  // leaves the park behind the fenced writes still on their way to AW.
  typedef struct {
    int unsigned lines_left;
    int unsigned open;
    logic        data;
  } plain_req_t;

  plain_req_t  plain_reqs     [int unsigned];
  int unsigned plain_aw_order [           $];
  int unsigned plain_by_id    [WrIdsPerRing] [$];
  int unsigned fenced_marks   [           $];
  int unsigned plain_seq_q;
  int unsigned fenced_going_q;
  logic        aw_fire;
  logic        b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // The model's queues are updated in place, in the order the channels act
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_reqs.delete();
      plain_aw_order.delete();
      fenced_marks.delete();
      for (int unsigned id = 0; id < WrIdsPerRing; id++) begin
        plain_by_id[id].delete();
      end
      plain_seq_q <= 0;
      fenced_going_q <= 0;
    end else begin
      fenced_going_q <= fenced_going_q + int'(park_go) - int'(aw_fire && m_axi_awid[AxiIdW-1]);
      if (park_drop) begin
        fenced_marks.delete(fenced_going_q);
      end
      if (write_start && write_fence) begin
        fenced_marks.push_back(plain_seq_q);
      end else if (write_start) begin
        plain_reqs[plain_seq_q] = '{int'(write_lines), 0, WrDataClients[write_client]};
        plain_aw_order.push_back(plain_seq_q);
        plain_seq_q <= plain_seq_q + 1;
      end
      if (aw_fire && m_axi_awid[AxiIdW-1]) begin
        int unsigned mark;
        mark = fenced_marks.pop_front();
        foreach (plain_reqs[seq]) begin
          fence_after_placement_b :
          assert (seq >= mark || !plain_reqs[seq].data)
          else $error("fenced write at AW before the last B of placement write %0d", seq);
        end
      end else if (aw_fire) begin
        int unsigned seq;
        seq = plain_aw_order[0];
        aw_within_request : assert (plain_reqs[seq].lines_left >= int'(m_axi_awlen) + 1);
        plain_reqs[seq].lines_left -= int'(m_axi_awlen) + 1;
        plain_reqs[seq].open += 1;
        plain_by_id[m_axi_awid[AxiIdW-2:0]].push_back(seq);
        if (plain_reqs[seq].lines_left == 0) begin
          void'(plain_aw_order.pop_front());
        end
      end
      if (b_fire && !m_axi_bid[AxiIdW-1]) begin
        int unsigned seq;
        b_for_open_burst : assert (plain_by_id[m_axi_bid[AxiIdW-2:0]].size() != 0);
        seq = plain_by_id[m_axi_bid[AxiIdW-2:0]].pop_front();
        plain_reqs[seq].open -= 1;
        if (plain_reqs[seq].open == 0 && plain_reqs[seq].lines_left == 0) begin
          plain_reqs.delete(seq);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Clients mark the last beat where the request said it would be
  write_last_matches_length :
  assert property (write_consume |-> write_in_last == (write_in_left == BeatCntW'(1)));

  // One fence open at a time, and one done pulse for it
  logic fence_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_open_q <= 1'b0;
    end else if (fence_valid && fence_ready) begin
      fence_open_q <= 1'b1;
    end else if (fence_done) begin
      fence_open_q <= 1'b0;
    end
  end

  fence_done_for_open_fence :
  assert property (fence_done |-> fence_open_q);

  // A request is taken only with a tag in hand, so the splitter never waits
  // for one
  untagged_job_finds_tag :
  assert property (rd_untagged |-> tag_free != '0);

  // The selects replace indexed reads, so each names one client at most
  read_pick_onehot :
  assert property ($onehot0(read_pick));

  write_grant_onehot :
  assert property ($onehot0(write_grant));

  write_client_onehot_while_active :
  assert property (write_active |-> $onehot(write_client_onehot));

  // The data head never laps the plain tail, and a waiting mark stays within
  // three rings of the tail, so the release compare never wraps
  data_head_within_ring :
  assert property (WrSeqW'(plain_tail - data_head) <= WrSeqW'(WrEntries));

  park_mark_near_tail :
  assert property (park_waiting |-> WrSeqW'(plain_tail - park_mark) <= WrSeqW'(3 * WrEntries));

  fence_not_ready_while_open :
  assert property (fence_open_q && !fence_done |-> !fence_ready);

  // An MSI is loaded only into an empty AW register, so it is offered in the
  // next cycle with the register values it was loaded with
  msi_into_empty_aw :
  assert property (park_go_msi |-> !m_axi_awvalid ##1 m_axi_awvalid && m_axi_awid[AxiIdW-1]);

endmodule

bind cps_dma cps_dma_chk u_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_rready(m_axi_rready_o),
    .m_axi_bready(m_axi_bready_o),
    .m_axi_arvalid(m_axi_arvalid_o),
    .m_axi_arready(m_axi_arready_i),
    .m_axi_arid(m_axi_arid_o),
    .m_axi_arlen(m_axi_arlen_o),
    .m_axi_awvalid(m_axi_awvalid_o),
    .m_axi_awready(m_axi_awready_i),
    .m_axi_awid(m_axi_awid_o),
    .m_axi_bid(m_axi_bid_i),
    .m_axi_awlen(m_axi_awlen_o),
    .m_axi_bvalid(m_axi_bvalid_i),
    .reserve_valid(reserve_valid),
    .reserve_slots(reserve_slots),
    .reserve_tickets(reserve_tickets),
    .slot_free(slot_free),
    .ticket_free(ticket_free),
    .slot_pop(u_land.slot_pop),
    .slot_fresh_left(u_land.slot_fresh_left),
    .slot_recycled_valid(u_land.slot_recycled_valid),
    .ticket_pop(u_land.ticket_pop),
    .ticket_fresh_left(u_land.ticket_fresh_left),
    .ticket_recycled_valid(u_land.ticket_recycled_valid),
    .out_push(u_land.out_pending_q),
    .out_push_ready(u_land.out_push_ready),
    .land_write(land_wr_valid),
    .tag_free(tag_free),
    .tag_table(u_rd_route.tag_table_q),
    .beat_valid(u_rd_route.beat_valid_q),
    .beat_tag(u_rd_route.beat_tag_q),
    .beat_last(u_rd_route.beat_last_q),
    .beat_entry(u_rd_route.entry),
    .client_outputs({
      ctx_dma_rd_req_ready_o,
      sch_dma_rd_req_ready_o,
      rsp_dma_rd_req_ready_o,
      mtt_dma_rd_req_ready_o,
      dbc_dma_rd_req_ready_o,
      dma_rd_rsp_valid_o,
      sch_dma_pay_req_ready_o,
      txb_dma_pay_rd_ready_o,
      dma_txb_pay_beat_valid_o,
      sch_dma_free_ready_o,
      ctx_dma_wr_req_ready_o,
      rsp_dma_wr_req_ready_o,
      cqe_dma_wr_req_ready_o,
      dbc_dma_wr_req_ready_o,
      mtt_dma_wr_req_ready_o,
      ctx_dma_wr_beat_ready_o,
      dma_ctx_wr_done_o,
      dma_mtt_wr_done_o,
      mtt_dma_fence_ready_o,
      dma_mtt_fence_done_o
    }),
    .write_start(u_wr.start),
    .write_fence(u_wr.start_req.fence),
    .write_client(u_wr.grant_index),
    .write_offset(u_wr.start_offset),
    .write_len(u_wr.start_req.len),
    .write_lines(u_wr.track_count_o),
    .write_consume(u_wr.consume),
    .write_in_left(u_wr.in_left_q),
    .write_in_last(u_wr.in_beat.last),
    .fence_valid(mtt_dma_fence_valid_i),
    .fence_ready(mtt_dma_fence_ready_o),
    .fence_done(dma_mtt_fence_done_o),
    .read_pick(u_rd_front.pick),
    .write_grant(u_wr.grant),
    .write_client_onehot(u_wr.client_q),
    .write_active(u_wr.active_q),
    .rd_untagged(rd_untagged),
    .park_waiting(u_wr.park_release_q != u_wr.park_push_q),
    .park_mark(u_wr.release_mark),
    .plain_tail(u_wr_track.plain_tail_q),
    .data_head(u_wr_track.data_head_q),
    .park_go(u_wr.fenced_alloc_o),
    .park_drop(u_wr.fenced_drop_o),
    .park_go_msi(u_wr.fenced_alloc_o && u_wr.head_msi)
);
