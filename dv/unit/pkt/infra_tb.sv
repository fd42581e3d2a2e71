// Testbench top for the shared blocks: the ICRC engine and four RAM sizes
// of each wrapper, all built as they are for synthesis
module infra_tb
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             in_valid_i,
    input  logic             in_first_i,
    input  logic             in_last_i,
    input  logic [DataW-1:0] in_data_i,
    input  logic [KeepW-1:0] in_keep_i,
    output logic             out_valid_o,
    output logic [     31:0] out_crc_o,

    input  logic               sp_en,
    input  logic               sp_we,
    input  logic [    4*9-1:0] sp_addr,
    input  logic [  DataW-1:0] sp_wdata,
    output logic [4*DataW-1:0] sp_rdata,
    input  logic               wr_en,
    input  logic [    4*9-1:0] wr_addr,
    input  logic [  DataW-1:0] wr_data,
    input  logic               rd_en,
    input  logic [    4*9-1:0] rd_addr,
    output logic [4*DataW-1:0] rd_data
);

  localparam int Depths[4] = '{256, 192, 512, 32};
  localparam int Widths[4] = '{512, 256, 76, 224};

  cps_crc32_512 u_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (in_valid_i),
      .in_first_i (in_first_i),
      .in_last_i  (in_last_i),
      .in_data_i  (in_data_i),
      .in_keep_i  (in_keep_i),
      .out_valid_o(out_valid_o),
      .out_crc_o  (out_crc_o)
  );

  for (genvar i = 0; i < 4; i++) begin : g_ram
    localparam int Depth = Depths[i];
    localparam int Width = Widths[i];
    localparam int AddrW = $clog2(Depth);

    logic [Width-1:0] sp_out;
    logic [Width-1:0] rd_out;

    cps_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_sp (
        .clk    (clk),
        .en_i   (sp_en),
        .we_i   (sp_we),
        .addr_i (sp_addr[9*i+:AddrW]),
        .wdata_i(sp_wdata[Width-1:0]),
        .rdata_o(sp_out)
    );

    cps_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_1r1w (
        .clk      (clk),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr[9*i+:AddrW]),
        .wr_data_i(wr_data[Width-1:0]),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr[9*i+:AddrW]),
        .rd_data_o(rd_out)
    );

    assign sp_rdata[DataW*i+:DataW] = DataW'(sp_out);
    assign rd_data[DataW*i+:DataW]  = DataW'(rd_out);
  end

endmodule
