// Checker for the context line lock
module cps_ctx_lock_chk #(
    parameter  int unsigned Clients      = 5,
    parameter  int unsigned Lines        = 256,
    parameter  int unsigned WideClient   = 0,
    parameter  int unsigned WideSlots    = 1,
    // Longest wait for a grant that the testbench tolerates; holders wait on
    // host memory, so this is far above the formal bound for short holds.
    parameter  int unsigned GrantWaitMax = 8192,
    localparam int unsigned LineW        = $clog2(Lines),
    localparam int unsigned WaitW        = $clog2(GrantWaitMax + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [Clients-1:0]            acq_valid_i,
    input logic [Clients-1:0][LineW-1:0] acq_line_i,
    input logic [Clients-1:0]            acq_grant_o,
    input logic [Clients-1:0]            rel_valid_i,
    input logic [Clients-1:0][LineW-1:0] rel_line_i,
    input logic [  Lines-1:0]            line_locked_o
);

  // Lines held by each client, seen at the ports
  logic [Clients-1:0][Lines-1:0] held_q;
  logic [Clients-1:0][WaitW-1:0] wait_count_q;
  logic [  Lines-1:0]            held_lines;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= '0;
      wait_count_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        if (rel_valid_i[c]) begin
          held_q[c][rel_line_i[c]] <= 1'b0;
        end
        if (acq_grant_o[c]) begin
          held_q[c][acq_line_i[c]] <= 1'b1;
        end

        if (acq_valid_i[c] && !acq_grant_o[c]) begin
          if (wait_count_q[c] != WaitW'(GrantWaitMax)) begin
            wait_count_q[c] <= wait_count_q[c] + 1'b1;
          end
        end else begin
          wait_count_q[c] <= '0;
        end
      end
    end
  end

  always_comb begin
    held_lines = '0;
    for (int c = 0; c < Clients; c++) begin
      held_lines |= held_q[c];
    end
  end

  default clocking check_clock @(posedge clk);
  endclocking

  // The checker samples reset in its properties as well as in its flops.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Locked lines are exactly the held ones
  locked_lines_held :
  assert property (line_locked_o == held_lines);

  for (genvar c = 0; c < Clients; c++) begin : g_client
    localparam int unsigned ClientSlots = (c == WideClient) ? WideSlots : 1;

    // Client rules. A client may withdraw a waiting request, as a context port
    // does when the line is flushed or allocated under it, but never moves it
    // to another line while it waits.
    request_line_held :
    assume property (acq_valid_i[c] && !acq_grant_o[c] |=> !acq_valid_i[c] || $stable(
        acq_line_i[c]
    ));

    release_only_held_line :
    assume property (rel_valid_i[c] |-> held_q[c][rel_line_i[c]]);

    // Grants
    grant_needs_request :
    assert property (acq_grant_o[c] |-> acq_valid_i[c]);

    grant_needs_free_slot :
    assert property (acq_grant_o[c] |-> $countones(held_q[c]) < ClientSlots);

    grant_only_free_line :
    assert property (acq_grant_o[c] |-> !line_locked_o[acq_line_i[c]]);

    grant_locks_line :
    assert property (acq_grant_o[c] |=> line_locked_o[$past(acq_line_i[c])]);

    release_frees_line :
    assert property (rel_valid_i[c] |=> !line_locked_o[$past(rel_line_i[c])]);

    grant_within_bound :
    assert property (wait_count_q[c] != WaitW'(GrantWaitMax));

    for (genvar d = c + 1; d < Clients; d++) begin : g_other
      one_grant_per_line :
      assert property (!(acq_grant_o[c] && acq_grant_o[d] && acq_line_i[c] == acq_line_i[d]));

      one_holder_per_line :
      assert property ((held_q[c] & held_q[d]) == '0);
    end
  end

endmodule

bind cps_ctx_lock cps_ctx_lock_chk #(
    .Clients   (Clients),
    .Lines     (Lines),
    .WideClient(WideClient),
    .WideSlots (WideSlots)
) u_ctx_lock_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .acq_valid_i  (acq_valid_i),
    .acq_line_i   (acq_line_i),
    .acq_grant_o  (acq_grant_o),
    .rel_valid_i  (rel_valid_i),
    .rel_line_i   (rel_line_i),
    .line_locked_o(line_locked_o)
);
