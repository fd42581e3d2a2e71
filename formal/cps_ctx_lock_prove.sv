// Proof harness for the context line lock
//
// The harness keeps its own record of the lines each client holds, built only from grants and
// releases at the ports, and checks the lock against it. Client 0 has WideSlots holder slots and
// the others one each, as the responder's QP client has in the cache. Clients follow the port
// rules: a waiting request keeps its line until it is granted or withdrawn, a client asks only
// while it has a free slot (possibly for a line it holds itself, which then waits for its
// release), a release names a line the client holds, and every hold ends within HoldMax cycles
// of its grant. A context port withdraws a request whose line is flushed or allocated under it,
// so the solver may withdraw any waiting request.
module cps_ctx_lock_prove #(
    parameter  int unsigned Clients   = 3,
    parameter  int unsigned Lines     = 4,
    parameter  int unsigned WideSlots = 3,
    // Three cycles let client 0 fill its three slots
    parameter  int unsigned HoldMax   = 3,
    localparam int unsigned LineW     = $clog2(Lines),
    // Four clients ran past the 20-minute limit of make formal, so the proof has three.
    // Longest wait before the grant cycle. The line may be held, and every
    // other client can take it once ahead of the waiting one; each hold
    // lasts at most HoldMax cycles and the line is free the cycle after the
    // release. A client that can ask while it holds lines can also be
    // granted in the same cycle as the line's holder, which then keeps its
    // place ahead of it, so the bound is one cycle longer than with one
    // slot a client. The cover below shows this wait is reached.
    localparam int unsigned WaitMax   = Clients * (HoldMax + 1) - 1,
    localparam int unsigned CountW    = $clog2(WaitMax + 2),
    localparam int unsigned HoldW     = $clog2(HoldMax + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [Clients-1:0]            acq_valid_i,
    input logic [Clients-1:0][LineW-1:0] acq_line_i,
    input logic [Clients-1:0]            rel_valid_i,
    input logic [Clients-1:0][LineW-1:0] rel_line_i
);

  logic [Clients-1:0] acq_grant;
  logic [  Lines-1:0] line_locked;

  cps_ctx_lock #(
      .Clients   (Clients),
      .Lines     (Lines),
      .WideClient(0),
      .WideSlots (WideSlots)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_valid_i  (acq_valid_i),
      .acq_line_i   (acq_line_i),
      .acq_grant_o  (acq_grant),
      .rel_valid_i  (rel_valid_i),
      .rel_line_i   (rel_line_i),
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

  // Shadow holds and per-client counters
  logic [Clients-1:0][ Lines-1:0]            held_q;
  logic [Clients-1:0][ Lines-1:0][HoldW-1:0] hold_count_q;
  logic [Clients-1:0][CountW-1:0]            wait_count_q;
  logic [Clients-1:0]                        request_pending_q;
  logic [Clients-1:0][ LineW-1:0]            request_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q            <= '0;
      hold_count_q      <= '0;
      wait_count_q      <= '0;
      request_pending_q <= '0;
      request_line_q    <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        for (int l = 0; l < Lines; l++) begin
          if (acq_grant[c] && acq_line_i[c] == LineW'(l)) begin
            held_q[c][l]       <= 1'b1;
            hold_count_q[c][l] <= '0;
          end else if (held_q[c][l] && rel_valid_i[c] && rel_line_i[c] == LineW'(l)) begin
            held_q[c][l] <= 1'b0;
          end else if (held_q[c][l]) begin
            hold_count_q[c][l] <= hold_count_q[c][l] + 1'b1;
          end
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

  function automatic int unsigned slots_of(int unsigned client);
    return (client == 0) ? WideSlots : 1;
  endfunction

  // Client rules
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        assume (!acq_valid_i[c] || $countones(held_q[c]) < slots_of(c));
        assume (!request_pending_q[c] || !acq_valid_i[c] || acq_line_i[c] == request_line_q[c]);
        assume (!rel_valid_i[c] || held_q[c][rel_line_i[c]]);
        for (int l = 0; l < Lines; l++) begin
          assume (!(held_q[c][l] && 32'(hold_count_q[c][l]) >= HoldMax - 1) ||
                  (rel_valid_i[c] && rel_line_i[c] == LineW'(l)));
        end
      end
    end
  end

  // Mutual exclusion per line
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        for (int d = c + 1; d < Clients; d++) begin
          assert ((held_q[c] & held_q[d]) == '0);
        end
      end
    end
  end

  // Grants go to a waiting client with a free slot, for a line nobody holds, one per line
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        assert (!acq_grant[c] || (acq_valid_i[c] && $countones(held_q[c]) < slots_of(c)));
        for (int d = 0; d < Clients; d++) begin
          assert (!(acq_grant[c] && held_q[d][acq_line_i[c]]));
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
      held_lines |= held_q[c];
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
      // A one-slot client waits one cycle less at most
      cover (32'(wait_count_q[1]) == WaitMax - 1);
      cover ($countones(held_q[0]) == WideSlots);
      cover (&line_locked);
      // A request withdrawn while another client waits for the same line, which is then granted
      cover (request_pending_q[1] && !acq_valid_i[1] && acq_valid_i[2] && acq_grant[2] &&
             acq_line_i[2] == request_line_q[1]);
    end
  end

endmodule
