// One 1R1W PDK macro behind uniform ports, chosen by Kind
module cps_ram_1r1w_tile #(
    parameter  int unsigned Kind      = 0,
    localparam int unsigned TileAddrW = 7,
    localparam int unsigned TileDataW = 64
) (
    // Each macro uses only the low address and data bits of the uniform ports
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 clk,
    input  logic                 wr_en_i,
    input  logic [TileAddrW-1:0] wr_addr_i,
    input  logic [TileDataW-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [TileAddrW-1:0] rd_addr_i,
    output logic [TileDataW-1:0] rd_data_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  if (Kind == 0) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .wclk     (clk),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i[6:0]),
        .wdata_in (wr_data_i[63:0]),
        .wmask_in ({64{1'b1}}),
        .rclk     (clk),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i[6:0]),
        .rdata_out(rd_data_o[63:0])
    );
  end else if (Kind == 1) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .wclk     (clk),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i[5:0]),
        .wdata_in (wr_data_i[63:0]),
        .wmask_in ({64{1'b1}}),
        .rclk     (clk),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i[5:0]),
        .rdata_out(rd_data_o[63:0])
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
        .wclk     (clk),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i[4:0]),
        .wdata_in (wr_data_i[45:0]),
        .wmask_in ({46{1'b1}}),
        .rclk     (clk),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i[4:0]),
        .rdata_out(rd_data_o[45:0])
    );
    assign rd_data_o[63:46] = '0;
  end

endmodule
