// Checker for the context cache
module cps_ctx_chk
  import cps_pkg::*;
  import cps_ctx_pkg::*;
#(
    parameter  int unsigned                     CTX_ENTRIES = 256,
    parameter  logic        [CtxPorts-1:0][2:0] PORT_DEPTH  = '1,
    localparam int unsigned                     LineW       = $clog2(CTX_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Client ports
    input logic     [CtxPorts-1:0] req_valid,
    input logic     [CtxPorts-1:0] req_ready,
    input ctx_req_t [CtxPorts-1:0] req,
    input logic     [CtxPorts-1:0] rsp_valid,

    // Locks and references
    input logic [LockClients-1:0]            acq_valid,
    input logic [LockClients-1:0]            acq_grant,
    input logic [LockClients-1:0][LineW-1:0] acq_line,
    input logic [LockClients-1:0]            rel_valid,
    input logic [LockClients-1:0][LineW-1:0] rel_line,
    input logic [CTX_ENTRIES-1:0]            line_locked,
    input logic [   CtxPorts-1:0]            ref_valid,
    input logic [   CtxPorts-1:0][LineW-1:0] ref_line,
    input logic [   CtxPorts-1:0]            dirty_set,
    input logic [   CtxPorts-1:0][LineW-1:0] dirty_line,

    // Ordered reads and posted writes
    input logic [CtxPorts-1:0][  LineW-1:0] head_line,
    input logic [CtxPorts-1:0][CtxRams-1:0] read_needs,
    input logic [CtxPorts-1:0][CtxRams-1:0] read_gnt,
    input logic [CtxPorts-1:0]              read_write,
    input logic [CtxPorts-1:0][CtxRams-1:0] post_needs,
    input logic [CtxPorts-1:0][CtxRams-1:0] post_gnt,
    input logic [CtxPorts-1:0]              post_late,
    /* verilator lint_off UNUSEDSIGNAL */  // only the ports with a release register are compared
    input logic [CtxPorts-1:0][  LineW-1:0] post_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ CtxRams-1:0]              fill_needs,

    // Line state
    input logic [CTX_ENTRIES-1:0] line_valid,
    input logic [CTX_ENTRIES-1:0] line_filling,
    input logic [CTX_ENTRIES-1:0] line_pinned,

    // Indexes that the lookup pick and the bank arbiter use
    input logic [   CtxPorts-1:0] pick,
    input logic [CtxPortIdxW-1:0] pick_idx,
    input logic [   CtxPorts-1:0] bank_port_first,
    input logic                   alloc_valid,
    input logic [      LineW-1:0] alloc_line,
    input logic                   flush_drop,
    input logic                   fill_done,
    input logic [      LineW-1:0] fill_done_line,

    // DMA
    input logic         rd_valid,
    input logic         rd_ready,
    input dma_rd_req_t  rd_req,
    input logic         wr_req_valid,
    input logic         wr_req_ready,
    input dma_wr_req_t  wr_req,
    input logic         wr_beat_valid,
    input logic         wr_beat_ready,
    input dma_wr_beat_t wr_beat
);

  localparam int unsigned QpSets = CTX_ENTRIES / 4;
  localparam int unsigned QpSetW = $clog2(QpSets);

  default clocking cb @(posedge clk);
  endclocking

  // Reset reaches the checks through a wire, so the reset net itself is not
  // reported as sampled on the clock
  logic checks_off;
  assign checks_off = !rst_n;
  default disable iff (checks_off);

  // Nothing is taken while in reset
  for (genvar port = 0; port < CtxPorts; port++) begin : g_reset
    ready_low_in_reset :
    assert property (@(posedge clk) disable iff (1'b0) checks_off |-> !req_ready[port] &&
                     !rsp_valid[port]);
  end

  // ---------------------------------------------------------------------------
  // Requests in flight per port, one answer each
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < CtxPorts; port++) begin : g_port
    logic       taken;
    logic [3:0] outstanding_q;

    assign taken = req_valid[port] && req_ready[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q <= '0;
      end else if (taken && !rsp_valid[port]) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (rsp_valid[port] && !taken) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end

    request_held :
    assert property (req_valid[port] && !req_ready[port] |=> req_valid[port]);

    request_stable :
    assert property (req_valid[port] && !req_ready[port] |=> $stable(req[port]));

    // The port's entries, then its two answer registers
    within_depth :
    assert property (taken |-> outstanding_q < 4'(PORT_DEPTH[port]) + 4'd2 || rsp_valid[port]);

    response_has_request :
    assert property (rsp_valid[port] |-> outstanding_q != '0);

    // Create and flush need the port to themselves
    if (PORT_DEPTH[port] > 3'd1) begin : g_deep
      no_create_or_flush :
      assert property (req_valid[port] |-> !(req[port].op inside {CtxOpCreate, CtxOpFlush}));
    end

    // The bank's claim rule needs every claim within one part, and a whole part unless the
    // claim is partial (a write, or the peek port)
    claim_in_one_part :
    assert property ((read_needs[port] & QpRams) == '0 || (read_needs[port] & CqRams) == '0);

    if (port != PeekPort) begin : g_whole
      read_takes_whole_part :
      assert property (read_needs[port] == '0 || read_write[port] ||
                       read_needs[port] == QpRams || read_needs[port] == CqRams);
    end

    // A read never passes a posted write of its line that waits in a release register
    for (genvar other = 0; other < CtxPorts; other++) begin : g_other
      if (PORT_DEPTH[other] > 3'd1) begin : g_release
        read_after_posted_write :
        assert property (read_gnt[port] != '0 && !read_write[port] |->
                         post_needs[other] == '0 || post_line[other] != head_line[port]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Locks
  // ---------------------------------------------------------------------------
  for (genvar client = 0; client < LockClients; client++) begin : g_lock
    release_of_locked_line :
    assert property (rel_valid[client] |-> line_locked[rel_line[client]]);

    no_grant_of_allocated_line :
    assert property (acq_grant[client] && alloc_valid |-> acq_line[client] != alloc_line);

    // A port takes back a waiting request only when a line of its requests is
    // allocated or flushed, and looks it up again
    request_withdrawn_with_line :
    assert property (acq_valid[client] && !acq_grant[client] && !alloc_valid && !flush_drop |=>
                     acq_valid[client]);
  end

  // A posted write that lost a cycle waits only for fill beats and older posted writes
  for (genvar port = 0; port < CtxPorts; port++) begin : g_post
    logic [CtxRams-1:0] others_late;

    always_comb begin
      others_late = '0;
      for (int unsigned other = 0; other < CtxPorts; other++) begin
        if (other != port && post_late[other]) begin
          others_late |= post_needs[other];
        end
      end
    end

    late_post_wins :
    assert property (post_late[port] |->
                     (post_needs[port] & ~post_gnt[port] & ~fill_needs & ~others_late) == '0);
  end

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------
  for (genvar line = 0; line < CTX_ENTRIES; line++) begin : g_line
    valid_or_filling :
    assert property (!(line_valid[line] && line_filling[line]));
  end

  // The dirty mark trails the bank write by a cycle, so the line must still be locked
  for (genvar port = 0; port < CtxPorts; port++) begin : g_dirty
    dirty_mark_locked :
    assert property (dirty_set[port] |-> line_locked[dirty_line[port]]);
  end

  for (genvar set = 0; set < QpSets; set++) begin : g_set
    logic [2:0] pinned_ways;

    for (genvar way = 0; way < 3; way++) begin : g_way
      assign pinned_ways[way] = line_pinned[{2'(way), QpSetW'(set)}];
    end

    at_most_two_pinned :
    assert property (pinned_ways != 3'b111);
  end

  logic [LineW-1:0] victim;
  logic             victim_referenced;
  logic             victim_locked;

  assign victim = alloc_line;

  always_comb begin
    victim_referenced = 1'b0;
    for (int unsigned port = 0; port < CtxPorts; port++) begin
      if (ref_valid[port] && ref_line[port] == victim) begin
        victim_referenced = 1'b1;
      end
    end
    victim_locked = line_locked[victim];
  end

  victim_not_pinned :
  assert property (alloc_valid |-> !line_pinned[victim]);

  // The pick mux never reaches its zero padding, and the bank round robin marks one port
  pick_is_a_port :
  assert property (pick != '0 |-> int'(pick_idx) < CtxPorts && pick[pick_idx]);

  bank_first_is_one_port :
  assert property ($onehot(bank_port_first));

  victim_not_locked :
  assert property (alloc_valid |-> !victim_locked && !victim_referenced);

  victim_not_filling :
  assert property (alloc_valid |-> !line_filling[victim]);

  fill_ends_filling :
  assert property (fill_done |-> line_filling[fill_done_line]);

  // ---------------------------------------------------------------------------
  // DMA handshakes
  // ---------------------------------------------------------------------------
  read_stable :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_req));

  write_stable :
  assert property (wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(wr_req));

  beat_stable :
  assert property (wr_beat_valid && !wr_beat_ready |=> wr_beat_valid && $stable(wr_beat));

  // Coverage of the main events
  cover_fill :
  cover property (fill_done);
  cover_allocate :
  cover property (alloc_valid);
  cover_write_back :
  cover property (wr_req_valid && wr_req_ready);
  cover_two_locks_held :
  cover property ($countones(line_locked) > 1);
  cover_late_post :
  cover property (|post_late);
  cover_line_pinned :
  cover property (line_pinned != '0);
  cover_ports_contend :
  cover property ($countones(req_valid) > 1);

endmodule

bind cps_ctx cps_ctx_chk #(
    .CTX_ENTRIES(CTX_ENTRIES),
    .PORT_DEPTH (PORT_DEPTH)
) u_ctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(port_req_valid),
    .req_ready(port_req_ready),
    .req(port_req),
    .rsp_valid({
      ctx_rxp_rsp_valid_o,
      ctx_rqc_lane1_rsp_valid_o,
      ctx_rsp_srq_rsp_valid_o,
      ctx_cqe_rsp_valid_o,
      ctx_rqc_rsp_valid_o,
      ctx_rsp_rsp_valid_o,
      ctx_sch_rsp_valid_o,
      ctx_dbc_rsp_valid_o
    }),
    .acq_valid(acq_valid[LockClients-1:0]),
    .acq_grant(acq_grant[LockClients-1:0]),
    .acq_line(acq_line[LockClients-1:0]),
    .rel_valid(rel_valid[LockClients-1:0]),
    .rel_line(rel_line[LockClients-1:0]),
    .line_locked(line_locked),
    .ref_valid(ref_valid),
    .ref_line(ref_line),
    .dirty_set(dirty_set),
    .dirty_line(dirty_line),
    .head_line(head_line),
    .read_needs(port_ram_needs),
    .read_gnt(port_ram_gnt),
    .read_write(port_ram_write),
    .post_needs(post_needs),
    .post_gnt(post_gnt),
    .post_late(post_late),
    .post_line(post_line),
    .fill_needs(fill_needs),
    .line_valid(line_valid),
    .line_filling(line_filling),
    .line_pinned(u_tags.pinned_q),
    .pick(u_tags.pick),
    .pick_idx(u_tags.pick_idx),
    .bank_port_first(u_bank.port_first_q),
    .alloc_valid(alloc_valid),
    .alloc_line(alloc.line[LineW-1:0]),
    .flush_drop(drop[PortDbc]),
    .fill_done(fill_done),
    .fill_done_line(fill_done_line),
    .rd_valid(ctx_dma_rd_req_valid_o),
    .rd_ready(ctx_dma_rd_req_ready_i),
    .rd_req(ctx_dma_rd_req_o),
    .wr_req_valid(ctx_dma_wr_req_valid_o),
    .wr_req_ready(ctx_dma_wr_req_ready_i),
    .wr_req(ctx_dma_wr_req_o),
    .wr_beat_valid(ctx_dma_wr_beat_valid_o),
    .wr_beat_ready(ctx_dma_wr_beat_ready_i),
    .wr_beat(ctx_dma_wr_beat_o)
);
