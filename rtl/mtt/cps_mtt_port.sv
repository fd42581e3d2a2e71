// Lookup ring of one translation port.
// Lookups enter at the tail and leave from the head in request order, while
// the oldest one that is ready is offered to the pipeline. Each entry follows
// its lookup through the pipeline, waits there for fills and keeps its answer
// until it reaches the head. The port also tells the invalidation engine
// whether it holds a lookup of the key under invalidation and when the last
// one it must wait for is taken.
module cps_mtt_port
  import cps_pkg::*;
  import cps_mtt_int_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic alive_i,

    // Lookup port
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  mtt_req_t req_i,
    output logic     rsp_valid_o,
    input  logic     rsp_ready_i,
    output mtt_rsp_t rsp_o,
    input  logic     cancel_i,

    // Oldest ready lookup, and its start at stage 0
    output logic                   pick_valid_o,
    output logic     [LookupW-1:0] pick_lookup_o,
    output mtt_req_t               pick_req_o,
    output logic                   pick_phase2_o,
    input  logic                   pick_take_i,

    // Stage 1 and stage 4 outcomes of this port's lookups
    input logic               s1_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // A one-lookup port uses only the low bit of a lookup number
    input logic [LookupW-1:0] s1_lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               s1_retry_i,
    input logic               s1_park_i,
    input logic               key_event_i,

    input  logic                     s4_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the low PtrW bits are read
    input  logic     [  LookupW-1:0] s4_lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     s4_retry_i,
    input  logic                     s4_second_pass_i,
    input  logic                     s4_park_i,
    input  logic                     s4_answer_i,
    input  mtt_rsp_t                 s4_rsp_i,
    input  logic     [HostAddrW-1:0] s4_seg0_addr_i,
    output logic     [HostAddrW-1:0] s4_saved_seg0_o,
    input  logic                     xlate_event_i,

    // Invalidation
    input  logic               hold_i,
    /* verilator lint_off UNUSEDSIGNAL */  // A one-lookup port reports its take without counting from the hold
    input  logic               hold_start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [KeyIdxW-1:0] hold_idx_i,
    input  logic [KeyIdxW-1:0] active_idx_i,
    output logic               active_o,
    output logic               take_o
);

  localparam int unsigned Depth = port_lookups(PORT);
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] PtrMask = PtrW'(Depth - 1);

  typedef enum logic [2:0] {
    PortIdle    = 3'd0,
    PortReady   = 3'd1,
    PortBusy    = 3'd2,
    PortWaitKey = 3'd3,
    PortWaitPt  = 3'd4,
    PortAnswer  = 3'd5
  } port_state_e;

  port_state_e [Depth-1:0]                state_q;
  logic        [Depth-1:0]                killed_q;
  mtt_req_t    [Depth-1:0]                req_q;
  logic        [Depth-1:0]                phase2_q;
  logic        [Depth-1:0][HostAddrW-1:0] seg0_addr_q;
  mtt_rsp_t    [Depth-1:0]                rsp_q;
  logic        [ PtrW-1:0]                head_q;
  logic        [ PtrW-1:0]                tail_q;
  logic        [   PtrW:0]                count_q;
  logic        [Depth-1:0]                ready;
  logic        [Depth-1:0]                live;
  logic        [Depth-1:0]                active;
  logic        [ PtrW-1:0]                pick;
  logic                                   found;
  logic                                   push;
  logic                                   retire;
  logic                                   cancel;
  logic        [ PtrW-1:0]                head_next;
  logic        [ PtrW-1:0]                tail_next;
  logic        [ PtrW-1:0]                probe;

  assign head_next = (head_q + 1'b1) & PtrMask;
  assign tail_next = (tail_q + 1'b1) & PtrMask;

  // Reads at the ring positions. A one-entry port reads its entry directly.
  port_state_e head_state;
  port_state_e tail_state;
  mtt_rsp_t    head_rsp;

  if (Depth == 1) begin : g_one_read
    assign head_state      = state_q[0];
    assign tail_state      = state_q[0];
    assign head_rsp        = rsp_q[0];
    assign pick_req_o      = req_q[0];
    assign pick_phase2_o   = phase2_q[0];
    assign s4_saved_seg0_o = seg0_addr_q[0];
  end else begin : g_ring_read
    assign head_state      = state_q[head_q];
    assign tail_state      = state_q[tail_q];
    assign head_rsp        = rsp_q[head_q];
    assign pick_req_o      = req_q[pick];
    assign pick_phase2_o   = phase2_q[pick];
    assign s4_saved_seg0_o = seg0_addr_q[PtrW'(s4_lookup_i)];
  end

  assign req_ready_o = alive_i && (32'(count_q) < Depth) && (tail_state == PortIdle);
  assign push = req_valid_i && req_ready_o;
  assign cancel = cancel_i && (count_q != '0);
  assign retire = cancel || (rsp_valid_o && rsp_ready_i);

  assign rsp_valid_o = (count_q != '0) && (head_state == PortAnswer);
  assign rsp_o = head_rsp;

  for (genvar lookup = 0; lookup < Depth; lookup++) begin : g_lookup
    assign ready[lookup] = (state_q[lookup] == PortReady) &&
        !(hold_i && req_q[lookup].key[KeyW-1:KeyW-KeyIdxW] == hold_idx_i);
    assign live[lookup] = (state_q[lookup] != PortIdle) && !killed_q[lookup];
    assign active[lookup] = live[lookup] &&
        (req_q[lookup].key[KeyW-1:KeyW-KeyIdxW] == active_idx_i);
  end

  // Oldest waiting lookup first
  always_comb begin
    pick  = head_q;
    found = 1'b0;
    for (int unsigned offset = 0; offset < Depth; offset++) begin
      probe = (head_q + PtrW'(offset)) & PtrMask;
      if (!found && ready[probe]) begin
        pick  = probe;
        found = 1'b1;
      end
    end
  end

  assign pick_valid_o = found;
  assign pick_lookup_o = LookupW'(pick);
  assign active_o = (active != '0);

  // What the invalidation engine waits for
  if (Depth == 1) begin : g_single
    assign take_o = retire;
  end else begin : g_ring
    // At acceptance the take is reported only once no lookup of the key
    // is left behind the head. From the next cycle on, the engine waits for
    // every lookup that was in the ring then, which covers those of its key.
    logic             armed_q;
    logic [   PtrW:0] left_q;
    logic             armed;
    logic [   PtrW:0] left;
    logic [Depth-1:0] head_bit;

    assign head_bit = Depth'(1) << head_q;
    assign armed = hold_start_i ? (count_q != '0) : armed_q;
    assign left = hold_start_i ? count_q : left_q;
    assign take_o = armed ? (retire && left == (PtrW + 1)'(1)) :
        (retire && (active & ~head_bit) == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed_q <= 1'b0;
        left_q  <= '0;
      end else begin
        armed_q <= armed && !(retire && left == (PtrW + 1)'(1));
        left_q  <= left - (PtrW + 1)'(armed && retire);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_next;
      end
      if (retire) begin
        head_q <= head_next;
      end
      count_q <= count_q + (PtrW + 1)'(push) - (PtrW + 1)'(retire);
    end
  end

  for (genvar lookup = 0; lookup < Depth; lookup++) begin : g_state
    logic at_s1;
    logic at_s4;
    logic picked;
    logic leave_s1;
    logic leave_s4;
    logic drop;

    assign at_s1 = s1_valid_i && (PtrW'(s1_lookup_i) == PtrW'(lookup));
    assign at_s4 = s4_valid_i && (PtrW'(s4_lookup_i) == PtrW'(lookup));
    assign picked = pick_take_i && (pick == PtrW'(lookup));
    assign leave_s1 = at_s1 && (s1_retry_i || s1_park_i);
    assign leave_s4 = at_s4 && (s4_retry_i || s4_second_pass_i || s4_park_i || s4_answer_i);
    assign drop = cancel && (head_q == PtrW'(lookup));

    // A cancelled lookup that is in the pipeline keeps its entry until it
    // leaves the pipeline, so the entry is not reused under it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[lookup]  <= PortIdle;
        killed_q[lookup] <= 1'b0;
      end else begin
        case (state_q[lookup])
          PortIdle: begin
            if (push && tail_q == PtrW'(lookup)) begin
              state_q[lookup] <= PortReady;
            end
          end
          PortReady: begin
            if (picked) begin
              state_q[lookup]  <= PortBusy;
              killed_q[lookup] <= drop;
            end else if (drop) begin
              state_q[lookup] <= PortIdle;
            end
          end
          PortBusy: begin
            if ((killed_q[lookup] || drop) && (leave_s1 || leave_s4)) begin
              state_q[lookup]  <= PortIdle;
              killed_q[lookup] <= 1'b0;
            end else if (drop) begin
              killed_q[lookup] <= 1'b1;
            end else if (at_s1 && s1_retry_i) begin
              state_q[lookup] <= PortReady;
            end else if (at_s1 && s1_park_i) begin
              state_q[lookup] <= key_event_i ? PortReady : PortWaitKey;
            end else if (at_s4 && (s4_retry_i || s4_second_pass_i)) begin
              state_q[lookup] <= PortReady;
            end else if (at_s4 && s4_park_i) begin
              state_q[lookup] <= xlate_event_i ? PortReady : PortWaitPt;
            end else if (at_s4 && s4_answer_i) begin
              state_q[lookup] <= PortAnswer;
            end
          end
          PortWaitKey: begin
            if (drop) begin
              state_q[lookup] <= PortIdle;
            end else if (key_event_i) begin
              state_q[lookup] <= PortReady;
            end
          end
          PortWaitPt: begin
            if (drop) begin
              state_q[lookup] <= PortIdle;
            end else if (xlate_event_i) begin
              state_q[lookup] <= PortReady;
            end
          end
          PortAnswer: begin
            if (retire && head_q == PtrW'(lookup)) begin
              state_q[lookup] <= PortIdle;
            end
          end
          default: state_q[lookup] <= PortIdle;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (push && tail_q == PtrW'(lookup)) begin
        req_q[lookup]    <= req_i;
        phase2_q[lookup] <= 1'b0;
      end else if (at_s4 && s4_second_pass_i) begin
        phase2_q[lookup]    <= 1'b1;
        seg0_addr_q[lookup] <= s4_seg0_addr_i;
      end
      if (at_s4 && s4_answer_i) begin
        rsp_q[lookup] <= s4_rsp_i;
      end
    end
  end

endmodule
