// AXI4-Lite handshake checks for a slave port
module cps_axil_chk #(
    parameter int unsigned AddrW     = 16,
    parameter int unsigned DataW     = 32,
    parameter int unsigned MaxWrites = 1,
    parameter int unsigned MaxReads  = 1
) (
    input logic clk,
    input logic rst_n,

    input logic               awvalid,
    input logic               awready,
    input logic [  AddrW-1:0] awaddr,
    input logic [        2:0] awprot,
    input logic               wvalid,
    input logic               wready,
    input logic [  DataW-1:0] wdata,
    input logic [DataW/8-1:0] wstrb,
    input logic               bvalid,
    input logic               bready,
    input logic [        1:0] bresp,
    input logic               arvalid,
    input logic               arready,
    input logic [  AddrW-1:0] araddr,
    input logic [        2:0] arprot,
    input logic               rvalid,
    input logic               rready,
    input logic [  DataW-1:0] rdata,
    input logic [        1:0] rresp
);

  localparam logic [1:0] RespExOkay = 2'b01;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Outstanding transfers
  int unsigned aw_open;
  int unsigned w_open;
  int unsigned ar_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
    end else begin
      aw_open <= aw_open + (awvalid && awready) - (bvalid && bready);
      w_open  <= w_open + (wvalid && wready) - (bvalid && bready);
      ar_open <= ar_open + (arvalid && arready) - (rvalid && rready);
    end
  end

  // Quiet in reset. The check samples rst_n on the clock on purpose.
  /* verilator lint_off SYNCASYNCNET */
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !awready && !wready && !arready && !bvalid &&
                   !rvalid);
  /* verilator lint_on SYNCASYNCNET */

  // Known handshakes
  handshakes_known :
  assert property (!$isunknown(
      {awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready}
  ));

  // Valid held with stable payload until ready
  aw_held :
  assert property (awvalid && !awready |=> awvalid && $stable({awaddr, awprot}));

  w_held :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb}));

  ar_held :
  assert property (arvalid && !arready |=> arvalid && $stable({araddr, arprot}));

  b_held :
  assert property (bvalid && !bready |=> bvalid && $stable(bresp));

  r_held :
  assert property (rvalid && !rready |=> rvalid && $stable({rdata, rresp}));

  // Responses follow their requests
  b_after_aw_and_w :
  assert property (bvalid |-> aw_open > 0 && w_open > 0);

  r_after_ar :
  assert property (rvalid |-> ar_open > 0);

  response_codes :
  assert property ((bvalid |-> bresp != RespExOkay) and(rvalid |-> rresp != RespExOkay));

  // Outstanding limits of this slave
  write_limit :
  assert property (awvalid && awready |-> aw_open < MaxWrites);

  data_limit :
  assert property (wvalid && wready |-> w_open < MaxWrites);

  read_limit :
  assert property (arvalid && arready |-> ar_open < MaxReads);

endmodule

bind cps_dbc cps_axil_chk #(
    .AddrW(cps_pkg::LiteAddrW),
    .DataW(cps_pkg::LiteDataW)
) u_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_axil_awvalid_i),
    .awready(s_axil_awready_o),
    .awaddr (s_axil_awaddr_i),
    .awprot (s_axil_awprot_i),
    .wvalid (s_axil_wvalid_i),
    .wready (s_axil_wready_o),
    .wdata  (s_axil_wdata_i),
    .wstrb  (s_axil_wstrb_i),
    .bvalid (s_axil_bvalid_o),
    .bready (s_axil_bready_i),
    .bresp  (s_axil_bresp_o),
    .arvalid(s_axil_arvalid_i),
    .arready(s_axil_arready_o),
    .araddr (s_axil_araddr_i),
    .arprot (s_axil_arprot_i),
    .rvalid (s_axil_rvalid_o),
    .rready (s_axil_rready_i),
    .rdata  (s_axil_rdata_o),
    .rresp  (s_axil_rresp_o)
);
