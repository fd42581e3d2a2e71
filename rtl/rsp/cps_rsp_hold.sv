// Placement queue with the hold for open atomics. Atomics are counted as
// opened and done in 16 buckets of the folded QPN, and a SEND or WRITE that
// saw its bucket open waits here until the done count reaches the opened count
// it saw. Placement takes the oldest job that is not held and has no older job
// of its QP queued, so other QPs pass a held one. A READ or atomic waits in the
// ACK stage for the older jobs of its bucket, so no atomic counted after a
// held job can end that job's wait early.
module cps_rsp_hold
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,

    // Atomics counted at the hand-off, and their writes acknowledged
    input logic            open_valid_i,
    input logic [QpnW-1:0] open_qpn_i,
    input logic            done_valid_i,
    input logic [QpnW-1:0] done_qpn_i,

    // Lock stage lookup
    input  logic [      QpnW-1:0] lock_qpn_i,
    output logic                  lock_open_o,
    output logic [  HoldIdxW-1:0] lock_idx_o,
    output logic [HoldCountW-1:0] lock_target_o,

    // Jobs in from the lock stage
    input  logic       push_valid_i,
    output logic       push_ready_o,
    input  place_job_t push_job_i,

    // Jobs out to placement, which reports the last write issued and the job
    // finished
    output logic       pop_valid_o,
    input  logic       pop_ready_i,
    output place_job_t pop_job_o,
    input  logic       issued_i,
    input  logic       finished_i,

    // ACK stage
    input  logic [     QpnW-1:0] ack_qpn_i,
    input  logic [PlaceSeqW-1:0] ack_mark_i,
    output logic                 ack_clear_o,

    // Push number of the next job, and of the oldest job not finished
    output logic [PlaceSeqW-1:0] pushed_o,
    output logic [  RspSeqW-1:0] finished_o
);

  localparam int unsigned Buckets = 1 << HoldIdxW;
  localparam int unsigned SlotW = $clog2(Depth);

  function automatic logic [HoldIdxW-1:0] bucket_of(input logic [QpnW-1:0] qpn);
    bucket_of = '0;
    for (int i = 0; i < QpnW; i += HoldIdxW) begin
      bucket_of = bucket_of ^ HoldIdxW'(qpn >> i);
    end
  endfunction

  function automatic logic pushed_before(input logic [PlaceSeqW-1:0] seq,
                                         input logic [PlaceSeqW-1:0] mark);
    logic [PlaceSeqW-1:0] gap;
    gap = mark - seq;
    pushed_before = gap != '0 && !gap[PlaceSeqW-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Bucket counts
  // ---------------------------------------------------------------------------
  logic [Buckets-1:0][HoldCountW-1:0] opened_q;
  logic [Buckets-1:0][HoldCountW-1:0] done_q;
  logic [HoldIdxW-1:0] open_bucket;
  logic [HoldIdxW-1:0] done_bucket;

  assign open_bucket = bucket_of(open_qpn_i);
  assign done_bucket = bucket_of(done_qpn_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q <= '0;
      done_q   <= '0;
    end else begin
      if (open_valid_i) begin
        opened_q[open_bucket] <= opened_q[open_bucket] + 1'b1;
      end
      if (done_valid_i) begin
        done_q[done_bucket] <= done_q[done_bucket] + 1'b1;
      end
    end
  end

  assign lock_idx_o = bucket_of(lock_qpn_i);
  assign lock_target_o = opened_q[lock_idx_o];
  assign lock_open_o = opened_q[lock_idx_o] != done_q[lock_idx_o];

  // ---------------------------------------------------------------------------
  // Queue entries. Row older_q[e] marks the entries pushed before entry e, and
  // row ahead_q[e] those of them that belong to its QP.
  // ---------------------------------------------------------------------------
  place_job_t [    Depth-1:0]                job_q;
  logic       [    Depth-1:0][PlaceSeqW-1:0] seq_q;
  logic       [    Depth-1:0][ HoldIdxW-1:0] bucket_q;
  logic       [    Depth-1:0]                valid_q;
  logic       [    Depth-1:0]                released_q;
  logic       [    Depth-1:0][    Depth-1:0] older_q;
  logic       [    Depth-1:0][    Depth-1:0] ahead_q;
  logic       [PlaceSeqW-1:0]                pushed_q;

  logic                                      push;
  logic       [    SlotW-1:0]                push_slot;
  logic       [    Depth-1:0]                eligible;
  logic       [    Depth-1:0]                pick;
  logic       [    Depth-1:0]                pop;
  logic       [    Depth-1:0]                release_now;

  always_comb begin
    push_ready_o = 1'b0;
    push_slot = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        push_ready_o = 1'b1;
        push_slot = SlotW'(e);
      end
    end
  end

  assign push = push_valid_i && push_ready_o;

  // Ready jobs, oldest first
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      eligible[e] = valid_q[e] && released_q[e] && ((valid_q & ahead_q[e]) == '0);
      release_now[e] = done_q[job_q[e].atomic_idx] == job_q[e].atomic_target;
    end
    for (int e = 0; e < Depth; e++) begin
      pick[e] = eligible[e] && ((eligible & older_q[e]) == '0);
    end
  end

  always_comb begin
    pop_job_o = '0;
    for (int e = 0; e < Depth; e++) begin
      if (pick[e]) begin
        pop_job_o = pop_job_o | job_q[e];
      end
    end
  end

  assign pop_valid_o = eligible != '0;
  assign pop = pop_ready_i ? pick : '0;

  // Entry flags. A push clears its slot's column, left over from the entry
  // that had the slot before, and writes its row from the entries that stay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      released_q <= '0;
      older_q    <= '0;
      ahead_q    <= '0;
      pushed_q   <= '0;
    end else begin
      for (int e = 0; e < Depth; e++) begin
        if (push && push_slot == SlotW'(e)) begin
          valid_q[e]    <= 1'b1;
          released_q[e] <= !push_job_i.atomic_wait;
        end else begin
          if (pop[e]) begin
            valid_q[e] <= 1'b0;
          end
          if (release_now[e]) begin
            released_q[e] <= 1'b1;
          end
        end
      end
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
        for (int f = 0; f < Depth; f++) begin
          older_q[f][push_slot] <= 1'b0;
          ahead_q[f][push_slot] <= 1'b0;
        end
        for (int f = 0; f < Depth; f++) begin
          older_q[push_slot][f] <= valid_q[f] && !pop[f];
          ahead_q[push_slot][f] <= valid_q[f] && !pop[f] && job_q[f].err.qpn == push_job_i.err.qpn;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < Depth; e++) begin
      if (push && push_slot == SlotW'(e)) begin
        job_q[e]    <= push_job_i;
        seq_q[e]    <= pushed_q;
        bucket_q[e] <= bucket_of(push_job_i.err.qpn);
      end
    end
  end

  assign pushed_o = pushed_q;

  // ---------------------------------------------------------------------------
  // The job in placement
  // ---------------------------------------------------------------------------
  logic [PlaceSeqW-1:0] busy_seq_q;
  logic [ HoldIdxW-1:0] busy_bucket_q;
  logic                 busy_q;
  logic                 owing_q;
  logic [PlaceSeqW-1:0] pick_seq;
  logic [ HoldIdxW-1:0] pick_bucket;

  always_comb begin
    pick_seq = '0;
    pick_bucket = '0;
    for (int e = 0; e < Depth; e++) begin
      if (pick[e]) begin
        pick_seq    = pick_seq | seq_q[e];
        pick_bucket = pick_bucket | bucket_q[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_seq_q    <= '0;
      busy_bucket_q <= '0;
      busy_q        <= 1'b0;
      owing_q       <= 1'b0;
    end else begin
      if (pop_valid_o && pop_ready_i) begin
        busy_seq_q    <= pick_seq;
        busy_bucket_q <= pick_bucket;
        busy_q        <= 1'b1;
        owing_q       <= pop_job_o.seg0_len != '0 || pop_job_o.seg1_len != '0;
      end else begin
        if (issued_i) begin
          owing_q <= 1'b0;
        end
        if (finished_i) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACK stage check: an older job of the bucket that still owes writes
  // ---------------------------------------------------------------------------
  logic [HoldIdxW-1:0] ack_bucket;
  logic [   Depth-1:0] ack_behind;

  assign ack_bucket = bucket_of(ack_qpn_i);

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      ack_behind[e] = valid_q[e] && bucket_q[e] == ack_bucket &&
          pushed_before(seq_q[e], ack_mark_i);
    end
  end

  assign ack_clear_o = ack_behind == '0 &&
      !(owing_q && busy_bucket_q == ack_bucket && pushed_before(
      busy_seq_q, ack_mark_i
  ));

  // ---------------------------------------------------------------------------
  // Oldest job not finished, a cycle late, which only delays a flush
  // ---------------------------------------------------------------------------
  logic [PlaceSeqW-1:0] oldest_age;
  logic [  RspSeqW-1:0] finished_q;

  always_comb begin
    oldest_age = busy_q ? pushed_q - busy_seq_q : '0;
    for (int e = 0; e < Depth; e++) begin
      if (valid_q[e] && pushed_q - seq_q[e] > oldest_age) begin
        oldest_age = pushed_q - seq_q[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished_q <= '0;
    end else begin
      finished_q <= RspSeqW'(pushed_q - oldest_age);
    end
  end

  assign finished_o = finished_q;

endmodule
