// One client port of the context cache.
// The port keeps up to Depth requests in a ring and answers them in request order through two
// answer registers. Ordered requests (lock, peek, pin, create, flush) look up one at a time, oldest
// first, a lock is granted only once every older request of the port has its line, and only the
// oldest request reads the banks. Posted requests (write, write-unlock, unlock) go through a post
// stage that writes the banks and a release stage that marks the line dirty and frees the lock.
module cps_ctx_port
  import cps_pkg::*;
  import cps_ctx_pkg::*;
#(
    parameter int unsigned LineW   = 8,
    parameter int unsigned Depth   = 1,
    // Reads may take their RAMs over several cycles (the parser's peek port)
    parameter bit          Partial = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Client request and response
    input  logic                           req_valid_i,
    output logic                           req_ready_o,
    input  ctx_op_e                        req_op_i,
    input  ctx_kind_e                      req_kind_i,
    input  logic            [    QpnW-1:0] req_num_i,
    input  logic            [   LineW-1:0] req_line_i,
    input  logic            [CtxBanks-1:0] req_banks_i,
    input  logic            [CtxLineW-1:0] req_wdata_i,
    input  logic                           rsp_room_i,
    output logic                           rsp_valid_o,
    output ctx_rsp_status_e                rsp_status_o,
    output logic            [   LineW-1:0] rsp_line_o,

    // Lookup pipeline
    output logic                       lkp_valid_o,
    output ctx_op_e                    lkp_op_o,
    output ctx_kind_e                  lkp_kind_o,
    output logic            [QpnW-1:0] lkp_num_o,
    input  logic                       lkp_take_i,
    input  logic                       res_valid_i,
    input  ctx_lookup_res_t            res_i,

    // Lines taken by an allocation or a flush
    input logic             alloc_valid_i,
    input logic [LineW-1:0] alloc_line_i,
    input logic             drop_valid_i,
    input logic [LineW-1:0] drop_line_i,

    // Line lock
    output logic             acq_valid_o,
    output logic [LineW-1:0] acq_line_o,
    input  logic             acq_grant_i,
    output logic             rel_valid_o,
    output logic [LineW-1:0] rel_line_o,

    // Protected line and the head's line
    output logic             ref_valid_o,
    output logic [LineW-1:0] ref_line_o,
    input  logic             ref_line_valid_i,
    output logic [LineW-1:0] head_line_o,
    input  logic             head_line_valid_i,
    input  logic             head_line_filling_i,
    input  logic             head_line_dirty_i,

    // Ordered bank access of the head
    output logic [CtxRams-1:0] ram_needs_o,
    output logic               ram_write_o,
    input  logic               read_block_i,
    input  logic [CtxRams-1:0] ram_gnt_i,

    // Posted bank write
    output logic [ CtxRams-1:0] post_needs_o,
    output logic                post_late_o,
    output logic [   LineW-1:0] post_line_o,
    output logic [CtxLineW-1:0] post_wdata_o,
    input  logic [ CtxRams-1:0] post_gnt_i,

    // Line state changes
    output logic             dirty_set_o,
    output logic [LineW-1:0] dirty_line_o,
    output logic             drop_o,

    // Flush write-back
    output logic wb_req_o,
    input  logic wb_gnt_i,
    input  logic flush_done_i,
    input  logic drain_done_i
);

  localparam int unsigned IdxW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  // A deep port answers a peek that finds no valid line at once and keeps posted data in flops
  localparam bit Deep = (Depth > 1);

  typedef enum logic [3:0] {
    EsFree      = 4'd0,
    EsLookup    = 4'd1,
    EsPipe      = 4'd2,
    EsAcquire   = 4'd3,
    EsWait      = 4'd4,
    EsReady     = 4'd5,
    EsWrite     = 4'd6,
    EsDone      = 4'd7,
    EsPost      = 4'd8,
    EsWbAlloc   = 4'd9,
    EsFlushWait = 4'd10,
    EsDrain     = 4'd11
  } entry_state_e;

  typedef struct packed {
    entry_state_e     state;
    ctx_op_e          op;
    ctx_kind_e        kind;
    logic [QpnW-1:0]  num;
    logic [LineW-1:0] line;
    ctx_rsp_status_e  status;
    logic             held;
    logic             installed;
  } entry_t;

  typedef struct packed {
    logic             valid;
    ctx_rsp_status_e  status;
    logic [LineW-1:0] line;
  } answer_t;

  function automatic logic [IdxW-1:0] ring_add(logic [IdxW-1:0] base, logic [IdxW:0] step);
    logic [IdxW:0] sum;
    sum = (IdxW + 1)'(base) + step;
    if (sum >= (IdxW + 1)'(Depth)) begin
      sum = sum - (IdxW + 1)'(Depth);
    end
    return IdxW'(sum);
  endfunction

  // The top two line bits name the part: the CQ and SRQ lines, or the QP lines
  function automatic logic [CtxRams-1:0] line_rams(logic [1:0] part);
    return (&part) ? CqRams : QpRams;
  endfunction

  function automatic logic [CtxRams-1:0] bank_rams(logic [1:0] part, logic [CtxBanks-1:0] banks);
    return (&part) ? {banks[0], 3'b000} : {1'b0, banks};
  endfunction

  function automatic logic is_posted(ctx_op_e op);
    return (op == CtxOpWrite) || (op == CtxOpWriteUnlock) || (op == CtxOpUnlock);
  endfunction

  function automatic logic is_locking(ctx_op_e op);
    return (op == CtxOpLock) || (op == CtxOpCreate) || (op == CtxOpFlush);
  endfunction

  entry_t  [  Depth-1:0] entry_q;
  entry_t  [  Depth-1:0] entry_d;
  logic    [   IdxW-1:0] head_q;
  logic    [   IdxW-1:0] tail_q;
  logic    [ CountW-1:0] count_q;
  logic                  started_q;
  logic                  late_q;
  logic    [   IdxW-1:0] pipe_idx_q;
  logic    [CtxRams-1:0] got_q;
  answer_t               ans1_q;
  answer_t               ans2_q;
  answer_t               ans1_d;
  logic                  ans1_late;
  logic                  ans1_late_q;

  // ---------------------------------------------------------------------------
  // Order scan from the head
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // a peek-only port never reads the lock and write fields
  entry_t                head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  lookup_found;
  logic    [   IdxW-1:0] lookup_idx;
  logic                  lock_found;
  logic    [   IdxW-1:0] lock_idx;
  logic                  lookup_before_lock;

  assign head = entry_q[head_q];

  // Each search takes the lowest marked entry at or above the head, else the lowest marked entry,
  // which is the ring order from the head. The entries are marked straight from their flops, so
  // no search waits on a mux of the ring.
  function automatic logic [Depth-1:0] first_from_head(logic [Depth-1:0] marked,
                                                       logic [Depth-1:0] at_or_above);
    logic [Depth-1:0] pool;
    logic [Depth-1:0] first;
    pool  = ((marked & at_or_above) != '0) ? (marked & at_or_above) : marked;
    first = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (pool[e] && first == '0) begin
        first[e] = 1'b1;
      end
    end
    return first;
  endfunction

  function automatic logic [IdxW-1:0] index_of(logic [Depth-1:0] one_hot);
    logic [IdxW-1:0] index;
    index = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (one_hot[e]) begin
        index |= IdxW'(e);
      end
    end
    return index;
  endfunction

  logic [Depth-1:0] head_onehot;
  logic [Depth-1:0] from_head;
  logic [Depth-1:0] marked_lookup;
  logic [Depth-1:0] marked_looking;
  logic [Depth-1:0] marked_ungranted;
  logic [Depth-1:0] first_lookup;
  logic [Depth-1:0] first_ungranted;
  logic [Depth-1:0] first_either;
  logic [Depth-1:0] lookup_sel;
  logic [Depth-1:0] lock_sel;

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      head_onehot[e]      = (head_q == IdxW'(e));
      from_head[e]        = (IdxW'(e) >= head_q);
      marked_lookup[e]    = entry_q[e].state == EsLookup;
      marked_looking[e]   = entry_q[e].state inside {EsLookup, EsPipe};
      marked_ungranted[e] = is_locking(entry_q[e].op) && !entry_q[e].held &&
          (marked_looking[e] || entry_q[e].state == EsAcquire);
    end
  end

  // The oldest ungranted lock, and whether a lookup comes before it (or is it)
  assign first_lookup       = first_from_head(marked_lookup, from_head);
  assign first_ungranted    = first_from_head(marked_ungranted, from_head);
  assign first_either       = first_from_head(marked_looking | marked_ungranted, from_head);
  assign lookup_found       = marked_lookup != '0;
  assign lock_found         = marked_ungranted != '0;
  assign lookup_before_lock = (first_either & marked_looking) != '0;
  assign lookup_sel         = lookup_found ? first_lookup : head_onehot;
  assign lock_sel           = lock_found ? first_ungranted : head_onehot;
  assign lookup_idx         = index_of(lookup_sel);
  assign lock_idx           = index_of(lock_sel);

  // The oldest ungranted lock keeps its line from being a victim. A port of depth one keeps the
  // line of its one request, as a peek or pin waiting for a fill needs it too.
  /* verilator lint_off UNUSEDSIGNAL */  // only the state, op and line of the lock are looked at
  entry_t lock_entry;
  entry_t lookup_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    lock_entry   = '0;
    lookup_entry = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (lock_sel[e]) begin
        lock_entry = entry_t'(lock_entry | entry_q[e]);
      end
      if (lookup_sel[e]) begin
        lookup_entry = entry_t'(lookup_entry | entry_q[e]);
      end
    end
  end

  always_comb begin
    if (Deep) begin
      ref_valid_o = lock_found && lock_entry.state == EsAcquire;
      ref_line_o  = lock_entry.line;
    end else begin
      ref_valid_o = head.state inside {EsAcquire, EsWait, EsReady, EsWrite, EsWbAlloc};
      ref_line_o  = head.line;
    end
  end

  // Only the oldest ungranted lock asks, once every older request has its line
  assign acq_valid_o = lock_found && lock_entry.state == EsAcquire && !lookup_before_lock;
  assign acq_line_o = lock_entry.line;

  assign lkp_valid_o = lookup_found;
  assign lkp_op_o = lookup_entry.op;
  assign lkp_kind_o = lookup_entry.kind;
  assign lkp_num_o = lookup_entry.num;

  // ---------------------------------------------------------------------------
  // Posted requests: post stage, then release stage
  // ---------------------------------------------------------------------------
  logic                  post_valid_q;
  ctx_op_e               post_op_q;
  logic    [  LineW-1:0] post_line_q;
  logic    [CtxRams-1:0] post_needs_q;
  logic                  post_late_q;
  logic                  post_done;
  logic    [CtxRams-1:0] post_left;

  logic                  rel_stage_valid_q;
  logic                  rel_stage_unlock_q;
  logic                  rel_stage_dirty_q;
  logic    [  LineW-1:0] rel_stage_line_q;

  logic                  req_posted;
  logic    [CtxRams-1:0] req_rams;
  logic                  req_late;
  logic                  capture;
  logic                  late_accept;
  logic                  pop;
  logic                  head_write_done;

  assign req_posted = is_posted(req_op_i);
  assign req_rams = (req_op_i == CtxOpUnlock) ? '0 : bank_rams(req_line_i[LineW-1-:2], req_banks_i);
  // Without a release register the client keeps its data up until the write is done
  assign req_late = !Deep && ((req_op_i == CtxOpCreate) || (req_posted && req_rams != '0));

  assign capture = started_q && req_valid_i && !late_q && (count_q != CountW'(Depth)) &&
      (!req_posted || !post_valid_q);
  assign late_accept = ans1_late_q;
  assign req_ready_o = (capture && !req_late) || late_accept;

  assign post_left = post_needs_q & ~post_gnt_i;
  assign post_done = post_valid_q && post_left == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_valid_q <= 1'b0;
      post_op_q    <= CtxOpUnlock;
      post_line_q  <= '0;
      post_needs_q <= '0;
      post_late_q  <= 1'b0;
    end else if (capture && req_posted) begin
      post_valid_q <= 1'b1;
      post_op_q    <= req_op_i;
      post_line_q  <= req_line_i;
      post_needs_q <= req_rams;
      post_late_q  <= 1'b0;
    end else if (post_valid_q) begin
      post_valid_q <= !post_done;
      post_needs_q <= post_left;
      post_late_q  <= !post_done;
    end
  end

  if (Deep) begin : g_release_data
    logic [CtxLineW-1:0] post_wdata_q;

    always_ff @(posedge clk) begin
      if (capture && req_posted) begin
        post_wdata_q <= req_wdata_i;
      end
    end
    assign post_wdata_o = post_wdata_q;
  end else begin : g_bus_data
    assign post_wdata_o = req_wdata_i;
  end

  assign post_needs_o = post_valid_q ? post_needs_q : '0;
  assign post_late_o  = post_late_q;
  assign post_line_o  = post_line_q;

  // The release stage takes a finished posted request or the head's ordered write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_stage_valid_q  <= 1'b0;
      rel_stage_unlock_q <= 1'b0;
      rel_stage_dirty_q  <= 1'b0;
      rel_stage_line_q   <= '0;
    end else begin
      rel_stage_valid_q <= post_done || head_write_done;
      if (post_done) begin
        rel_stage_unlock_q <= (post_op_q != CtxOpWrite);
        rel_stage_dirty_q  <= (post_op_q != CtxOpUnlock) && (post_needs_q != '0);
        rel_stage_line_q   <= post_line_q;
      end else if (head_write_done) begin
        rel_stage_unlock_q <= head.held;
        rel_stage_dirty_q  <= 1'b1;
        rel_stage_line_q   <= head.line;
      end
    end
  end

  assign dirty_set_o  = rel_stage_valid_q && rel_stage_dirty_q;
  assign dirty_line_o = rel_stage_line_q;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic               head_rel;
  logic [CtxRams-1:0] read_needs;
  logic               read_done;
  logic               stage_releases;

  assign stage_releases = rel_stage_valid_q && rel_stage_unlock_q;
  assign read_needs = Partial ? (line_rams(
      head.line[LineW-1-:2]
  ) & ~got_q) : line_rams(
      head.line[LineW-1-:2]
  );
  assign read_done = (read_needs & ~ram_gnt_i) == '0;

  always_comb begin
    entry_d         = entry_q;
    head_rel        = 1'b0;
    drop_o          = 1'b0;
    pop             = 1'b0;
    head_write_done = 1'b0;
    ram_needs_o     = '0;
    ram_write_o     = 1'b0;
    wb_req_o        = 1'b0;
    ans1_d          = '0;
    ans1_late       = 1'b0;

    // A request that lost its line to an allocation or a flush looks up again
    for (int unsigned e = 0; e < Depth; e++) begin
      if (entry_q[e].state inside {EsAcquire, EsWait, EsReady} && !entry_q[e].held &&
          ((alloc_valid_i && alloc_line_i == entry_q[e].line) ||
           (drop_valid_i && drop_line_i == entry_q[e].line))) begin
        if (Deep && entry_q[e].op == CtxOpPeek) begin
          entry_d[e].state  = EsDone;
          entry_d[e].status = CtxRspMiss;
          entry_d[e].line   = '0;
        end else begin
          entry_d[e].state     = EsLookup;
          entry_d[e].installed = 1'b0;
        end
      end
    end

    if (lkp_take_i) begin
      entry_d[lookup_idx].state = EsPipe;
    end

    // Lookup result
    if (res_valid_i) begin
      entry_d[pipe_idx_q].line = LineW'(res_i.line);
      case (res_i.act)
        ActRespond: begin
          entry_d[pipe_idx_q].status = res_i.status;
          entry_d[pipe_idx_q].state  = EsDone;
        end
        ActAcquire: entry_d[pipe_idx_q].state = EsAcquire;
        ActWait: begin
          if (entry_q[pipe_idx_q].op == CtxOpPeek && res_i.line_valid) begin
            entry_d[pipe_idx_q].state = EsReady;
          end else if (Deep && entry_q[pipe_idx_q].op == CtxOpPeek) begin
            entry_d[pipe_idx_q].state  = EsDone;
            entry_d[pipe_idx_q].status = CtxRspMiss;
            entry_d[pipe_idx_q].line   = '0;
          end else begin
            entry_d[pipe_idx_q].state = EsWait;
          end
        end
        ActDrain:   entry_d[pipe_idx_q].state = EsDrain;
        ActInstall: begin
          entry_d[pipe_idx_q].installed = 1'b1;
          entry_d[pipe_idx_q].state     = EsWait;
        end
        default: begin
          if (Deep && entry_q[pipe_idx_q].op == CtxOpPeek) begin
            entry_d[pipe_idx_q].state  = EsDone;
            entry_d[pipe_idx_q].status = CtxRspMiss;
            entry_d[pipe_idx_q].line   = '0;
          end else begin
            entry_d[pipe_idx_q].state = EsLookup;
          end
        end
      endcase
    end

    // Lock grant. A held line cannot be dropped, so a lock of a valid line reads at once.
    if (acq_grant_i) begin
      entry_d[lock_idx].held = 1'b1;
      entry_d[lock_idx].state = (lock_entry.op == CtxOpLock && ref_line_valid_i) ? EsReady : EsWait;
    end

    // Head
    if (count_q != '0) begin
      case (head.state)
        EsWait: begin
          if (head_line_valid_i) begin
            if (head.installed) begin
              entry_d[head_q].state = EsDone;
            end else begin
              case (head.op)
                CtxOpCreate: entry_d[head_q].state = EsWrite;
                CtxOpFlush: begin
                  if (head_line_dirty_i) begin
                    entry_d[head_q].state = EsWbAlloc;
                  end else begin
                    drop_o                = 1'b1;
                    head_rel              = 1'b1;
                    entry_d[head_q].held  = 1'b0;
                    entry_d[head_q].state = EsDone;
                  end
                end
                default:     entry_d[head_q].state = EsReady;
              endcase
            end
          end else if (!head_line_filling_i && !(head.held && stage_releases)) begin
            // Flushed while we waited
            head_rel                  = head.held;
            entry_d[head_q].held      = 1'b0;
            entry_d[head_q].installed = 1'b0;
            entry_d[head_q].state     = EsLookup;
          end
        end

        // The bank withdraws this claim while the client has no room, so the room only gates
        // the pop here and stays off the claim chain
        EsReady: begin
          if (!read_block_i) begin
            ram_needs_o = read_needs;
            pop         = rsp_room_i && read_done;
          end
        end

        EsWrite: begin
          ram_needs_o     = line_rams(head.line[LineW-1-:2]);
          ram_write_o     = 1'b1;
          head_write_done = (line_rams(head.line[LineW-1-:2]) & ~ram_gnt_i) == '0;
          pop             = head_write_done;
        end

        EsDone: pop = rsp_room_i;

        EsPost: pop = post_done;

        EsWbAlloc: begin
          wb_req_o = 1'b1;
          if (wb_gnt_i) begin
            drop_o                = 1'b1;
            head_rel              = 1'b1;
            entry_d[head_q].held  = 1'b0;
            entry_d[head_q].state = EsFlushWait;
          end
        end

        EsFlushWait: begin
          if (flush_done_i) begin
            entry_d[head_q].state = EsDone;
          end
        end

        EsDrain: begin
          if (drain_done_i) begin
            entry_d[head_q].state = EsDone;
          end
        end

        default: ;
      endcase
    end

    if (pop) begin
      ans1_d.valid          = 1'b1;
      ans1_d.status         = head.status;
      ans1_d.line           = (head.status == CtxRspOk) ? head.line : '0;
      ans1_late             = late_q;
      entry_d[head_q].state = EsFree;
      entry_d[head_q].held  = 1'b0;
    end

    if (capture) begin
      entry_d[tail_q].op        = req_op_i;
      entry_d[tail_q].kind      = req_kind_i;
      entry_d[tail_q].num       = req_num_i;
      entry_d[tail_q].line      = req_line_i;
      entry_d[tail_q].status    = CtxRspOk;
      entry_d[tail_q].held      = 1'b0;
      entry_d[tail_q].installed = 1'b0;
      entry_d[tail_q].state     = !req_posted ? EsLookup : req_late ? EsPost : EsDone;
    end
  end

  assign rel_valid_o = stage_releases || head_rel;
  assign rel_line_o  = stage_releases ? rel_stage_line_q : head.line;
  assign head_line_o = head.line;

  for (genvar e = 0; e < Depth; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[e] <= '{
            state: EsFree,
            op: CtxOpLock,
            kind: CtxKindQp,
            status: CtxRspOk,
            default: '0
        };
      end else begin
        entry_q[e] <= entry_d[e];
      end
    end
  end

  // Ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      started_q  <= 1'b0;
      late_q     <= 1'b0;
      pipe_idx_q <= '0;
      got_q      <= '0;
    end else begin
      started_q <= 1'b1;
      if (pop) begin
        head_q <= ring_add(head_q, (IdxW + 1)'(1));
      end
      if (capture) begin
        tail_q <= ring_add(tail_q, (IdxW + 1)'(1));
      end
      if (capture && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !capture) begin
        count_q <= count_q - 1'b1;
      end
      if (capture && req_late) begin
        late_q <= 1'b1;
      end else if (late_accept) begin
        late_q <= 1'b0;
      end
      if (lkp_take_i) begin
        pipe_idx_q <= lookup_idx;
      end
      // RAMs already read for a partial read of the head, forgotten if it looks up again
      if (pop || head.state != EsReady) begin
        got_q <= '0;
      end else if (ram_needs_o != '0) begin
        got_q <= got_q | (ram_needs_o & ram_gnt_i);
      end
    end
  end

  // Answer registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ans1_q      <= '0;
      ans1_late_q <= 1'b0;
      ans2_q      <= '0;
    end else begin
      ans1_q      <= ans1_d;
      ans1_late_q <= ans1_late;
      ans2_q      <= ans1_q;
    end
  end

  assign rsp_valid_o  = ans2_q.valid;
  assign rsp_status_o = ans2_q.status;
  assign rsp_line_o   = ans2_q.line;

endmodule
