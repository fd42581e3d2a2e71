// Issue stage of the send scheduler.
// Packets wait in two lanes, one for the first packets of a rewound QP and one
// for the rest, while their address-handle and translation lookups run ahead.
// The retransmission lane goes first, so a rewind does not wait behind other
// QPs' packets whose payload reads wait for landing room. When the chosen
// head packet has both answers it asks the DMA for its payload, takes the
// ticket and leaves as a complete transmit job, on the builder's
// retransmission queue when it is one. A failed lookup sends nothing and is
// reported to the table, which completes the WQE in SQ order. Jobs of an old
// epoch or of a retired WQE are dropped here, both in the lanes and in the
// output buffer. A local invalidate leaves the packet lane once translation
// has taken its request, and waits for the answer in a register of its own
// while its QP is held. The stage also follows which entries have jobs in its
// output buffer or in the builder, so a QP never parks before the builder has
// built or dropped its last packet.
module cps_sch_issue
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries = 64,
    parameter  int unsigned IssueDepth = 4,
    parameter  int unsigned RetxDepth  = 1,
    parameter  int unsigned TxbReqDepth  = 4,
    parameter  int unsigned TxbRetxDepth = 2,
    localparam int unsigned EntIdxW    = (ActEntries > 1) ? $clog2(ActEntries) : 1,
    localparam int unsigned SpaceW     = $clog2(IssueDepth + 1),
    localparam int unsigned RetxSpaceW = $clog2(RetxDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // From the segmenter
    input  logic                        push_valid_i,
    input  logic                        push_retx_i,
    input  sch_issue_t                  push_i,
    input  logic       [      AhnW-1:0] push_ahn_i,
    input  mtt_req_t                    push_mtt_i,
    output logic       [    SpaceW-1:0] space_o,
    output logic       [RetxSpaceW-1:0] retx_space_o,

    // Address handles
    output logic    sch_ctx_ah_req_valid_o,
    input  logic    sch_ctx_ah_req_ready_i,
    output ah_req_t sch_ctx_ah_req_o,
    input  logic    ctx_sch_ah_rsp_valid_i,
    input  ah_rsp_t ctx_sch_ah_rsp_i,

    // Translation, a port for each lane
    output logic                          sch_mtt_req_valid_o,
    input  logic                          sch_mtt_req_ready_i,
    output mtt_req_t                      sch_mtt_req_o,
    input  logic                          mtt_sch_rsp_valid_i,
    output logic                          mtt_sch_rsp_ready_o,
    input  mtt_rsp_t                      mtt_sch_rsp_i,
    output logic                          sch_mtt_cancel_o,
    output logic                          sch_mtt_retx_req_valid_o,
    input  logic                          sch_mtt_retx_req_ready_i,
    output mtt_req_t                      sch_mtt_retx_req_o,
    input  logic                          mtt_sch_retx_rsp_valid_i,
    output logic                          mtt_sch_retx_rsp_ready_o,
    input  mtt_rsp_t                      mtt_sch_retx_rsp_i,
    output logic                          sch_mtt_retx_cancel_o,
    // Payload
    output logic                          sch_dma_pay_req_valid_o,
    input  logic                          sch_dma_pay_req_ready_i,
    output dma_pay_req_t                  sch_dma_pay_req_o,
    input  logic                          dma_sch_pay_taken_i,
    input  logic         [PayTicketW-1:0] dma_sch_pay_ticket_i,

    // Jobs, sent notes and completions
    output logic           sch_txb_req_valid_o,
    input  logic           sch_txb_req_ready_i,
    output tx_job_t        sch_txb_req_o,
    output logic           sch_txb_retx_valid_o,
    input  logic           sch_txb_retx_ready_i,
    output tx_job_t        sch_txb_retx_o,
    output logic           sch_rqc_sent_valid_o,
    output sch_sent_note_t sch_rqc_sent_o,

    // Leave reports of the builder, and the entries with jobs here or there
    input  logic                  txb_sch_req_pop_i,
    input  logic                  txb_sch_retx_pop_i,
    input  logic                  txb_sch_drop_i,
    input  logic                  txb_sch_sent_i,
    output logic [ActEntries-1:0] flight_o,

    // UC and UD completions riding on jobs: counted out here, and held while
    // an error completion waits for them
    input  logic cpl_hold_i,
    output logic cpl_issue_o,
    output logic cpl_stale_o,

    // Local invalidation and its completion
    output logic                       sch_mtt_inv_req_valid_o,
    input  logic                       sch_mtt_inv_req_ready_i,
    output mtt_inv_req_t               sch_mtt_inv_req_o,
    input  logic                       mtt_sch_inv_rsp_valid_i,
    input  mtt_inv_rsp_t               mtt_sch_inv_rsp_i,
    output logic                       li_cpl_valid_o,
    input  logic                       li_cpl_ready_i,
    output sch_cpl_req_t               li_cpl_o,
    output logic                       li_hold_valid_o,
    output logic         [EntIdxW-1:0] li_hold_idx_o,

    // Epoch notes
    input logic        dbc_epoch_note_valid_i,
    input epoch_note_t dbc_epoch_note_i,
    input logic        rqc_epoch_note_valid_i,
    input epoch_note_t rqc_epoch_note_i,

    // Table
    output logic            [   EntIdxW-1:0] view_idx_o,
    input  logic            [    EpochW-1:0] view_epoch_i,
    input  logic                             view_drop_i,
    input  logic            [      PsnW-1:0] view_head_first_i,
    input  logic                             retire_valid_i,
    input  sq_retire_note_t                  retire_i,
    output logic                             job_done_valid_o,
    input  logic                             job_done_ready_i,
    output sch_job_done_t                    job_done_o,
    output logic                             tk_free_valid_o,
    output logic            [PayTicketW-1:0] tk_free_ticket_o,
    output logic                             tk_stale_valid_o,
    output logic            [PayTicketW-1:0] tk_stale_ticket_o
);

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic                  pkt_ah_valid;
  logic                  retx_ah_valid;
  logic       [AhnW-1:0] pkt_ah_ahn;
  logic       [AhnW-1:0] retx_ah_ahn;
  logic                  ah_fire;
  logic                  ah_pick_retx;
  logic                  ah_inflight_q;
  logic                  ah_retx_q;
  logic                  pkt_valid;
  logic                  retx_valid;
  sch_issue_t            pkt_head;
  sch_issue_t            retx_head;
  logic                  pkt_ah_ok;
  logic                  retx_ah_ok;
  ah_rsp_t               pkt_ah;
  ah_rsp_t               retx_ah;
  logic                  pkt_mtt_ok;
  logic                  retx_mtt_ok;
  logic                  sel_retx;
  logic                  drop;
  logic                  fire;
  logic                  li_accept;

  cps_sch_lane #(
      .Depth(IssueDepth)
  ) u_pkt_lane (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid_i   (push_valid_i & ~push_retx_i),
      .push_i         (push_i),
      .push_ahn_i     (push_ahn_i),
      .push_mtt_i     (push_mtt_i),
      .space_o        (space_o),
      .ah_req_valid_o (pkt_ah_valid),
      .ah_req_ahn_o   (pkt_ah_ahn),
      .ah_req_fire_i  (ah_fire & ~ah_pick_retx),
      .ah_inflight_i  (ah_inflight_q & ~ah_retx_q),
      .ah_rsp_push_i  (ctx_sch_ah_rsp_valid_i & ~ah_retx_q),
      .ah_rsp_i       (ctx_sch_ah_rsp_i),
      .mtt_req_valid_o(sch_mtt_req_valid_o),
      .mtt_req_ready_i(sch_mtt_req_ready_i),
      .mtt_req_o      (sch_mtt_req_o),
      .mtt_rsp_valid_i(mtt_sch_rsp_valid_i),
      .mtt_rsp_ready_o(mtt_sch_rsp_ready_o),
      .mtt_cancel_o   (sch_mtt_cancel_o),
      .head_valid_o   (pkt_valid),
      .head_o         (pkt_head),
      .head_ah_valid_o(pkt_ah_ok),
      .head_ah_o      (pkt_ah),
      .head_mtt_ok_o  (pkt_mtt_ok),
      .head_drop_i    (drop & ~sel_retx),
      .pop_i          ((fire & ~sel_retx) | li_accept)
  );

  cps_sch_lane #(
      .Depth(RetxDepth)
  ) u_retx_lane (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid_i   (push_valid_i & push_retx_i),
      .push_i         (push_i),
      .push_ahn_i     (push_ahn_i),
      .push_mtt_i     (push_mtt_i),
      .space_o        (retx_space_o),
      .ah_req_valid_o (retx_ah_valid),
      .ah_req_ahn_o   (retx_ah_ahn),
      .ah_req_fire_i  (ah_fire & ah_pick_retx),
      .ah_inflight_i  (ah_inflight_q & ah_retx_q),
      .ah_rsp_push_i  (ctx_sch_ah_rsp_valid_i & ah_retx_q),
      .ah_rsp_i       (ctx_sch_ah_rsp_i),
      .mtt_req_valid_o(sch_mtt_retx_req_valid_o),
      .mtt_req_ready_i(sch_mtt_retx_req_ready_i),
      .mtt_req_o      (sch_mtt_retx_req_o),
      .mtt_rsp_valid_i(mtt_sch_retx_rsp_valid_i),
      .mtt_rsp_ready_o(mtt_sch_retx_rsp_ready_o),
      .mtt_cancel_o   (sch_mtt_retx_cancel_o),
      .head_valid_o   (retx_valid),
      .head_o         (retx_head),
      .head_ah_valid_o(retx_ah_ok),
      .head_ah_o      (retx_ah),
      .head_mtt_ok_o  (retx_mtt_ok),
      .head_drop_i    (drop & sel_retx),
      .pop_i          (fire & sel_retx)
  );

  // One address-handle lookup at a time, the retransmission lane's first,
  // and its answer goes back to the lane that asked
  assign ah_pick_retx = retx_ah_valid;
  assign sch_ctx_ah_req_valid_o = ~ah_inflight_q & (retx_ah_valid | pkt_ah_valid);
  assign sch_ctx_ah_req_o.ahn = ah_pick_retx ? retx_ah_ahn : pkt_ah_ahn;
  assign ah_fire = sch_ctx_ah_req_valid_o & sch_ctx_ah_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ah_inflight_q <= 1'b0;
      ah_retx_q     <= 1'b0;
    end else begin
      if (ah_fire) begin
        ah_inflight_q <= 1'b1;
        ah_retx_q     <= ah_pick_retx;
      end else if (ctx_sch_ah_rsp_valid_i) begin
        ah_inflight_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  // The retransmission lane's head goes first. A payload request that the
  // DMA has begun to take stays offered, but one still waiting for landing
  // room gives way to a retransmission, whose read may use the reserve. The
  // lane choice is a flop, so the table view is read from a registered index:
  // the packet lane drops its offer for the cycle of the swap, and the
  // retransmission lane's head is offered in the next.
  logic                        sel_retx_q;
  logic                        swap;
  logic                        item_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // A local invalidate is read from the packet lane's head
  sch_issue_t                  item;
  /* verilator lint_on UNUSEDSIGNAL */
  ah_rsp_t                     ah_rsp;
  mtt_rsp_t                    mtt_rsp;
  logic                        ah_ok;
  logic                        mtt_ok;
  logic                        stale;
  logic                        retired;
  logic       [      PsnW-1:0] head_distance;
  logic                        bad_ah;
  logic                        bad_mtt;
  logic                        failed;
  logic                        send;
  logic                        need_dma;
  logic                        ready_all;
  logic [1:0]                  fire_if_bad;
  logic                        out_ready;
  logic                        retx_out_ready;
  logic                        li_ready;
  logic                        li_report;
  logic                        li_cpl_wait;
  logic                        report_ready;
  logic                        report_err_hit;
  tx_job_t                     job;

  // Payload request taken by the DMA. From its capture to its ready the DMA
  // holds landing room for it, so it stays offered even if its item turns
  // stale meanwhile. A ticket that comes while a hold blocks the item is
  // kept here until the item can leave.
  logic                        pay_got_q;
  logic       [PayTicketW-1:0] pay_ticket_q;
  logic                        pay_owed;
  logic                        pay_in;
  logic       [PayTicketW-1:0] pay_ticket;

  assign pay_owed = dma_sch_pay_taken_i | pay_got_q;
  assign pay_in = sch_dma_pay_req_ready_i | pay_got_q;
  assign pay_ticket = pay_got_q ? pay_ticket_q : dma_sch_pay_ticket_i;

  assign sel_retx = sel_retx_q;
  assign swap = ~sel_retx_q & retx_valid & ~pay_owed;
  assign item_valid = sel_retx ? retx_valid : pkt_valid;
  assign item = sel_retx ? retx_head : pkt_head;
  assign ah_rsp = sel_retx ? retx_ah : pkt_ah;
  assign mtt_rsp = sel_retx ? mtt_sch_retx_rsp_i : mtt_sch_rsp_i;
  assign ah_ok = ~item.need_ah | (sel_retx ? retx_ah_ok : pkt_ah_ok);
  assign mtt_ok = sel_retx ? retx_mtt_ok : pkt_mtt_ok;

  assign view_idx_o = EntIdxW'(item.act_idx);
  // An RC packet before its entry's head WQE belongs to a retired WQE
  assign head_distance = item.hdr.psn - view_head_first_i;
  assign retired = item.note & head_distance[PsnW-1];
  assign stale = (view_epoch_i != item.hdr.epoch) | item.stale | retired;
  assign drop = item_valid & (stale | view_drop_i | report_err_hit);
  assign bad_ah = item.need_ah & ah_rsp.bad;
  assign bad_mtt = item.need_mtt & (mtt_rsp.status != KeyOk);
  assign failed = ~drop & (bad_ah | bad_mtt);
  assign send = ~drop & ~failed;
  assign need_dma = send & (item.need_mtt | item.reread);

  // The job report port is the local invalidate's in its report cycle, and
  // UC and UD completions are held while its completion waits for them
  assign ready_all = item_valid & ah_ok & mtt_ok & report_ready & li_ready & ~li_report &
      (~send | item.li | (item.hdr.retx ? retx_out_ready : out_ready)) &
      ~(item.cpl_valid & (cpl_hold_i | li_cpl_wait));
  assign fire = fire_if_bad[bad_mtt];

  // The key check's status arrives late in the cycle and the translation ready answers in
  // the same cycle, so we work out fire for both outcomes and let the status pick one.
  always_comb begin
    for (int bad = 0; bad < 2; bad++) begin
      logic send_if;
      logic need_dma_if;
      logic ready_if;
      send_if = ~drop & ~bad_ah & ~(bad != 0);
      need_dma_if = send_if & (item.need_mtt | item.reread);
      ready_if = item_valid & ah_ok & mtt_ok & report_ready & li_ready & ~li_report &
          (~send_if | item.li | (item.hdr.retx ? retx_out_ready : out_ready)) &
          ~(item.cpl_valid & (cpl_hold_i | li_cpl_wait));
      fire_if_bad[bad] = ready_if & (~(need_dma_if | pay_owed) | pay_in);
    end
  end

  assign sch_dma_pay_req_valid_o = dma_sch_pay_taken_i |
      (ready_all & need_dma & ~swap & ~pay_got_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_got_q <= 1'b0;
    end else if (fire) begin
      pay_got_q <= 1'b0;
    end else if (sch_dma_pay_req_ready_i) begin
      pay_got_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sch_dma_pay_req_ready_i) begin
      pay_ticket_q <= dma_sch_pay_ticket_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_retx_q <= 1'b0;
    end else if (sel_retx_q) begin
      sel_retx_q <= retx_valid;
    end else begin
      sel_retx_q <= swap;
    end
  end

  always_comb begin
    sch_dma_pay_req_o           = '0;
    sch_dma_pay_req_o.seg0_addr = mtt_rsp.seg0_addr;
    sch_dma_pay_req_o.seg0_len  = mtt_rsp.seg0_len;
    sch_dma_pay_req_o.seg1_addr = mtt_rsp.seg1_addr;
    sch_dma_pay_req_o.seg1_len  = mtt_rsp.seg1_len;
    if (item.reread) begin
      sch_dma_pay_req_o.seg0_addr = {item.reread_addr, 6'd0};
      sch_dma_pay_req_o.seg0_len  = item.hdr.pay_len;
      sch_dma_pay_req_o.seg1_addr = '0;
      sch_dma_pay_req_o.seg1_len  = '0;
    end
    sch_dma_pay_req_o.retx = item.hdr.retx;
  end

  // Complete job
  always_comb begin
    job               = '0;
    job.qpn           = item.hdr.qpn;
    job.epoch         = item.hdr.epoch;
    job.dlid          = ah_rsp.ah.dlid;
    job.src_path_bits = ah_rsp.ah.src_path_bits;
    job.sl            = ah_rsp.ah.sl;
    job.grh           = ah_rsp.ah.grh;
    job.sgid_index    = ah_rsp.ah.sgid_index;
    job.dgid          = ah_rsp.ah.dgid;
    job.flow_label    = ah_rsp.ah.flow_label;
    job.tclass        = ah_rsp.ah.tclass;
    job.hop_limit     = ah_rsp.ah.hop_limit;
    job.opcode        = item.hdr.opcode;
    job.se            = item.hdr.se;
    job.pkey_index    = item.hdr.pkey_index;
    job.dest_qp       = item.hdr.dest_qp;
    job.ack_req       = item.hdr.ack_req;
    job.psn           = item.hdr.psn;
    job.reth          = item.hdr.reth;
    job.deth          = item.hdr.deth;
    job.atomic_eth    = item.hdr.atomic_eth;
    job.imm_ieth      = item.hdr.imm_ieth;
    job.pay_src       = item.hdr.pay_src;
    job.pay_ticket    = (item.need_mtt | item.reread) ? pay_ticket : item.hdr.pay_ticket;
    job.pay_offset    = item.need_mtt ? mtt_rsp.seg0_addr[BeatOffW-1:0] : '0;
    job.pay_len       = item.hdr.pay_len;
    job.cpl_valid     = item.cpl_valid;
    job.cpl           = item.cpl;
  end

  // ---------------------------------------------------------------------------
  // Local invalidate. One is in hand at a time, from the segmenter's cut to
  // its report, and its QP is not picked meanwhile, so the WQEs behind it
  // wait. At the packet lane's head it offers its request to translation and
  // leaves the lane when the request is taken, so the lookups behind it are
  // taken as usual while the invalidation waits for them. The answer, the
  // completion and the table report are handled here while both lanes move.
  // ---------------------------------------------------------------------------
  logic        [1:0] note_valid;
  epoch_note_t [1:0] note;

  assign note_valid = {rqc_epoch_note_valid_i, dbc_epoch_note_valid_i};
  assign note = {rqc_epoch_note_i, dbc_epoch_note_i};

  typedef enum logic [2:0] {
    LiIdle   = 3'd0,
    LiReq    = 3'd1,
    LiWait   = 3'd2,
    LiDone   = 3'd3,
    LiReport = 3'd4
  } li_state_e;

  li_state_e                    li_state_q;
  logic                         li_hold_q;
  logic                         li_release_q;
  logic         [  EntIdxW-1:0] li_idx_q;
  logic                         li_ok_q;
  logic                         li_stale_q;
  logic         [   EpochW-1:0] li_epoch_q;
  logic         [StoreIdxW-1:0] li_store_idx_q;
  sch_cpl_req_t                 li_cpl_q;
  logic                         li_push;
  logic                         li_start;
  logic                         li_drop;
  logic                         li_cpl_fire;
  logic                         li_hit;
  logic         [     QpnW-1:0] li_qpn;
  logic         [   EpochW-1:0] li_epoch;

  assign li_push = push_valid_i & ~push_retx_i & push_i.li;
  assign li_start = (li_state_q == LiIdle) & ~sel_retx & item_valid & item.li & ~drop;
  assign li_drop = fire & ~sel_retx & item.li;
  assign li_accept = (li_state_q == LiReq) & sch_mtt_inv_req_ready_i;
  assign li_ready = ~item.li | ((li_state_q == LiIdle) & drop);
  assign li_report = (li_state_q == LiReport);
  assign li_cpl_wait = (li_state_q == LiDone);
  assign li_cpl_fire = li_cpl_valid_o & li_cpl_ready_i;

  // The head's own fields until they are captured, so a note in the cycle of
  // the start is not missed
  assign li_qpn = (li_state_q == LiIdle) ? pkt_head.hdr.qpn : li_cpl_q.qpn;
  assign li_epoch = (li_state_q == LiIdle) ? pkt_head.hdr.epoch : li_epoch_q;
  assign li_hit = note_hits(note_valid, note, li_qpn, li_epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      li_state_q   <= LiIdle;
      li_hold_q    <= 1'b0;
      li_release_q <= 1'b0;
      li_ok_q      <= 1'b0;
      li_stale_q   <= 1'b0;
    end else begin
      // The QP is held until its report has left the report register
      li_release_q <= li_drop | li_report;
      if (li_push) begin
        li_hold_q <= 1'b1;
      end else if (li_release_q) begin
        li_hold_q <= 1'b0;
      end

      // A note that moves the QP's epoch before the completion leaves drops it
      if (li_start) begin
        li_stale_q <= li_hit;
      end else if (!li_report && !li_cpl_fire) begin
        li_stale_q <= li_stale_q | li_hit;
      end

      unique case (li_state_q)
        LiIdle: begin
          if (li_start) begin
            li_state_q <= LiReq;
          end
        end
        LiReq: begin
          if (sch_mtt_inv_req_ready_i) begin
            li_state_q <= LiWait;
          end
        end
        LiWait: begin
          if (mtt_sch_inv_rsp_valid_i) begin
            li_ok_q    <= mtt_sch_inv_rsp_i.ok;
            li_state_q <= LiDone;
          end
        end
        LiDone: begin
          if (li_stale_q || li_cpl_ready_i) begin
            li_state_q <= LiReport;
          end
        end
        default: begin
          li_state_q <= LiIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (li_push) begin
      li_idx_q <= EntIdxW'(push_i.act_idx);
    end
    if (li_start) begin
      li_epoch_q     <= pkt_head.hdr.epoch;
      li_store_idx_q <= pkt_head.store_idx;
      li_cpl_q       <= pkt_head.cpl;
    end
  end

  assign li_hold_valid_o = li_hold_q;
  assign li_hold_idx_o = li_idx_q;

  assign sch_mtt_inv_req_valid_o = (li_state_q == LiReq);
  assign sch_mtt_inv_req_o.key = pkt_head.hdr.imm_ieth;
  assign sch_mtt_inv_req_o.pd = pkt_head.li_pd;
  assign sch_mtt_inv_req_o.check_pd = 1'b1;

  // A completion dropped by a note leaves the WQE to the flush
  always_comb begin
    li_cpl_valid_o = li_cpl_wait & ~li_stale_q;
    li_cpl_o = li_cpl_q;
    li_cpl_o.status = li_ok_q ? StSuccess : StLocProtErr;
  end

  // Packet jobs wait in a two-entry output buffer for the builder's request
  // queue, and retransmissions in a register of their own for its
  // retransmission queue, so a retransmission's payload read never waits for
  // request queue room. One of the two is offered at a time, so one sent note
  // leaves per cycle: the buffer's head once it has been offered, else a
  // waiting retransmission. A job may wait here after its epoch has moved on
  // or its WQE has been retired, when the lanes no longer see it, so a job
  // that the epoch or retire notes hit before it is offered is dropped here
  // with its payload ticket freed. A job once offered stays offered, and the
  // builder marks it from the same notes.
  sch_job_side_t side;
  sch_job_side_t head_side_q;
  logic          out_take;
  tx_job_t       head_job_q;

  always_comb begin
    side         = '0;
    side.note    = item.note;
    side.act_idx = item.act_idx;
    side.timeout = item.timeout;
  end

  logic          in_fire;
  logic          out_load;
  logic          buf_ready_q;
  logic          head_valid_q;
  logic          head_stale_q;
  logic          spare_valid_q;
  logic          spare_stale_q;
  sch_job_side_t spare_side_q;
  tx_job_t       spare_job_q;
  logic          in_hit;
  logic          spare_hit;
  logic          head_hit;
  logic          head_offered_q;

  assign out_ready = buf_ready_q;
  assign in_fire = fire & send & buf_ready_q & ~item.li & ~item.hdr.retx;
  assign out_load = ~head_valid_q | out_take;

  assign in_hit = sq_job_hits(
      note_valid, note, retire_valid_i, retire_i, job.qpn, job.epoch, job.psn
  );
  assign spare_hit = sq_job_hits(
      note_valid,
      note,
      retire_valid_i,
      retire_i,
      spare_job_q.qpn,
      spare_job_q.epoch,
      spare_job_q.psn
  );
  assign head_hit = sq_job_hits(
      note_valid, note, retire_valid_i, retire_i, head_job_q.qpn, head_job_q.epoch, head_job_q.psn
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_stale_q <= 1'b0;
      head_offered_q <= 1'b0;
      spare_valid_q <= 1'b0;
      spare_stale_q <= 1'b0;
      buf_ready_q <= 1'b0;
    end else begin
      buf_ready_q <= out_load | ~(spare_valid_q | in_fire);
      if (out_load) begin
        head_valid_q   <= spare_valid_q | in_fire;
        head_stale_q   <= spare_valid_q ? (spare_stale_q | spare_hit) : in_hit;
        head_offered_q <= 1'b0;
        spare_valid_q  <= 1'b0;
      end else begin
        // A head held back behind a retransmission is marked here, as it is
        // not offered to the builder yet
        head_stale_q   <= head_stale_q | (head_hit & ~sch_txb_req_valid_o);
        head_offered_q <= head_offered_q | sch_txb_req_valid_o;
        if (in_fire) begin
          spare_valid_q <= 1'b1;
        end
      end
      spare_stale_q <= spare_valid_q ? (spare_stale_q | spare_hit) : in_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && spare_valid_q) begin
      head_side_q <= spare_side_q;
      head_job_q  <= spare_job_q;
    end else if (out_load && in_fire) begin
      head_side_q <= side;
      head_job_q  <= job;
    end
    if (!out_load && in_fire) begin
      spare_side_q <= side;
      spare_job_q  <= job;
    end
  end

  // Retransmission register
  logic          retx_in_fire;
  logic          retx_out_valid_q;
  logic          retx_out_stale_q;
  sch_job_side_t retx_out_side_q;
  tx_job_t       retx_out_job_q;
  logic          retx_out_hit;
  logic          retx_out_take;
  logic          head_drop;
  logic          retx_out_drop;

  assign retx_out_ready = ~retx_out_valid_q;
  assign retx_in_fire = fire & send & ~item.li & item.hdr.retx;
  assign retx_out_hit = sq_job_hits(
      note_valid,
      note,
      retire_valid_i,
      retire_i,
      retx_out_job_q.qpn,
      retx_out_job_q.epoch,
      retx_out_job_q.psn
  );

  // One stale job is dropped per cycle, the head's first
  assign head_drop = head_valid_q & head_stale_q;
  assign retx_out_drop = retx_out_valid_q & retx_out_stale_q & ~head_drop;
  assign retx_out_take = retx_out_drop | (sch_txb_retx_valid_o & sch_txb_retx_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_out_valid_q <= 1'b0;
      retx_out_stale_q <= 1'b0;
    end else if (retx_in_fire) begin
      retx_out_valid_q <= 1'b1;
      retx_out_stale_q <= in_hit;
    end else if (retx_out_take) begin
      retx_out_valid_q <= 1'b0;
    end else if (!sch_txb_retx_valid_o) begin
      retx_out_stale_q <= retx_out_stale_q | retx_out_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (retx_in_fire) begin
      retx_out_side_q <= side;
      retx_out_job_q  <= job;
    end
  end

  assign sch_txb_req_valid_o = head_valid_q & ~head_stale_q & (head_offered_q | ~retx_out_valid_q);
  assign sch_txb_retx_valid_o = retx_out_valid_q & ~retx_out_stale_q & ~sch_txb_req_valid_o;
  assign sch_txb_req_o = head_job_q;
  assign sch_txb_retx_o = retx_out_job_q;
  assign out_take = head_stale_q | (sch_txb_req_valid_o & sch_txb_req_ready_i);

  // Sent note in the cycle the builder takes the job
  always_comb begin
    sch_rqc_sent_o = '0;
    if (sch_txb_retx_valid_o) begin
      sch_rqc_sent_valid_o   = sch_txb_retx_valid_o & sch_txb_retx_ready_i & retx_out_side_q.note;
      sch_rqc_sent_o.act_idx = retx_out_side_q.act_idx;
      sch_rqc_sent_o.qpn     = retx_out_job_q.qpn;
      sch_rqc_sent_o.timeout = retx_out_side_q.timeout;
      sch_rqc_sent_o.retx    = 1'b1;
    end else begin
      sch_rqc_sent_valid_o   = sch_txb_req_valid_o & sch_txb_req_ready_i & head_side_q.note;
      sch_rqc_sent_o.act_idx = head_side_q.act_idx;
      sch_rqc_sent_o.qpn     = head_job_q.qpn;
      sch_rqc_sent_o.timeout = head_side_q.timeout;
    end
  end

  // Jobs on their way to the link. A picked job is dropped at once or built
  // by the header stage and the beat engine, which hold two at most.
  logic [ActEntries-1:0] req_held;
  logic [ActEntries-1:0] retx_held;
  logic [ActEntries-1:0] pipe_held;
  logic [ActEntries-1:0] buffer_held;
  logic [   EntIdxW-1:0] req_head_idx;
  logic [   EntIdxW-1:0] retx_head_idx;

  cps_sch_txq #(
      .ActEntries(ActEntries),
      .Depth     (TxbReqDepth)
  ) u_req_txq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_i    (sch_txb_req_valid_o & sch_txb_req_ready_i),
      .push_idx_i(EntIdxW'(head_side_q.act_idx)),
      .pop_i     (txb_sch_req_pop_i),
      .head_idx_o(req_head_idx),
      .held_o    (req_held)
  );

  cps_sch_txq #(
      .ActEntries(ActEntries),
      .Depth     (TxbRetxDepth)
  ) u_retx_txq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_i    (sch_txb_retx_valid_o & sch_txb_retx_ready_i),
      .push_idx_i(EntIdxW'(retx_out_side_q.act_idx)),
      .pop_i     (txb_sch_retx_pop_i),
      .head_idx_o(retx_head_idx),
      .held_o    (retx_held)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  cps_sch_txq #(
      .ActEntries(ActEntries),
      .Depth     (2)
  ) u_pipe_txq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_i    ((txb_sch_req_pop_i | txb_sch_retx_pop_i) & ~txb_sch_drop_i),
      .push_idx_i(txb_sch_req_pop_i ? req_head_idx : retx_head_idx),
      .pop_i     (txb_sch_sent_i),
      .head_idx_o(),
      .held_o    (pipe_held)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    buffer_held = '0;
    if (head_valid_q) begin
      buffer_held[EntIdxW'(head_side_q.act_idx)] = 1'b1;
    end
    if (spare_valid_q) begin
      buffer_held[EntIdxW'(spare_side_q.act_idx)] = 1'b1;
    end
    if (retx_out_valid_q) begin
      buffer_held[EntIdxW'(retx_out_side_q.act_idx)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_o <= '0;
    end else begin
      flight_o <= req_held | retx_held | pipe_held | buffer_held;
    end
  end

  assign cpl_issue_o = fire & send & item.cpl_valid;
  assign cpl_stale_o = (head_drop & head_job_q.cpl_valid) |
      (retx_out_drop & retx_out_job_q.cpl_valid);

  // A stale job gives its payload back
  assign tk_stale_valid_o = head_drop ?
      ((head_job_q.pay_src == PaySrcLanding) & (head_job_q.pay_len != '0)) :
      (retx_out_drop & (retx_out_job_q.pay_src == PaySrcLanding) & (retx_out_job_q.pay_len != '0));
  assign tk_stale_ticket_o = head_drop ? head_job_q.pay_ticket : retx_out_job_q.pay_ticket;

  // Table report, a local invalidate's once its completion has left
  sch_job_done_t report;
  logic          report_valid_q;
  sch_job_done_t report_q;

  always_comb begin
    report           = '0;
    report.idx       = item.act_idx;
    report.free_head = send & item.free_head;
    report.error     = failed;
    report.store_idx = item.store_idx;
    report.status    = bad_mtt ? StLocProtErr : StLocQpOpErr;
    if (li_report) begin
      report.idx       = ActIdxW'(li_idx_q);
      report.free_head = ~li_stale_q;
      report.error     = 1'b0;
      report.store_idx = li_store_idx_q;
    end
  end

  // The report reaches the table a cycle after the job leaves, which keeps
  // the table view and the lookups off the path into the WQE lists. The
  // table flags a failed lookup's entry only when the report arrives, so
  // until then the entry's next packet is dropped here, as the flag would.
  assign report_ready = ~report_valid_q | job_done_ready_i;
  assign report_err_hit = report_valid_q & report_q.error & (report_q.idx == item.act_idx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
    end else if (report_ready) begin
      report_valid_q <= fire | li_report;
    end
  end

  always_ff @(posedge clk) begin
    if (report_ready && (fire || li_report)) begin
      report_q <= report;
    end
  end

  assign job_done_valid_o = report_valid_q;
  assign job_done_o = report_q;

  // A payload that will not be sent goes back to the DMA: an inline one, or
  // the read of an item that turned stale after the DMA took its request
  assign tk_free_valid_o = fire & ~send & (pay_owed | ((item.hdr.pay_src == PaySrcLanding) &
      ~item.need_mtt & ~item.reread));
  assign tk_free_ticket_o = pay_owed ? pay_ticket : item.hdr.pay_ticket;

endmodule
