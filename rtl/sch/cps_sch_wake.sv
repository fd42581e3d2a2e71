// Wake list of the send scheduler.
// A QP parked for an RNR wait or on its transport timer has left the active
// table, and its resume point and wake tick are in its context. The list
// keeps its QPN and wake tick until the timer-wheel tick reaches it, then
// hands the QPN to admission as a wake note. Admission pushes a QP under its
// context lock, at an exit or when it finds a waiting QP that is not listed,
// and a QP that finds the list full waits in the deferred ring instead. An
// early wake from requester completion marks the QP's slot due at once, so
// any number of early wakes can wait together.
module cps_sch_wake
  import cps_pkg::*;
#(
    parameter  int unsigned Entries = 16,
    localparam int unsigned SlotW   = $clog2(Entries),
    localparam int unsigned CountW  = $clog2(Entries + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [TimeW-1:0] tick_i,

    // Pushes from admission
    output logic             room_o,
    input  logic             push_valid_i,
    input  logic [ QpnW-1:0] push_qpn_i,
    input  logic [TimeW-1:0] push_tick_i,
    input  logic [ QpnW-1:0] find_qpn_i,
    output logic             found_o,

    // Early wake of a QP whose peer answered during its park
    input logic            early_valid_i,
    input logic [QpnW-1:0] early_qpn_i,

    // Wake note to admission
    output logic            wake_valid_o,
    input  logic            wake_ready_i,
    output logic [QpnW-1:0] wake_qpn_o
);

  logic [Entries-1:0]            valid_q;
  logic [Entries-1:0]            due_q;
  logic [Entries-1:0][ QpnW-1:0] qpn_q;
  logic [Entries-1:0][TimeW-1:0] tick_q;
  logic [ CountW-1:0]            count_q;

  // Free slot for the push and due slot for the wake
  logic                          free_any;
  logic [  SlotW-1:0]            free_slot;
  logic                          due_any;
  logic [  SlotW-1:0]            due_slot;
  logic                          wake_fire;
  logic [Entries-1:0]            early_q;
  logic [Entries-1:0]            tick_wait_q;
  logic [  TimeW-1:0]            push_tick_q;

  always_comb begin
    found_o   = 1'b0;
    free_any  = 1'b0;
    free_slot = '0;
    due_any   = 1'b0;
    due_slot  = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_any  = 1'b1;
        free_slot = SlotW'(i);
      end
      if (valid_q[i] && due_q[i]) begin
        due_any  = 1'b1;
        due_slot = SlotW'(i);
      end
      if (valid_q[i] && qpn_q[i] == find_qpn_i) begin
        found_o = 1'b1;
      end
    end
  end

  assign room_o       = (32'(count_q) < Entries);
  assign wake_valid_o = due_any;
  assign wake_qpn_o   = qpn_q[due_slot];
  assign wake_fire    = due_any & wake_ready_i;

  // Admission pushes a slot before it lets go of the context lock, so an
  // early wake that finds no slot has a wake note on its way already
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push_valid_i) - CountW'(wake_fire);
    end
  end

  // The wake tick is unpacked from the context in the push cycle, so it is
  // written a cycle later, and the slot cannot be due until then
  always_ff @(posedge clk) begin
    if (push_valid_i) begin
      push_tick_q <= push_tick_i;
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_slot
    logic             push_here;
    logic             pop_here;
    logic [TimeW-1:0] distance;

    assign push_here = push_valid_i & free_any & (free_slot == SlotW'(i));
    assign pop_here  = wake_fire & (due_slot == SlotW'(i));

    // Due once the tick is at or past the wake tick, across the wrap
    assign distance  = tick_i - tick_q[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[i] <= 1'b0;
        due_q[i] <= 1'b0;
        tick_wait_q[i] <= 1'b0;
        early_q[i] <= 1'b0;
      end else begin
        if (push_here) begin
          valid_q[i] <= 1'b1;
        end else if (pop_here) begin
          valid_q[i] <= 1'b0;
        end
        if (push_here || pop_here) begin
          early_q[i] <= 1'b0;
        end else if (early_valid_i && valid_q[i] && qpn_q[i] == early_qpn_i) begin
          early_q[i] <= 1'b1;
        end
        tick_wait_q[i] <= push_here;
        due_q[i] <= valid_q[i] & ~push_here & ~tick_wait_q[i] & (~distance[TimeW-1] | early_q[i]);
      end
    end

    always_ff @(posedge clk) begin
      if (push_here) begin
        qpn_q[i] <= push_qpn_i;
      end
      if (tick_wait_q[i]) begin
        tick_q[i] <= push_tick_q;
      end
    end
  end

endmodule
