// Reset synchronizer: asynchronous assert, synchronous release
module cps_rst_sync (
    input  logic clk,
    input  logic rst_n_i,
    output logic rst_n_o
);

  logic rst_meta_q;
  logic rst_sync_q;

  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_n_o = rst_sync_q;

endmodule
