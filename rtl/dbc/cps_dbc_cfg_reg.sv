// Configuration register, with a copy of its own for the border port
module cps_dbc_cfg_reg #(
    parameter int unsigned             Width      = 1,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input logic clk,
    input logic rst_n,

    input  logic             load_i,
    input  logic [Width-1:0] value_i,
    output logic [Width-1:0] q_o,
    output logic [Width-1:0] port_o
);

  logic [Width-1:0] next;
  logic [Width-1:0] port_n_q;

  assign next = load_i ? value_i : q_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_o <= ResetValue;
    end else begin
      q_o <= next;
    end
  end

  // Port copy
  // The configuration ports must settle 350 ps after the clock edge, so each port gets a
  // register that drives nothing else and can sit beside its pin. It holds the complement,
  // because the library's flops have an inverted output only. It has no reset, which keeps
  // synthesis from joining it to the register above. No write is taken in reset, so the
  // copy takes the reset value at the first clock edge of the reset.
  always_ff @(posedge clk) begin
    port_n_q <= ~next;
  end

  assign port_o = ~port_n_q;

endmodule
