// Segmenter of the send scheduler.
// A round-robin pick among ready active entries starts a four-stage pipeline:
// the entry snapshot and its head unsent WQE are read, the packet's position
// in the message is worked out, and the last stage emits one packet header for
// the issue queue and the new send state for the table. The entry stays busy
// until its update is written, so a QP has one packet in here at a time.
// Packets below the PSN a QP had reached before its last rewind are marked
// as retransmissions. A rewound QP is picked ahead of the others while the
// issue stage's retransmission lane has room, and its packets go to that lane
// until one is not a retransmission. A local invalidate takes no PSN and goes
// to the packet lane as an item of its own, once every earlier WQE is
// acknowledged and no other local invalidate is in hand. Its QP is not
// picked again until the issue stage has reported it.
module cps_sch_seg
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries = 64,
    parameter  int unsigned IssueDepth = 4,
    parameter  int unsigned RetxDepth  = 1,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1,
    localparam int unsigned SpaceW     = $clog2(IssueDepth + 1),
    localparam int unsigned RetxSpaceW = $clog2(RetxDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Pick
    input  logic [ActEntries-1:0] pick_ready_i,
    input  logic                  walk_claim_i,
    input  logic [    SpaceW-1:0] issue_space_i,
    input  logic [RetxSpaceW-1:0] retx_space_i,
    input  logic                  li_hold_valid_i,
    input  logic [   EntIdxW-1:0] li_hold_idx_i,
    input  logic                  retx_mark_valid_i,
    input  logic [   EntIdxW-1:0] retx_mark_idx_i,
    output logic                  pick_valid_o,
    output logic [   EntIdxW-1:0] pick_idx_o,

    // Entry snapshot and WQE store
    output logic           [  EntIdxW-1:0] info_idx_o,
    input  sch_pick_info_t                 info_i,
    output logic                           store_rd_en_o,
    output logic           [StoreIdxW-1:0] store_rd_addr_o,
    input  logic           [    DataW-1:0] store_rd_data_i,

    // Results
    output logic                          seg_upd_valid_o,
    output sch_seg_upd_t                  seg_upd_o,
    output logic                          issue_push_valid_o,
    output logic                          issue_push_retx_o,
    output sch_issue_t                    issue_push_o,
    output logic         [      AhnW-1:0] issue_push_ahn_o,
    output mtt_req_t                      issue_push_mtt_o,
    output logic                          tk_free_valid_o,
    output logic         [PayTicketW-1:0] tk_free_ticket_o
);

  localparam logic [MsgLenW-1:0] MaxMsgBytes = 32'h8000_0000;
  localparam logic [5:0] AckReqPhase = 6'(AckReqInterval - 1);

  // ---------------------------------------------------------------------------
  // P0: pick
  // ---------------------------------------------------------------------------
  logic                  p1_valid_q;
  logic [   EntIdxW-1:0] p1_idx_q;
  logic                  p2_valid_q;
  logic [   EntIdxW-1:0] p2_idx_q;
  logic                  p3_valid_q;
  logic [   EntIdxW-1:0] p3_idx_q;
  logic                  p1_retx_lane_q;
  logic                  p2_retx_lane_q;
  logic                  p3_retx_lane_q;
  logic [           2:0] pkt_in_flight;
  logic [           2:0] retx_in_flight;
  logic                  pkt_allow;
  logic                  retx_allow;
  logic [ActEntries-1:0] retx_pending_q;
  logic [ActEntries-1:0] retx_ready;
  logic                  retx_pick;
  logic [   EntIdxW-1:0] arb_idx;

  assign retx_in_flight = 3'(p1_valid_q && p1_retx_lane_q) + 3'(p2_valid_q && p2_retx_lane_q) +
      3'(p3_valid_q && p3_retx_lane_q);
  assign pkt_in_flight = 3'(p1_valid_q) + 3'(p2_valid_q) + 3'(p3_valid_q) - retx_in_flight;
  assign pkt_allow = ~walk_claim_i & (32'(issue_space_i) > 32'(pkt_in_flight));
  assign retx_allow = ~walk_claim_i & (32'(retx_space_i) > 32'(retx_in_flight));

  // The QP of a local invalidate in hand waits for it
  logic [ActEntries-1:0] ready;

  assign ready = pick_ready_i & ~(ActEntries'(li_hold_valid_i) << li_hold_idx_i);

  // Rewound QPs first, while the retransmission lane has room
  assign retx_ready = ready & retx_pending_q;
  assign retx_pick = retx_allow & (|retx_ready);

  /* verilator lint_off PINCONNECTEMPTY */
  // The index alone names the winner
  cps_rr_arb #(
      .N(ActEntries)
  ) u_pick_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (retx_pick ? retx_ready : ready),
      .gnt_o    (),
      .gnt_idx_o(arb_idx),
      .advance_i(pick_valid_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pick_valid_o = retx_pick | (pkt_allow & (|ready));
  assign pick_idx_o   = arb_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q     <= 1'b0;
      p2_valid_q     <= 1'b0;
      p3_valid_q     <= 1'b0;
      p1_retx_lane_q <= 1'b0;
      p2_retx_lane_q <= 1'b0;
      p3_retx_lane_q <= 1'b0;
    end else begin
      p1_valid_q     <= pick_valid_o;
      p2_valid_q     <= p1_valid_q;
      p3_valid_q     <= p2_valid_q;
      p1_retx_lane_q <= retx_pick;
      p2_retx_lane_q <= p1_retx_lane_q;
      p3_retx_lane_q <= p2_retx_lane_q;
    end
  end

  // ---------------------------------------------------------------------------
  // P1: snapshot and WQE read
  // ---------------------------------------------------------------------------
  sch_pick_info_t p2_info_q;

  assign info_idx_o      = p1_idx_q;
  assign store_rd_en_o   = p1_valid_q;
  assign store_rd_addr_o = info_i.send_ptr;

  always_ff @(posedge clk) begin
    if (pick_valid_o) begin
      p1_idx_q <= arb_idx;
    end
    if (p1_valid_q) begin
      p2_idx_q  <= p1_idx_q;
      p2_info_q <= info_i;
    end
  end

  // ---------------------------------------------------------------------------
  // P2: position in the message and checks
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // P2 reads the fields it checks
  send_wqe_t                  p2_wqe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       p2_is_send;
  logic                       p2_is_write;
  logic                       p2_is_read;
  logic                       p2_is_atomic;
  logic                       p2_is_li;
  logic                       p2_op_ok;
  cqe_status_e                p2_status;
  logic        [ PktLenW-1:0] p2_mtu_bytes;
  logic        [         3:0] p2_shift;
  logic        [ MsgLenW-1:0] p2_remaining;
  logic                       p2_first;
  logic                       p2_last;
  logic        [ PktLenW-1:0] p2_pay_len;
  logic        [         5:0] p2_pkt_phase;
  logic        [    PsnW-1:0] p2_npkts;
  logic                       p2_hold_fence;
  logic                       p2_hold_rd;
  logic        [ MsgLenW-1:0] p2_offset;
  logic        [    PsnW-1:0] p2_retx_distance;
  logic                       p2_retx;
  logic        [RingIdxW-1:0] p2_slot;

  assign p2_wqe = send_wqe_t'(store_rd_data_i);
  assign p2_offset = MsgLenW'(p2_info_q.send_offset);
  assign p2_is_send   = (p2_wqe.opcode == WqeSend) | (p2_wqe.opcode == WqeSendImm) |
      (p2_wqe.opcode == WqeSendInv);
  assign p2_is_write = (p2_wqe.opcode == WqeWrite) | (p2_wqe.opcode == WqeWriteImm);
  assign p2_is_read = (p2_wqe.opcode == WqeRead);
  assign p2_is_atomic = (p2_wqe.opcode == WqeCmpSwap) | (p2_wqe.opcode == WqeFetchAdd);
  assign p2_is_li = (p2_wqe.opcode == WqeLocalInv);

  // Operations each service carries
  always_comb begin
    case (p2_info_q.fixed.svc)
      SvcRc: p2_op_ok = p2_is_send | p2_is_write | p2_is_read | p2_is_atomic | p2_is_li;
      SvcUc:
      p2_op_ok = (p2_wqe.opcode == WqeSend) | (p2_wqe.opcode == WqeSendImm) | p2_is_write | p2_is_li;
      SvcUd: p2_op_ok = (p2_wqe.opcode == WqeSend) | (p2_wqe.opcode == WqeSendImm);
      default: p2_op_ok = 1'b0;
    endcase
  end

  assign p2_mtu_bytes = mtu_bytes(p2_info_q.fixed.mtu);
  assign p2_shift     = mtu_shift(p2_info_q.fixed.mtu);

  always_comb begin
    p2_status = StSuccess;
    if (!p2_op_ok) begin
      p2_status = StLocQpOpErr;
    end else if (p2_info_q.fixed.svc == SvcUd && p2_wqe.length > MsgLenW'(p2_mtu_bytes)) begin
      p2_status = StLocLenErr;
    end else if (p2_wqe.inline_data && (p2_is_send || p2_is_write) &&
                 p2_wqe.length > MaxInlineBytes) begin
      p2_status = StLocLenErr;
    end else if (!p2_is_li && p2_wqe.length > MaxMsgBytes) begin
      p2_status = StLocLenErr;
    end
  end

  assign p2_remaining = p2_wqe.length - p2_offset;
  assign p2_first = (p2_info_q.send_offset == '0);
  assign p2_last = p2_is_read | p2_is_atomic | p2_is_li | (p2_remaining <= MsgLenW'(p2_mtu_bytes));
  assign p2_pay_len   = (p2_is_send | p2_is_write) ?
      (p2_last ? PktLenW'(p2_remaining) : p2_mtu_bytes) : '0;
  assign p2_pkt_phase = 6'(p2_offset >> p2_shift);
  // Retransmission up to the PSN reached before the rewind
  assign p2_retx_distance = p2_info_q.next_psn - p2_info_q.retx_end;
  assign p2_retx = p2_info_q.retx_active & p2_retx_distance[PsnW-1];

  // Ring slot of the WQE, for an inline payload read again
  assign p2_slot = p2_info_q.send_idx & RingIdxW'((17'd1 << p2_info_q.fixed.sq_log_size) - 17'd1);

  always_comb begin
    p2_npkts = PsnW'(1);
    if (p2_is_read) begin
      p2_npkts = psn_span(p2_remaining, p2_info_q.fixed.mtu);
    end else if (p2_is_li) begin
      p2_npkts = '0;
    end
  end

  // A local invalidate waits for every started WQE, a fence for reads and atomics
  assign p2_hold_fence = p2_first & ((p2_wqe.fence & (p2_info_q.rd_out != '0)) |
      (p2_is_li & (p2_info_q.started_unretired != '0)));
  assign p2_hold_rd    = (p2_is_read | p2_is_atomic) & p2_first & (p2_info_q.rd_out != '0) &
      (p2_info_q.rd_out >= p2_info_q.fixed.max_rd_atomic);

  // P2 to P3 registers. P3 keeps the whole snapshot and WQE, of which it
  // reads only the fields that go into the header.
  /* verilator lint_off UNUSEDSIGNAL */  // P3 reads the header fields only
  sch_pick_info_t                 p3_info_q;
  send_wqe_t                      p3_wqe_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           p3_is_send_q;
  logic                           p3_is_write_q;
  logic                           p3_is_read_q;
  logic                           p3_is_atomic_q;
  logic                           p3_is_li_q;
  cqe_status_e                    p3_status_q;
  logic                           p3_first_q;
  logic                           p3_last_q;
  logic           [  PktLenW-1:0] p3_pay_len_q;
  logic                           p3_ack_phase_q;
  logic           [     PsnW-1:0] p3_npkts_q;
  logic                           p3_hold_q;
  logic                           p3_hold_rd_q;
  logic                           p3_retx_q;
  logic           [HostAddrW-1:7] p3_slot_line_q;

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_idx_q       <= p2_idx_q;
      p3_info_q      <= p2_info_q;
      p3_wqe_q       <= p2_wqe;
      p3_is_send_q   <= p2_is_send;
      p3_is_write_q  <= p2_is_write;
      p3_is_read_q   <= p2_is_read;
      p3_is_atomic_q <= p2_is_atomic;
      p3_is_li_q     <= p2_is_li;
      p3_status_q    <= p2_first ? p2_status : StSuccess;
      p3_first_q     <= p2_first;
      p3_last_q      <= p2_last;
      p3_pay_len_q   <= p2_pay_len;
      p3_ack_phase_q <= (p2_pkt_phase == AckReqPhase);
      p3_npkts_q     <= p2_npkts;
      p3_hold_q      <= p2_hold_fence | p2_hold_rd;
      p3_hold_rd_q   <= p2_hold_rd;
      p3_retx_q      <= p2_retx;
      p3_slot_line_q <= p2_info_q.fixed.sq_base + (HostAddrW - 7)'(p2_slot);
    end
  end

  // ---------------------------------------------------------------------------
  // P3: packet header and send state
  // ---------------------------------------------------------------------------
  seg_action_e                p3_action;
  logic         [        2:0] p3_transport;
  logic         [        4:0] p3_op;
  logic                       p3_rc;
  logic                       p3_ud;
  logic                       p3_inline;
  logic                       p3_has_pay;
  logic                       p3_reread;
  logic         [MsgLenW-1:0] p3_offset;
  sch_job_hdr_t               p3_hdr;

  assign p3_rc      = (p3_info_q.fixed.svc == SvcRc);
  assign p3_ud      = (p3_info_q.fixed.svc == SvcUd);
  assign p3_offset  = MsgLenW'(p3_info_q.send_offset);
  assign p3_inline  = p3_wqe_q.inline_data & (p3_is_send_q | p3_is_write_q);
  assign p3_has_pay = (p3_pay_len_q != '0);

  // An inline payload already sent once is read again from its ring slot
  assign p3_reread  = p3_inline & p3_has_pay & ~p3_info_q.ticket_held;

  always_comb begin
    if (p3_status_q != StSuccess) begin
      p3_action = SegError;
    end else if (p3_hold_q || (p3_is_li_q && (p3_retx_lane_q || li_hold_valid_i))) begin
      p3_action = SegHold;
    end else begin
      p3_action = SegPacket;
    end
  end

  always_comb begin
    case (p3_info_q.fixed.svc)
      SvcUc:   p3_transport = TransUc;
      SvcUd:   p3_transport = TransUd;
      default: p3_transport = TransRc;
    endcase
  end

  // Opcode by message position
  always_comb begin
    p3_op = OpSendOnly;
    case (p3_wqe_q.opcode)
      WqeSend: begin
        p3_op = p3_first_q ? (p3_last_q ? OpSendOnly : OpSendFirst) :
            (p3_last_q ? OpSendLast : OpSendMiddle);
      end
      WqeSendImm: begin
        p3_op = p3_first_q ? (p3_last_q ? OpSendOnlyImm : OpSendFirst) :
            (p3_last_q ? OpSendLastImm : OpSendMiddle);
      end
      WqeSendInv: begin
        p3_op = p3_first_q ? (p3_last_q ? OpSendOnlyInv : OpSendFirst) :
            (p3_last_q ? OpSendLastInv : OpSendMiddle);
      end
      WqeWrite: begin
        p3_op = p3_first_q ? (p3_last_q ? OpWriteOnly : OpWriteFirst) :
            (p3_last_q ? OpWriteLast : OpWriteMiddle);
      end
      WqeWriteImm: begin
        p3_op = p3_first_q ? (p3_last_q ? OpWriteOnlyImm : OpWriteFirst) :
            (p3_last_q ? OpWriteLastImm : OpWriteMiddle);
      end
      WqeRead:     p3_op = OpReadRequest;
      WqeCmpSwap:  p3_op = OpCompareSwap;
      WqeFetchAdd: p3_op = OpFetchAdd;
      default:     p3_op = OpSendOnly;
    endcase
  end

  always_comb begin
    p3_hdr = '0;
    p3_hdr.qpn = p3_info_q.qpn;
    p3_hdr.epoch = p3_info_q.epoch;
    p3_hdr.opcode = {p3_transport, p3_op};
    p3_hdr.se = p3_wqe_q.solicited & p3_last_q & (p3_is_send_q | (p3_wqe_q.opcode == WqeWriteImm));
    p3_hdr.pkey_index = p3_info_q.fixed.pkey_index;
    p3_hdr.dest_qp = p3_ud ? p3_wqe_q.ud_remote_qpn : p3_info_q.fixed.remote_qpn;
    p3_hdr.ack_req = p3_rc & (p3_last_q | p3_ack_phase_q);
    p3_hdr.psn = p3_info_q.next_psn;
    p3_hdr.retx = p3_retx_q;

    // A READ resumed part way asks only for the rest
    if (p3_is_write_q && p3_first_q) begin
      p3_hdr.reth.va      = p3_wqe_q.raddr;
      p3_hdr.reth.rkey    = p3_wqe_q.rkey;
      p3_hdr.reth.dma_len = p3_wqe_q.length;
    end
    if (p3_is_read_q) begin
      p3_hdr.reth.va      = p3_wqe_q.raddr + 64'(p3_offset);
      p3_hdr.reth.rkey    = p3_wqe_q.rkey;
      p3_hdr.reth.dma_len = p3_wqe_q.length - p3_offset;
    end
    if (p3_ud) begin
      p3_hdr.deth.qkey   = p3_wqe_q.ud_qkey;
      p3_hdr.deth.src_qp = WireQpnW'(p3_info_q.qpn);
    end
    if (p3_is_atomic_q) begin
      p3_hdr.atomic_eth.va       = p3_wqe_q.raddr;
      p3_hdr.atomic_eth.rkey     = p3_wqe_q.rkey;
      p3_hdr.atomic_eth.swap_add = p3_wqe_q.swap_add;
      p3_hdr.atomic_eth.compare  = p3_wqe_q.compare;
    end
    if (p3_last_q && (p3_wqe_q.opcode == WqeSendImm || p3_wqe_q.opcode == WqeSendInv ||
                      p3_wqe_q.opcode == WqeWriteImm || p3_is_li_q)) begin
      p3_hdr.imm_ieth = p3_wqe_q.imm_inv;
    end

    p3_hdr.pay_len = p3_pay_len_q;
    if (p3_has_pay) begin
      p3_hdr.pay_src    = PaySrcLanding;
      p3_hdr.pay_ticket = (p3_inline & ~p3_reread) ? p3_info_q.ticket : '0;
    end
  end

  // Send state
  always_comb begin
    seg_upd_valid_o = p3_valid_q;
    seg_upd_o = '0;
    seg_upd_o.idx = ActIdxW'(p3_idx_q);
    seg_upd_o.action = p3_action;
    seg_upd_o.first = p3_first_q;
    seg_upd_o.last = p3_last_q;
    seg_upd_o.rd_atomic = (p3_action == SegHold) ? p3_hold_rd_q : (p3_is_read_q | p3_is_atomic_q);
    seg_upd_o.counted = p3_rc & ~p3_is_li_q;
    seg_upd_o.next_psn = p3_info_q.next_psn + p3_npkts_q;
    seg_upd_o.send_offset = p3_last_q ? '0 : (MsgLenW - 1)'(p3_offset + MsgLenW'(p3_pay_len_q));
    seg_upd_o.last_psn = p3_info_q.next_psn + p3_npkts_q - 1'b1;
    seg_upd_o.ticket_taken = p3_info_q.ticket_held;
    seg_upd_o.retx = p3_retx_q;
    seg_upd_o.status = p3_status_q;
  end

  // Rewound QPs. A QP stays marked through its retransmissions, and a pick
  // for the packet lane, a local invalidate or an error ends the mark. A
  // rewind wins over a clear in the same cycle.
  logic p3_retx_done;

  assign p3_retx_done = p3_valid_q & p3_retx_lane_q & ~p3_hold_q &
      ~((p3_action == SegPacket) & p3_retx_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_pending_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ActEntries; entry++) begin
        if (retx_mark_valid_i && retx_mark_idx_i == EntIdxW'(entry)) begin
          retx_pending_q[entry] <= 1'b1;
        end else if ((pick_valid_o && !retx_pick && arb_idx == EntIdxW'(entry)) ||
                     (p3_retx_done && p3_idx_q == EntIdxW'(entry))) begin
          retx_pending_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Inline ticket of an empty inline WQE goes back at once
  assign tk_free_valid_o  = p3_valid_q & (p3_action == SegPacket) & p3_info_q.ticket_held &
      ~(p3_inline & p3_has_pay);
  assign tk_free_ticket_o = p3_info_q.ticket;

  // Issue queue entry
  always_comb begin
    issue_push_valid_o = p3_valid_q & (p3_action == SegPacket);
    issue_push_retx_o = p3_retx_lane_q;
    issue_push_o = '0;
    issue_push_o.act_idx = ActIdxW'(p3_idx_q);
    issue_push_o.store_idx = p3_info_q.send_ptr;
    issue_push_o.need_ah = ~p3_is_li_q;
    issue_push_o.need_mtt = p3_has_pay & ~p3_inline;
    issue_push_o.free_head = (~p3_rc & p3_last_q) | p3_is_li_q;
    issue_push_o.reread = p3_reread;
    issue_push_o.reread_addr = {p3_slot_line_q, 1'b1};
    issue_push_o.note = p3_rc & ~p3_is_li_q;
    issue_push_o.timeout = p3_info_q.fixed.timeout;
    issue_push_o.cpl_valid = ~p3_rc & p3_last_q & ~p3_is_li_q;
    issue_push_o.cpl.qpn = p3_info_q.qpn;
    issue_push_o.cpl.sq_idx = p3_info_q.send_idx;
    issue_push_o.cpl.opcode = p3_wqe_q.opcode;
    issue_push_o.cpl.signaled = p3_wqe_q.signaled;
    issue_push_o.cpl.byte_len = p3_is_li_q ? '0 : p3_wqe_q.length;
    issue_push_o.cpl.status = StSuccess;
    issue_push_o.stale = p3_info_q.epoch_moved;
    issue_push_o.li = p3_is_li_q;
    issue_push_o.li_pd = p3_info_q.fixed.pd;
    issue_push_o.hdr = p3_hdr;

    issue_push_ahn_o = p3_ud ? p3_wqe_q.ud_ahn : p3_info_q.fixed.ahn;

    issue_push_mtt_o = '0;
    issue_push_mtt_o.key = p3_wqe_q.lkey;
    issue_push_mtt_o.va = p3_wqe_q.laddr + 64'(p3_offset);
    issue_push_mtt_o.len = p3_pay_len_q;
    issue_push_mtt_o.pd = p3_info_q.fixed.pd;
  end

endmodule
