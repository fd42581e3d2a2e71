// Host-side requests of the doorbell sequencer and the deferred send ring pointers.
// The ring is MAX_QPS entries of 4 B in host memory; only head, tail and the
// occupancy are on chip. Each request is held until its port takes it.
module cps_dbc_host
  import cps_pkg::*;
#(
    parameter  int unsigned MAX_QPS  = 65536,
    localparam int unsigned RingCntW = $clog2(MAX_QPS + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [HostAddrW-1:0] defer_send_base_i,

    // Sequencer side
    input  logic                 rd_issue_i,
    input  logic                 rd_ring_i,
    input  logic [HostAddrW-1:0] rd_param_addr_i,
    input  logic [DmaRdLenW-1:0] rd_param_len_i,
    output logic [     QpnW-1:0] ring_qpn_o,
    output logic [     QpnW-1:0] ring_index_o,
    input  logic                 ring_pop_i,
    input  logic                 wr_issue_i,
    input  logic [     QpnW-1:0] wr_qpn_i,
    output logic                 ring_push_o,
    input  logic                 inv_issue_i,
    input  logic [     KeyW-1:0] inv_key_i,

    // Ring state
    output logic [RingCntW-1:0] ring_count_o,
    output logic                ring_full_o,
    output logic                dbc_sch_defer_pending_o,
    output logic                ring_writes_pending_o,

    // DMA and translation ports
    output logic                    dbc_dma_rd_req_valid_o,
    input  logic                    dbc_dma_rd_req_ready_i,
    output dma_rd_req_t             dbc_dma_rd_req_o,
    input  dma_rd_rsp_t             dma_rd_rsp_i,
    output logic                    dbc_dma_wr_req_valid_o,
    input  logic                    dbc_dma_wr_req_ready_i,
    output dma_wr_req_t             dbc_dma_wr_req_o,
    output logic                    dbc_dma_wr_beat_valid_o,
    input  logic                    dbc_dma_wr_beat_ready_i,
    output dma_wr_beat_t            dbc_dma_wr_beat_o,
    input  logic                    dma_dbc_wr_done_i,
    input  logic                    dma_dbc_wr_done_error_i,
    output logic                    lost_valid_o,
    output logic         [QpnW-1:0] lost_index_o,
    output logic         [QpnW-1:0] lost_qpn_o,
    input  logic                    lost_pop_i,
    output logic                    ring_room_o,
    output logic                    dbc_mtt_inv_req_valid_o,
    input  logic                    dbc_mtt_inv_req_ready_i,
    output mtt_inv_req_t            dbc_mtt_inv_req_o
);

  localparam int unsigned RingPtrW = (MAX_QPS > 1) ? $clog2(MAX_QPS) : 1;
  localparam logic [DmaCookieW-1:0] CookieCmd = DmaCookieW'(0);
  localparam logic [DmaCookieW-1:0] CookieRing = DmaCookieW'(1);
  localparam logic [DmaRdLenW-1:0] RingEntryBytes = DmaRdLenW'(DeferStride);
  localparam logic [RingCntW-1:0] RingEntries = RingCntW'(MAX_QPS);

  function automatic logic [RingPtrW-1:0] ring_next(logic [RingPtrW-1:0] ptr);
    return (32'(ptr) == MAX_QPS - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Ring pointers
  logic [ RingPtrW-1:0] head_q;
  logic [ RingPtrW-1:0] tail_q;
  logic [ RingCntW-1:0] count_q;
  logic [ RingCntW-1:0] wr_pend_q;
  logic [HostAddrW-1:0] head_addr;
  logic [HostAddrW-1:0] tail_addr;

  assign head_addr = defer_send_base_i + HostAddrW'({head_q, 2'b00});
  assign tail_addr = defer_send_base_i + HostAddrW'({tail_q, 2'b00});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (ring_pop_i) begin
      head_q <= ring_next(head_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (ring_push_o) begin
      tail_q <= ring_next(tail_q);
    end
  end

  // A job pushes or pops, never both
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (ring_push_o || ring_pop_i) begin
      count_q <= ring_push_o ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pend_q <= '0;
    end else if (ring_push_o != dma_dbc_wr_done_i) begin
      wr_pend_q <= ring_push_o ? wr_pend_q + 1'b1 : wr_pend_q - 1'b1;
    end
  end

  // Ring writes that failed, by index. Their B responses come in write order.
  // Jobs that may append start only while the writes in flight and the
  // failures waiting here fit the queue, so no failure finds it full.
  localparam int unsigned LostDepth = 4;

  localparam int unsigned SlotW = $clog2(LostDepth);

  typedef struct packed {
    logic [QpnW-1:0]     qpn;
    logic [RingPtrW-1:0] index;
  } lost_t;

  logic  [ RingPtrW-1:0]           done_ptr_q;
  lost_t                           lost;
  logic  [          2:0]           lost_count;
  logic  [LostDepth-1:0][QpnW-1:0] write_qpn_q;

  lost_t                           done_lost;

  assign done_lost = '{qpn: write_qpn_q[done_ptr_q[SlotW-1:0]], index: done_ptr_q};

  // QPN of each write in flight, by the low bits of its ring index, so a failed
  // write can queue its QP again. At most LostDepth are in flight.
  always_ff @(posedge clk) begin
    if (ring_push_o) begin
      write_qpn_q[tail_q[SlotW-1:0]] <= wr_qpn_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ptr_q <= '0;
    end else if (dma_dbc_wr_done_i) begin
      done_ptr_q <= ring_next(done_ptr_q);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(lost_t)),
      .Depth(LostDepth)
  ) u_lost_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(dma_dbc_wr_done_i && dma_dbc_wr_done_error_i),
      .push_ready_o(),
      .push_data_i (done_lost),
      .pop_valid_o (lost_valid_o),
      .pop_ready_i (lost_pop_i),
      .pop_data_o  (lost),
      .count_o     (lost_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign lost_index_o            = QpnW'(lost.index);
  assign lost_qpn_o              = lost.qpn;
  assign ring_room_o             = (wr_pend_q + RingCntW'(lost_count)) < RingCntW'(LostDepth);

  assign ring_count_o            = count_q;
  assign ring_full_o             = (count_q == RingEntries);
  assign dbc_sch_defer_pending_o = (count_q != '0);
  assign ring_writes_pending_o   = (wr_pend_q != '0);

  // Host read: a parameter block or the ring head
  logic                  rd_valid_q;
  logic [ HostAddrW-1:0] rd_addr_q;
  logic [ DmaRdLenW-1:0] rd_len_q;
  logic [DmaCookieW-1:0] rd_cookie_q;
  logic [           3:0] entry_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else if (rd_issue_i || dbc_dma_rd_req_ready_i) begin
      rd_valid_q <= rd_issue_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_addr_q   <= '0;
      rd_len_q    <= '0;
      rd_cookie_q <= '0;
    end else if (rd_issue_i) begin
      rd_addr_q   <= rd_ring_i ? head_addr : rd_param_addr_i;
      rd_len_q    <= rd_ring_i ? RingEntryBytes : rd_param_len_i;
      rd_cookie_q <= rd_ring_i ? CookieRing : CookieCmd;
    end
  end

  assign dbc_dma_rd_req_valid_o = rd_valid_q;
  always_comb begin
    dbc_dma_rd_req_o.addr     = rd_addr_q;
    dbc_dma_rd_req_o.len      = rd_len_q;
    dbc_dma_rd_req_o.cookie   = rd_cookie_q;
    dbc_dma_rd_req_o.land_odd = 1'b0;
  end

  // The entry sits at its own word of the returned line
  assign entry_word   = rd_addr_q[BeatOffW-1:2];
  assign ring_qpn_o   = dma_rd_rsp_i.data[32*entry_word+:QpnW];
  assign ring_index_o = QpnW'(head_q);

  // Ring write: the request, then its single beat
  logic                 wr_req_valid_q;
  logic                 wr_beat_valid_q;
  logic [HostAddrW-1:0] wr_addr_q;
  logic                 wr_req_take;

  assign wr_req_take = wr_req_valid_q && dbc_dma_wr_req_ready_i;
  assign ring_push_o = wr_beat_valid_q && dbc_dma_wr_beat_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_valid_q <= 1'b0;
    end else if (wr_issue_i || dbc_dma_wr_req_ready_i) begin
      wr_req_valid_q <= wr_issue_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_beat_valid_q <= 1'b0;
    end else if (wr_req_take || dbc_dma_wr_beat_ready_i) begin
      wr_beat_valid_q <= wr_req_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= '0;
    end else if (wr_issue_i) begin
      wr_addr_q <= tail_addr;
    end
  end

  assign dbc_dma_wr_req_valid_o  = wr_req_valid_q;
  assign dbc_dma_wr_beat_valid_o = wr_beat_valid_q;
  always_comb begin
    dbc_dma_wr_req_o.addr    = wr_addr_q;
    dbc_dma_wr_req_o.len     = RingEntryBytes;
    dbc_dma_wr_req_o.src_off = '0;
    dbc_dma_wr_req_o.fence   = 1'b0;
    dbc_dma_wr_req_o.cookie  = CookieRing;
    dbc_dma_wr_beat_o.data   = DataW'(defer_entry_t'{rsvd: '0, qpn: wr_qpn_i});
    dbc_dma_wr_beat_o.last   = 1'b1;
  end

  // Key invalidation
  logic inv_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid_q <= 1'b0;
    end else if (inv_issue_i || dbc_mtt_inv_req_ready_i) begin
      inv_valid_q <= inv_issue_i;
    end
  end

  assign dbc_mtt_inv_req_valid_o = inv_valid_q;
  always_comb begin
    dbc_mtt_inv_req_o.key      = inv_key_i;
    dbc_mtt_inv_req_o.pd       = '0;
    dbc_mtt_inv_req_o.check_pd = 1'b0;
  end

  /* verilator lint_off UNUSEDSIGNAL */  // response fields the ring read does not use
  logic unused_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rsp = ^{dma_rd_rsp_i.client, dma_rd_rsp_i.cookie, dma_rd_rsp_i.beat,
                        dma_rd_rsp_i.last, dma_rd_rsp_i.ticket_valid, dma_rd_rsp_i.ticket};

endmodule
