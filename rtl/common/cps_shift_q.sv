// Small queue in flops with the oldest entry in slot 0 and every slot visible,
// for queues whose entries are compared while they wait. A pop and a push may
// come in one cycle, and a push into a full queue needs the pop.
module cps_shift_q #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        push_i,
    input  logic [Width-1:0]            push_data_i,
    input  logic                        pop_i,
    output logic [Depth-1:0][Width-1:0] data_o,
    output logic [Depth-1:0]            valid_o
);

  logic [Depth-1:0][Width-1:0] data_q;
  logic [Depth-1:0][Width-1:0] data_d;
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] valid_d;

  // Shift out the head, then fill the first free slot
  always_comb begin
    data_d  = data_q;
    valid_d = valid_q;
    if (pop_i) begin
      valid_d = valid_q >> 1;
      for (int i = 0; i < Depth - 1; i++) begin
        data_d[i] = data_q[i+1];
      end
    end
    if (push_i) begin
      for (int i = Depth - 1; i >= 0; i--) begin
        if (!valid_d[i] && (i == 0 || valid_d[i-1])) begin
          data_d[i] = push_data_i;
        end
      end
      valid_d = (valid_d << 1) | Depth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (push_i || pop_i) begin
      data_q <= data_d;
    end
  end

  assign data_o  = data_q;
  assign valid_o = valid_q;

endmodule
