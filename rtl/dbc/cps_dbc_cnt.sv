// Event and drop counters, saturating, cleared by a register write
module cps_dbc_cnt
  import cps_pkg::*;
#(
    parameter  int unsigned Sources = 7,
    localparam int unsigned IndexW  = $clog2(NumCounters)
) (
    input logic clk,
    input logic rst_n,

    input logic [Sources-1:0][NumCounters-1:0] cnt_inc_i,

    input  logic                clear_valid_i,
    input  logic [  IndexW-1:0] clear_index_i,
    input  logic [  IndexW-1:0] rd_index_i,
    output logic [CounterW-1:0] rd_data_o
);

  localparam int unsigned SumW = $clog2(Sources + 1);

  logic [NumCounters-1:0][CounterW-1:0] count_q;

  // Pulses and clears are registered before the add, because the pulses come
  // from the other units and the saturating add takes most of a cycle. Both are
  // delayed alike, so a clear still keeps the pulses of its own cycle.
  logic                                 clear_valid_q;
  logic [     IndexW-1:0]               clear_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid_q <= 1'b0;
      clear_index_q <= '0;
    end else begin
      clear_valid_q <= clear_valid_i;
      clear_index_q <= clear_index_i;
    end
  end

  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    logic [    SumW-1:0] pulses;
    logic [    SumW-1:0] pulses_q;
    logic                clear;
    logic [  CounterW:0] total;
    logic                count_en;
    logic [CounterW-1:0] count_d;

    // Pulses of one counter from every source
    always_comb begin
      pulses = '0;
      for (int s = 0; s < Sources; s++) begin
        pulses = pulses + SumW'(cnt_inc_i[s][c]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pulses_q <= '0;
      end else begin
        pulses_q <= pulses;
      end
    end

    // A clear in the same cycle as pulses keeps the pulses
    assign clear    = clear_valid_q && (clear_index_q == IndexW'(c));
    assign total    = (clear ? '0 : {1'b0, count_q[c]}) + (CounterW + 1)'(pulses_q);
    assign count_en = clear || (pulses_q != '0);
    assign count_d  = total[CounterW] ? '1 : total[CounterW-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[c] <= '0;
      end else if (count_en) begin
        count_q[c] <= count_d;
      end
    end
  end

  assign rd_data_o = (32'(rd_index_i) < NumCounters) ? count_q[rd_index_i] : '0;

endmodule
