// Flush stream of the completion unit.
// Each flush note from the command unit becomes, in this order, a QP-fatal
// event, one flush-error CQE request per WQE of the send queue range and then
// of the receive queue range, and a last-WQE-reached event. CQE requests go out
// one a cycle through the unit's intake, and the closing event waits until the
// last of them has been served, so it lands behind the CQEs it reports.
module cps_cqe_flush
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Notes from the command unit
    input  logic      note_valid_i,
    output logic      note_ready_o,
    input  qp_flush_t note_i,

    // CQE requests into the intake
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output cqe_req_t req_o,
    input  logic     req_served_i,

    // Events into the write queue
    output logic                   event_valid_o,
    input  logic                   event_ready_i,
    output event_type_e            event_type_o,
    output qp_err_e                event_cause_o,
    output logic        [QpnW-1:0] event_qpn_o
);

  // Flush requests between the intake and the CQ stage: the intake queue holds
  // two, and one more can be in the stage
  localparam int unsigned InFlightW = 2;

  typedef enum logic [2:0] {
    FlIdle  = 3'd0,
    FlFatal = 3'd1,
    FlSend  = 3'd2,
    FlRecv  = 3'd3,
    FlLast  = 3'd4
  } flush_state_e;

  logic note_valid;
  logic note_pop;
  qp_flush_t note;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed
  logic [1:0] note_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cps_fifo #(
      .Width($bits(qp_flush_t)),
      .Depth(2)
  ) u_note_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(note_valid_i),
      .push_ready_o(note_ready_o),
      .push_data_i (note_i),
      .pop_valid_o (note_valid),
      .pop_ready_i (note_pop),
      .pop_data_o  (note),
      .count_o     (note_count)
  );

  flush_state_e                 state_q;
  flush_state_e                 state_d;
  logic         [ RingIdxW-1:0] index_q;
  logic         [ RingIdxW-1:0] index_d;
  logic         [InFlightW-1:0] in_flight_q;
  logic                         req_take;
  logic                         send_more;
  logic                         recv_more;

  assign req_take  = req_valid_o && req_ready_i;
  assign send_more = (index_q != note.sq_to);
  assign recv_more = (index_q != note.rq_to);

  // Next step of the note at the queue head
  always_comb begin
    state_d  = state_q;
    index_d  = index_q;
    note_pop = 1'b0;
    case (state_q)
      FlIdle: begin
        if (note_valid) begin
          state_d = note.fatal ? FlFatal : FlSend;
          index_d = note.sq_from;
        end
      end
      FlFatal: begin
        if (event_ready_i) begin
          state_d = FlSend;
        end
      end
      FlSend: begin
        if (!send_more) begin
          state_d = FlRecv;
          index_d = note.rq_from;
        end else if (req_take) begin
          index_d = index_q + 1'b1;
        end
      end
      FlRecv: begin
        if (!recv_more) begin
          state_d  = note.last_wqe ? FlLast : FlIdle;
          note_pop = !note.last_wqe;
        end else if (req_take) begin
          index_d = index_q + 1'b1;
        end
      end
      default: begin
        if (event_valid_o && event_ready_i) begin
          state_d  = FlIdle;
          note_pop = 1'b1;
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

  // Requests taken by the intake and not yet served
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (req_take != req_served_i) begin
      in_flight_q <= req_take ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  // Flush-error CQEs carry the QP, the queue and the WQE index
  always_comb begin
    req_valid_o   = ((state_q == FlSend) && send_more) || ((state_q == FlRecv) && recv_more);
    req_o         = '0;
    req_o.qpn     = note.qpn;
    req_o.wqe_idx = index_q;
    req_o.status  = StWrFlushErr;
    req_o.is_recv = (state_q == FlRecv);
    req_o.cqn     = (state_q == FlRecv) ? note.recv_cqn : note.send_cqn;
    req_o.opcode  = (state_q == FlRecv) ? CqeOpRecv : CqeOpSend;
  end

  assign event_valid_o = (state_q == FlFatal) || ((state_q == FlLast) && (in_flight_q == '0));
  assign event_type_o  = (state_q == FlFatal) ? EvQpFatal : EvLastWqeReached;
  assign event_cause_o = (state_q == FlFatal) ? note.cause : ErrNone;
  assign event_qpn_o   = note.qpn;

endmodule
