// One one-port PDK macro behind uniform ports, chosen by Kind
module cps_ram_sp_tile #(
    parameter  int unsigned Kind      = 0,
    localparam int unsigned TileAddrW = 11,
    localparam int unsigned TileDataW = 256
) (
    // Each macro uses only the low address and data bits of the uniform ports
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 clk,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [TileAddrW-1:0] addr_i,
    input  logic [TileDataW-1:0] wdata_i,
    output logic [TileDataW-1:0] rdata_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  if (Kind == 0) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i[7:0]),
        .wd_in  (wdata_i[255:0]),
        .rd_out (rdata_o[255:0])
    );
  end else if (Kind == 1) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i[5:0]),
        .wd_in  (wdata_i[255:0]),
        .rd_out (rdata_o[255:0])
    );
  end else if (Kind == 2) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i[6:0]),
        .wd_in  (wdata_i[63:0]),
        .rd_out (rdata_o[63:0])
    );
    assign rdata_o[255:64] = '0;
  end else if (Kind == 3) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i[10:0]),
        .wd_in  (wdata_i[38:0]),
        .rd_out (rdata_o[38:0])
    );
    assign rdata_o[255:39] = '0;
  end else if (Kind == 4) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i[7:0]),
        .wd_in  (wdata_i[127:0]),
        .rd_out (rdata_o[127:0])
    );
    assign rdata_o[255:128] = '0;
  end else begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i[7:0]),
        .wd_in  (wdata_i[63:0]),
        .rd_out (rdata_o[63:0])
    );
    assign rdata_o[255:64] = '0;
  end

endmodule
