// Per-line lock table for the context cache.
// Each client holds at most one line, recorded in its own holder register, and
// a line counts as locked while some holder register names it. Clients that
// ask for the same free line are ordered least recently granted first, so a
// waiting client is overtaken at most once by every other client and any
// request is granted within Clients holds of its line.
module cps_ctx_lock #(
    parameter  int unsigned Clients = 5,
    parameter  int unsigned Lines   = 256,
    localparam int unsigned LineW   = $clog2(Lines)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [Clients-1:0]            acq_valid_i,
    input  logic [Clients-1:0][LineW-1:0] acq_line_i,
    output logic [Clients-1:0]            acq_grant_o,
    input  logic [Clients-1:0]            rel_valid_i,
    output logic [  Lines-1:0]            line_locked_o
);

  logic [Clients-1:0]            holding_q;
  logic [Clients-1:0][LineW-1:0] held_line_q;

  // One order bit per client pair i < j, set while client i goes first
  localparam int unsigned Pairs = Clients * (Clients - 1) / 2;
  localparam int unsigned PairsW = (Pairs > 0) ? Pairs : 1;

  function automatic int unsigned pair_index(int unsigned first, int unsigned second);
    return first * Clients - first * (first + 1) / 2 + second - first - 1;
  endfunction

  logic [ PairsW-1:0]              prio_q;
  logic [ PairsW-1:0]              prio_d;
  logic [Clients-1:0][Clients-1:0] beats;

  logic [Clients-1:0]              acq_active;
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

  // Lock state of each requested line
  always_comb begin
    line_busy = '0;
    for (int c = 0; c < Clients; c++) begin
      for (int h = 0; h < Clients; h++) begin
        if (holding_q[h] && held_line_q[h] == acq_line_i[c]) begin
          line_busy[c] = 1'b1;
        end
      end
    end
  end

  assign acq_active = acq_valid_i & ~holding_q;
  assign eligible   = acq_active & ~line_busy;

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

  // Holder registers
  for (genvar c = 0; c < Clients; c++) begin : g_holder
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        holding_q[c] <= 1'b0;
      end else if (grant[c]) begin
        holding_q[c] <= 1'b1;
      end else if (rel_valid_i[c]) begin
        holding_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_line_q[c] <= '0;
      end else if (grant[c]) begin
        held_line_q[c] <= acq_line_i[c];
      end
    end
  end

  // Locked lines
  always_comb begin
    line_locked_o = '0;
    for (int h = 0; h < Clients; h++) begin
      if (holding_q[h]) begin
        line_locked_o[held_line_q[h]] = 1'b1;
      end
    end
  end

endmodule
