// Transport timer of requester completion.
// One wheel of 32 buckets, each a bitmap over the scheduler's active entries,
// turned by a tick divider. A send note or a restart puts its entry in the
// bucket of its expiry when that is at most 31 ticks ahead, and marks the
// position exact; a longer timeout sits 31 ticks ahead and its real expiry is
// written to the context when that bucket comes up. Each bucket is scanned
// RECOVERY_LEAD cycles before its tick begins, and the entries found are
// handed out one at a time as timer checks. An entry admitted with a held
// error NAK is handed out the same way, as a held event that no send note or
// command withdraws.
module cps_rqc_wheel
  import cps_pkg::*;
  import cps_rqc_pkg::*;
#(
    parameter  int unsigned ActEntries = 64,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [TickW-1:0] timer_tick_i,
    input logic [TickW-1:0] recovery_lead_i,

    // Send notes and decision commands
    input logic           sch_rqc_sent_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // A retransmission restarts the timer like a first send
    input sch_sent_note_t sch_rqc_sent_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           cmd_valid_i,
    input wheel_cmd_t     cmd_i,

    // Early checks for entries that ask to park
    input logic               sch_rqc_park_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // The index field is sized for the largest table
    input logic [ActIdxW-1:0] sch_rqc_park_idx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entries admitted with a held error NAK, their WQEs fetched
    input logic               sch_rqc_nak_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // The index field is sized for the largest table
    input logic [ActIdxW-1:0] sch_rqc_nak_idx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [   QpnW-1:0] sch_rqc_nak_qpn_i,

    // Ticks
    output logic [TimeW-1:0] tick_o,
    output logic [TimeW-1:0] horizon_o,

    // Timer checks and held events, and the checks overtaken by a send note
    // or a command
    output logic                     check_valid_o,
    input  logic                     check_ready_i,
    output rqc_ev_t                  check_o,
    output logic    [ActEntries-1:0] withdrawn_o
);

  localparam int unsigned BucketW = $clog2(TimerBuckets);
  localparam logic [TimeW-1:0] FarTicks = TimeW'(TimerBuckets - 1);

  // Distance from now to the bucket of a restart
  function automatic logic [TimeW-1:0] restart_distance(logic [4:0] code);
    logic [TimeW-1:0] ticks;
    ticks = (TimeW'(1) << code) + 1'b1;
    return (ticks > FarTicks) ? FarTicks : ticks;
  endfunction

  // ---------------------------------------------------------------------------
  // Tick divider
  // ---------------------------------------------------------------------------
  logic [  TickW-1:0] phase_q;
  logic [  TimeW-1:0] tick_q;
  logic [  TimeW-1:0] horizon_q;
  logic [  TickW-1:0] tick_len;
  logic [  TickW-1:0] scan_phase;
  logic               tick_end;
  logic               scan;
  logic [BucketW-1:0] scan_bucket;

  assign tick_len = (timer_tick_i == '0) ? TickW'(1) : timer_tick_i;

  always_comb begin
    if (recovery_lead_i >= tick_len) begin
      scan_phase = '0;
    end else if (recovery_lead_i == '0) begin
      scan_phase = tick_len - 1'b1;
    end else begin
      scan_phase = tick_len - recovery_lead_i;
    end
  end

  // The phase limits come from the registers through two subtractions, and the
  // scan fans out to every bucket bit, so the limits are registered. A register
  // write takes effect a cycle later.
  logic [TickW-1:0] tick_last_q;
  logic [TickW-1:0] scan_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_last_q  <= '1;
      scan_phase_q <= '1;
    end else begin
      tick_last_q  <= tick_len - 1'b1;
      scan_phase_q <= scan_phase;
    end
  end

  assign tick_end = (phase_q >= tick_last_q);
  assign scan     = (phase_q == scan_phase_q);
  assign scan_bucket = BucketW'(tick_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= '0;
      tick_q    <= '0;
      horizon_q <= '0;
    end else begin
      phase_q <= tick_end ? '0 : phase_q + 1'b1;
      if (tick_end) begin
        tick_q <= tick_q + 1'b1;
      end
      if (scan) begin
        horizon_q <= tick_q + 1'b1;
      end
    end
  end

  assign tick_o    = tick_q;
  assign horizon_o = horizon_q;

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  logic [   EntIdxW-1:0] note_idx;
  logic [   EntIdxW-1:0] cmd_idx;
  logic                  note_set;
  logic                  cmd_set;
  logic                  cmd_due;
  logic [   BucketW-1:0] note_bucket;
  logic [   BucketW-1:0] cmd_bucket;
  logic [     TimeW-1:0] rehome_distance;
  logic [ActEntries-1:0] col_clear;

  assign note_idx = EntIdxW'(sch_rqc_sent_i.act_idx);
  assign cmd_idx  = EntIdxW'(cmd_i.act_idx);

  assign note_set    = sch_rqc_sent_valid_i & (sch_rqc_sent_i.timeout != '0);
  assign note_bucket = BucketW'(tick_q + restart_distance(sch_rqc_sent_i.timeout));

  // A restart is placed like a send note, a rehome at its expiry or as far as the wheel reaches
  assign rehome_distance = cmd_i.expiry - horizon_q;
  always_comb begin
    cmd_set    = 1'b0;
    cmd_due    = 1'b0;
    cmd_bucket = BucketW'(tick_q + restart_distance(cmd_i.timeout));
    if (cmd_valid_i && !(sch_rqc_sent_valid_i && note_idx == cmd_idx)) begin
      case (cmd_i.op)
        WheelRestart: cmd_set = (cmd_i.timeout != '0);
        WheelRehome: begin
          if (rehome_distance == '0 || rehome_distance[TimeW-1]) begin
            cmd_due = 1'b1;
          end else begin
            cmd_set    = 1'b1;
            cmd_bucket = (rehome_distance > FarTicks) ? BucketW'(horizon_q + FarTicks) :
                BucketW'(cmd_i.expiry);
          end
        end
        default: cmd_set = 1'b0;
      endcase
    end
  end

  // A send note outranks a command for the same entry in the same cycle
  always_comb begin
    col_clear = '0;
    if (cmd_valid_i) begin
      col_clear[cmd_idx] = 1'b1;
    end
    if (sch_rqc_sent_valid_i) begin
      col_clear[note_idx] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Buckets, due set and per-entry state
  // ---------------------------------------------------------------------------
  logic [TimerBuckets-1:0][ActEntries-1:0] bucket_q;
  logic [  ActEntries-1:0]                 due_q;
  logic [  ActEntries-1:0]                 exact_q;
  logic [  ActEntries-1:0][      QpnW-1:0] qpn_q;
  logic [  ActEntries-1:0]                 set_due;
  logic                                    check_take;
  logic [     EntIdxW-1:0]                 check_idx;

  // Park requests. An entry that waits in a bucket gets an early check,
  // which carries the bucket's tick, and its bucket bit stays until the
  // decision stops the timer. The request is registered first, which keeps
  // the bucket lookup off the scheduler's path.
  logic [  ActEntries-1:0]                 park_q;
  logic [  ActEntries-1:0][   BucketW-1:0] park_bucket_q;
  logic [     EntIdxW-1:0]                 park_idx;
  logic                                    park_found;
  logic [     BucketW-1:0]                 park_bucket;
  logic                                    park_set;
  logic [     BucketW-1:0]                 check_distance;

  logic                                    park_valid_q;
  logic [     EntIdxW-1:0]                 park_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= 1'b0;
    end else begin
      park_valid_q <= sch_rqc_park_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (sch_rqc_park_valid_i) begin
      park_idx_q <= EntIdxW'(sch_rqc_park_idx_i);
    end
  end

  assign park_idx = park_idx_q;

  always_comb begin
    park_found  = 1'b0;
    park_bucket = '0;
    for (int b = TimerBuckets - 1; b >= 0; b--) begin
      if (bucket_q[b][park_idx]) begin
        park_found  = 1'b1;
        park_bucket = BucketW'(b);
      end
    end
  end

  assign park_set = park_valid_q & park_found & ~col_clear[park_idx] &
      ~(scan & (park_bucket == scan_bucket));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ActEntries; e++) begin
        if (park_set && park_idx == EntIdxW'(e)) begin
          park_q[e] <= 1'b1;
        end else if (col_clear[e] || (check_take && check_idx == EntIdxW'(e)) ||
                     (scan && bucket_q[scan_bucket][e])) begin
          park_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park_set) begin
      park_bucket_q[park_idx] <= park_bucket;
    end
  end

  // A placement into the bucket being scanned goes straight to the due set
  always_comb begin
    set_due = '0;
    if (cmd_due || (cmd_set && scan && cmd_bucket == scan_bucket)) begin
      set_due[cmd_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_q <= '0;
    end else begin
      for (int unsigned b = 0; b < TimerBuckets; b++) begin
        for (int unsigned e = 0; e < ActEntries; e++) begin
          if (note_set && note_idx == EntIdxW'(e) && note_bucket == BucketW'(b)) begin
            bucket_q[b][e] <= 1'b1;
          end else if (cmd_set && cmd_idx == EntIdxW'(e) && cmd_bucket == BucketW'(b) &&
                       !(scan && scan_bucket == BucketW'(b))) begin
            bucket_q[b][e] <= 1'b1;
          end else if (col_clear[e] || (scan && scan_bucket == BucketW'(b))) begin
            bucket_q[b][e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q   <= '0;
      exact_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ActEntries; e++) begin
        if (set_due[e] || (park_set && park_idx == EntIdxW'(e))) begin
          due_q[e] <= 1'b1;
        end else if (col_clear[e] || (check_take && check_idx == EntIdxW'(e))) begin
          due_q[e] <= 1'b0;
        end else if (scan && bucket_q[scan_bucket][e]) begin
          due_q[e] <= 1'b1;
        end
      end
      if (cmd_valid_i && !(sch_rqc_sent_valid_i && note_idx == cmd_idx)) begin
        exact_q[cmd_idx] <= (cmd_i.op == WheelRestart);
      end
      if (sch_rqc_sent_valid_i) begin
        exact_q[note_idx] <= 1'b1;
      end
    end
  end

  // A check that has left keeps its old expiry, so a later send note or command
  // for its entry withdraws it. The decision ignores a withdrawn check.
  logic [ActEntries-1:0] withdrawn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdrawn_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ActEntries; e++) begin
        if (col_clear[e]) begin
          withdrawn_q[e] <= 1'b1;
        end else if (check_take && check_idx == EntIdxW'(e)) begin
          withdrawn_q[e] <= 1'b0;
        end
      end
    end
  end

  assign withdrawn_o = withdrawn_q;

  // Held events. The pulse is registered first, and the entry's QPN comes
  // with it, because an entry that holds a NAK sends nothing to learn it from.
  logic                  nak_valid_q;
  logic [   EntIdxW-1:0] nak_idx_q;
  logic [      QpnW-1:0] nak_qpn_q;
  logic [ActEntries-1:0] held_q;
  logic                  held_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_valid_q <= 1'b0;
    end else begin
      nak_valid_q <= sch_rqc_nak_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (sch_rqc_nak_valid_i) begin
      nak_idx_q <= EntIdxW'(sch_rqc_nak_idx_i);
      nak_qpn_q <= sch_rqc_nak_qpn_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ActEntries; e++) begin
        if (nak_valid_q && nak_idx_q == EntIdxW'(e)) begin
          held_q[e] <= 1'b1;
        end else if (held_take && check_idx == EntIdxW'(e)) begin
          held_q[e] <= 1'b0;
        end
      end
    end
  end

  // The send note's QPN is registered before it fans out to the table, so the
  // port's hold padding is paid once per bit rather than once per entry. A
  // note and a held event now land in the same cycle, and the held event wins
  // because its port pulse came first. A check reads the note while it waits.
  logic                  sent_valid_q;
  logic [   EntIdxW-1:0] sent_idx_q;
  logic [      QpnW-1:0] sent_qpn_q;
  logic [      QpnW-1:0] check_qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q <= 1'b0;
    end else begin
      sent_valid_q <= sch_rqc_sent_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (sch_rqc_sent_valid_i) begin
      sent_idx_q <= note_idx;
      sent_qpn_q <= sch_rqc_sent_i.qpn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpn_q <= '0;
    end else begin
      if (sent_valid_q) begin
        qpn_q[sent_idx_q] <= sent_qpn_q;
      end
      if (nak_valid_q) begin
        qpn_q[nak_idx_q] <= nak_qpn_q;
      end
    end
  end

  assign check_qpn = (sent_valid_q && sent_idx_q == check_idx) ? sent_qpn_q : qpn_q[check_idx];

  // Lowest entry with a check or a held event due. A held event goes first,
  // and the entry's timer check follows it.
  logic [ActEntries-1:0] pending;

  assign pending = due_q | held_q;

  always_comb begin
    check_idx = '0;
    for (int e = ActEntries - 1; e >= 0; e--) begin
      if (pending[e]) begin
        check_idx = EntIdxW'(e);
      end
    end
  end

  assign check_distance = park_bucket_q[check_idx] - BucketW'(horizon_q);

  assign check_valid_o  = |pending;
  assign held_take      = check_valid_o & check_ready_i & held_q[check_idx];
  assign check_take     = check_valid_o & check_ready_i & ~held_q[check_idx];

  always_comb begin
    check_o         = '0;
    check_o.kind    = held_q[check_idx] ? EvHeld : EvTimer;
    check_o.qpn     = check_qpn;
    check_o.act_idx = ActIdxW'(check_idx);
    check_o.exact   = exact_q[check_idx];
    check_o.park    = park_q[check_idx];
    check_o.tick    = horizon_q;
    if (park_q[check_idx]) begin
      check_o.tick = horizon_q + TimeW'(check_distance);
    end
  end

endmodule
