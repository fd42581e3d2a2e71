// Synthesized engine started from unknown values: every control output known after reset
module cps_reset_from_x_tb;

  import cps_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SettleCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [LiteDataW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic m_axi_awvalid;
  logic [AxiIdW-1:0] m_axi_awid;
  logic [HostAddrW-1:0] m_axi_awaddr;
  logic [AxiLenW-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic [DataW-1:0] m_axi_wdata;
  logic [KeepW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic [AxiIdW-1:0] m_axi_arid;
  logic [HostAddrW-1:0] m_axi_araddr;
  logic [AxiLenW-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rready;
  logic m_axis_tx_tvalid;
  logic [DataW-1:0] m_axis_tx_tdata;
  logic [KeepW-1:0] m_axis_tx_tkeep;
  logic m_axis_tx_tlast;
  logic s_axis_rx_tready;

  always #1.5 clk = ~clk;

  cps_engine u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr('0),
      .s_axil_awprot('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr('0),
      .s_axil_arprot('0),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid('0),
      .m_axi_bresp('0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid('0),
      .m_axi_rdata('0),
      .m_axi_rresp('0),
      .m_axi_rlast(1'b0),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(1'b1),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .s_axis_rx_tvalid(1'b0),
      .s_axis_rx_tready(s_axis_rx_tready),
      .s_axis_rx_tdata('0),
      .s_axis_rx_tkeep('0),
      .s_axis_rx_tlast(1'b0),
      .s_axis_rx_tuser(1'b0)
  );

  // Valids and readies of every port
  logic [11:0] handshake;
  assign handshake = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    m_axis_tx_tvalid,
    s_axis_rx_tready
  };

  logic wlast_unknown;
  logic tlast_unknown;
  assign wlast_unknown = m_axi_wvalid === 1'b1 && $isunknown(m_axi_wlast);
  assign tlast_unknown = m_axis_tx_tvalid === 1'b1 && $isunknown(m_axis_tx_tlast);

  int unsigned failures = 0;

  // The last flags are payload, so they need only be known while their valid is asserted
  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    repeat (2) @(posedge clk);
    repeat (SettleCycles) begin
      @(negedge clk);
      if ($isunknown(handshake)) begin
        $error("valid or ready unknown after reset: %b", handshake);
        failures++;
      end
      if (wlast_unknown || tlast_unknown) begin
        $error("last flag unknown with its valid asserted");
        failures++;
      end
    end
    if (failures == 0) begin
      $display("reset_from_x: every valid and ready known for %0d cycles after reset",
               SettleCycles);
    end
    $finish;
  end

endmodule
