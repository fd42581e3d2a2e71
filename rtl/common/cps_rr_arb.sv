// Round-robin arbiter with a combinational grant
module cps_rr_arb #(
    parameter  int unsigned N    = 2,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [   N-1:0] req_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    input  logic            advance_i
);

  localparam logic [IdxW-1:0] LastIdx = IdxW'(N - 1);

  logic [IdxW-1:0] next_q;
  logic [   N-1:0] req_upper;
  logic [IdxW-1:0] upper_idx;
  logic            upper_any;
  logic [IdxW-1:0] lower_idx;
  logic            lower_any;

  // Requests at or after the pointer win over those before it
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      req_upper[i] = req_i[i] & (IdxW'(i) >= next_q);
    end
  end

  always_comb begin
    upper_idx = '0;
    upper_any = 1'b0;
    lower_idx = '0;
    lower_any = 1'b0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_upper[i]) begin
        upper_idx = IdxW'(i);
        upper_any = 1'b1;
      end
      if (req_i[i]) begin
        lower_idx = IdxW'(i);
        lower_any = 1'b1;
      end
    end
  end

  assign gnt_idx_o = upper_any ? upper_idx : lower_idx;

  always_comb begin
    gnt_o = '0;
    if (lower_any) begin
      gnt_o[gnt_idx_o] = 1'b1;
    end
  end

  // Pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (advance_i && lower_any) begin
      next_q <= (gnt_idx_o == LastIdx) ? '0 : gnt_idx_o + 1'b1;
    end
  end

endmodule
