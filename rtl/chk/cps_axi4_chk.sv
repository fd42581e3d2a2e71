// Checker for the AXI4 master port of the DMA
module cps_axi4_chk
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 awvalid,
    input logic                 awready,
    input logic [   AxiIdW-1:0] awid,
    input logic [HostAddrW-1:0] awaddr,
    input logic [  AxiLenW-1:0] awlen,
    input logic [          2:0] awsize,
    input logic [          1:0] awburst,
    input logic                 wvalid,
    input logic                 wready,
    input logic [    DataW-1:0] wdata,
    input logic [    KeepW-1:0] wstrb,
    input logic                 wlast,
    input logic                 bready,
    input logic                 arvalid,
    input logic                 arready,
    input logic [   AxiIdW-1:0] arid,
    input logic [HostAddrW-1:0] araddr,
    input logic [  AxiLenW-1:0] arlen,
    input logic [          2:0] arsize,
    input logic [          1:0] arburst,
    input logic                 rready
);

  localparam logic [2:0] LineSize = 3'd6;
  localparam logic [1:0] Incr = 2'b01;

  default clocking @(posedge clk);
  endclocking

  // The properties sample the reset that the design's flops use asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Quiet in reset
  // Sampled at every edge while reset is asserted
  /* verilator lint_off SYNCASYNCNET */
  quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !awvalid && !wvalid && !arvalid && !bready && !rready);
  /* verilator lint_on SYNCASYNCNET */

  // Valid held and payload stable until the handshake
  ar_held :
  assert property (arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  aw_held :
  assert property (awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));

  w_held :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));

  // Burst shape
  ar_shape :
  assert property (arvalid |-> arlen <= 8'd63 && arsize == LineSize && arburst == Incr &&
                   araddr[5:0] == '0);

  aw_shape :
  assert property (awvalid |-> awlen <= 8'd63 && awsize == LineSize && awburst == Incr &&
                   awaddr[5:0] == '0);

  ar_no_4k_cross :
  assert property (arvalid |-> 7'(araddr[11:6]) + 7'(arlen) < 7'd64);

  aw_no_4k_cross :
  assert property (awvalid |-> 7'(awaddr[11:6]) + 7'(awlen) < 7'd64);

  // WLAST: each W burst has exactly the beats of the AW at the same position
  int unsigned aw_beats[$];
  int unsigned w_bursts[$];
  int unsigned w_count;

  always @(posedge clk or negedge rst_n) begin
    int unsigned count_next;
    if (!rst_n) begin
      aw_beats.delete();
      w_bursts.delete();
      w_count <= 0;
    end else begin
      count_next = w_count;
      if (awvalid && awready) begin
        aw_beats.push_back(int'(awlen) + 1);
      end
      if (wvalid && wready) begin
        count_next = count_next + 1;
        if (w_bursts.size() == 0 && aw_beats.size() != 0) begin
          wlast_not_late :
          assert (count_next <= aw_beats[0])
          else $error("W burst longer than its AW (%0d beats)", aw_beats[0]);
        end
        if (wlast) begin
          w_bursts.push_back(count_next);
          count_next = 0;
        end
      end
      w_count <= count_next;
      while (aw_beats.size() != 0 && w_bursts.size() != 0) begin
        wlast_on_last_beat :
        assert (aw_beats[0] == w_bursts[0])
        else $error("WLAST after %0d beats, AW asked for %0d", w_bursts[0], aw_beats[0]);
        void'(aw_beats.pop_front());
        void'(w_bursts.pop_front());
      end
    end
  end

endmodule

bind cps_dma cps_axi4_chk u_axi4_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(m_axi_awvalid_o),
    .awready(m_axi_awready_i),
    .awid   (m_axi_awid_o),
    .awaddr (m_axi_awaddr_o),
    .awlen  (m_axi_awlen_o),
    .awsize (m_axi_awsize_o),
    .awburst(m_axi_awburst_o),
    .wvalid (m_axi_wvalid_o),
    .wready (m_axi_wready_i),
    .wdata  (m_axi_wdata_o),
    .wstrb  (m_axi_wstrb_o),
    .wlast  (m_axi_wlast_o),
    .bready (m_axi_bready_o),
    .arvalid(m_axi_arvalid_o),
    .arready(m_axi_arready_i),
    .arid   (m_axi_arid_o),
    .araddr (m_axi_araddr_o),
    .arlen  (m_axi_arlen_o),
    .arsize (m_axi_arsize_o),
    .arburst(m_axi_arburst_o),
    .rready (m_axi_rready_o)
);
