// Per-line lock table for the context cache.
// Every client has one holder slot, and client WideClient has WideSlots of them. A line counts as
// locked while some slot names it. A client asks for one line at a time and waits while it has no
// free slot, and a release names its line. Clients that ask for the same free line are ordered
// least recently granted first, so a waiting client is overtaken at most once by every other one.
module cps_ctx_lock #(
    parameter  int unsigned Clients    = 5,
    parameter  int unsigned Lines      = 256,
    parameter  int unsigned WideClient = 0,
    parameter  int unsigned WideSlots  = 1,
    localparam int unsigned LineW      = $clog2(Lines),
    localparam int unsigned Slots      = Clients + WideSlots - 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [Clients-1:0]            acq_valid_i,
    input  logic [Clients-1:0][LineW-1:0] acq_line_i,
    output logic [Clients-1:0]            acq_grant_o,
    input  logic [Clients-1:0]            rel_valid_i,
    input  logic [Clients-1:0][LineW-1:0] rel_line_i,
    output logic [  Lines-1:0]            line_locked_o
);

  function automatic int unsigned slot_owner(int unsigned slot);
    return (slot < Clients) ? slot : WideClient;
  endfunction

  logic [Slots-1:0]            holding_q;
  logic [Slots-1:0][LineW-1:0] held_line_q;

  // One order bit per client pair i < j, set while client i goes first
  localparam int unsigned Pairs = Clients * (Clients - 1) / 2;
  localparam int unsigned PairsW = (Pairs > 0) ? Pairs : 1;

  function automatic int unsigned pair_index(int unsigned first, int unsigned second);
    return first * Clients - first * (first + 1) / 2 + second - first - 1;
  endfunction

  logic [ PairsW-1:0]              prio_q;
  logic [ PairsW-1:0]              prio_d;
  logic [Clients-1:0][Clients-1:0] beats;

  logic [Clients-1:0]              slot_free;
  logic [  Slots-1:0]              slot_take;
  logic [Clients-1:0]              line_busy;
  logic [Clients-1:0]              eligible;
  logic [Clients-1:0]              grant;

  // Pairwise order
  always_comb begin
    beats = '0;
    for (int i = 0; i < Clients; i++) begin
      for (int j = 0; j < Clients; j++) begin
        if (i < j) begin
          beats[i][j] = prio_q[pair_index(i, j)];
        end else if (i > j) begin
          beats[i][j] = !prio_q[pair_index(j, i)];
        end
      end
    end
  end

  // Free slots, the first free one taken on a grant
  always_comb begin
    slot_free = '0;
    slot_take = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (!holding_q[s] && !slot_free[slot_owner(s)]) begin
        slot_free[slot_owner(s)] = 1'b1;
        slot_take[s]             = 1'b1;
      end
    end
  end

  // Lock state of each requested line
  always_comb begin
    line_busy = '0;
    for (int unsigned c = 0; c < Clients; c++) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (holding_q[s] && held_line_q[s] == acq_line_i[c]) begin
          line_busy[c] = 1'b1;
        end
      end
    end
  end

  assign eligible = acq_valid_i & slot_free & ~line_busy;

  // One winner per line
  always_comb begin
    grant = eligible;
    for (int c = 0; c < Clients; c++) begin
      for (int o = 0; o < Clients; o++) begin
        if (o != c && eligible[o] && acq_line_i[o] == acq_line_i[c] && beats[o][c]) begin
          grant[c] = 1'b0;
        end
      end
    end
  end

  assign acq_grant_o = grant;

  // Granted clients drop below everyone not granted this cycle
  always_comb begin
    prio_d = prio_q;
    for (int i = 0; i < Clients; i++) begin
      for (int j = i + 1; j < Clients; j++) begin
        if (grant[i] && !grant[j]) begin
          prio_d[pair_index(i, j)] = 1'b0;
        end else if (grant[j] && !grant[i]) begin
          prio_d[pair_index(i, j)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_q <= '1;
    end else if (|grant) begin
      prio_q <= prio_d;
    end
  end

  // Holder slots
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    localparam int unsigned Owner = (s < Clients) ? s : WideClient;

    logic slot_grant;
    logic slot_release;

    assign slot_grant = grant[Owner] && slot_take[s];
    assign slot_release = rel_valid_i[Owner] && holding_q[s] && held_line_q[s] == rel_line_i[Owner];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        holding_q[s] <= 1'b0;
      end else if (slot_grant) begin
        holding_q[s] <= 1'b1;
      end else if (slot_release) begin
        holding_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_line_q[s] <= '0;
      end else if (slot_grant) begin
        held_line_q[s] <= acq_line_i[Owner];
      end
    end
  end

  // Locked lines
  always_comb begin
    line_locked_o = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (holding_q[s]) begin
        line_locked_o[held_line_q[s]] = 1'b1;
      end
    end
  end

endmodule
