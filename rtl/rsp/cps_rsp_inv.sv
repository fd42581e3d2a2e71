// Responder: invalidations of SENDs with Invalidate that wait for the translation unit.
// The lock stage queues a request here as it hands the SEND off and never waits for the
// invalidation engine. Until the engine accepts a request, later packets of the same QP that
// name its key index see the key as invalid. The room below tells the lock stage whether it
// may hand off another invalidation or a CQE that placement sets aside.
module cps_rsp_inv
  import cps_pkg::*;
#(
    parameter int unsigned Slots = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Hand-offs of the lock stage
    input  logic                    push_valid_i,
    input  mtt_inv_req_t            push_req_i,
    input  logic         [QpnW-1:0] push_qpn_i,
    // CQEs set aside in placement: hand-offs and those that have left
    input  logic                    side_push_i,
    input  logic         [QpnW-1:0] side_push_qpn_i,
    input  logic                    side_taken_i,
    // Receive CQEs that waited for an answer and have left placement
    input  logic                    inv_taken_i,
    // QPs whose epoch the command unit moved
    input  logic                    note_valid_i,
    output logic                    ordered_o,
    // Room for the lock stage, and whether its QP has CQEs set aside
    output logic                    inv_room_o,
    output logic                    cqe_room_o,
    output logic                    side_hit_o,
    // Key check of a later packet of the QP
    input  logic         [QpnW-1:0] check_qpn_i,
    /* verilator lint_off UNUSEDSIGNAL */  // key byte unused, index names the region
    input  logic         [KeyW-1:0] check_key_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    check_hit_o,
    // Translation unit
    output logic                    rsp_mtt_inv_req_valid_o,
    input  logic                    rsp_mtt_inv_req_ready_i,
    output mtt_inv_req_t            rsp_mtt_inv_req_o,
    output logic         [QpnW-1:0] rsp_mtt_inv_qpn_o
);

  localparam int unsigned SlotW = $clog2(Slots + 1);

  typedef struct packed {
    mtt_inv_req_t req;
    logic [QpnW-1:0] qpn;
  } inv_entry_t;

  // Requests not yet accepted, oldest in entry 0
  inv_entry_t [Slots-1:0] entry_q;
  logic [Slots-1:0] entry_valid_q;
  inv_entry_t push_entry;
  logic accept;

  assign push_entry = '{req: push_req_i, qpn: push_qpn_i};
  assign accept = rsp_mtt_inv_req_valid_o && rsp_mtt_inv_req_ready_i;
  assign rsp_mtt_inv_req_valid_o = entry_valid_q[0];
  assign rsp_mtt_inv_req_o = entry_q[0].req;
  assign rsp_mtt_inv_qpn_o = entry_q[0].qpn;

  cps_shift_q #(
      .Width($bits(inv_entry_t)),
      .Depth(Slots)
  ) u_requests (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push_valid_i),
      .push_data_i(push_entry),
      .pop_i      (accept),
      .data_o     (entry_q),
      .valid_o    (entry_valid_q)
  );

  // Key check against the requests not yet accepted
  always_comb begin
    check_hit_o = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      if (entry_valid_q[i] && entry_q[i].qpn == check_qpn_i &&
          entry_q[i].req.key[KeyW-1:8] == check_key_i[KeyW-1:8]) begin
        check_hit_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Room. An invalidation is held from its hand-off until its CQE leaves
  // placement. Its CQE and every later CQE of its QP are set aside in
  // placement until then, and the list below holds the QP of each from its
  // hand-off, in order, so it also tells the lock stage which CQEs to set
  // aside.
  // ---------------------------------------------------------------------------
  logic [SlotW-1:0] held_q;
  logic [Slots-1:0][QpnW-1:0] side_qpn_q;
  logic [Slots-1:0] side_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + SlotW'(push_valid_i) - SlotW'(inv_taken_i);
    end
  end

  cps_shift_q #(
      .Width(QpnW),
      .Depth(Slots)
  ) u_side_qpns (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (side_push_i),
      .push_data_i(side_push_qpn_i),
      .pop_i      (side_taken_i),
      .data_o     (side_qpn_q),
      .valid_o    (side_valid_q)
  );

  always_comb begin
    side_hit_o = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      if (side_valid_q[i] && side_qpn_q[i] == check_qpn_i) begin
        side_hit_o = 1'b1;
      end
    end
  end

  assign cqe_room_o = !side_valid_q[Slots-1];
  assign inv_room_o = (held_q < SlotW'(Slots));

  // Strict order while a QP with CQEs set aside has had its epoch moved, so
  // that a flush of its receive queue comes after them
  logic ordered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordered_q <= 1'b0;
    end else if (note_valid_i && side_valid_q != '0) begin
      ordered_q <= 1'b1;
    end else if (side_valid_q == '0) begin
      ordered_q <= 1'b0;
    end
  end

  assign ordered_o = ordered_q;

endmodule
