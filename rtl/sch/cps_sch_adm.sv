// Residency control of the send scheduler.
// Doorbell notes queue here and are taken in order: a note for an active QP
// only raises its producer index, a note for another QP is admitted through
// the context port (pin, lock, mark active) or sent to the deferred ring.
// The same context sequencer writes the send state back and unpins a QP that
// leaves the active table, one QP at a time. A QP parked for an RNR wait is
// written out with its resume point and wake tick, and goes to the wake list,
// or to the deferred ring while the list is full. Until its wake tick it is not
// admitted, whichever note brings it, and such a note moves it into the wake
// list when it is not listed and there is room, or back to the ring. A drain note
// for SQD stops an active QP at its next message boundary; the QP leaves once
// its sent WQEs are retired, and the exit, or a check under the lock for a QP
// that was not active, raises the SQ drained event. A QP whose context holds
// an error NAK is admitted at once in RTS or SQD, and every exit keeps the NAK.
module cps_sch_adm
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries = 64,
    parameter  int unsigned NoteDepth  = 8,
    parameter  int unsigned DeferDepth = 4,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1
) (
    input logic clk,
    input logic rst_n,

    // Doorbell unit
    input  logic       dbc_sch_note_valid_i,
    output logic       dbc_sch_note_ready_o,
    input  sq_note_t   dbc_sch_note_i,
    output logic       sch_dbc_defer_valid_o,
    input  logic       sch_dbc_defer_ready_i,
    output defer_req_t sch_dbc_defer_o,
    output logic       sch_dbc_room_o,
    input  logic       dbc_sch_defer_pending_i,

    // Wake list
    input  logic             wake_valid_i,
    output logic             wake_ready_o,
    input  logic [ QpnW-1:0] wake_qpn_i,
    output logic             wake_push_o,
    output logic [ QpnW-1:0] wake_push_qpn_o,
    output logic [TimeW-1:0] wake_push_tick_o,
    input  logic             wake_room_i,
    output logic [ QpnW-1:0] wake_find_qpn_o,
    input  logic             wake_found_i,
    input  logic [TimeW-1:0] tick_i,

    // Context port
    output logic     sch_ctx_req_valid_o,
    input  logic     sch_ctx_req_ready_i,
    output ctx_req_t sch_ctx_req_o,
    input  logic     ctx_sch_rsp_valid_i,
    input  ctx_rsp_t ctx_sch_rsp_i,

    // Table
    output logic           [      QpnW-1:0] note_qpn_o,
    input  logic                            note_hit_i,
    input  logic           [   EntIdxW-1:0] note_hit_idx_i,
    input  logic                            note_hit_exit_i,
    output logic                            note_upd_valid_o,
    output logic           [   EntIdxW-1:0] note_upd_idx_o,
    output logic           [  RingIdxW-1:0] note_upd_sq_pi_o,
    output logic                            note_upd_drain_o,
    input  logic                            free_any_i,
    input  logic           [   EntIdxW-1:0] free_idx_i,
    output logic                            adm_alloc_valid_o,
    output logic           [   EntIdxW-1:0] adm_alloc_idx_o,
    output logic           [      QpnW-1:0] adm_alloc_qpn_o,
    output logic                            adm_load_valid_o,
    output logic           [   EntIdxW-1:0] adm_load_idx_o,
    output sch_adm_load_t                   adm_load_o,
    output logic                            adm_exit_valid_o,
    output logic           [   EntIdxW-1:0] adm_exit_idx_o,
    output logic                            adm_free_valid_o,
    output logic           [   EntIdxW-1:0] adm_free_idx_o,
    input  logic           [ActEntries-1:0] exit_want_i,
    output logic           [   EntIdxW-1:0] exit_idx_o,
    input  sch_exit_info_t                  exit_info_i,

    // SQ drained events
    output logic            sch_cqe_drained_valid_o,
    input  logic            sch_cqe_drained_ready_i,
    output logic [QpnW-1:0] sch_cqe_drained_qpn_o,
    output logic [CqnW-1:0] sch_cqe_drained_cqn_o
);

  localparam logic [CtxBanks-1:0] ReqBank = 3'b010;

  typedef enum logic [4:0] {
    SeqIdle          = 5'd0,
    SeqAdmPinReq     = 5'd1,
    SeqAdmPinWait    = 5'd2,
    SeqAdmLockReq    = 5'd3,
    SeqAdmLockWait   = 5'd4,
    SeqAdmWriteReq   = 5'd5,
    SeqAdmWriteWait  = 5'd6,
    SeqAdmUnlockReq  = 5'd7,
    SeqAdmUnlockWait = 5'd8,
    SeqAdmUnpinReq   = 5'd9,
    SeqAdmUnpinWait  = 5'd10,
    SeqAdmDefer      = 5'd11,
    SeqExLockReq     = 5'd12,
    SeqExLockWait    = 5'd13,
    SeqExWriteReq    = 5'd14,
    SeqExWriteWait   = 5'd15,
    SeqExUnpinReq    = 5'd16,
    SeqExUnpinWait   = 5'd17,
    SeqRequeue       = 5'd18,
    SeqChkLockReq    = 5'd19,
    SeqChkLockWait   = 5'd20,
    SeqChkUnlockReq  = 5'd21,
    SeqChkUnlockWait = 5'd22
  } seq_state_e;

  // ---------------------------------------------------------------------------
  // Note queue
  // ---------------------------------------------------------------------------
  // Doorbell and wake notes share the queue. A wake note carries no
  // producer index, so it never raises one.
  typedef struct packed {
    logic     wake;
    sq_note_t note;
  } adm_note_t;

  logic      note_valid;
  logic      note_pop;
  sq_note_t  note;
  logic      note_wake;
  logic      note_room;
  logic      wake_take;
  logic      prefer_wake_q;
  adm_note_t note_in;

  assign wake_take            = wake_valid_i & note_room & (~dbc_sch_note_valid_i | prefer_wake_q);
  assign wake_ready_o         = wake_take;
  assign dbc_sch_note_ready_o = note_room & ~wake_take;

  always_comb begin
    note_in      = '0;
    note_in.wake = wake_take;
    note_in.note = dbc_sch_note_i;
    if (wake_take) begin
      note_in.note           = '0;
      note_in.note.qpn       = wake_qpn_i;
      note_in.note.from_ring = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_wake_q <= 1'b0;
    end else if (wake_take) begin
      prefer_wake_q <= 1'b0;
    end else if (wake_valid_i && dbc_sch_note_valid_i && dbc_sch_note_ready_o) begin
      prefer_wake_q <= 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Both queues are judged by their ready flags alone
  cps_fifo #(
      .Width($bits(adm_note_t)),
      .Depth(NoteDepth)
  ) u_note_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i((dbc_sch_note_valid_i & dbc_sch_note_ready_o) | wake_take),
      .push_ready_o(note_room),
      .push_data_i (note_in),
      .pop_valid_o (note_valid),
      .pop_ready_i (note_pop),
      .pop_data_o  ({note_wake, note}),
      .count_o     ()
  );

  // Deferred ring requests
  logic            defer_push;
  logic [QpnW-1:0] defer_qpn;
  logic            defer_room;

  cps_fifo #(
      .Width(QpnW),
      .Depth(DeferDepth)
  ) u_defer_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(defer_push),
      .push_ready_o(defer_room),
      .push_data_i (defer_qpn),
      .pop_valid_o (sch_dbc_defer_valid_o),
      .pop_ready_i (sch_dbc_defer_ready_i),
      .pop_data_o  (sch_dbc_defer_o.qpn),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Note decisions
  // ---------------------------------------------------------------------------
  seq_state_e                      state_q;
  logic                            prefer_exit_q;
  logic           [   EntIdxW-1:0] idx_q;
  logic           [      QpnW-1:0] qpn_q;
  logic           [CtxLineIdW-1:0] line_q;
  qpc_req_t                        req_bank_q;
  /* verilator lint_off UNUSEDSIGNAL */  // The QPN is kept in qpn_q
  sch_exit_info_t                  exit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            requeue_q;
  logic                            drained_q;
  logic           [      CqnW-1:0] drained_cqn_q;
  logic                            same_qp;

  logic                            seq_idle;
  logic                            seq_defer;
  logic                            note_raise;
  logic                            note_drop;
  logic                            note_defer;
  logic                            note_admit;
  logic                            note_check;
  logic                            start_admit;
  logic                            start_check;
  logic                            start_exit;
  logic                            exit_take;
  logic                            exit_ready;
  logic           [   EntIdxW-1:0] exit_gnt_idx;
  logic                            exit_pick_valid_q;
  logic           [   EntIdxW-1:0] exit_pick_idx_q;

  assign seq_idle = (state_q == SeqIdle);
  assign seq_defer = ((state_q == SeqAdmDefer) | (state_q == SeqRequeue)) & defer_room;
  assign exit_take = seq_idle & ~exit_pick_valid_q & (|exit_want_i);
  assign exit_ready = exit_pick_valid_q & exit_want_i[exit_pick_idx_q];

  assign note_qpn_o = note.qpn;

  // While the ring holds QPs, a fresh doorbell queues behind them so that the
  // ring keeps its order.
  assign note_raise = note_valid & note_hit_i & ~note_hit_exit_i & ~note_wake;
  assign note_drop = note_valid & note_hit_i & ~note_hit_exit_i & note_wake;
  // A drain note for a QP without an entry is never deferred or admitted, only
  // checked under the lock. Sequences that may end in a drained event start only
  // while the completion unit has room for it.
  assign note_defer = note_valid & ~note_hit_i & ~note.drain &
      (~free_any_i | (dbc_sch_defer_pending_i & ~note.from_ring)) & defer_room & ~seq_defer;
  assign note_admit = note_valid & ~note_hit_i & free_any_i & ~note.drain &
      ~(dbc_sch_defer_pending_i & ~note.from_ring);
  assign note_check = note_valid & ~note_hit_i & note.drain & sch_cqe_drained_ready_i;

  assign start_admit = seq_idle & note_admit & (~exit_ready | ~prefer_exit_q);
  assign start_check = seq_idle & note_check & (~exit_ready | ~prefer_exit_q);
  assign start_exit = seq_idle & exit_ready & ~start_admit & ~start_check &
      (sch_cqe_drained_ready_i | ~exit_info_i.drained);

  assign note_pop = note_raise | note_drop | note_defer | start_admit | start_check;

  assign note_upd_valid_o = note_raise;
  assign note_upd_idx_o = note_hit_idx_i;
  assign note_upd_sq_pi_o = note.sq_pi;
  assign note_upd_drain_o = note.drain;

  assign defer_push = seq_defer | note_defer;
  assign defer_qpn = seq_defer ? qpn_q : note.qpn;

  /* verilator lint_off PINCONNECTEMPTY */
  // The index alone names the winner
  cps_rr_arb #(
      .N(ActEntries)
  ) u_exit_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (exit_want_i),
      .gnt_o    (),
      .gnt_idx_o(exit_gnt_idx),
      .advance_i(exit_take)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The grant is registered, and the table reads the exit's send state by that
  // register, which keeps the pick over the table out of the read. A grant is taken
  // only while the sequencer is idle, so the register still names the entry
  // throughout its exit. The arbiter moves on as it grants, and a pick whose
  // entry no longer wants to leave is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_pick_valid_q <= 1'b0;
      exit_pick_idx_q   <= '0;
    end else if (exit_take) begin
      exit_pick_valid_q <= 1'b1;
      exit_pick_idx_q   <= exit_gnt_idx;
    end else if (start_exit || !exit_want_i[exit_pick_idx_q]) begin
      exit_pick_valid_q <= 1'b0;
    end
  end

  assign exit_idx_o = exit_pick_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_dbc_room_o <= 1'b0;
    end else begin
      sch_dbc_room_o <= free_any_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Context sequencer
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // The responder bank is not ours
  qpc_t rsp_qpc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rsp_ok;
  logic rsp_rts;
  logic rsp_sqd;
  logic rsp_waiting;
  logic rsp_ready;
  logic rsp_admit;
  logic rsp_nak_held;
  logic rsp_held;
  logic held_push;

  assign rsp_qpc = qpc_t'(ctx_sch_rsp_i.rdata);
  assign rsp_nak_held = (rsp_qpc.req.send_offset[1:0] != '0);
  assign rsp_ok = (ctx_sch_rsp_i.status == CtxRspOk);
  assign rsp_rts = (rsp_qpc.common.state == QpsRts);
  assign rsp_sqd = (rsp_qpc.common.state == QpsSqd);

  // A parked QP stays out until its wake tick, whichever note brings it. One
  // that entered SQD meanwhile comes back to finish the messages it had
  // started, and then drains. A QP holding an error NAK never waits.
  assign rsp_waiting = rsp_qpc.req.rnr_wait & expiry_after(rsp_qpc.req.expiry_tick, tick_i) &
      ~rsp_nak_held;
  assign rsp_ready = rsp_rts | (rsp_sqd & (rsp_qpc.req.rnr_wait | rsp_nak_held));
  assign rsp_admit = rsp_ready & ~rsp_waiting;
  assign rsp_held = rsp_ready & rsp_waiting;

  // A waiting QP that the wake list does not hold goes there, or back to the
  // deferred ring when the list is full, so that nothing loses its wake
  assign held_push = (state_q == SeqAdmLockWait) & ctx_sch_rsp_valid_i & rsp_ok & rsp_held &
      ~wake_found_i & wake_room_i;
  assign wake_find_qpn_o = qpn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= SeqIdle;
      prefer_exit_q <= 1'b0;
    end else begin
      if (start_admit || start_check) begin
        prefer_exit_q <= 1'b1;
      end else if (start_exit) begin
        prefer_exit_q <= 1'b0;
      end

      case (state_q)
        SeqIdle: begin
          if (start_admit) begin
            state_q <= SeqAdmPinReq;
          end else if (start_check) begin
            state_q <= SeqChkLockReq;
          end else if (start_exit) begin
            state_q <= SeqExLockReq;
          end
        end

        // Admission
        SeqAdmPinReq:     if (sch_ctx_req_ready_i) state_q <= SeqAdmPinWait;
        SeqAdmPinWait: begin
          if (ctx_sch_rsp_valid_i) begin
            case (ctx_sch_rsp_i.status)
              CtxRspOk:    state_q <= SeqAdmLockReq;
              CtxRspNoPin: state_q <= SeqAdmDefer;
              default:     state_q <= SeqIdle;
            endcase
          end
        end
        SeqAdmLockReq:    if (sch_ctx_req_ready_i) state_q <= SeqAdmLockWait;
        SeqAdmLockWait: begin
          if (ctx_sch_rsp_valid_i) begin
            if (!rsp_ok) begin
              state_q <= SeqAdmUnpinReq;
            end else if (rsp_admit) begin
              state_q <= SeqAdmWriteReq;
            end else begin
              state_q <= SeqAdmUnlockReq;
            end
          end
        end
        SeqAdmWriteReq:   if (sch_ctx_req_ready_i) state_q <= SeqAdmWriteWait;
        SeqAdmWriteWait:  if (ctx_sch_rsp_valid_i) state_q <= SeqIdle;
        SeqAdmUnlockReq:  if (sch_ctx_req_ready_i) state_q <= SeqAdmUnlockWait;
        SeqAdmUnlockWait: if (ctx_sch_rsp_valid_i) state_q <= SeqAdmUnpinReq;
        SeqAdmUnpinReq:   if (sch_ctx_req_ready_i) state_q <= SeqAdmUnpinWait;
        SeqAdmUnpinWait: begin
          if (ctx_sch_rsp_valid_i) begin
            state_q <= requeue_q ? SeqRequeue : SeqIdle;
          end
        end
        SeqAdmDefer:      if (defer_room) state_q <= SeqIdle;

        // Exit
        SeqExLockReq:   if (sch_ctx_req_ready_i) state_q <= SeqExLockWait;
        SeqExLockWait: begin
          if (ctx_sch_rsp_valid_i) begin
            state_q <= rsp_ok ? SeqExWriteReq : SeqExUnpinReq;
          end
        end
        SeqExWriteReq:  if (sch_ctx_req_ready_i) state_q <= SeqExWriteWait;
        SeqExWriteWait: if (ctx_sch_rsp_valid_i) state_q <= SeqExUnpinReq;
        SeqExUnpinReq:  if (sch_ctx_req_ready_i) state_q <= SeqExUnpinWait;
        SeqExUnpinWait: begin
          if (ctx_sch_rsp_valid_i) begin
            state_q <= requeue_q ? SeqRequeue : SeqIdle;
          end
        end
        SeqRequeue:     if (defer_room) state_q <= SeqIdle;

        // Drain check of a QP without an entry
        SeqChkLockReq:    if (sch_ctx_req_ready_i) state_q <= SeqChkLockWait;
        SeqChkLockWait: begin
          if (ctx_sch_rsp_valid_i) begin
            state_q <= rsp_ok ? SeqChkUnlockReq : SeqIdle;
          end
        end
        SeqChkUnlockReq:  if (sch_ctx_req_ready_i) state_q <= SeqChkUnlockWait;
        SeqChkUnlockWait: if (ctx_sch_rsp_valid_i) state_q <= SeqIdle;

        default: state_q <= SeqIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_admit || start_check) begin
      idx_q <= free_idx_i;
      qpn_q <= note.qpn;
    end else if (start_exit) begin
      idx_q  <= exit_pick_idx_q;
      qpn_q  <= exit_info_i.qpn;
      exit_q <= exit_info_i;
    end

    if (ctx_sch_rsp_valid_i) begin
      line_q <= ctx_sch_rsp_i.line;
    end

    if (state_q == SeqAdmLockWait && ctx_sch_rsp_valid_i) begin
      requeue_q               <= rsp_ok & rsp_held & ~wake_found_i & ~wake_room_i;
      req_bank_q              <= rsp_qpc.req;
      req_bank_q.active       <= 1'b1;
      req_bank_q.act_idx      <= 9'(idx_q);
      req_bank_q.rnr_wait     <= 1'b0;
      req_bank_q.timer_park   <= 1'b0;
      req_bank_q.park_started <= '0;
    end else if (state_q == SeqExLockWait && ctx_sch_rsp_valid_i) begin
      req_bank_q        <= rsp_qpc.req;
      req_bank_q.active <= 1'b0;
      if (same_qp) begin
        req_bank_q.next_psn    <= exit_q.next_psn;
        req_bank_q.send_idx    <= exit_q.send_idx;
        req_bank_q.send_offset <= exit_q.send_offset;
        req_bank_q.rnr_wait    <= exit_q.park;
        req_bank_q.act_idx     <= exit_q.retx_left;
        // Every exit keeps the error NAK that requester completion holds,
        // whose PSN sits in next_psn and whose status in the low offset bits.
        // The resume point it writes over is una_psn, which admission takes.
        if (rsp_nak_held) begin
          req_bank_q.next_psn         <= rsp_qpc.req.next_psn;
          req_bank_q.send_offset[1:0] <= rsp_qpc.req.send_offset[1:0];
        end
        // The wake tick is the context's own, which an answer that came during
        // the exit has already moved to its tick
        if (exit_q.park) begin
          req_bank_q.park_started <= exit_q.started;
        end
      end
      // The requeue flag is read live, because a doorbell note can reach the
      // entry after the exit has started. A QP that holds an error NAK and
      // does not park goes to the ring, so that admission takes the NAK.
      requeue_q <= (same_qp & exit_info_i.requeue & (rsp_qpc.req.sq_pi != exit_q.send_idx)) |
          (exit_q.park & ~wake_room_i) | (same_qp & rsp_nak_held & ~exit_q.park);
    end
  end

  // Requests
  always_comb begin
    sch_ctx_req_valid_o = 1'b0;
    sch_ctx_req_o       = '0;
    sch_ctx_req_o.kind  = CtxKindQp;
    sch_ctx_req_o.num   = qpn_q;
    sch_ctx_req_o.line  = line_q;
    sch_ctx_req_o.wdata = {CtxBankW'(0), req_bank_q, CtxBankW'(0)};
    case (state_q)
      SeqAdmPinReq: begin
        sch_ctx_req_valid_o = 1'b1;
        sch_ctx_req_o.op    = CtxOpPin;
      end
      SeqAdmLockReq, SeqExLockReq, SeqChkLockReq: begin
        sch_ctx_req_valid_o = 1'b1;
        sch_ctx_req_o.op    = CtxOpLock;
      end
      SeqAdmWriteReq, SeqExWriteReq: begin
        sch_ctx_req_valid_o    = 1'b1;
        sch_ctx_req_o.op       = CtxOpWriteUnlock;
        sch_ctx_req_o.wr_banks = ReqBank;
      end
      SeqAdmUnlockReq, SeqChkUnlockReq: begin
        sch_ctx_req_valid_o = 1'b1;
        sch_ctx_req_o.op    = CtxOpUnlock;
      end
      SeqAdmUnpinReq, SeqExUnpinReq: begin
        sch_ctx_req_valid_o = 1'b1;
        sch_ctx_req_o.op    = CtxOpUnpin;
      end
      default: begin
        sch_ctx_req_valid_o = 1'b0;
      end
    endcase
  end

  // A UC or UD QP can leave while the builder still owes completions of WQEs it
  // has cut, so sq_ci may lag, and the entry starts at send_idx instead. A
  // send_idx outside sq_ci to sq_pi was passed by a flush.
  logic [RingIdxW-1:0] rsp_sent_ahead;
  logic [RingIdxW-1:0] rsp_posted;

  assign rsp_sent_ahead = rsp_qpc.req.send_idx - rsp_qpc.req.sq_ci;
  assign rsp_posted = rsp_qpc.req.sq_pi - rsp_qpc.req.sq_ci;

  // Table updates
  always_comb begin
    adm_load_o = '0;
    adm_load_o.fixed.svc = rsp_qpc.common.svc;
    adm_load_o.fixed.mtu = rsp_qpc.common.mtu;
    adm_load_o.fixed.pkey_index = rsp_qpc.common.pkey_index;
    adm_load_o.fixed.remote_qpn = rsp_qpc.common.remote_qpn;
    adm_load_o.fixed.ahn = rsp_qpc.common.ahn;
    adm_load_o.fixed.pd = rsp_qpc.common.pd;
    adm_load_o.fixed.max_rd_atomic = (rsp_qpc.req.max_rd_atomic > 5'(MaxRdAtomic)) ?
        5'(MaxRdAtomic) : rsp_qpc.req.max_rd_atomic;
    adm_load_o.fixed.sq_base = rsp_qpc.req.sq_base;
    adm_load_o.fixed.sq_log_size = rsp_qpc.req.sq_log_size;
    adm_load_o.epoch = rsp_qpc.common.epoch;
    adm_load_o.sq_pi = rsp_qpc.req.sq_pi;
    adm_load_o.sq_ci = (rsp_qpc.common.svc != SvcRc && rsp_sent_ahead <= rsp_posted) ?
        rsp_qpc.req.send_idx : rsp_qpc.req.sq_ci;
    adm_load_o.fixed.timeout = rsp_qpc.req.timeout;
    adm_load_o.next_psn = rsp_nak_held ? rsp_qpc.req.una_psn : rsp_qpc.req.next_psn;
    adm_load_o.una_psn = rsp_qpc.req.una_psn;

    // A woken QP resumes inside its head WQE. A parked one resumes at
    // una_psn, which stands in for next_psn while that holds an error NAK.
    if (rsp_qpc.req.rnr_wait || rsp_nak_held) begin
      adm_load_o.send_offset = {rsp_qpc.req.send_offset[MsgLenW-2:2], 2'b00};
    end
    adm_load_o.drain = rsp_sqd;
    // Back from an RNR wait or a park that an answer ended early
    adm_load_o.woken = rsp_qpc.req.rnr_wait & ~rsp_qpc.req.timer_park;
    adm_load_o.drain_idx = rsp_qpc.req.sq_ci + RingIdxW'(rsp_qpc.req.park_started);
    // A QP without an entry keeps the rest of its retransmission in act_idx.
    // One that holds an error NAK sends nothing, so it resumes nothing.
    adm_load_o.held = rsp_nak_held;
    adm_load_o.retx_left = rsp_nak_held ? '0 : rsp_qpc.req.act_idx;
    adm_load_o.retx_started = rsp_qpc.req.park_started;
  end

  // A QP created again while its entry was leaving has a new epoch that no note
  // brought, and its exit then clears only the active flag, so the old send state
  // is not written over the new QP's. DESTROY_QP waits for the exit's write, so
  // this is a create without a destroy. A parked exit still goes to the wake list,
  // whose slot it holds, and the wake finds the new context.
  assign same_qp = (rsp_qpc.common.epoch == exit_info_i.epoch);

  // SQ drained: a QP in SQD that left by its drain, or that had no entry, no
  // RNR wait and nothing active when checked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= 1'b0;
    end else if (ctx_sch_rsp_valid_i && state_q == SeqChkLockWait) begin
      drained_q <= rsp_ok & (rsp_qpc.common.state == QpsSqd) & ~rsp_qpc.req.rnr_wait &
          ~rsp_qpc.req.active & ~rsp_nak_held;
    end else if (ctx_sch_rsp_valid_i && state_q == SeqExLockWait) begin
      drained_q <= rsp_ok & same_qp & (rsp_qpc.common.state == QpsSqd) & exit_q.drained &
          ~exit_q.park & ~rsp_nak_held;
    end
  end

  assign sch_cqe_drained_valid_o = drained_q & ctx_sch_rsp_valid_i &
      ((state_q == SeqChkUnlockWait) | (state_q == SeqExUnpinWait));
  assign sch_cqe_drained_qpn_o = qpn_q;
  assign sch_cqe_drained_cqn_o = drained_cqn_q;

  // The event goes to the event queue of the QP's send CQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_cqn_q <= '0;
    end else if (ctx_sch_rsp_valid_i && (state_q == SeqChkLockWait || state_q == SeqExLockWait)) begin
      drained_cqn_q <= rsp_qpc.common.send_cqn;
    end
  end

  // The parked QP joins the wake list while the exit holds its lock, so a lane
  // that sees it parked finds its slot. A wake note that fires before the
  // entry is free waits at the head of the note queue.
  assign wake_push_o = ((state_q == SeqExLockWait) & ctx_sch_rsp_valid_i & exit_q.park &
      wake_room_i) | held_push;
  assign wake_push_qpn_o = qpn_q;
  assign wake_push_tick_o = (rsp_ok & (same_qp | (state_q == SeqAdmLockWait))) ? expiry_unpack(
      rsp_qpc.req.expiry_tick, tick_i
  ) : exit_q.wake_tick;

  assign adm_alloc_valid_o = start_admit;
  assign adm_alloc_idx_o = free_idx_i;
  assign adm_alloc_qpn_o = note.qpn;
  assign adm_load_valid_o = (state_q == SeqAdmLockWait) & ctx_sch_rsp_valid_i & rsp_ok & rsp_admit;
  assign adm_load_idx_o = idx_q;
  assign adm_exit_valid_o = start_exit;
  assign adm_exit_idx_o = exit_pick_idx_q;
  assign adm_free_valid_o  = ((state_q == SeqAdmPinWait) & ctx_sch_rsp_valid_i &
                              (ctx_sch_rsp_i.status != CtxRspOk) &
                              (ctx_sch_rsp_i.status != CtxRspNoPin)) |
      ((state_q == SeqAdmUnpinWait) & ctx_sch_rsp_valid_i) |
      ((state_q == SeqAdmDefer) & defer_room) |
      ((state_q == SeqExUnpinWait) & ctx_sch_rsp_valid_i);
  assign adm_free_idx_o = idx_q;

endmodule
