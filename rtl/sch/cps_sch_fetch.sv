// WQE prefetch for the send scheduler.
// One active entry at a time gets one or two WQE store entries and a DMA read
// of its next one or two 128 B ring slots. The WQE half of each slot comes
// back on the response bus and is written into the store; the inline half
// lands under a payload ticket, which we keep for an inline SEND or WRITE and
// hand back to the DMA otherwise.
module cps_sch_fetch
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries = 64,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1
) (
    input logic clk,
    input logic rst_n,

    // Entry selection and view
    input  logic [ActEntries-1:0] fetch_want_i,
    output logic [   EntIdxW-1:0] fetch_view_idx_o,
    input  logic [ HostAddrW-1:7] sq_base_i,
    input  logic [           4:0] sq_log_size_i,
    input  logic [  RingIdxW-1:0] fetch_idx_i,
    input  logic [  RingIdxW-1:0] sq_pi_i,
    input  logic                  store_alloc_any_i,

    // Table updates
    output logic               fetch_start_valid_o,
    output logic [EntIdxW-1:0] fetch_start_idx_o,
    output logic               fetch_alloc_valid_o,
    output logic [EntIdxW-1:0] fetch_alloc_idx_o,
    output logic               fetch_alloc_first_o,
    output logic               fetch_issue_valid_o,
    output logic [EntIdxW-1:0] fetch_issue_idx_o,
    output logic               fetch_issue_two_o,

    // WQE reads
    output logic        sch_dma_rd_req_valid_o,
    input  logic        sch_dma_rd_req_ready_i,
    output dma_rd_req_t sch_dma_rd_req_o,
    input  logic        dma_rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // Beats are told apart by index, not by last
    input  dma_rd_rsp_t dma_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Landing
    output logic [   EntIdxW-1:0] land_view_idx_o,
    input  logic [ StoreIdxW-1:0] land_first_i,
    input  logic [ StoreIdxW-1:0] land_second_i,
    output logic                  land_valid_o,
    output logic [   EntIdxW-1:0] land_idx_o,
    output logic [ StoreIdxW-1:0] land_store_idx_o,
    output logic                  land_final_o,
    output logic                  land_ticket_held_o,
    output logic [PayTicketW-1:0] land_ticket_o,
    output logic                  store_wr_en_o,
    output logic [ StoreIdxW-1:0] store_wr_addr_o,
    output logic [     DataW-1:0] store_wr_data_o,

    // Unused inline tickets
    input  logic                  tk_table_valid_i,
    input  logic [PayTicketW-1:0] tk_table_ticket_i,
    input  logic                  tk_seg_valid_i,
    input  logic [PayTicketW-1:0] tk_seg_ticket_i,
    input  logic                  tk_issue_valid_i,
    input  logic [PayTicketW-1:0] tk_issue_ticket_i,
    input  logic                  tk_stale_valid_i,
    input  logic [PayTicketW-1:0] tk_stale_ticket_i,
    output logic                  sch_dma_free_valid_o,
    input  logic                  sch_dma_free_ready_i,
    output logic [PayTicketW-1:0] sch_dma_free_ticket_o
);

  localparam int unsigned SlotShift = $clog2(SendWqeStride);

  typedef enum logic [2:0] {
    FetchIdle   = 3'd0,
    FetchCalc   = 3'd1,
    FetchAlloc0 = 3'd2,
    FetchAlloc1 = 3'd3,
    FetchReq    = 3'd4
  } fetch_state_e;

  fetch_state_e                 state_q;
  logic         [  EntIdxW-1:0] ent_q;
  logic                         two_q;
  logic         [HostAddrW-1:0] addr_q;

  logic         [  EntIdxW-1:0] arb_idx;
  logic                         arb_fire;

  assign arb_fire = (state_q == FetchIdle) & (|fetch_want_i);

  /* verilator lint_off PINCONNECTEMPTY */
  // The index alone names the winner
  cps_rr_arb #(
      .N(ActEntries)
  ) u_fetch_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (fetch_want_i),
      .gnt_o    (),
      .gnt_idx_o(arb_idx),
      .advance_i(arb_fire)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Slot arithmetic on the chosen entry
  logic [ RingIdxW-1:0] ring_mask;
  logic [ RingIdxW-1:0] slot;
  logic [ RingIdxW-1:0] avail;
  logic                 calc_two;
  logic [HostAddrW-1:7] calc_line;

  assign fetch_view_idx_o = ent_q;
  assign ring_mask        = RingIdxW'((17'd1 << sq_log_size_i) - 17'd1);
  assign slot             = fetch_idx_i & ring_mask;
  assign avail            = sq_pi_i - fetch_idx_i;
  assign calc_two         = (avail >= RingIdxW'(2)) & (slot != ring_mask);
  assign calc_line        = sq_base_i + (HostAddrW - SlotShift)'(slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FetchIdle;
    end else begin
      case (state_q)
        FetchIdle: begin
          if (arb_fire) begin
            state_q <= FetchCalc;
          end
        end
        FetchCalc: begin
          state_q <= FetchAlloc0;
        end
        FetchAlloc0: begin
          if (store_alloc_any_i) begin
            state_q <= two_q ? FetchAlloc1 : FetchReq;
          end
        end
        FetchAlloc1: begin
          if (store_alloc_any_i) begin
            state_q <= FetchReq;
          end
        end
        FetchReq: begin
          if (sch_dma_rd_req_ready_i) begin
            state_q <= FetchIdle;
          end
        end
        default: begin
          state_q <= FetchIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (arb_fire) begin
      ent_q <= arb_idx;
    end
    if (state_q == FetchCalc) begin
      two_q  <= calc_two;
      addr_q <= {calc_line, SlotShift'(0)};
    end
  end

  assign fetch_start_valid_o = arb_fire;
  assign fetch_start_idx_o   = arb_idx;
  assign fetch_alloc_valid_o = (state_q == FetchAlloc0) | (state_q == FetchAlloc1);
  assign fetch_alloc_idx_o   = ent_q;
  assign fetch_alloc_first_o = (state_q == FetchAlloc0);
  assign fetch_issue_valid_o = (state_q == FetchReq) & sch_dma_rd_req_ready_i;
  assign fetch_issue_idx_o   = ent_q;
  assign fetch_issue_two_o   = two_q;

  // The cookie names the entry and whether two WQEs come back
  always_comb begin
    sch_dma_rd_req_valid_o = (state_q == FetchReq);
    sch_dma_rd_req_o = '0;
    sch_dma_rd_req_o.addr = addr_q;
    sch_dma_rd_req_o.len = two_q ? DmaRdLenW'(2 * SendWqeStride) : DmaRdLenW'(SendWqeStride);
    sch_dma_rd_req_o.cookie = DmaCookieW'({two_q, ActIdxW'(ent_q)});
    sch_dma_rd_req_o.land_odd = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Landing
  // ---------------------------------------------------------------------------
  logic                       rsp_valid_q;
  logic      [   EntIdxW-1:0] rsp_ent_q;
  logic                       rsp_second_q;
  logic                       rsp_two_q;
  logic                       rsp_ticket_valid_q;
  logic      [PayTicketW-1:0] rsp_ticket_q;
  logic      [     DataW-1:0] rsp_data_q;
  logic                       rsp_take;
  /* verilator lint_off UNUSEDSIGNAL */  // Only the inline ticket fields are read here
  send_wqe_t                  rsp_wqe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       inline_use;
  logic      [ StoreIdxW-1:0] rsp_store_idx;

  assign rsp_take = dma_rd_rsp_valid_i & (dma_rd_rsp_i.client == DmaClientWqe) &
      ~dma_rd_rsp_i.beat[0];

  // A WQE whose read failed is stored with an opcode that no service
  // carries and no length, so the segmenter completes it with a local QP
  // operation error and the QP goes to ERR
  localparam logic [DataW-1:0] FailedWqe = DataW'(4'hf);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      rsp_ent_q          <= EntIdxW'(dma_rd_rsp_i.cookie[ActIdxW-1:0]);
      rsp_two_q          <= dma_rd_rsp_i.cookie[ActIdxW];
      rsp_second_q       <= dma_rd_rsp_i.beat[1];
      rsp_ticket_valid_q <= dma_rd_rsp_i.ticket_valid;
      rsp_ticket_q       <= dma_rd_rsp_i.ticket;
      rsp_data_q         <= dma_rd_rsp_i.error ? FailedWqe : dma_rd_rsp_i.data;
    end
  end

  assign rsp_wqe = send_wqe_t'(rsp_data_q);
  assign inline_use = rsp_wqe.inline_data & (rsp_wqe.length != '0) &
      (rsp_wqe.length <= MaxInlineBytes) &
      ((rsp_wqe.opcode == WqeSend) | (rsp_wqe.opcode == WqeSendImm) |
       (rsp_wqe.opcode == WqeSendInv) | (rsp_wqe.opcode == WqeWrite) |
       (rsp_wqe.opcode == WqeWriteImm));

  assign land_view_idx_o = rsp_ent_q;
  assign rsp_store_idx = rsp_second_q ? land_second_i : land_first_i;
  assign store_wr_en_o = rsp_valid_q;
  assign store_wr_addr_o = rsp_store_idx;
  assign store_wr_data_o = rsp_data_q;

  // The table sees the landing one cycle after the store write, so its
  // per-entry decode starts from flops rather than from the list lookup.
  logic                  land_valid_q2;
  logic [   EntIdxW-1:0] land_idx_q2;
  logic [ StoreIdxW-1:0] land_store_idx_q2;
  logic                  land_final_q2;
  logic                  land_ticket_held_q2;
  logic [PayTicketW-1:0] land_ticket_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q2 <= 1'b0;
    end else begin
      land_valid_q2 <= rsp_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid_q) begin
      land_idx_q2         <= rsp_ent_q;
      land_store_idx_q2   <= rsp_store_idx;
      land_final_q2       <= rsp_second_q | ~rsp_two_q;
      land_ticket_held_q2 <= rsp_ticket_valid_q & inline_use;
      land_ticket_q2      <= rsp_ticket_q;
    end
  end

  assign land_valid_o       = land_valid_q2;
  assign land_idx_o         = land_idx_q2;
  assign land_store_idx_o   = land_store_idx_q2;
  assign land_final_o       = land_final_q2;
  assign land_ticket_held_o = land_ticket_held_q2;
  assign land_ticket_o      = land_ticket_q2;

  // ---------------------------------------------------------------------------
  // Ticket release
  // ---------------------------------------------------------------------------
  logic [PayTickets-1:0] tk_pend_q;
  logic [PayTickets-1:0] tk_set;
  logic                  tk_any;
  logic [PayTicketW-1:0] tk_first;
  logic                  out_valid_q;
  logic [PayTicketW-1:0] out_ticket_q;
  logic                  out_load;

  // The table and issue releases come late in the cycle from the lookup
  // results, so they are registered before the pending set.
  logic                  tk_table_valid_q;
  logic [PayTicketW-1:0] tk_table_ticket_q;
  logic                  tk_issue_valid_q;
  logic [PayTicketW-1:0] tk_issue_ticket_q;
  logic                  tk_stale_valid_q;
  logic [PayTicketW-1:0] tk_stale_ticket_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_table_valid_q <= 1'b0;
      tk_issue_valid_q <= 1'b0;
      tk_stale_valid_q <= 1'b0;
    end else begin
      tk_table_valid_q <= tk_table_valid_i;
      tk_issue_valid_q <= tk_issue_valid_i;
      tk_stale_valid_q <= tk_stale_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (tk_table_valid_i) begin
      tk_table_ticket_q <= tk_table_ticket_i;
    end
    if (tk_issue_valid_i) begin
      tk_issue_ticket_q <= tk_issue_ticket_i;
    end
    if (tk_stale_valid_i) begin
      tk_stale_ticket_q <= tk_stale_ticket_i;
    end
  end

  always_comb begin
    tk_set = '0;
    if (tk_table_valid_q) begin
      tk_set[tk_table_ticket_q] = 1'b1;
    end
    if (tk_seg_valid_i) begin
      tk_set[tk_seg_ticket_i] = 1'b1;
    end
    if (tk_issue_valid_q) begin
      tk_set[tk_issue_ticket_q] = 1'b1;
    end
    if (tk_stale_valid_q) begin
      tk_set[tk_stale_ticket_q] = 1'b1;
    end
    if (rsp_valid_q && rsp_ticket_valid_q && !inline_use) begin
      tk_set[rsp_ticket_q] = 1'b1;
    end
  end

  always_comb begin
    tk_any   = 1'b0;
    tk_first = '0;
    for (int t = PayTickets - 1; t >= 0; t--) begin
      if (tk_pend_q[t]) begin
        tk_any   = 1'b1;
        tk_first = PayTicketW'(t);
      end
    end
  end

  assign out_load = ~out_valid_q | sch_dma_free_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_pend_q   <= '0;
      out_valid_q <= 1'b0;
    end else begin
      tk_pend_q <= (tk_pend_q & ~((out_load & tk_any) ? (PayTickets'(1) << tk_first) : '0)) |
          tk_set;
      if (out_load) begin
        out_valid_q <= tk_any;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && tk_any) begin
      out_ticket_q <= tk_first;
    end
  end

  assign sch_dma_free_valid_o  = out_valid_q;
  assign sch_dma_free_ticket_o = out_ticket_q;

endmodule
