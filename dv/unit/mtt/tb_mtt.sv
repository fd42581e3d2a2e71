// Translation unit with one flat port per field for the cocotb testbench
module tb_mtt
  import cps_pkg::*;
#(
    parameter int unsigned XLATE_ENTRIES = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [HostAddrW-1:0] key_base,

    input  logic                     sch_req_valid,
    output logic                     sch_req_ready,
    input  logic [         KeyW-1:0] sch_req_key,
    input  logic [             63:0] sch_req_va,
    input  logic [      PktLenW-1:0] sch_req_len,
    input  logic [          PdW-1:0] sch_req_pd,
    input  logic [              3:0] sch_req_need,
    input  logic                     sch_req_remote,
    output logic                     sch_rsp_valid,
    input  logic                     sch_rsp_ready,
    input  logic                     sch_cancel,
    output logic [              2:0] sch_rsp_status,
    output logic [    HostAddrW-1:0] sch_rsp_seg0_addr,
    output logic [      PktLenW-1:0] sch_rsp_seg0_len,
    output logic [    HostAddrW-1:0] sch_rsp_seg1_addr,
    output logic [      PktLenW-1:0] sch_rsp_seg1_len,
    input  logic                     rsp_req_valid,
    output logic                     rsp_req_ready,
    input  logic [         KeyW-1:0] rsp_req_key,
    input  logic [             63:0] rsp_req_va,
    input  logic [      PktLenW-1:0] rsp_req_len,
    input  logic [          PdW-1:0] rsp_req_pd,
    input  logic [              3:0] rsp_req_need,
    input  logic                     rsp_req_remote,
    input  logic                     rsp_req_check,
    input  logic [MsgLenW-1:PktLenW] rsp_req_len_high,
    output logic                     rsp_rsp_valid,
    input  logic                     rsp_rsp_ready,
    output logic [              2:0] rsp_rsp_status,
    output logic [    HostAddrW-1:0] rsp_rsp_seg0_addr,
    output logic [      PktLenW-1:0] rsp_rsp_seg0_len,
    output logic [    HostAddrW-1:0] rsp_rsp_seg1_addr,
    output logic [      PktLenW-1:0] rsp_rsp_seg1_len,
    input  logic                     rsp_used,
    input  logic [              1:0] rsp_drop,

    input  logic            dbc_inv_valid,
    output logic            dbc_inv_ready,
    input  logic [KeyW-1:0] dbc_inv_key,
    input  logic [ PdW-1:0] dbc_inv_pd,
    input  logic            dbc_inv_check_pd,
    output logic            dbc_inv_rsp_valid,
    output logic            dbc_inv_rsp_ok,
    input  logic            rsp_inv_valid,
    output logic            rsp_inv_ready,
    input  logic [KeyW-1:0] rsp_inv_key,
    input  logic [ PdW-1:0] rsp_inv_pd,
    input  logic            rsp_inv_check_pd,
    output logic            rsp_inv_rsp_valid,
    output logic            rsp_inv_rsp_ok,

    output logic                  rd_valid,
    input  logic                  rd_ready,
    output logic [ HostAddrW-1:0] rd_addr,
    output logic [ DmaRdLenW-1:0] rd_len,
    output logic [DmaCookieW-1:0] rd_cookie,
    input  logic                  fill_valid,
    input  logic [DmaCookieW-1:0] fill_cookie,
    input  logic [     DataW-1:0] fill_data,
    input  logic                  fill_error,
    output logic                  wr_valid,
    input  logic                  wr_ready,
    output logic [ HostAddrW-1:0] wr_addr,
    output logic [ DmaRdLenW-1:0] wr_len,
    output logic [  BeatOffW-1:0] wr_src_off,
    output logic [DmaCookieW-1:0] wr_cookie,
    output logic                  wb_valid,
    input  logic                  wb_ready,
    output logic [     DataW-1:0] wb_data,
    output logic                  wb_last,
    input  logic                  wr_done,
    input  logic                  wr_error,
    output logic                  fence_valid,
    input  logic                  fence_ready,
    input  logic                  fence_done
);

  cfg_t         cfg;
  mtt_req_t     sch_req;
  mtt_req_t     rsp_req;
  mtt_rsp_t     sch_rsp;
  mtt_rsp_t     rsp_rsp;
  mtt_inv_req_t dbc_inv;
  mtt_inv_req_t rsp_inv;
  mtt_inv_rsp_t dbc_inv_rsp;
  mtt_inv_rsp_t rsp_inv_rsp;
  dma_rd_req_t  rd_req;
  dma_rd_rsp_t  fill;
  dma_wr_req_t  wr_req;
  dma_wr_beat_t wr_beat;

  always_comb begin
    cfg          = '0;
    cfg.key_base = key_base;
  end

  assign sch_req = '{
          key: sch_req_key,
          va: sch_req_va,
          len: sch_req_len,
          pd: sch_req_pd,
          need: access_t'(sch_req_need),
          remote: sch_req_remote,
          check: 1'b0,
          len_high: '0
      };
  assign rsp_req = '{
          key: rsp_req_key,
          va: rsp_req_va,
          len: rsp_req_len,
          pd: rsp_req_pd,
          need: access_t'(rsp_req_need),
          remote: rsp_req_remote,
          check: rsp_req_check,
          len_high: rsp_req_len_high
      };
  assign dbc_inv = '{key: dbc_inv_key, pd: dbc_inv_pd, check_pd: dbc_inv_check_pd};
  assign rsp_inv = '{key: rsp_inv_key, pd: rsp_inv_pd, check_pd: rsp_inv_check_pd};

  always_comb begin
    fill        = '0;
    fill.client = DmaClientKey;
    fill.cookie = fill_cookie;
    fill.last   = 1'b1;
    fill.data   = fill_data;
    fill.error  = fill_error;
  end

  cps_mtt #(
      .XLATE_ENTRIES(XLATE_ENTRIES)
  ) u_mtt (
      .clk(clk),
      .rst_n(rst_n),
      .dbc_cfg_i(cfg),
      .sch_mtt_req_valid_i(sch_req_valid),
      .sch_mtt_req_ready_o(sch_req_ready),
      .sch_mtt_req_i(sch_req),
      .mtt_sch_rsp_valid_o(sch_rsp_valid),
      .mtt_sch_rsp_ready_i(sch_rsp_ready),
      .mtt_sch_rsp_o(sch_rsp),
      .sch_mtt_cancel_i(sch_cancel),
      .sch_mtt_retx_req_valid_i(1'b0),
      .sch_mtt_retx_req_ready_o(),
      .sch_mtt_retx_req_i('0),
      .mtt_sch_retx_rsp_valid_o(),
      .mtt_sch_retx_rsp_ready_i(1'b1),
      .mtt_sch_retx_rsp_o(),
      .sch_mtt_retx_cancel_i(1'b0),
      .sch_mtt_inv_req_valid_i(1'b0),
      .sch_mtt_inv_req_ready_o(),
      .sch_mtt_inv_req_i('0),
      .mtt_sch_inv_rsp_valid_o(),
      .mtt_sch_inv_rsp_o(),
      .rsp_mtt_req_valid_i(rsp_req_valid),
      .rsp_mtt_req_ready_o(rsp_req_ready),
      .rsp_mtt_req_i(rsp_req),
      .mtt_rsp_rsp_valid_o(rsp_rsp_valid),
      .mtt_rsp_rsp_ready_i(rsp_rsp_ready),
      .mtt_rsp_rsp_o(rsp_rsp),
      .rdr_mtt_req_valid_i(1'b0),
      .rdr_mtt_req_ready_o(),
      .rdr_mtt_req_i('0),
      .mtt_rdr_rsp_valid_o(),
      .mtt_rdr_rsp_ready_i(1'b1),
      .mtt_rdr_rsp_o(),
      .rqc_mtt_req_valid_i(1'b0),
      .rqc_mtt_req_ready_o(),
      .rqc_mtt_req_i('0),
      .mtt_rqc_rsp_valid_o(),
      .mtt_rqc_rsp_ready_i(1'b1),
      .mtt_rqc_rsp_o(),
      .dbc_mtt_inv_req_valid_i(dbc_inv_valid),
      .dbc_mtt_inv_req_ready_o(dbc_inv_ready),
      .dbc_mtt_inv_req_i(dbc_inv),
      .mtt_dbc_inv_rsp_valid_o(dbc_inv_rsp_valid),
      .mtt_dbc_inv_rsp_o(dbc_inv_rsp),
      .rsp_mtt_inv_req_valid_i(rsp_inv_valid),
      .rsp_mtt_inv_req_ready_o(rsp_inv_ready),
      .rsp_mtt_inv_req_i(rsp_inv),
      .mtt_rsp_inv_rsp_valid_o(rsp_inv_rsp_valid),
      .mtt_rsp_inv_rsp_o(rsp_inv_rsp),
      // The testbench's responder keeps every translation with segments as it takes it
      .mtt_rsp_inv_accept_o(),
      .mtt_rsp_inv_idx_o(),
      .rsp_mtt_active_i(1'b0),
      .rsp_mtt_settle_i(1'b0),
      .rsp_mtt_keep_i          (rsp_rsp_valid && rsp_rsp_ready && rsp_rsp.status == KeyOk &&
                                rsp_rsp.seg0_len != '0),
      .rsp_mtt_used_i(rsp_used),
      .rsp_mtt_drop_i(rsp_drop),
      .rdr_mtt_keep_i(1'b0),
      .rdr_mtt_used_i(1'b0),
      .rdr_mtt_drop_i(1'b0),
      .rqc_mtt_keep_i(1'b0),
      .rqc_mtt_used_i(1'b0),
      .mtt_dma_rd_req_valid_o(rd_valid),
      .mtt_dma_rd_req_ready_i(rd_ready),
      .mtt_dma_rd_req_o(rd_req),
      .dma_rd_rsp_valid_i(fill_valid),
      .dma_rd_rsp_i(fill),
      .mtt_dma_wr_req_valid_o(wr_valid),
      .mtt_dma_wr_req_ready_i(wr_ready),
      .mtt_dma_wr_req_o(wr_req),
      .mtt_dma_wr_beat_valid_o(wb_valid),
      .mtt_dma_wr_beat_ready_i(wb_ready),
      .mtt_dma_wr_beat_o(wr_beat),
      .dma_mtt_wr_done_i(wr_done),
      .dma_mtt_wr_done_error_i(wr_error),
      .dma_mtt_wr_done_cookie_i('0),
      .mtt_dma_fence_valid_o(fence_valid),
      .mtt_dma_fence_ready_i(fence_ready),
      .dma_mtt_fence_done_i(fence_done)
  );

  assign sch_rsp_status    = sch_rsp.status;
  assign sch_rsp_seg0_addr = sch_rsp.seg0_addr;
  assign sch_rsp_seg0_len  = sch_rsp.seg0_len;
  assign sch_rsp_seg1_addr = sch_rsp.seg1_addr;
  assign sch_rsp_seg1_len  = sch_rsp.seg1_len;
  assign rsp_rsp_status    = rsp_rsp.status;
  assign rsp_rsp_seg0_addr = rsp_rsp.seg0_addr;
  assign rsp_rsp_seg0_len  = rsp_rsp.seg0_len;
  assign rsp_rsp_seg1_addr = rsp_rsp.seg1_addr;
  assign rsp_rsp_seg1_len  = rsp_rsp.seg1_len;
  assign dbc_inv_rsp_ok    = dbc_inv_rsp.ok;
  assign rsp_inv_rsp_ok    = rsp_inv_rsp.ok;
  assign rd_addr           = rd_req.addr;
  assign rd_len            = rd_req.len;
  assign rd_cookie         = rd_req.cookie;
  assign wr_addr           = wr_req.addr;
  assign wr_len            = wr_req.len;
  assign wr_src_off        = wr_req.src_off;
  assign wr_cookie         = wr_req.cookie;
  assign wb_data           = wr_beat.data;
  assign wb_last           = wr_beat.last;

endmodule
