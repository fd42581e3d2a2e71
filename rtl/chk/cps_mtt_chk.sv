// Checker for the translation unit's ports, key cache and invalidation
module cps_mtt_chk
  import cps_pkg::*;
  import cps_mtt_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup ports
    input logic     [Ports-1:0]              req_valid,
    input logic     [Ports-1:0]              req_ready,
    input logic     [Ports-1:0][PktLenW-1:0] req_len,
    input logic     [Ports-1:0]              rsp_valid,
    input logic     [Ports-1:0]              rsp_ready,
    input mtt_rsp_t [Ports-1:0]              rsp,
    input logic     [Ports-1:0]              cancel,

    // Key cache
    input logic                       lookup_use,
    input logic                       lookup_slot_locked,
    input logic [KeyCacheEntries-1:0] lookup_hits,
    input logic [KeyCacheEntries-1:0] inv_hits,

    // Fills
    input logic               key_fill_push,
    input logic               key_fill_push_ready,
    input logic [KeyIdxW-1:0] key_fill_idx,
    input logic               pt_fill_push,
    input logic               pt_fill_push_ready,
    input logic               fill_data_push,
    input logic               fill_data_push_ready,

    // Invalidation
    input logic                       inv_idle,
    input logic [KeyCacheEntries-1:0] locked,
    input logic                       inv_write_outstanding,
    input logic [        KeyIdxW-1:0] inv_idx,
    input logic                       inv_rsp_valid,
    input logic                       inv_rsp_ok,
    input logic                       wr_done,
    input logic                       fence_valid,
    input logic                       fence_ready,
    input logic                       fence_done,

    // Translations kept by the responder, the atomic unit and requester
    // completion, in that order
    input logic [2:0][3:0] held,
    input logic [2:0][3:0] owed,
    input logic [2:0][3:0] held_next,
    input logic [2:0][3:0] held_limit,
    input logic [2:0][1:0] given_back,
    input logic [2:0][3:0] give_room,

    // Lookups started while an invalidation looks for its slot
    input logic               hold,
    input logic               lookup_start,
    input logic [KeyIdxW-1:0] lookup_start_idx,

    // Translation cache sets against the line and key of their tags
    input logic xlate_rd_set_ok,
    input logic xlate_alloc_set_ok
);

  default clocking @(posedge clk);
  endclocking

  // The properties sample the reset that the design's flops use asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Sampled at every edge while reset is asserted
  /* verilator lint_off SYNCASYNCNET */
  quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> req_ready == '0 && rsp_valid == '0 && !inv_rsp_valid && !fence_valid);
  /* verilator lint_on SYNCASYNCNET */

  for (genvar port = 0; port < Ports; port++) begin : g_port
    localparam int unsigned Depth = port_lookups(port);
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

    // Lengths of the lookups in the unit, oldest first, none for a key check
    logic [Depth-1:0][PktLenW-1:0] held_len_q;
    logic [ PtrW-1:0]              head_q;
    logic [ PtrW-1:0]              tail_q;
    logic [   PtrW:0]              count_q;
    logic                          push;
    logic                          pop;

    assign push = req_valid[port] && req_ready[port];
    assign pop  = (rsp_valid[port] && rsp_ready[port]) || (cancel[port] && count_q != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q  <= '0;
        tail_q  <= '0;
        count_q <= '0;
      end else begin
        head_q  <= (head_q + PtrW'(pop)) & PtrW'(Depth - 1);
        tail_q  <= (tail_q + PtrW'(push)) & PtrW'(Depth - 1);
        count_q <= count_q + (PtrW + 1)'(push) - (PtrW + 1)'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        held_len_q[tail_q] <= req_len[port];
      end
    end

    // Answers leave in request order, from the lookups the port holds
    lookups_bounded :
    assert property (32'(count_q) <= Depth);

    no_answer_without_lookup :
    assert property (rsp_valid[port] |-> count_q != '0);

    rsp_held :
    assert property (rsp_valid[port] && !rsp_ready[port] |=> rsp_valid[port] && $stable(rsp[port]));

    // A port never cancels an answer it is offered
    no_cancel_of_answer :
    assert property (cancel[port] |-> !rsp_valid[port]);

    ok_segments_cover_length :
    assert property (rsp_valid[port] && rsp[port].status == KeyOk |->
                     rsp[port].seg0_len + rsp[port].seg1_len == held_len_q[head_q]);

    // A second segment starts a page and the first one ends there
    second_segment_on_page :
    assert property (rsp_valid[port] && rsp[port].status == KeyOk && rsp[port].seg1_len != '0 |->
                     rsp[port].seg1_addr[SmallPageShift-1:0] == '0 &&
                     PktLenW'(rsp[port].seg0_addr[SmallPageShift-1:0]) + rsp[port].seg0_len ==
                     PktLenW'(1 << SmallPageShift));

    error_has_no_segments :
    assert property (rsp_valid[port] && rsp[port].status != KeyOk |->
                     rsp[port].seg0_len == '0 && rsp[port].seg1_len == '0);
  end

  // A slot under invalidation serves no lookup
  no_use_of_locked_slot :
  assert property (lookup_use |-> !lookup_slot_locked);

  // Only a running invalidation holds a lock, and only one
  lock_only_while_invalidating :
  assert property (inv_idle |-> locked == '0);

  single_lock :
  assert property ($onehot0(locked));

  // At most one slot per key index
  single_slot_per_key :
  assert property ($onehot0(lookup_hits) && $onehot0(inv_hits));

  // Queues never overflow
  key_fill_room :
  assert property (key_fill_push |-> key_fill_push_ready);

  pt_fill_room :
  assert property (pt_fill_push |-> pt_fill_push_ready);

  fill_data_room :
  assert property (fill_data_push |-> fill_data_push_ready);

  // A key read waits for an outstanding write to the same entry
  no_key_read_under_write :
  assert property (key_fill_push && inv_write_outstanding |-> key_fill_idx != inv_idx);

  // An invalidation is answered only after its write's B
  logic done_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= 1'b0;
    end else if (inv_rsp_valid) begin
      done_seen_q <= 1'b0;
    end else if (wr_done) begin
      done_seen_q <= 1'b1;
    end
  end

  inv_ok_after_b :
  assert property (inv_rsp_valid && inv_rsp_ok |-> done_seen_q);

  // and only once a fence issued after that B has completed
  logic fence_sent_q;
  logic fence_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_sent_q <= 1'b0;
      fence_done_q <= 1'b0;
    end else if (inv_rsp_valid) begin
      fence_sent_q <= 1'b0;
      fence_done_q <= 1'b0;
    end else begin
      if (fence_valid && fence_ready && done_seen_q) begin
        fence_sent_q <= 1'b1;
      end
      if (fence_done && fence_sent_q) begin
        fence_done_q <= 1'b1;
      end
    end
  end

  inv_ok_after_fence :
  assert property (inv_rsp_valid && inv_rsp_ok |-> fence_done_q);

  fence_held :
  assert property (fence_valid && !fence_ready |=> fence_valid);

  // No holder gives back more translations than it took, or keeps more than
  // its stages hold
  for (genvar holder = 0; holder < 3; holder++) begin : g_holder
    use_covered :
    assert property (4'(given_back[holder]) <= give_room[holder]);

    held_bounded :
    assert property (held_next[holder] <= held_limit[holder]);

    owed_within_held :
    assert property (owed[holder] <= held[holder]);
  end

  // A lookup of the key under invalidation never starts before the key is locked
  no_start_of_held_key :
  assert property (hold && lookup_start |-> lookup_start_idx != inv_idx);

  // Coverage of the main events
  for (genvar port = 0; port < Ports; port++) begin : g_cover
    cover_two_segments :
    cover property (rsp_valid[port] && rsp_ready[port] && rsp[port].seg1_len != '0);
    cover_key_error :
    cover property (rsp_valid[port] && rsp_ready[port] && rsp[port].status != KeyOk);
  end
  cover_key_fill :
  cover property (key_fill_push);
  cover_page_table_fill :
  cover property (pt_fill_push);
  cover_invalidate_done :
  cover property (inv_rsp_valid && inv_rsp_ok);
  cover_invalidate_refused :
  cover property (inv_rsp_valid && !inv_rsp_ok);
  cover_fence_wait :
  cover property (fence_valid && !fence_ready);

  // The cache keeps no line bits under the set, so every set must follow
  // from the line and key of its tag
  xlate_read_set_follows_tag :
  assert property (xlate_rd_set_ok);

  xlate_alloc_set_follows_tag :
  assert property (xlate_alloc_set_ok);

endmodule

bind cps_mtt cps_mtt_chk u_mtt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_len({
      sch_mtt_retx_req_i.len,
      rqc_mtt_req_i.len,
      rdr_mtt_req_i.len,
      rsp_mtt_req_i.check ? cps_pkg::PktLenW'(0) : rsp_mtt_req_i.len,
      sch_mtt_req_i.len
    }),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp(rsp),
    .cancel(cancel),
    .lookup_use(key_use_valid),
    .lookup_slot_locked(u_keys.locked_q[key_use_slot]),
    .lookup_hits(u_keys.lookup_hits),
    .inv_hits(u_keys.inv_hits),
    .key_fill_push(pipe_key_fill_valid || inv_key_fill_valid),
    .key_fill_push_ready(key_fill_push_ready),
    .key_fill_idx(key_fill_push.idx),
    .pt_fill_push(pt_fill_push_valid),
    .pt_fill_push_ready(pt_fill_push_ready),
    .fill_data_push(dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientKey),
    .fill_data_push_ready(u_fill_data_fifo.push_ready_o),
    .inv_idle(u_inv.state_q == 4'd0),
    .locked(u_keys.locked_q),
    // InvWrite and InvDone: the host entry write is under way
    .inv_write_outstanding(u_inv.state_q == 4'd4 || u_inv.state_q == 4'd5),
    .inv_idx(inv_idx),
    .inv_rsp_valid(mtt_dbc_inv_rsp_valid_o || mtt_rsp_inv_rsp_valid_o),
    .inv_rsp_ok(mtt_dbc_inv_rsp_o.ok),
    .wr_done(dma_mtt_wr_done_i),
    .fence_valid(mtt_dma_fence_valid_o),
    .fence_ready(mtt_dma_fence_ready_i),
    .fence_done(dma_mtt_fence_done_i),
    .held(u_inv.held_q),
    .owed(u_inv.owed_q),
    .held_next(u_inv.held_next),
    .held_limit({4'd2, 4'd9, 4'd6}),
    .given_back({
      2'(rqc_mtt_used_i),
      2'(rdr_mtt_used_i) + 2'(rdr_mtt_drop_i),
      2'(rsp_mtt_used_i) + rsp_mtt_drop_i
    }),
    .give_room({
      u_inv.held_q[2] + 4'(u_inv.keep[2]),
      u_inv.held_q[1] + 4'(u_inv.keep[1]),
      u_inv.held_q[0] + 4'(u_inv.keep[0])
    }),
    .hold(inv_hold),
    .lookup_start(u_pipe.take_port),
    .lookup_start_idx     (u_pipe.port_pick_req[u_pipe.port_pick].key[cps_pkg::KeyW-1:cps_pkg::KeyW-cps_pkg::KeyIdxW]),
    .xlate_rd_set_ok(!xlate_rd_en ||
        xlate_rd_set == (SetW'(xlate_rd_tag.line) ^ SetW'(xlate_rd_tag.key_idx))),
    .xlate_alloc_set_ok(!xlate_alloc_valid ||
        xlate_alloc_set == (SetW'(xlate_alloc_tag.line) ^ SetW'(xlate_alloc_tag.key_idx)))
);
