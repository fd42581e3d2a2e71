// AXI4-Lite slave of the doorbell unit.
// Address and data of a write are caught in either order, then handed to the
// register block, which may hold them off (a full doorbell queue does). One write
// and one read are in flight at a time. Reads take two cycles from the address
// handshake to RVALID.
module cps_dbc_axil
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [LiteAddrW-1:0] s_axil_awaddr_i,
    input  logic [          2:0] s_axil_awprot_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    input  logic [LiteDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    output logic [          1:0] s_axil_bresp_o,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    input  logic [LiteAddrW-1:0] s_axil_araddr_i,
    input  logic [          2:0] s_axil_arprot_i,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,
    output logic [LiteDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,

    // Register block
    output logic                 reg_wr_valid_o,
    input  logic                 reg_wr_ready_i,
    output logic [LiteAddrW-1:0] reg_wr_addr_o,
    output logic [LiteDataW-1:0] reg_wr_data_o,
    output logic [          3:0] reg_wr_strb_o,
    input  logic                 reg_wr_error_i,
    output logic [LiteAddrW-1:0] reg_rd_addr_o,
    input  logic [LiteDataW-1:0] reg_rd_data_i,
    input  logic                 reg_rd_error_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  /* verilator lint_off UNUSEDSIGNAL */  // protection bits carry nothing for this slave
  logic [5:0] prot_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign prot_unused = {s_axil_awprot_i, s_axil_arprot_i};

  logic                 aw_full_q;
  logic [LiteAddrW-1:0] aw_addr_q;
  logic                 w_full_q;
  logic [LiteDataW-1:0] w_data_q;
  logic [          3:0] w_strb_q;
  logic                 b_valid_q;
  logic [          1:0] b_resp_q;

  logic                 aw_take;
  logic                 w_take;
  logic                 reg_wr_take;
  logic                 b_take;

  // Write channels. Ready is gated by rst_n itself so that no transfer is taken
  // in reset and one is taken in the first cycle after it.
  assign s_axil_awready_o = rst_n && !aw_full_q && !b_valid_q;
  assign s_axil_wready_o  = rst_n && !w_full_q && !b_valid_q;

  assign aw_take          = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take           = s_axil_wvalid_i && s_axil_wready_o;
  assign reg_wr_valid_o   = aw_full_q && w_full_q;
  assign reg_wr_take      = reg_wr_valid_o && reg_wr_ready_i;
  assign b_take           = b_valid_q && s_axil_bready_i;

  assign reg_wr_addr_o    = aw_addr_q;
  assign reg_wr_data_o    = w_data_q;
  assign reg_wr_strb_o    = w_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
    end else if (aw_take || reg_wr_take) begin
      aw_full_q <= aw_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
    end else if (aw_take) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_full_q <= 1'b0;
    end else if (w_take || reg_wr_take) begin
      w_full_q <= w_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_data_q <= '0;
      w_strb_q <= '0;
    end else if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (reg_wr_take || b_take) begin
      b_valid_q <= reg_wr_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_resp_q <= RespOkay;
    end else if (reg_wr_take) begin
      b_resp_q <= reg_wr_error_i ? RespSlvErr : RespOkay;
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o  = b_resp_q;

  // Read: address, lookup, response
  logic                 ar_busy_q;
  logic [LiteAddrW-1:0] ar_addr_q;
  logic                 lookup_q;
  logic                 r_valid_q;
  logic [LiteDataW-1:0] r_data_q;
  logic [          1:0] r_resp_q;

  logic                 ar_take;
  logic                 r_take;

  assign s_axil_arready_o = rst_n && !ar_busy_q;
  assign ar_take          = s_axil_arvalid_i && s_axil_arready_o;
  assign r_take           = r_valid_q && s_axil_rready_i;
  assign reg_rd_addr_o    = ar_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_busy_q <= 1'b0;
    end else if (ar_take || r_take) begin
      ar_busy_q <= ar_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_addr_q <= '0;
    end else if (ar_take) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= 1'b0;
    end else begin
      lookup_q <= ar_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (lookup_q || r_take) begin
      r_valid_q <= lookup_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_data_q <= '0;
      r_resp_q <= RespOkay;
    end else if (lookup_q) begin
      r_data_q <= reg_rd_error_i ? '0 : reg_rd_data_i;
      r_resp_q <= reg_rd_error_i ? RespSlvErr : RespOkay;
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_resp_q;

endmodule
