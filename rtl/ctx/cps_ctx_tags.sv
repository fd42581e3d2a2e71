// Tags, line state and the two-stage lookup of the context cache.
// Stage one picks a waiting port round robin and hashes its number to a set.
// Stage two compares the set's tags in parallel, and on a miss allocates a
// victim way and a fill entry, or tells the port to try again. QP numbers fold
// onto the QP sets by xor of QpSetW-bit slices; CQ and SRQ numbers fold the
// same way onto the CQ sets, with the top set bit flipped for SRQs so that CQ n
// and SRQ n never share a set.
module cps_ctx_tags
  import cps_pkg::*;
  import cps_ctx_pkg::*;
#(
    parameter  int unsigned Entries = 256,
    parameter  int unsigned MaxQps  = 65536,
    localparam int unsigned LineW   = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,

    input logic [QpnW:0] qp_limit_i,

    // Ports waiting for a lookup
    input  logic      [CtxPorts-1:0]           lkp_valid_i,
    input  ctx_op_e   [CtxPorts-1:0]           lkp_op_i,
    input  ctx_kind_e [CtxPorts-1:0]           lkp_kind_i,
    input  logic      [CtxPorts-1:0][QpnW-1:0] lkp_num_i,
    output logic      [CtxPorts-1:0]           lkp_take_o,

    // Lookup result, for one port at a time
    output logic            [CtxPorts-1:0] res_valid_o,
    output ctx_lookup_res_t                res_o,

    // Lines that must stay put
    input logic [CtxPorts-1:0]            ref_valid_i,
    input logic [CtxPorts-1:0][LineW-1:0] ref_line_i,
    input logic [ Entries-1:0]            line_locked_i,

    // Fill entries
    input  logic       [MshrCount-1:0] mshr_free_i,
    output logic                       alloc_valid_o,
    output ctx_alloc_t                 alloc_o,

    // Line state changes
    input logic [CtxPorts-1:0]            dirty_set_i,
    input logic [CtxPorts-1:0][LineW-1:0] dirty_line_i,
    input logic                           drop_i,
    input logic [   LineW-1:0]            drop_line_i,
    input logic                           fill_done_i,
    input logic [   LineW-1:0]            fill_done_line_i,
    input logic                           fill_done_dirty_i,

    output logic [Entries-1:0] line_valid_o,
    output logic [Entries-1:0] line_filling_o,
    output logic [Entries-1:0] line_dirty_o
);

  localparam int unsigned QpSets = Entries / 4;
  localparam int unsigned QpSetW = $clog2(QpSets);
  localparam int unsigned CqSets = Entries / 16;
  localparam int unsigned CqSetW = $clog2(CqSets);
  localparam int unsigned Ways = 4;
  localparam int unsigned QpWays = 3;
  localparam int unsigned MaxPinned = 2;

  function automatic logic [QpSetW-1:0] qp_fold(logic [QpnW-1:0] num);
    logic [QpSetW-1:0] set;
    set = '0;
    for (int unsigned base = 0; base < QpnW; base += QpSetW) begin
      for (int unsigned bit_index = 0; bit_index < QpSetW; bit_index++) begin
        if (base + bit_index < QpnW) begin
          set[bit_index] ^= num[base+bit_index];
        end
      end
    end
    return set;
  endfunction

  function automatic logic [CqSetW-1:0] cq_fold(logic [QpnW-1:0] num, logic srq);
    logic [CqSetW-1:0] set;
    set = '0;
    for (int unsigned base = 0; base < QpnW; base += CqSetW) begin
      for (int unsigned bit_index = 0; bit_index < CqSetW; bit_index++) begin
        if (base + bit_index < QpnW) begin
          set[bit_index] ^= num[base+bit_index];
        end
      end
    end
    set[CqSetW-1] ^= srq;
    return set;
  endfunction

  // Line state
  logic      [    Entries-1:0]           valid_q;
  logic      [    Entries-1:0]           filling_q;
  logic      [    Entries-1:0]           dirty_q;
  logic      [    Entries-1:0]           pinned_q;
  logic      [    Entries-1:0][QpnW-1:0] tag_num_q;
  logic      [    Entries-1:0]           tag_srq_q;
  logic      [     QpSets-1:0][     1:0] qp_victim_ptr_q;
  logic      [     CqSets-1:0][     1:0] cq_victim_ptr_q;

  // ---------------------------------------------------------------------------
  // Stage one: port pick and set hash
  // ---------------------------------------------------------------------------
  logic      [   CtxPorts-1:0]           pick;
  logic      [CtxPortIdxW-1:0]           pick_idx;
  ctx_kind_e                             pick_kind;
  ctx_op_e                               pick_op;
  logic      [       QpnW-1:0]           pick_num;
  logic                                  pick_bad;
  logic                                  pick_over;

  cps_rr_arb #(
      .N(CtxPorts)
  ) u_pick_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (lkp_valid_i),
      .gnt_o    (pick),
      .gnt_idx_o(pick_idx),
      .advance_i(1'b1)
  );

  // The arbiter grants real ports only (cps_ctx_chk). The guards keep the muxes defined for the
  // index value past the last port.
  assign lkp_take_o = pick;
  assign pick_op = (int'(pick_idx) < CtxPorts) ? lkp_op_i[pick_idx] : CtxOpPeek;
  assign pick_num = (int'(pick_idx) < CtxPorts) ? lkp_num_i[pick_idx] : '0;
  assign pick_kind = (pick_op == CtxOpPin || pick_op == CtxOpUnpin) ? CtxKindQp :
      (int'(pick_idx) < CtxPorts) ? lkp_kind_i[pick_idx] : CtxKindQp;
  assign pick_bad = ({1'b0, pick_num} >= (QpnW + 1)'(MaxQps));
  assign pick_over = (pick_kind == CtxKindQp && {1'b0, pick_num} >= qp_limit_i);

  logic                        s1_valid_q;
  logic      [CtxPortIdxW-1:0] s1_port_q;
  ctx_op_e                     s1_op_q;
  ctx_kind_e                   s1_kind_q;
  logic      [       QpnW-1:0] s1_num_q;
  logic                        s1_bad_q;
  logic                        s1_over_q;
  logic      [     QpSetW-1:0] s1_qp_set_q;
  logic      [     CqSetW-1:0] s1_cq_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= |lkp_valid_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_port_q   <= '0;
      s1_op_q     <= CtxOpLock;
      s1_kind_q   <= CtxKindQp;
      s1_num_q    <= '0;
      s1_bad_q    <= 1'b0;
      s1_over_q   <= 1'b0;
      s1_qp_set_q <= '0;
      s1_cq_set_q <= '0;
    end else if (|lkp_valid_i) begin
      s1_port_q   <= pick_idx;
      s1_op_q     <= pick_op;
      s1_kind_q   <= pick_kind;
      s1_num_q    <= pick_num;
      s1_bad_q    <= pick_bad;
      s1_over_q   <= pick_over;
      s1_qp_set_q <= qp_fold(pick_num);
      s1_cq_set_q <= cq_fold(pick_num, pick_kind == CtxKindSrq);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage two: tag compare and decision
  // ---------------------------------------------------------------------------
  logic                           s1_cq;
  logic                           s1_srq;
  logic [    Ways-1:0][LineW-1:0] way_line;
  logic [    Ways-1:0]            way_exists;
  logic [    Ways-1:0]            way_hit;
  logic [    Ways-1:0]            way_protected;
  logic [    Ways-1:0]            way_evictable;
  logic [    Ways-1:0]            way_pinned;
  logic [    Ways-1:0]            victim_class;
  logic [         1:0]            victim_ptr;
  logic [         1:0]            victim_way;
  logic                           victim_found;
  logic [         1:0]            hit_way;
  logic                           hit;
  logic [   LineW-1:0]            hit_line;
  logic [   LineW-1:0]            victim_line;
  logic [         1:0]            pinned_count;
  logic                           mshr_found;
  logic [MshrIdxW-1:0]            mshr_idx;
  logic                           can_alloc;

  assign s1_cq  = (s1_kind_q != CtxKindQp);
  assign s1_srq = (s1_kind_q == CtxKindSrq);

  // The set's ways
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      if (s1_cq) begin
        way_line[way]   = {2'b11, 2'(way), s1_cq_set_q};
        way_exists[way] = 1'b1;
      end else begin
        way_line[way]   = {2'(way), s1_qp_set_q};
        way_exists[way] = (way < QpWays);
      end
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      way_hit[way] = way_exists[way] && (valid_q[way_line[way]] || filling_q[way_line[way]]) &&
          tag_num_q[way_line[way]] == s1_num_q && tag_srq_q[way_line[way]] == s1_srq;
      way_pinned[way] = way_exists[way] && !s1_cq && pinned_q[way_line[way]];
      way_protected[way] = filling_q[way_line[way]] || way_pinned[way] ||
          line_locked_i[way_line[way]];
      for (int unsigned port = 0; port < CtxPorts; port++) begin
        if (ref_valid_i[port] && ref_line_i[port] == way_line[way]) begin
          way_protected[way] = 1'b1;
        end
      end
      way_evictable[way] = way_exists[way] && !way_protected[way];
    end
  end

  always_comb begin
    hit     = 1'b0;
    hit_way = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (way_hit[way]) begin
        hit     = 1'b1;
        hit_way = 2'(way);
      end
    end
  end

  assign hit_line = way_line[hit_way];
  assign pinned_count = 2'(way_pinned[0]) + 2'(way_pinned[1]) + 2'(way_pinned[2]);

  // Victim: invalid first, then clean, then dirty, round robin from the set's pointer
  always_comb begin
    logic [Ways-1:0] invalid_ways;
    logic [Ways-1:0] clean_ways;
    invalid_ways = '0;
    clean_ways   = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      invalid_ways[way] = way_evictable[way] && !valid_q[way_line[way]];
      clean_ways[way]   = way_evictable[way] && valid_q[way_line[way]] && !dirty_q[way_line[way]];
    end
    if (invalid_ways != '0) begin
      victim_class = invalid_ways;
    end else if (clean_ways != '0) begin
      victim_class = clean_ways;
    end else begin
      victim_class = way_evictable;
    end
  end

  assign victim_ptr = s1_cq ? cq_victim_ptr_q[s1_cq_set_q] : qp_victim_ptr_q[s1_qp_set_q];

  always_comb begin
    logic [1:0] way;
    victim_found = 1'b0;
    victim_way   = '0;
    for (int unsigned step = 0; step < Ways; step++) begin
      way = victim_ptr + 2'(step);
      if (!victim_found && victim_class[way]) begin
        victim_found = 1'b1;
        victim_way   = way;
      end
    end
  end

  assign victim_line = way_line[victim_way];

  always_comb begin
    mshr_found = 1'b0;
    mshr_idx   = '0;
    for (int i = MshrCount - 1; i >= 0; i--) begin
      if (mshr_free_i[i]) begin
        mshr_found = 1'b1;
        mshr_idx   = MshrIdxW'(i);
      end
    end
  end

  assign can_alloc = victim_found && mshr_found;

  // QP_LIMIT does not refuse the scheduler's lock or unpin of a line it has
  // pinned, so that the exit of a QP it holds can write back and let go after
  // the limit has been lowered
  logic held_by_sch;
  logic refused;

  assign held_by_sch = (s1_port_q == CtxPortIdxW'(PortSch)) && (s1_op_q != CtxOpPin) && hit &&
      way_pinned[hit_way];
  assign refused = s1_bad_q || (s1_over_q && !held_by_sch);

  // Decision
  logic alloc;
  logic alloc_pin;
  logic pin_set;
  logic pin_clear;

  always_comb begin
    res_o.act        = ActRetry;
    res_o.status     = CtxRspOk;
    res_o.line       = '0;
    res_o.line_valid = hit && valid_q[hit_line];
    alloc            = 1'b0;
    alloc_pin        = 1'b0;
    pin_set          = 1'b0;
    pin_clear        = 1'b0;

    if (refused) begin
      res_o.act    = ActRespond;
      res_o.status = CtxRspBadNum;
    end else begin
      case (s1_op_q)
        CtxOpLock, CtxOpCreate, CtxOpFlush: begin
          if (hit) begin
            res_o.act  = ActAcquire;
            res_o.line = CtxLineIdW'(hit_line);
          end else if (s1_op_q == CtxOpFlush) begin
            res_o.act = ActDrain;
          end else if (can_alloc) begin
            alloc      = 1'b1;
            res_o.act  = (s1_op_q == CtxOpCreate) ? ActInstall : ActAcquire;
            res_o.line = CtxLineIdW'(victim_line);
          end
        end

        CtxOpPin: begin
          if (hit) begin
            if (way_pinned[hit_way] || pinned_count < 2'(MaxPinned)) begin
              pin_set    = 1'b1;
              res_o.act  = ActWait;
              res_o.line = CtxLineIdW'(hit_line);
            end else begin
              res_o.act    = ActRespond;
              res_o.status = CtxRspNoPin;
            end
          end else if (pinned_count >= 2'(MaxPinned)) begin
            res_o.act    = ActRespond;
            res_o.status = CtxRspNoPin;
          end else if (can_alloc) begin
            alloc      = 1'b1;
            alloc_pin  = 1'b1;
            res_o.act  = ActWait;
            res_o.line = CtxLineIdW'(victim_line);
          end
        end

        CtxOpUnpin: begin
          pin_clear  = hit;
          res_o.act  = ActRespond;
          res_o.line = hit ? CtxLineIdW'(hit_line) : '0;
        end

        default: begin
          // Peek
          if (hit) begin
            res_o.act  = ActWait;
            res_o.line = CtxLineIdW'(hit_line);
          end else if (can_alloc) begin
            alloc      = 1'b1;
            res_o.act  = ActWait;
            res_o.line = CtxLineIdW'(victim_line);
          end
        end
      endcase
    end
  end

  always_comb begin
    res_valid_o = '0;
    res_valid_o[s1_port_q] = s1_valid_q;
  end

  assign alloc_valid_o = s1_valid_q && alloc;
  assign alloc_o.mshr = mshr_idx;
  assign alloc_o.line = CtxLineIdW'(victim_line);
  assign alloc_o.kind = s1_kind_q;
  assign alloc_o.num = s1_num_q;
  assign alloc_o.victim_dirty = valid_q[victim_line] && dirty_q[victim_line];
  assign alloc_o.victim_kind = !s1_cq ? CtxKindQp : tag_srq_q[victim_line] ? CtxKindSrq : CtxKindCq;
  assign alloc_o.victim_num = tag_num_q[victim_line];
  assign alloc_o.install = (s1_op_q == CtxOpCreate);

  // ---------------------------------------------------------------------------
  // Line state updates
  // ---------------------------------------------------------------------------
  logic pin_update;

  assign pin_update = s1_valid_q && (pin_set || pin_clear);

  for (genvar line = 0; line < Entries; line++) begin : g_line
    logic alloc_here;
    logic fill_here;
    logic drop_here;
    logic dirty_here;
    logic pin_here;

    assign alloc_here = alloc_valid_o && victim_line == LineW'(line);
    assign fill_here  = fill_done_i && fill_done_line_i == LineW'(line);
    assign drop_here  = drop_i && drop_line_i == LineW'(line);
    assign pin_here   = pin_update && hit_line == LineW'(line);

    always_comb begin
      dirty_here = 1'b0;
      for (int unsigned port = 0; port < CtxPorts; port++) begin
        if (dirty_set_i[port] && dirty_line_i[port] == LineW'(line)) begin
          dirty_here = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[line]   <= 1'b0;
        filling_q[line] <= 1'b0;
      end else if (alloc_here) begin
        valid_q[line]   <= 1'b0;
        filling_q[line] <= 1'b1;
      end else if (fill_here) begin
        valid_q[line]   <= 1'b1;
        filling_q[line] <= 1'b0;
      end else if (drop_here) begin
        valid_q[line] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dirty_q[line] <= 1'b0;
      end else if (alloc_here || drop_here) begin
        dirty_q[line] <= 1'b0;
      end else if (dirty_here || (fill_here && fill_done_dirty_i)) begin
        dirty_q[line] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pinned_q[line] <= 1'b0;
      end else if (alloc_here) begin
        pinned_q[line] <= alloc_pin;
      end else if (drop_here) begin
        pinned_q[line] <= 1'b0;
      end else if (pin_here) begin
        pinned_q[line] <= pin_set;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_num_q[line] <= '0;
        tag_srq_q[line] <= 1'b0;
      end else if (alloc_here) begin
        tag_num_q[line] <= s1_num_q;
        tag_srq_q[line] <= s1_srq;
      end
    end
  end

  // Victim pointers move past the way just taken
  for (genvar set = 0; set < QpSets; set++) begin : g_qp_ptr
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qp_victim_ptr_q[set] <= '0;
      end else if (alloc_valid_o && !s1_cq && s1_qp_set_q == QpSetW'(set)) begin
        qp_victim_ptr_q[set] <= (victim_way == 2'(QpWays - 1)) ? 2'd0 : victim_way + 2'd1;
      end
    end
  end

  for (genvar set = 0; set < CqSets; set++) begin : g_cq_ptr
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cq_victim_ptr_q[set] <= '0;
      end else if (alloc_valid_o && s1_cq && s1_cq_set_q == CqSetW'(set)) begin
        cq_victim_ptr_q[set] <= victim_way + 2'd1;
      end
    end
  end

  assign line_valid_o   = valid_q;
  assign line_filling_o = filling_q;
  assign line_dirty_o   = dirty_q;

endmodule
