// Proof harness for the context line lock
//
// The harness keeps its own record of which client holds which line, built
// only from grants and releases at the ports, and checks the lock against
// it. Clients follow the port rules: a request stays up with a stable line
// until granted, nobody requests while holding, and a holder releases
// within HoldMax cycles of its grant. Releases from clients that hold
// nothing are left free, so a stray or repeated release is covered too.
module cps_ctx_lock_prove #(
    parameter  int unsigned Clients = 4,
    parameter  int unsigned Lines   = 4,
    parameter  int unsigned HoldMax = 2,
    localparam int unsigned LineW   = $clog2(Lines),
    // Longest wait before the grant cycle. The line may be held, and every
    // other client can take it once ahead of the waiting one; each hold
    // lasts at most HoldMax cycles and the line is free the cycle after the
    // release. The cover below shows this wait is reached.
    localparam int unsigned WaitMax = Clients * (HoldMax + 1) - 2,
    localparam int unsigned CountW  = $clog2(WaitMax + 2)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [Clients-1:0]            acq_valid_i,
    input logic [Clients-1:0][LineW-1:0] acq_line_i,
    input logic [Clients-1:0]            rel_valid_i
);

  logic [Clients-1:0] acq_grant;
  logic [  Lines-1:0] line_locked;

  cps_ctx_lock #(
      .Clients(Clients),
      .Lines  (Lines)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_valid_i  (acq_valid_i),
      .acq_line_i   (acq_line_i),
      .acq_grant_o  (acq_grant),
      .rel_valid_i  (rel_valid_i),
      .line_locked_o(line_locked)
  );

  // Reset in the first cycle only. The initial value sets the solver's
  // first state, which is what this flop is for.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    assume (rst_n == started_q);
  end

  // Shadow holders and per-client counters
  logic [Clients-1:0]                        holder_valid_q;
  logic [Clients-1:0][            LineW-1:0] holder_line_q;
  logic [Clients-1:0][$clog2(HoldMax+1)-1:0] hold_count_q;
  logic [Clients-1:0][           CountW-1:0] wait_count_q;
  logic [Clients-1:0]                        request_pending_q;
  logic [Clients-1:0][            LineW-1:0] request_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_valid_q    <= '0;
      holder_line_q     <= '0;
      hold_count_q      <= '0;
      wait_count_q      <= '0;
      request_pending_q <= '0;
      request_line_q    <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        if (acq_grant[c]) begin
          holder_valid_q[c] <= 1'b1;
          holder_line_q[c]  <= acq_line_i[c];
          hold_count_q[c]   <= '0;
        end else if (holder_valid_q[c] && rel_valid_i[c]) begin
          holder_valid_q[c] <= 1'b0;
        end else if (holder_valid_q[c]) begin
          hold_count_q[c] <= hold_count_q[c] + 1'b1;
        end

        request_pending_q[c] <= acq_valid_i[c] && !acq_grant[c];
        request_line_q[c]    <= acq_line_i[c];
        if (acq_valid_i[c] && !acq_grant[c]) begin
          wait_count_q[c] <= wait_count_q[c] + 1'b1;
        end else begin
          wait_count_q[c] <= '0;
        end
      end
    end
  end

  // Client rules
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        assume (!(acq_valid_i[c] && holder_valid_q[c]));
        assume (!request_pending_q[c] || (acq_valid_i[c] && acq_line_i[c] == request_line_q[c]));
        assume (!(holder_valid_q[c] && 32'(hold_count_q[c]) >= HoldMax - 1) || rel_valid_i[c]);
      end
    end
  end

  // Mutual exclusion per line
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        for (int d = c + 1; d < Clients; d++) begin
          assert (!(holder_valid_q[c] && holder_valid_q[d] && holder_line_q[c] == holder_line_q[d]));
        end
      end
    end
  end

  // Grants go to a waiting client, for a line nobody holds, one per line
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        assert (!acq_grant[c] || (acq_valid_i[c] && !holder_valid_q[c]));
        for (int d = 0; d < Clients; d++) begin
          assert (!(acq_grant[c] && holder_valid_q[d] && holder_line_q[d] == acq_line_i[c]));
          if (d != c) begin
            assert (!(acq_grant[c] && acq_grant[d] && acq_line_i[c] == acq_line_i[d]));
          end
        end
      end
    end
  end

  // No lost or double release: the locked lines are exactly the held ones,
  // so a release frees its own line the cycle after and nothing else
  logic [Lines-1:0] held_lines;

  always_comb begin
    held_lines = '0;
    for (int c = 0; c < Clients; c++) begin
      if (holder_valid_q[c]) begin
        held_lines[holder_line_q[c]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (line_locked == held_lines);
    end
  end

  // Grant within the bound
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        assert (32'(wait_count_q[c]) <= WaitMax);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (acq_valid_i[0] && acq_valid_i[1] && acq_line_i[0] == acq_line_i[1] && acq_grant[1]);
      cover (32'(wait_count_q[0]) == WaitMax);
      cover (&line_locked);
    end
  end

endmodule
