// Job intake of the command sequencer: round robin over error requests, commands,
// ring appends, ring pops, doorbells, lost ring writes, a parked job and the walk
// over QPs that owe a ring entry, and the job registers
module cps_dbc_take
  import cps_pkg::*;
  import cps_dbc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic idle_i,

    input  logic        err_valid_i,
    output logic        err_ready_o,
    input  qp_err_req_t err_req_i,
    input  logic        err_send_side_i,

    input  logic            cmd_valid_i,
    output logic            cmd_ready_o,
    input  logic [     7:0] cmd_opcode_i,
    input  logic [QpnW-1:0] cmd_num_i,

    input  logic       defer_valid_i,
    output logic       defer_ready_o,
    input  defer_req_t defer_req_i,
    input  logic       ring_full_i,
    input  logic       ring_pending_i,
    input  logic       sch_dbc_room_i,

    input  logic      db_valid_i,
    output logic      db_ready_o,
    input  db_entry_t db_entry_i,

    input logic note_push_ready_i,
    input logic flush_busy_i,

    input  logic            lost_valid_i,
    input  logic [QpnW-1:0] lost_index_i,
    input  logic [QpnW-1:0] lost_qpn_i,
    output logic            lost_pop_o,
    input  logic            ring_room_i,

    // A command that found the ring blocked, held here until it can run again
    input  logic park_i,
    output logic park_valid_o,

    // A QP that owes its flush and found the ring blocked
    input  logic            owe_i,
    input  logic [QpnW-1:0] owe_num_i,
    output logic            owed_valid_o,

    output logic                   take_o,
    output job_e                   job_o,
    output logic    [    QpnW-1:0] num_o,
    output logic    [RingIdxW-1:0] index_o,
    output logic                   send_side_o,
    output qp_err_e                cause_o,
    output logic                   msg_open_o
);

  // Job classes in arbitration order
  localparam int unsigned ClassErr = 0;
  localparam int unsigned ClassCmd = 1;
  localparam int unsigned ClassAppend = 2;
  localparam int unsigned ClassPop = 3;
  localparam int unsigned ClassDb = 4;
  localparam int unsigned ClassLost = 5;
  localparam int unsigned ClassPark = 6;
  localparam int unsigned ClassOwed = 7;
  localparam int unsigned Classes = 8;

  logic    [        Classes-1:0] class_req;
  logic    [        Classes-1:0] class_gnt;
  logic    [$clog2(Classes)-1:0] class_idx;

  logic                          park_valid_q;
  job_e                          park_job_q;
  logic    [           QpnW-1:0] park_num_q;
  logic    [       RingIdxW-1:0] park_index_q;

  logic                          owed_valid_q;
  logic    [           QpnW-1:0] owed_first_q;
  logic    [           QpnW-1:0] owed_last_q;

  // Jobs that can end in a scheduler note start only with a free note slot, so the
  // sequencer never waits on the scheduler and keeps taking its ring appends. A
  // pop can end in an owed flush, so it also waits for the flush note register.
  // Errors are never held back, because the completion unit may be waiting for
  // its error queue to drain before it can take the flush note ahead of them.
  // An append waits for ring room, which the host's answers to ring writes
  // and the pops free. A job that finds no room does not wait for it either.
  // A REQUEUE_QP is parked here, and a QP that owes its flush joins the range
  // of QPs that the intake walks once the ring has room.
  assign class_req[ClassErr] = err_valid_i;
  assign class_req[ClassCmd] = cmd_valid_i && note_push_ready_i;
  assign class_req[ClassAppend] = defer_valid_i && !ring_full_i && ring_room_i;
  assign class_req[ClassPop] = ring_pending_i && sch_dbc_room_i && note_push_ready_i &&
      !flush_busy_i;
  assign class_req[ClassDb] = db_valid_i && ((db_entry_i.kind != DbSq) || note_push_ready_i);
  // A lost ring write queues its QP again, so it waits for a ring with room
  assign class_req[ClassLost] = lost_valid_i && !flush_busy_i && !ring_full_i;
  assign class_req[ClassPark] = park_valid_q && !ring_full_i && ring_room_i;
  assign class_req[ClassOwed] = owed_valid_q && !ring_full_i && ring_room_i;

  cps_rr_arb #(
      .N(Classes)
  ) u_class_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (idle_i ? class_req : '0),
      .gnt_o    (class_gnt),
      .gnt_idx_o(class_idx),
      .advance_i(take_o)
  );

  assign take_o        = |class_gnt;
  assign err_ready_o   = class_gnt[ClassErr];
  assign cmd_ready_o   = class_gnt[ClassCmd];
  assign defer_ready_o = class_gnt[ClassAppend];
  assign db_ready_o    = class_gnt[ClassDb];
  assign lost_pop_o    = class_gnt[ClassLost];

  // Parked job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= 1'b0;
    end else if (park_i || class_gnt[ClassPark]) begin
      park_valid_q <= park_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_job_q <= JobNop;
      park_num_q <= '0;
      park_index_q <= '0;
    end else if (park_i) begin
      park_job_q <= job_o;
      park_num_q <= num_o;
      park_index_q <= index_o;
    end
  end

  assign park_valid_o = park_valid_q;

  // Owed ring entries. The range only widens while QPs join it, so any number of
  // QPs can owe an entry at once. The walk visits one QP per job and appends it
  // only if it still owes its flush without an entry. A QP joins while the
  // sequencer holds a job and a step starts only while it is idle, so the two
  // never fall in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_valid_q <= 1'b0;
      owed_first_q <= '0;
      owed_last_q  <= '0;
    end else if (owe_i) begin
      owed_valid_q <= 1'b1;
      if (!owed_valid_q || (owe_num_i < owed_first_q)) owed_first_q <= owe_num_i;
      if (!owed_valid_q || (owe_num_i > owed_last_q)) owed_last_q <= owe_num_i;
    end else if (class_gnt[ClassOwed]) begin
      owed_valid_q <= (owed_first_q != owed_last_q);
      owed_first_q <= owed_first_q + 1'b1;
    end
  end

  assign owed_valid_o = owed_valid_q;

  // Job registers
  job_e                   job_d;
  logic    [    QpnW-1:0] num_d;
  logic    [RingIdxW-1:0] index_d;
  logic                   send_side_d;
  qp_err_e                cause_d;
  logic                   msg_open_d;

  always_comb begin
    job_d = JobPop;
    num_d = '0;
    index_d = '0;
    send_side_d = 1'b0;
    cause_d = err_req_i.cause;
    msg_open_d = err_req_i.msg_open;
    case (32'(class_idx))
      ClassErr: begin
        job_d = JobErr;
        num_d = err_req_i.qpn;
        send_side_d = err_send_side_i;
      end
      ClassCmd: begin
        job_d = command_job(cmd_opcode_i);
        num_d = cmd_num_i;
      end
      ClassAppend: begin
        job_d = JobAppend;
        num_d = defer_req_i.qpn;
      end
      ClassPop: ;
      ClassLost: begin
        job_d   = JobRingLost;
        num_d   = lost_qpn_i;
        index_d = RingIdxW'(lost_index_i);
      end
      ClassPark: begin
        job_d   = park_job_q;
        num_d   = park_num_q;
        index_d = park_index_q;
      end
      ClassOwed: begin
        job_d = JobOwedAppend;
        num_d = owed_first_q;
      end
      default: begin
        job_d   = doorbell_job(db_entry_i.kind);
        num_d   = db_entry_i.num;
        index_d = db_entry_i.index;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_o <= JobNop;
      num_o <= '0;
      index_o <= '0;
      send_side_o <= 1'b0;
      cause_o <= ErrNone;
      msg_open_o <= 1'b0;
    end else if (take_o) begin
      job_o <= job_d;
      num_o <= num_d;
      index_o <= index_d;
      send_side_o <= send_side_d;
      cause_o <= cause_d;
      msg_open_o <= msg_open_d;
    end
  end

endmodule
