// Flush stream of the completion unit.
// Each flush note becomes a QP-fatal event, one flush-error CQE request a cycle
// for the send range and then the receive range, and a last-WQE-reached event.
// The receive range waits until the responder has posted the receive CQEs it
// owed when the note came, and the closing event, like an SQ drained event,
// waits until the intake queue ahead of it has drained. A drained event or a
// lost ring entry's event is taken between notes, or between two requests of a
// range, so it never waits for a long flush.
module cps_cqe_flush
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Notes from the command unit
    input  logic      note_valid_i,
    output logic      note_ready_o,
    input  qp_flush_t note_i,

    // SQ drained events from the scheduler
    input  logic            drained_valid_i,
    output logic            drained_ready_o,
    input  logic [QpnW-1:0] drained_qpn_i,
    input  logic [CqnW-1:0] drained_cqn_i,

    // CQE requests into the intake, and the intake queue's occupancy
    output logic           req_valid_o,
    input  logic           req_ready_i,
    output cqe_req_t       req_o,
    input  logic     [1:0] queue_next_i,
    input  logic           queue_pop_i,

    // Responder placement progress, and its CQEs taken by the intake
    input logic [RspSeqW-1:0] rsp_handed_i,
    input logic [RspSeqW-1:0] rsp_done_i,
    input logic [        2:0] rsp_queued_i,
    input logic               rsp_take_i,

    // Send CQEs still queued in requester completion, and its CQEs taken
    input logic [RqcCqeCountW-1:0] rqc_queued_i,
    input logic                    rqc_take_i,

    // QP events, which join the intake behind the requests ahead of them
    output logic                   event_valid_o,
    input  logic                   event_ready_i,
    output event_type_e            event_type_o,
    output qp_err_e                event_cause_o,
    output logic        [QpnW-1:0] event_qpn_o,
    output logic        [CqnW-1:0] event_cqn_o
);

  localparam int unsigned NoteDepth = 2;
  localparam int unsigned DrainedDepth = 4;
  localparam int unsigned RingDepth = 2;

  typedef enum logic [2:0] {
    FlIdle    = 3'd0,
    FlFatal   = 3'd1,
    FlSend    = 3'd2,
    FlRecv    = 3'd3,
    FlLast    = 3'd4,
    FlDrained = 3'd5,
    FlRsp     = 3'd6,
    FlRing    = 3'd7
  } flush_state_e;

  // Note and drained queues
  logic                 note_valid;
  logic                 note_pop;
  // Lost ring entries go to their own queue, so ring_error is always clear here
  /* verilator lint_off UNUSEDSIGNAL */
  qp_flush_t            note;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 drained_valid;
  logic                 drained_pop;
  logic      [QpnW-1:0] drained_qpn;
  logic      [CqnW-1:0] drained_cqn;
  logic                 note_push_ready;
  logic                 ring_push_ready;
  logic                 ring_valid;
  logic                 ring_pop;
  logic      [QpnW-1:0] ring_index;

  // A lost ring entry's note only carries its event, so it skips the flushes
  assign note_ready_o = note_i.ring_error ? ring_push_ready : note_push_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // The queues are judged by their flags
  cps_fifo #(
      .Width($bits(qp_flush_t)),
      .Depth(NoteDepth)
  ) u_note_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(note_valid_i && !note_i.ring_error),
      .push_ready_o(note_push_ready),
      .push_data_i (note_i),
      .pop_valid_o (note_valid),
      .pop_ready_i (note_pop),
      .pop_data_o  (note),
      .count_o     ()
  );

  cps_fifo #(
      .Width(QpnW + CqnW),
      .Depth(DrainedDepth)
  ) u_drained_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(drained_valid_i),
      .push_ready_o(drained_ready_o),
      .push_data_i ({drained_cqn_i, drained_qpn_i}),
      .pop_valid_o (drained_valid),
      .pop_ready_i (drained_pop),
      .pop_data_o  ({drained_cqn, drained_qpn}),
      .count_o     ()
  );

  cps_fifo #(
      .Width(QpnW),
      .Depth(RingDepth)
  ) u_ring_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(note_valid_i && note_i.ring_error),
      .push_ready_o(ring_push_ready),
      .push_data_i (note_i.qpn),
      .pop_valid_o (ring_valid),
      .pop_ready_i (ring_pop),
      .pop_data_o  (ring_index),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  flush_state_e                    state_q;
  flush_state_e                    state_d;
  logic         [    RingIdxW-1:0] index_q;
  logic         [    RingIdxW-1:0] index_d;
  logic         [             1:0] ahead_q;
  logic                            fence_start;
  logic                            req_take;
  logic                            event_take;
  logic                            send_more;
  logic                            recv_more;
  logic                            fenced;
  logic                            range_req;
  logic         [RqcCqeCountW-1:0] rqc_ahead_q;
  logic                            rqc_clear;
  logic                            send_go;
  logic                            drain_cut;
  logic                            ring_cut;
  logic                            cut_point;
  flush_state_e                    resume_q;
  logic         [     RspSeqW-1:0] rsp_mark_q;
  logic                            rsp_reached_q;
  logic         [     RspSeqW-1:0] rsp_lead;
  logic                            rsp_at_mark;
  logic                            rsp_caught_up;
  logic                            recv_empty;
  logic                            rsp_seen_q;
  logic         [             2:0] rsp_ahead_q;
  logic                            recv_start;
  logic                            recv_failed;

  assign req_take = req_valid_o && req_ready_i;
  assign event_take = event_valid_o && event_ready_i;
  assign send_more = (index_q != note.sq_to);
  assign recv_more = (index_q != note.rq_to);
  assign fenced = (state_q == FlLast) || (state_q == FlDrained);

  // An event cuts into a range only where no request is left offered
  assign range_req = ((state_q == FlSend) && send_go) || ((state_q == FlRecv) && recv_more);
  assign cut_point = (((state_q == FlSend) && send_more) || ((state_q == FlRecv) && recv_more)) &&
      (req_take || !range_req);
  assign ring_cut = ring_valid && cut_point;
  assign drain_cut = drained_valid && !ring_valid && cut_point;

  // Placement has finished every job handed to it before the note was taken
  assign rsp_lead = rsp_done_i - rsp_mark_q;
  assign rsp_at_mark = !rsp_lead[RspSeqW-1];
  assign rsp_caught_up = rsp_reached_q || rsp_at_mark;
  assign recv_start = rsp_seen_q && (rsp_ahead_q == '0);
  assign recv_empty = (note.rq_from == note.rq_to);

  // Next step of the note at the queue head, or of a drained event between notes
  always_comb begin
    state_d     = state_q;
    index_d     = index_q;
    note_pop    = 1'b0;
    drained_pop = 1'b0;
    ring_pop    = 1'b0;
    fence_start = 1'b0;
    case (state_q)
      FlIdle: begin
        if (ring_valid) begin
          state_d = FlRing;
        end else if (note_valid) begin
          state_d = note.fatal ? FlFatal : FlSend;
          index_d = note.sq_from;
        end else if (drained_valid) begin
          state_d     = FlDrained;
          fence_start = 1'b1;
        end
      end
      FlFatal: begin
        if (event_take) begin
          state_d = FlSend;
        end
      end
      FlSend: begin
        if (!send_more) begin
          state_d = FlRsp;
        end else if (req_take) begin
          index_d = index_q + 1'b1;
        end
        if (drain_cut) begin
          state_d     = FlDrained;
          fence_start = 1'b1;
        end
        if (ring_cut) begin
          state_d = FlRing;
        end
      end
      FlRecv: begin
        if (!recv_more) begin
          state_d     = note.last_wqe ? FlLast : FlIdle;
          note_pop    = !note.last_wqe;
          fence_start = note.last_wqe;
        end else if (req_take) begin
          index_d = index_q + 1'b1;
        end
        if (drain_cut) begin
          state_d     = FlDrained;
          fence_start = 1'b1;
        end
        if (ring_cut) begin
          state_d = FlRing;
        end
      end
      FlLast: begin
        if (event_take) begin
          state_d  = FlIdle;
          note_pop = 1'b1;
        end
      end
      FlRsp: begin
        if (recv_empty || recv_start) begin
          state_d = FlRecv;
          index_d = note.rq_from;
        end
      end
      FlRing: begin
        if (event_take) begin
          state_d  = resume_q;
          ring_pop = 1'b1;
        end
      end
      default: begin
        if (event_take) begin
          state_d     = resume_q;
          drained_pop = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FlIdle;
      index_q <= '0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
    end
  end

  // Where the stream goes on after a cut-in event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_q <= FlIdle;
    end else if ((state_q != FlDrained) && (state_q != FlRing)) begin
      resume_q <= state_q;
    end
  end

  // Responder fence of the receive range: the placement count at the note, then
  // the receive CQEs still queued in the responder once placement got there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_mark_q <= '0;
    end else if (state_q == FlIdle) begin
      rsp_mark_q <= rsp_handed_i;
    end
  end

  // The done count names the oldest job not finished, so it jumps when an older
  // job finishes after younger ones. It trails the handed count by less than
  // half the count range, so we take it as at or past the mark while the top
  // bit of its lead is clear. A long send range lets it run further and wrap,
  // so we keep a flag from the first cycle it got there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_reached_q <= 1'b0;
    end else if (state_q == FlIdle) begin
      rsp_reached_q <= 1'b0;
    end else if (rsp_at_mark) begin
      rsp_reached_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_seen_q  <= 1'b0;
      rsp_ahead_q <= '0;
    end else if (state_q != FlRsp) begin
      rsp_seen_q <= 1'b0;
    end else if (!rsp_seen_q) begin
      rsp_seen_q  <= rsp_caught_up;
      rsp_ahead_q <= rsp_queued_i - 3'(rsp_take_i);
    end else if (rsp_take_i && rsp_ahead_q != '0) begin
      rsp_ahead_q <= rsp_ahead_q - 1'b1;
    end
  end

  // Requester completion posts send CQEs after the QP's unlock, so those it
  // held when a note or drained event came up must reach the intake queue
  // first. An event fence starts counting the queue only once they are in.

  assign rqc_clear = (rqc_ahead_q == '0);
  assign send_go   = send_more & rqc_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rqc_ahead_q <= '0;
    end else if (state_q == FlIdle || drain_cut) begin
      rqc_ahead_q <= rqc_queued_i - RqcCqeCountW'(rqc_take_i);
    end else if (rqc_take_i && !rqc_clear) begin
      rqc_ahead_q <= rqc_ahead_q - 1'b1;
    end
  end

  // Requests in the intake queue ahead of a fenced event, counted down as the CQ
  // stage serves them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else if (fence_start || (fenced && !rqc_clear)) begin
      ahead_q <= queue_next_i;
    end else if (queue_pop_i && ahead_q != '0) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // The receive WQE of a message cut by a failed placement write is the first
  // of its range
  assign recv_failed = (state_q == FlRecv) && note.recv_failed && (index_q == note.rq_from);

  // Flush-error CQEs carry the QP, the queue and the WQE index
  always_comb begin
    req_valid_o   = range_req;
    req_o         = '0;
    req_o.qpn     = note.qpn;
    req_o.wqe_idx = index_q;
    req_o.status  = recv_failed ? StLocProtErr : StWrFlushErr;
    req_o.is_recv = (state_q == FlRecv);
    req_o.cqn     = (state_q == FlRecv) ? note.recv_cqn : note.send_cqn;
    req_o.opcode  = (state_q == FlRecv) ? CqeOpRecv : CqeOpSend;
  end

  assign event_valid_o = ((state_q == FlFatal) && rqc_clear) || (state_q == FlRing) ||
      (fenced && (ahead_q == '0) && rqc_clear);

  always_comb begin
    case (state_q)
      FlFatal: event_type_o = EvQpFatal;
      FlRing:  event_type_o = EvDeferRingError;
      FlLast:  event_type_o = EvLastWqeReached;
      default: event_type_o = EvSqDrained;
    endcase
  end

  always_comb begin
    event_cause_o = ErrNone;
    event_qpn_o   = note.qpn;
    event_cqn_o   = note.send_cqn;
    case (state_q)
      FlFatal: event_cause_o = note.cause;
      FlRing: begin
        event_cause_o = ErrHostBus;
        event_qpn_o   = ring_index;
        event_cqn_o   = '0;
      end
      FlDrained: begin
        event_qpn_o = drained_qpn;
        event_cqn_o = drained_cqn;
      end
      default: ;
    endcase
  end

endmodule
