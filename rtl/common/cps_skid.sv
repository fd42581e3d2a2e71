// Two-entry register slice with a registered ready
module cps_skid #(
    parameter int unsigned Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic             out_valid_q;
  logic [Width-1:0] out_data_q;
  logic             skid_valid_q;
  logic [Width-1:0] skid_data_q;

  logic             ready_q;
  logic             in_fire;
  logic             out_load;

  assign in_ready_o  = ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  assign in_fire     = in_valid_i & in_ready_o;
  assign out_load    = out_ready_i | ~out_valid_q;

  // Valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= skid_valid_q | in_fire;
      skid_valid_q <= 1'b0;
    end else if (in_fire) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Ready is the inverse of the next skid flag, so it is a flop of its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= out_load | ~(skid_valid_q | in_fire);
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (out_load && skid_valid_q) begin
      out_data_q <= skid_data_q;
    end else if (out_load && in_fire) begin
      out_data_q <= in_data_i;
    end
  end

  always_ff @(posedge clk) begin
    if (!out_load && in_fire) begin
      skid_data_q <= in_data_i;
    end
  end

endmodule
