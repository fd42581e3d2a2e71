// Atomics open per QP. A new atomic handed to the read responder is counted
// against its QP until the read responder reports its write acknowledged.
// The lock stage looks a packet's QP up here, and placement holds a SEND or
// WRITE of a QP with an atomic open until the atomics counted before it are
// done. Atomics counted after it are not waited for, because they reach the
// read responder only once its writes are issued.
module cps_rsp_hold
  import cps_pkg::*;
  import cps_rsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // A new atomic of a QP
    input  logic            open_valid_i,
    input  logic [QpnW-1:0] open_qpn_i,
    output logic            open_room_o,

    // Its write is acknowledged
    input logic            done_valid_i,
    input logic [QpnW-1:0] done_qpn_i,

    // Lookups. The lock stage's QP gets its entry and the done count that
    // ends its wait, and placement's head asks with both.
    input  logic [      QpnW-1:0] lock_qpn_i,
    output logic                  lock_open_o,
    output logic                  lock_room_o,
    output logic [  HoldIdxW-1:0] lock_idx_o,
    output logic [HoldCountW-1:0] lock_target_o,
    input  logic [      QpnW-1:0] place_qpn_i,
    input  logic [  HoldIdxW-1:0] place_idx_i,
    input  logic [HoldCountW-1:0] place_target_i,
    output logic                  place_open_o
);

  localparam int unsigned Entries = HoldEntries;
  localparam int unsigned CountW = HoldCountW;
  localparam int unsigned IdxW = HoldIdxW;

  logic [Entries-1:0][CountW-1:0] count_q;
  logic [Entries-1:0][CountW-1:0] done_q;
  logic [Entries-1:0][  QpnW-1:0] qpn_q;
  logic [Entries-1:0]             live;
  logic [Entries-1:0]             open_hit;
  logic [Entries-1:0]             done_hit;
  logic                           open_any;
  logic                           free_any;
  logic [   IdxW-1:0]             free_idx;

  always_comb begin
    open_any = 1'b0;
    free_any = 1'b0;
    free_idx = '0;
    lock_open_o = 1'b0;
    lock_idx_o = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      live[e] = count_q[e] != '0;
      open_hit[e] = live[e] && qpn_q[e] == open_qpn_i;
      done_hit[e] = live[e] && qpn_q[e] == done_qpn_i;
      open_any = open_any || open_hit[e];
      if (live[e] && qpn_q[e] == lock_qpn_i) begin
        lock_open_o = 1'b1;
        lock_idx_o  = IdxW'(e);
      end
      if (!live[e]) begin
        free_any = 1'b1;
        free_idx = IdxW'(e);
      end
    end
  end

  assign open_room_o = open_any || free_any;

  // Room for the lock stage's QP. No other atomic is counted between its
  // start and its hand-off, so the room it sees at the start is still there.
  assign lock_room_o = lock_open_o || free_any;

  // The done count runs on across reuse of an entry, so a target taken before
  // the entry was freed is already met if the same QP takes it again
  assign lock_target_o = done_q[lock_idx_o] + count_q[lock_idx_o];
  assign place_open_o = live[place_idx_i] && qpn_q[place_idx_i] == place_qpn_i &&
      done_q[place_idx_i] != place_target_i;

  // An open and a done of one entry in a cycle cancel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      done_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        logic up;
        logic down;
        up   = open_valid_i && (open_any ? open_hit[e] : free_idx == IdxW'(e));
        down = done_valid_i && done_hit[e];
        if (up && !down) begin
          count_q[e] <= count_q[e] + 1'b1;
        end else if (down && !up) begin
          count_q[e] <= count_q[e] - 1'b1;
        end
        if (down) begin
          done_q[e] <= done_q[e] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (open_valid_i && !open_any && free_idx == IdxW'(e)) begin
        qpn_q[e] <= open_qpn_i;
      end
    end
  end

endmodule
