// Fill engine of the context cache: four miss entries and the DMA read port.
// Each entry waits for its victim's write-back to be handed over, reads the
// context from host memory and writes the returning beats straight into the
// banks, where fill beats always win. A create installs the client's data
// instead of reading. No read is issued while some write-back has not yet
// reached the DMA, because the DMA only orders a read behind writes it has
// already taken.
module cps_ctx_fill
  import cps_pkg::*;
  import cps_ctx_pkg::*;
#(
    parameter int unsigned LineW = 8
) (
    input logic clk,
    input logic rst_n,

    input ctx_bases_t bases_i,

    // Allocation from the lookup
    input  logic                       alloc_valid_i,
    input  ctx_alloc_t                 alloc_i,
    output logic       [MshrCount-1:0] mshr_free_o,

    // Victim write-backs
    output logic      [MshrCount-1:0]            victim_req_o,
    output logic      [MshrCount-1:0][LineW-1:0] victim_line_o,
    output ctx_kind_e [MshrCount-1:0]            victim_kind_o,
    output logic      [MshrCount-1:0][ QpnW-1:0] victim_num_o,
    input  logic      [MshrCount-1:0]            victim_gnt_i,
    output logic      [MshrCount-1:0]            victim_pending_o,
    input  logic                                 wb_idle_i,

    // Bank writes
    output logic [CtxRams-1:0]               fill_needs_o,
    output logic [  LineW-1:0]               fill_line_o,
    output logic [CtxRams-1:0][CtxBankW-1:0] fill_wdata_o,
    output logic [CtxRams-1:0]               install_needs_o,
    output logic [  LineW-1:0]               install_line_o,
    input  logic [CtxRams-1:0]               install_gnt_i,

    output logic             fill_done_o,
    output logic [LineW-1:0] fill_done_line_o,
    output logic             fill_done_dirty_o,

    // Address-handle fills share the read port
    input  logic                 ah_rd_valid_i,
    input  logic [HostAddrW-1:0] ah_rd_addr_i,
    input  logic [          4:0] ah_rd_entry_i,
    output logic                 ah_rd_take_o,
    output logic                 ah_beat_valid_o,
    output logic [          4:0] ah_beat_entry_o,
    output logic [    DataW-1:0] ah_beat_data_o,
    output logic                 ah_beat_error_o,

    // QP and CQ fills whose read failed
    output logic          fill_error_valid_o,
    output ctx_host_err_t fill_error_o,
    input  logic          fill_error_take_i,

    // DMA
    output logic        ctx_dma_rd_req_valid_o,
    input  logic        ctx_dma_rd_req_ready_i,
    output dma_rd_req_t ctx_dma_rd_req_o,
    input  logic        dma_rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // we keep our beats' cookie, index, last flag and data
    input  dma_rd_rsp_t dma_rd_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    MsFree    = 3'd0,
    MsAddr    = 3'd1,
    MsVictim  = 3'd2,
    MsRead    = 3'd3,
    MsBeats   = 3'd4,
    MsInstall = 3'd5
  } mshr_state_e;

  mshr_state_e [MshrCount-1:0]                state_q;
  logic        [MshrCount-1:0][    LineW-1:0] line_q;
  ctx_kind_e   [MshrCount-1:0]                kind_q;
  logic        [MshrCount-1:0][     QpnW-1:0] num_q;
  logic        [MshrCount-1:0]                victim_dirty_q;
  ctx_kind_e   [MshrCount-1:0]                victim_kind_q;
  logic        [MshrCount-1:0][     QpnW-1:0] victim_num_q;
  logic        [MshrCount-1:0]                install_q;
  logic        [MshrCount-1:0][HostAddrW-1:0] addr_q;

  logic                                       wb_clear;
  logic        [MshrCount-1:0]                victim_pending;

  // Read candidates: the entries, then the address-handle cache
  localparam int unsigned Readers = MshrCount + 1;
  localparam int unsigned ReaderIdxW = $clog2(Readers);

  logic [   Readers-1:0] read_req;
  logic [   Readers-1:0] read_pick;
  /* verilator lint_off UNUSEDSIGNAL */  // top index bit names the handle reader, as read_pick does
  logic [ReaderIdxW-1:0] read_pick_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  read_load;

  // Install: one at a time, since only the command port creates
  logic [ MshrCount-1:0] install_ready;
  logic                  install_found;
  logic [  MshrIdxW-1:0] install_idx;
  logic [  MshrIdxW-1:0] install_idx_q;
  logic [   CtxRams-1:0] install_needs_q;
  logic                  install_active_q;
  logic [   CtxRams-1:0] install_left;
  logic                  install_done;

  // Fill beat
  logic                  beat_valid_q;
  logic                  beat_second_q;
  logic                  beat_last_q;
  logic [ CookieAhBit:0] beat_cookie_q;
  logic [     LineW-1:0] beat_line_q;
  logic [     DataW-1:0] beat_data_q;
  logic                  beat_error_q;
  logic [ MshrCount-1:0] failed_q;
  logic                  beat_ah;
  logic [  MshrIdxW-1:0] beat_mshr;
  logic                  beat_cq;
  logic                  fill_beat_done;
  logic                  fill_done_q;
  logic [     LineW-1:0] fill_done_line_q;
  logic                  fill_done_dirty_q;

  always_comb begin
    for (int unsigned i = 0; i < MshrCount; i++) begin
      victim_pending[i] = victim_dirty_q[i] && (state_q[i] == MsAddr || state_q[i] == MsVictim);
    end
  end

  assign wb_clear = wb_idle_i && (victim_pending == '0);
  assign victim_pending_o = victim_pending;

  // ---------------------------------------------------------------------------
  // Miss entries
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < MshrCount; i++) begin : g_mshr
    logic alloc_here;
    logic read_taken;
    logic beat_last_here;
    logic install_here;

    assign alloc_here = alloc_valid_i && alloc_i.mshr == MshrIdxW'(i);
    assign read_taken = read_load && read_pick[i];
    assign beat_last_here = fill_beat_done && beat_mshr == MshrIdxW'(i);
    assign install_here = install_done && install_idx_q == MshrIdxW'(i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[i] <= MsFree;
      end else begin
        case (state_q[i])
          MsFree: begin
            if (alloc_here) begin
              state_q[i] <= MsAddr;
            end
          end
          MsAddr: begin
            if (victim_dirty_q[i]) begin
              state_q[i] <= MsVictim;
            end else if (install_q[i]) begin
              state_q[i] <= MsInstall;
            end else begin
              state_q[i] <= MsRead;
            end
          end
          MsVictim: begin
            if (victim_gnt_i[i]) begin
              state_q[i] <= install_q[i] ? MsInstall : MsRead;
            end
          end
          MsRead: begin
            if (read_taken) begin
              state_q[i] <= MsBeats;
            end
          end
          MsBeats: begin
            if (beat_last_here) begin
              state_q[i] <= MsFree;
            end
          end
          MsInstall: begin
            if (install_here) begin
              state_q[i] <= MsFree;
            end
          end
          default: state_q[i] <= MsFree;
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_q[i]         <= '0;
        kind_q[i]         <= CtxKindQp;
        num_q[i]          <= '0;
        victim_dirty_q[i] <= 1'b0;
        victim_kind_q[i]  <= CtxKindQp;
        victim_num_q[i]   <= '0;
        install_q[i]      <= 1'b0;
      end else if (alloc_here) begin
        line_q[i]         <= LineW'(alloc_i.line);
        kind_q[i]         <= alloc_i.kind;
        num_q[i]          <= alloc_i.num;
        victim_dirty_q[i] <= alloc_i.victim_dirty;
        victim_kind_q[i]  <= alloc_i.victim_kind;
        victim_num_q[i]   <= alloc_i.victim_num;
        install_q[i]      <= alloc_i.install;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        addr_q[i] <= '0;
      end else if (state_q[i] == MsAddr) begin
        addr_q[i] <= ctx_host_addr(bases_i, kind_q[i], num_q[i]);
      end
    end

    assign mshr_free_o[i]   = (state_q[i] == MsFree) && !failed_q[i];
    assign victim_req_o[i]  = (state_q[i] == MsVictim);
    assign victim_line_o[i] = line_q[i];
    assign victim_kind_o[i] = victim_kind_q[i];
    assign victim_num_o[i]  = victim_num_q[i];
    assign read_req[i]      = (state_q[i] == MsRead) && wb_clear;
    assign install_ready[i] = (state_q[i] == MsInstall) && wb_clear;
  end

  // ---------------------------------------------------------------------------
  // DMA read port
  // ---------------------------------------------------------------------------
  assign read_req[MshrCount] = ah_rd_valid_i;
  assign read_load = !ctx_dma_rd_req_valid_o || ctx_dma_rd_req_ready_i;

  cps_rr_arb #(
      .N(Readers)
  ) u_read_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (read_req),
      .gnt_o    (read_pick),
      .gnt_idx_o(read_pick_idx),
      .advance_i(read_load)
  );

  assign ah_rd_take_o = read_load && read_pick[MshrCount];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_dma_rd_req_valid_o <= 1'b0;
    end else if (read_load) begin
      ctx_dma_rd_req_valid_o <= |read_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_dma_rd_req_o <= '0;
    end else if (read_load && |read_req) begin
      if (read_pick[MshrCount]) begin
        ctx_dma_rd_req_o.addr   <= ah_rd_addr_i;
        ctx_dma_rd_req_o.len    <= DmaRdLenW'(SmallFillBytes);
        ctx_dma_rd_req_o.cookie <= DmaCookieW'({1'b1, ah_rd_entry_i});
      end else begin
        ctx_dma_rd_req_o.addr <= addr_q[read_pick_idx[MshrIdxW-1:0]];
        ctx_dma_rd_req_o.len <= (kind_q[read_pick_idx[MshrIdxW-1:0]] == CtxKindQp) ?
            DmaRdLenW'(QpFillBytes) : DmaRdLenW'(SmallFillBytes);
        ctx_dma_rd_req_o.cookie <= DmaCookieW'(read_pick_idx[MshrIdxW-1:0]);
      end
      ctx_dma_rd_req_o.land_odd <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill beats
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientCtx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_second_q <= 1'b0;
      beat_last_q   <= 1'b0;
      beat_cookie_q <= '0;
    end else if (dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientCtx) begin
      beat_second_q <= dma_rd_rsp_i.beat[0];
      beat_last_q   <= dma_rd_rsp_i.last;
      beat_cookie_q <= dma_rd_rsp_i.cookie[CookieAhBit:0];
    end
  end

  // The entry's line is looked up as the beat arrives, so the bank claim
  // starts from a flop. It cannot change while the entry waits for beats.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_line_q <= '0;
    end else if (dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientCtx) begin
      beat_line_q <= line_q[dma_rd_rsp_i.cookie[MshrIdxW-1:0]];
    end
  end

  // A failed beat is written as zeros, which leaves a QP in RESET, or a
  // responder bank cleared, and an SRQ not valid. A CQ is also marked in
  // error, so no CQE is written for it.
  always_ff @(posedge clk) begin
    if (dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientCtx) begin
      beat_data_q  <= dma_rd_rsp_i.error ? '0 : dma_rd_rsp_i.data;
      beat_error_q <= dma_rd_rsp_i.error;
    end
  end

  cqc_t failed_cqc;

  always_comb begin
    failed_cqc          = '0;
    failed_cqc.in_error = 1'b1;
  end

  // A failed QP or CQ fill keeps its miss entry, with the kind and number, out
  // of use until the completion unit has taken the failure
  logic [MshrIdxW-1:0] failed_pick;

  always_comb begin
    failed_pick = '0;
    for (int i = MshrCount - 1; i >= 0; i--) begin
      if (failed_q[i]) begin
        failed_pick = MshrIdxW'(i);
      end
    end
  end

  for (genvar i = 0; i < MshrCount; i++) begin : g_failed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        failed_q[i] <= 1'b0;
      end else if (fill_beat_done && beat_error_q && beat_mshr == MshrIdxW'(i) &&
                   (kind_q[i] == CtxKindQp || kind_q[i] == CtxKindCq)) begin
        failed_q[i] <= 1'b1;
      end else if (fill_error_take_i && failed_pick == MshrIdxW'(i)) begin
        failed_q[i] <= 1'b0;
      end
    end
  end

  assign fill_error_valid_o = failed_q != '0;
  assign fill_error_o = '{kind: kind_q[failed_pick], num: num_q[failed_pick]};

  assign beat_ah = beat_cookie_q[CookieAhBit];
  assign beat_mshr = beat_cookie_q[MshrIdxW-1:0];
  assign beat_cq = &beat_line_q[LineW-1-:2];
  assign fill_beat_done = beat_valid_q && !beat_ah && beat_last_q;

  assign ah_beat_valid_o = beat_valid_q && beat_ah;
  assign ah_beat_entry_o = beat_cookie_q[4:0];
  assign ah_beat_data_o = beat_data_q;
  assign ah_beat_error_o = beat_error_q;

  // A QP context comes in two beats: common and requester banks, then responder
  always_comb begin
    fill_needs_o = '0;
    if (beat_valid_q && !beat_ah) begin
      if (beat_cq) begin
        fill_needs_o = CqRams;
      end else if (beat_second_q) begin
        fill_needs_o[RamResp] = 1'b1;
      end else begin
        fill_needs_o[RamCommon] = 1'b1;
        fill_needs_o[RamReq]    = 1'b1;
      end
    end
  end

  assign fill_line_o = beat_line_q;
  assign fill_wdata_o[RamCommon] = beat_data_q[CtxBankW-1:0];
  assign fill_wdata_o[RamReq] = beat_data_q[2*CtxBankW-1:CtxBankW];
  assign fill_wdata_o[RamResp] = beat_data_q[CtxBankW-1:0];
  assign fill_wdata_o[RamCq] = (beat_error_q && kind_q[beat_mshr] == CtxKindCq) ?
      CtxBankW'(failed_cqc) : addr_q[beat_mshr][5] ?
      beat_data_q[2*CtxBankW-1:CtxBankW] : beat_data_q[CtxBankW-1:0];

  // ---------------------------------------------------------------------------
  // Install
  // ---------------------------------------------------------------------------
  always_comb begin
    install_found = 1'b0;
    install_idx   = '0;
    for (int i = MshrCount - 1; i >= 0; i--) begin
      if (install_ready[i]) begin
        install_found = 1'b1;
        install_idx   = MshrIdxW'(i);
      end
    end
  end

  assign install_left = install_needs_o & ~install_gnt_i;
  // A fill beat finishing in the same cycle takes the done report first
  assign install_done = install_active_q && install_left == '0 && !fill_beat_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_active_q <= 1'b0;
      install_needs_q  <= '0;
      install_idx_q    <= '0;
    end else if (!install_active_q) begin
      install_active_q <= install_found;
      install_needs_q  <= (&line_q[install_idx][LineW-1-:2]) ? CqRams : QpRams;
      install_idx_q    <= install_idx;
    end else begin
      install_active_q <= !install_done;
      install_needs_q  <= install_left;
    end
  end

  assign install_needs_o = install_active_q ? install_needs_q : '0;
  assign install_line_o  = line_q[install_idx_q];

  // Line becomes valid
  // The report is registered to keep the bank grants out of the line state
  // update. The line stays filling, and so protected, for that extra cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_done_q       <= 1'b0;
      fill_done_line_q  <= '0;
      fill_done_dirty_q <= 1'b0;
    end else begin
      fill_done_q       <= fill_beat_done || install_done;
      fill_done_line_q  <= fill_beat_done ? beat_line_q : line_q[install_idx_q];
      fill_done_dirty_q <= !fill_beat_done;
    end
  end

  assign fill_done_o = fill_done_q;
  assign fill_done_line_o = fill_done_line_q;
  assign fill_done_dirty_o = fill_done_dirty_q;

endmodule
