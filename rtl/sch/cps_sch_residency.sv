// Residency flags and readiness of the active entries.
// Each entry moves from admission to active and on to its exit, and the
// flags here decide when it may be picked, prefetch, or leave (idle, spent
// quantum, drained for SQD, halted, or parked). Holds for fences and the
// READ and atomic limit, and the first local error of the QP, are kept here
// as well. An entry admitted with an error NAK held in its context cuts
// nothing, fetches its WQEs and then asks requester completion to take the
// NAK. The send state itself is the table's.
module cps_sch_residency
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries = 64,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1,
    localparam int unsigned StoreCountW = $clog2(WqeStoreEntries + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic defer_pending_i,
    input logic wake_room_i,

    // Admission and exit
    input  logic                  adm_alloc_valid_i,
    input  logic [   EntIdxW-1:0] adm_alloc_idx_i,
    input  logic                  adm_load_valid_i,
    input  logic [   EntIdxW-1:0] adm_load_idx_i,
    input  logic                  adm_load_drain_i,
    input  logic                  adm_load_woken_i,
    input  logic                  adm_load_held_i,
    input  logic                  adm_exit_valid_i,
    input  logic [   EntIdxW-1:0] adm_exit_idx_i,
    input  logic                  adm_free_valid_i,
    input  logic [   EntIdxW-1:0] adm_free_idx_i,
    output logic                  free_any_o,
    output logic [   EntIdxW-1:0] free_idx_o,
    output logic [ActEntries-1:0] valid_o,
    output logic [ActEntries-1:0] admitted_o,
    output logic [ActEntries-1:0] exiting_o,
    output logic [ActEntries-1:0] requeue_o,

    // Doorbell notes, a cycle after the lookup
    input  logic                  note_upd_valid_i,
    input  logic [   EntIdxW-1:0] note_upd_idx_i,
    input  logic                  note_upd_drain_i,
    output logic [ActEntries-1:0] drain_o,

    // Events
    input logic          [ActEntries-1:0] dbc_epoch_hit_i,
    input logic                           pick_valid_i,
    input logic          [   EntIdxW-1:0] pick_idx_i,
    input logic                           seg_upd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // The PSNs and offsets of an update are the table's
    input sch_seg_upd_t                   seg_upd_i,
    input logic                           job_done_valid_i,
    input sch_job_done_t                  job_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [   EntIdxW-1:0] walk_idx_i,
    input logic                           walk_halt_valid_i,
    input logic                           ahead_end_valid_i,
    input logic          [   EntIdxW-1:0] ahead_end_idx_i,
    input logic                           ahead_end_gap_i,
    input logic                           rewind_valid_i,
    input logic                           retired_valid_i,
    input logic          [   EntIdxW-1:0] retired_idx_i,

    // Send state of the table
    input sch_qp_static_t [ActEntries-1:0]               fixed_i,
    input logic           [ActEntries-1:0][RingIdxW-1:0] sq_pi_i,
    input logic           [ActEntries-1:0][RingIdxW-1:0] fetch_idx_i,
    input logic           [ActEntries-1:0][RingIdxW-1:0] retire_idx_i,
    input logic           [ActEntries-1:0][RingIdxW-1:0] send_idx_i,
    input logic           [ActEntries-1:0][RingIdxW-1:0] drain_idx_i,
    input logic           [ActEntries-1:0][ MsgLenW-2:0] send_offset_i,
    input logic           [ActEntries-1:0][    PsnW-1:0] next_psn_i,
    input logic           [ActEntries-1:0][    PsnW-1:0] una_psn_i,

    // WQE lists and go-back-N state
    input logic [StoreCountW-1:0]                free_count_i,
    input logic [ ActEntries-1:0][ WqeListW-1:0] list_len_i,
    input logic [ ActEntries-1:0][ WqeListW-1:0] unsent_i,
    input logic [ ActEntries-1:0][ WqeListW-1:0] landed_i,
    input logic [ ActEntries-1:0][ WqeListW-1:0] started_unretired_i,
    input logic [ ActEntries-1:0][ WqeListW-1:0] rd_out_i,
    input logic [ ActEntries-1:0][          4:0] started_total_i,
    input logic [ ActEntries-1:0]                fetch_busy_i,
    input logic [ ActEntries-1:0][          3:0] jobs_i,
    input logic [ ActEntries-1:0][StoreIdxW-1:0] head_i,
    input logic [ ActEntries-1:0][StoreIdxW-1:0] send_ptr_i,
    input logic [ ActEntries-1:0]                rewind_wait_i,
    input logic [ ActEntries-1:0]                park_i,
    input logic [ ActEntries-1:0]                rnr_wait_i,
    // Entries with packets on their way to the link
    input logic [ ActEntries-1:0]                flight_i,

    // Entry conditions
    output logic        [ActEntries-1:0]                mid_wqe_o,
    output logic        [ActEntries-1:0]                busy_o,
    output logic        [ActEntries-1:0]                cool_o,
    output logic        [ActEntries-1:0]                err_wait_o,
    output logic        [ActEntries-1:0]                err_merge_o,
    output logic        [ActEntries-1:0][StoreIdxW-1:0] err_idx_o,
    output cqe_status_e [ActEntries-1:0]                err_status_o,
    output logic        [ActEntries-1:0]                pick_ready_o,
    output logic        [ActEntries-1:0]                fetch_want_o,
    output logic        [ActEntries-1:0]                exit_want_o,
    output logic        [ActEntries-1:0]                drain_want_o,
    output logic        [ActEntries-1:0]                err_want_o,

    // Park request to the timer wheel
    output logic               park_valid_o,
    output logic [EntIdxW-1:0] park_idx_o,

    // Held error NAK to requester completion
    output logic               nak_valid_o,
    output logic [EntIdxW-1:0] nak_idx_o
);

  localparam int unsigned IdleTickW = 10;
  // A wait of eight whole idle periods (25 us) before a park. ACKs under load were seen
  // to take up to 10 us, and a park of a QP whose ACK is only slow costs a resend.
  localparam logic [3:0] ParkAge = 4'd9;
  localparam logic [4:0] QuantumLimit = 5'(ResidencyQuantum);
  // READs and atomics outstanding are bounded by the initiator depth, not by this limit
  localparam logic [WqeListW-1:0] SentLimit = WqeListW'(SentWqeLimit);
  localparam logic [PsnW-1:0] WindowLimit = PsnW'(PsnWindow);
  // Every WQE that a QP may have sent and not retired
  localparam logic [WqeListW-1:0] HeldListLimit = WqeListW'(SentWqeLimit + MaxRdAtomic);

  typedef enum logic [1:0] {
    EntAdmit  = 2'd0,
    EntActive = 2'd1,
    EntExit   = 2'd2
  } ent_state_e;

  logic       [ActEntries-1:0]      valid_q;
  ent_state_e [ActEntries-1:0]      state_q;
  logic       [ActEntries-1:0]      busy_q;
  logic       [ActEntries-1:0]      cool_q;
  logic       [ActEntries-1:0]      hold_fence_q;
  logic       [ActEntries-1:0]      hold_rd_q;
  logic       [ActEntries-1:0]      halted_q;
  logic       [ActEntries-1:0]      leaving_q;
  logic       [ActEntries-1:0]      requeue_q;
  logic       [ActEntries-1:0]      drain_q;
  logic       [ActEntries-1:0]      idle_seen_q;
  logic       [ActEntries-1:0]      err_wait_q;
  logic       [ActEntries-1:0]      err_merge_q;
  logic       [ActEntries-1:0]      win_room_q;
  logic       [ActEntries-1:0]      park_asked_q;
  logic       [ActEntries-1:0]      woken_q;
  logic       [ActEntries-1:0]      held_q;
  logic       [ActEntries-1:0]      nak_armed_q;
  logic       [ActEntries-1:0]      nak_seen_q;
  logic       [ActEntries-1:0][3:0] wait_age_q;
  logic       [ IdleTickW-1:0]      idle_count_q;
  logic                             idle_tick;

  logic       [   EntIdxW-1:0]      seg_idx;
  logic       [   EntIdxW-1:0]      done_idx;

  assign seg_idx  = seg_upd_i.idx[EntIdxW-1:0];
  assign done_idx = job_done_i.idx[EntIdxW-1:0];

  // Free entries
  always_comb begin
    free_any_o = 1'b0;
    free_idx_o = '0;
    for (int e = ActEntries - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_any_o = 1'b1;
        free_idx_o = EntIdxW'(e);
      end
    end
  end

  // Idle tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  assign idle_tick = (idle_count_q == '1);

  // ---------------------------------------------------------------------------
  // Per-entry conditions
  // ---------------------------------------------------------------------------
  logic [ActEntries-1:0] active_ok;
  logic [ActEntries-1:0] mid_wqe;
  logic [ActEntries-1:0] quiet;
  logic [ActEntries-1:0] idle;
  logic [ActEntries-1:0] quantum_spent;
  logic [ActEntries-1:0] leave_halt;
  logic [ActEntries-1:0] leave_quantum;
  logic [ActEntries-1:0] leave_idle;
  logic [ActEntries-1:0] leave_park;
  logic [ActEntries-1:0] drain_allow;
  logic [ActEntries-1:0] drain_fetch;
  logic [ActEntries-1:0][RingIdxW-1:0] drain_distance;
  logic [ActEntries-1:0] leave_drain;
  logic [ActEntries-1:0] hold_release;
  logic [ActEntries-1:0] waiting;
  logic [ActEntries-1:0] waiting_q;
  logic [ActEntries-1:0] park_want;
  logic [ActEntries-1:0][PsnW-1:0] outstanding;
  logic [ActEntries-1:0] note_here;
  logic [ActEntries-1:0] note_requeue;
  logic [ActEntries-1:0] held_ok;
  logic [ActEntries-1:0] held_more;
  logic [ActEntries-1:0] nak_want;

  // The deferred ring's pending flag reaches every entry's pick, prefetch and
  // leave conditions, so it is registered. A cycle late it moves one pick,
  // prefetch, park request or exit by a cycle, which is harmless because the
  // flag only decides when an entry that has spent its quantum gives way.
  logic defer_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_pending_q <= 1'b0;
    end else begin
      defer_pending_q <= defer_pending_i;
    end
  end

  always_comb begin
    for (int e = 0; e < ActEntries; e++) begin
      active_ok[e] = valid_q[e] & (state_q[e] == EntActive) & ~halted_q[e] & ~leaving_q[e] &
          ~err_wait_q[e] & ~park_i[e] & ~held_q[e];
      held_ok[e] = valid_q[e] & (state_q[e] == EntActive) & held_q[e] & ~halted_q[e] &
          ~leaving_q[e];
      mid_wqe[e] = (send_offset_i[e] != '0);
      quiet[e] = ~busy_q[e] & ~cool_q[e] & (jobs_i[e] == '0) & ~fetch_busy_i[e];
      note_here[e] = note_upd_valid_i & (note_upd_idx_i == EntIdxW'(e));
      idle[e] = (list_len_i[e] == '0) & (sq_pi_i[e] == fetch_idx_i[e]) & ~note_here[e];
      // A doorbell that reaches an entry on its way out queues the QP again,
      // because the exit writes back the send state from before the note. A
      // parked QP picks the new index up at its wake instead.
      note_requeue[e] = note_here[e] & ~note_upd_drain_i & ~park_i[e];
      quantum_spent[e] = (started_total_i[e] >= QuantumLimit);

      // SQD: WQEs before the drain boundary may still be cut, retransmissions after a rewind
      // among them, because the send index never passes the boundary
      drain_allow[e] = ~drain_q[e] | (send_idx_i[e] != drain_idx_i[e]);
      // A QP readmitted in SQD fetches again the WQEs it had started
      drain_distance[e] = drain_idx_i[e] - fetch_idx_i[e];
      drain_fetch[e] = (drain_distance[e] != '0) & ~drain_distance[e][RingIdxW-1];

      // Never in the cycle of the entry's doorbell note, whose SQD boundary
      // then counts only the WQEs started before it
      pick_ready_o[e] = active_ok[e] & ~busy_q[e] & ~cool_q[e] & (landed_i[e] != '0) &
          ~hold_fence_q[e] & ~hold_rd_q[e] & ~rnr_wait_i[e] & ~rewind_wait_i[e] &
          ((fixed_i[e].svc != SvcRc) | win_room_q[e]) &
          (({1'b0, started_unretired_i[e]} < {1'b0, SentLimit} + {1'b0, rd_out_i[e]}) | mid_wqe[e]) &
          (~quantum_spent[e] | ~defer_pending_q | mid_wqe[e]) & drain_allow[e] & ~note_here[e];

      // An entry that holds an error NAK fetches every WQE the NAK may name
      held_more[e] = (sq_pi_i[e] != fetch_idx_i[e]) & (list_len_i[e] < HeldListLimit);

      fetch_want_o[e] = ((active_ok[e] & (unsent_i[e] == '0) & (~drain_q[e] | drain_fetch[e]) &
          (sq_pi_i[e] != fetch_idx_i[e]) & (~quantum_spent[e] | ~defer_pending_q)) |
          (held_ok[e] & held_more[e])) & ~fetch_busy_i[e] &
          (free_count_i >= StoreCountW'(PrefetchWqes));

      // Its fetch is over once nothing more comes or the store has no room,
      // though not with an empty list while WQEs wait for that room
      nak_want[e] = held_ok[e] & nak_armed_q[e] & ~fetch_busy_i[e] & ~fetch_want_o[e] &
          (~held_more[e] | (list_len_i[e] != '0));

      leave_halt[e] = valid_q[e] & (state_q[e] == EntActive) & halted_q[e] & ~leaving_q[e] &
          quiet[e];
      // An entry waiting out an RNR NAK in place stays until the wait is
      // over, because its exit would clear the wait in the context.
      leave_quantum[e] = active_ok[e] & quiet[e] & quantum_spent[e] & defer_pending_q &
          (started_unretired_i[e] == '0) & ~mid_wqe[e] & ~rnr_wait_i[e] & ~rewind_wait_i[e] &
          ~drain_q[e];
      // Drained once every WQE before the boundary is retired
      leave_drain[e] = active_ok[e] & quiet[e] & drain_q[e] & ~drain_allow[e] &
          (retire_idx_i[e] == send_idx_i[e]) & ~rnr_wait_i[e] & ~rewind_wait_i[e];
      leave_idle[e] = active_ok[e] & quiet[e] & idle[e] & (defer_pending_q | idle_seen_q[e]) &
          ~rewind_wait_i[e] & ~rnr_wait_i[e];
      leave_park[e] = valid_q[e] & (state_q[e] == EntActive) & park_i[e] & ~halted_q[e] &
          ~leaving_q[e] & quiet[e];

      exit_want_o[e] = valid_q[e] & (state_q[e] == EntActive) & leaving_q[e] &
          (list_len_i[e] == '0);
      drain_want_o[e] = valid_q[e] & (state_q[e] == EntActive) & leaving_q[e] &
          (list_len_i[e] != '0);
      err_want_o[e] = valid_q[e] & (state_q[e] == EntActive) & err_wait_q[e] & ~halted_q[e] &
          (list_len_i[e] != '0) & (head_i[e] == err_idx_o[e]) & (jobs_i[e] == '0) &
          ~busy_q[e] & ~cool_q[e];

      hold_release[e] = (hold_fence_q[e] & (rd_out_i[e] == '0)) |
          (hold_rd_q[e] & ((rd_out_i[e] == '0) | (rd_out_i[e] < fixed_i[e].max_rd_atomic)));

      outstanding[e] = next_psn_i[e] - una_psn_i[e];

      // An RC entry that can send nothing more and waits on acknowledgments
      // only, with no READ or atomic outstanding. The wait starts once the
      // builder has built or dropped its last packet, because the builder can
      // hold packets for tens of microseconds under load.
      waiting[e] = active_ok[e] & quiet[e] & (fixed_i[e].svc == SvcRc) & (outstanding[e] != '0) &
          (rd_out_i[e] == '0) & ~pick_ready_o[e] & ~fetch_want_o[e] & ~rnr_wait_i[e] &
          ~rewind_wait_i[e] & ~drain_q[e] & ~flight_i[e];
      // A QP woken early waits for the answer to its resend before it parks again, because
      // an answer that comes after that park only wakes it to resend the same packets.
      park_want[e] = waiting_q[e] & active_ok[e] & (wait_age_q[e] == ParkAge) & ~park_asked_q[e] &
          ~woken_q[e] & defer_pending_q & wake_room_i;
    end
  end

  // Lowest entry of a set
  function automatic logic [EntIdxW-1:0] lowest(logic [ActEntries-1:0] want);
    logic [EntIdxW-1:0] pick;
    pick = '0;
    for (int e = ActEntries - 1; e >= 0; e--) begin
      if (want[e]) begin
        pick = EntIdxW'(e);
      end
    end
    return pick;
  endfunction

  // Park requests, one at a time. An entry that has waited long enough while
  // another QP waits for an entry asks once per wait, and requester
  // completion decides.
  logic               park_any;
  logic [EntIdxW-1:0] park_pick;

  assign park_any  = |park_want;
  assign park_pick = lowest(park_want);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_o <= 1'b0;
    end else begin
      park_valid_o <= park_any;
    end
  end

  always_ff @(posedge clk) begin
    if (park_any) begin
      park_idx_o <= park_pick;
    end
  end

  // Held NAKs, one entry a cycle
  logic               nak_any;
  logic [EntIdxW-1:0] nak_pick;

  assign nak_any  = |nak_want;
  assign nak_pick = lowest(nak_want);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_valid_o <= 1'b0;
    end else begin
      nak_valid_o <= nak_any;
    end
  end

  always_ff @(posedge clk) begin
    if (nak_any) begin
      nak_idx_o <= nak_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-entry update
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < ActEntries; e++) begin : g_entry
    logic alloc_here;
    logic load_here;
    logic exit_here;
    logic free_here;
    logic pick_here;
    logic seg_here;
    logic done_err_here;
    logic walk_halt_here;
    logic rewind_here;
    logic retire_here;
    logic ahead_end_here;

    assign alloc_here = adm_alloc_valid_i & (adm_alloc_idx_i == EntIdxW'(e));
    assign load_here = adm_load_valid_i & (adm_load_idx_i == EntIdxW'(e));
    assign exit_here = adm_exit_valid_i & (adm_exit_idx_i == EntIdxW'(e));
    assign free_here = adm_free_valid_i & (adm_free_idx_i == EntIdxW'(e));
    assign pick_here = pick_valid_i & (pick_idx_i == EntIdxW'(e));
    assign seg_here = seg_upd_valid_i & (seg_idx == EntIdxW'(e));
    assign done_err_here = job_done_valid_i & (done_idx == EntIdxW'(e)) & job_done_i.error;
    assign walk_halt_here = walk_halt_valid_i & (walk_idx_i == EntIdxW'(e));
    assign rewind_here = rewind_valid_i & (walk_idx_i == EntIdxW'(e));
    assign retire_here = retired_valid_i & (retired_idx_i == EntIdxW'(e));
    assign ahead_end_here = ahead_end_valid_i & (ahead_end_idx_i == EntIdxW'(e));

    // A held NAK is asked for once the fetch is over. An ahead walk that
    // emptied the list without finding the NAK's WQE, while more WQEs wait to
    // be fetched, asks again after the next fetch. The entry stays held until
    // the walk fails a WQE or a rewind gives it a send point, for example the
    // implicit NAK of a READ that the walk stopped at.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[e]      <= 1'b0;
        nak_armed_q[e] <= 1'b0;
        nak_seen_q[e]  <= 1'b0;
      end else if (alloc_here) begin
        held_q[e]      <= 1'b0;
        nak_armed_q[e] <= 1'b0;
        nak_seen_q[e]  <= 1'b0;
      end else if (load_here) begin
        held_q[e]      <= adm_load_held_i;
        nak_armed_q[e] <= adm_load_held_i;
        nak_seen_q[e]  <= adm_load_held_i;
      end else begin
        if (nak_any && nak_pick == EntIdxW'(e)) begin
          nak_armed_q[e] <= 1'b0;
        end else if (ahead_end_here && held_q[e] && !ahead_end_gap_i && list_len_i[e] == '0 &&
                     held_more[e]) begin
          nak_armed_q[e] <= 1'b1;
        end
        if (walk_halt_here || rewind_here) begin
          held_q[e] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[e]      <= 1'b0;
        state_q[e]      <= EntAdmit;
        halted_q[e]     <= 1'b0;
        leaving_q[e]    <= 1'b0;
        requeue_q[e]    <= 1'b0;
        drain_q[e]      <= 1'b0;
        idle_seen_q[e]  <= 1'b0;
        busy_q[e]       <= 1'b0;
        cool_q[e]       <= 1'b0;
        hold_fence_q[e] <= 1'b0;
        hold_rd_q[e]    <= 1'b0;
        err_wait_q[e]   <= 1'b0;
        err_merge_q[e]  <= 1'b0;
        win_room_q[e]   <= 1'b0;
        wait_age_q[e]   <= '0;
        park_asked_q[e] <= 1'b0;
        waiting_q[e]    <= 1'b0;
        woken_q[e]      <= 1'b0;
      end else begin
        // The wait is registered once, which keeps the entry's pick and
        // prefetch conditions off the path into the request
        waiting_q[e] <= waiting[e];
        if (!waiting_q[e]) begin
          wait_age_q[e]   <= '0;
          park_asked_q[e] <= 1'b0;
        end else begin
          if (idle_tick && wait_age_q[e] != ParkAge) begin
            wait_age_q[e] <= wait_age_q[e] + 1'b1;
          end
          if (park_any && park_pick == EntIdxW'(e)) begin
            park_asked_q[e] <= 1'b1;
          end
        end

        win_room_q[e] <= (outstanding[e] < WindowLimit);
        cool_q[e]     <= seg_here;

        if (alloc_here) begin
          valid_q[e]      <= 1'b1;
          state_q[e]      <= EntAdmit;
          halted_q[e]     <= 1'b0;
          leaving_q[e]    <= 1'b0;
          requeue_q[e]    <= 1'b0;
          drain_q[e]      <= 1'b0;
          idle_seen_q[e]  <= 1'b0;
          hold_fence_q[e] <= 1'b0;
          hold_rd_q[e]    <= 1'b0;
          err_wait_q[e]   <= 1'b0;
          err_merge_q[e]  <= 1'b0;
        end else begin
          if (load_here) begin
            state_q[e] <= EntActive;
            drain_q[e] <= adm_load_drain_i;
            woken_q[e] <= adm_load_woken_i;
          end else if (retire_here) begin
            woken_q[e] <= 1'b0;
          end
          if (exit_here) begin
            state_q[e] <= EntExit;
          end
          if (free_here) begin
            valid_q[e] <= 1'b0;
          end

          if (dbc_epoch_hit_i[e] || walk_halt_here) begin
            halted_q[e] <= 1'b1;
          end

          if (leave_halt[e] || leave_quantum[e] || leave_idle[e] || leave_park[e] ||
              leave_drain[e]) begin
            leaving_q[e] <= 1'b1;
            requeue_q[e] <= (leave_quantum[e] & ~leave_halt[e] & ~leave_park[e]) | note_requeue[e];
          end else if (leaving_q[e] && note_requeue[e]) begin
            requeue_q[e] <= 1'b1;
          end

          // Every note names the queue's state: a drain note sets the boundary, any
          // other one lifts it
          if (note_here[e]) begin
            drain_q[e] <= note_upd_drain_i;
          end

          if (idle_tick) begin
            idle_seen_q[e] <= active_ok[e] & idle[e];
          end else if (!(active_ok[e] && idle[e])) begin
            idle_seen_q[e] <= 1'b0;
          end

          if (seg_here && seg_upd_i.action == SegHold) begin
            hold_fence_q[e] <= ~seg_upd_i.rd_atomic;
            hold_rd_q[e]    <= seg_upd_i.rd_atomic;
          end else if (hold_release[e] || rewind_here) begin
            hold_fence_q[e] <= 1'b0;
            hold_rd_q[e]    <= 1'b0;
          end

          // The first error of a QP is kept, except that a failed lookup of
          // an earlier packet replaces a check failure found at segmentation.
          if (done_err_here && (!err_wait_q[e] || !err_merge_q[e])) begin
            err_wait_q[e]  <= 1'b1;
            err_merge_q[e] <= 1'b1;
          end else if (seg_here && seg_upd_i.action == SegError && !err_wait_q[e]) begin
            err_wait_q[e]  <= 1'b1;
            err_merge_q[e] <= 1'b0;
          end else if (walk_halt_here || rewind_here) begin
            err_wait_q[e] <= 1'b0;
          end
        end

        if (pick_here) begin
          busy_q[e] <= 1'b1;
        end else if (seg_here) begin
          busy_q[e] <= 1'b0;
        end
      end
    end

    // Error record
    always_ff @(posedge clk) begin
      if (done_err_here && (!err_wait_q[e] || !err_merge_q[e])) begin
        err_idx_o[e]    <= job_done_i.store_idx;
        err_status_o[e] <= job_done_i.status;
      end else if (seg_here && seg_upd_i.action == SegError && !err_wait_q[e]) begin
        err_idx_o[e]    <= send_ptr_i[e];
        err_status_o[e] <= seg_upd_i.status;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ActEntries; e++) begin
      admitted_o[e] = valid_q[e] & (state_q[e] != EntAdmit);
      exiting_o[e]  = state_q[e] == EntExit;
    end
  end

  assign valid_o     = valid_q;
  assign requeue_o   = requeue_q;
  // An entry admitted with a held NAK raises no SQ drained event, because its
  // QP goes to ERR once the NAK is taken
  assign drain_o     = drain_q & ~nak_seen_q;
  assign mid_wqe_o   = mid_wqe;
  assign busy_o      = busy_q;
  assign cool_o      = cool_q;
  assign err_wait_o  = err_wait_q;
  assign err_merge_o = err_merge_q;

endmodule
