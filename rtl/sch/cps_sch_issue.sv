// Issue stage of the send scheduler.
// Packet headers wait in order while their address-handle and translation
// lookups run ahead from two request queues. When the head packet has both
// answers it asks the DMA for its payload, takes the ticket and leaves as a
// complete transmit job, on the builder's retransmission queue when it is
// one. A failed lookup sends nothing and is reported to the table, which
// completes the WQE in SQ order. Jobs of an old epoch are dropped here, both
// in the queue and in the output buffer. A local invalidate waits at the head
// for its invalidation and leaves as a completion instead of a job.
module cps_sch_issue
  import cps_pkg::*;
  import cps_sch_pkg::*;
#(
    parameter  int unsigned ActEntries    = 64,
    parameter  int unsigned IssueDepth    = 4,
    parameter  int unsigned AhOutstanding = 1,
    localparam int unsigned EntIdxW       = (ActEntries > 1) ? $clog2(ActEntries) : 1,
    localparam int unsigned SpaceW        = $clog2(IssueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // From the segmenter
    input  logic                    push_valid_i,
    input  sch_issue_t              push_i,
    input  logic       [  AhnW-1:0] push_ahn_i,
    input  mtt_req_t                push_mtt_i,
    output logic       [SpaceW-1:0] space_o,

    // Address handles
    output logic    sch_ctx_ah_req_valid_o,
    input  logic    sch_ctx_ah_req_ready_i,
    output ah_req_t sch_ctx_ah_req_o,
    input  logic    ctx_sch_ah_rsp_valid_i,
    input  ah_rsp_t ctx_sch_ah_rsp_i,

    // Translation
    output logic     sch_mtt_req_valid_o,
    input  logic     sch_mtt_req_ready_i,
    output mtt_req_t sch_mtt_req_o,
    input  logic     mtt_sch_rsp_valid_i,
    output logic     mtt_sch_rsp_ready_o,
    input  mtt_rsp_t mtt_sch_rsp_i,

    // Payload
    output logic                          sch_dma_pay_req_valid_o,
    input  logic                          sch_dma_pay_req_ready_i,
    output dma_pay_req_t                  sch_dma_pay_req_o,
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

    // UC and UD completions riding on jobs: counted out here, and held while
    // an error completion waits for them
    input  logic cpl_hold_i,
    output logic cpl_issue_o,
    output logic cpl_stale_o,

    // Local invalidation and its completion
    output logic         sch_mtt_inv_req_valid_o,
    input  logic         sch_mtt_inv_req_ready_i,
    output mtt_inv_req_t sch_mtt_inv_req_o,
    input  logic         mtt_sch_inv_rsp_valid_i,
    input  mtt_inv_rsp_t mtt_sch_inv_rsp_i,
    output logic         li_cpl_valid_o,
    input  logic         li_cpl_ready_i,
    output sch_cpl_req_t li_cpl_o,

    // Epoch notes
    input logic        dbc_epoch_note_valid_i,
    input epoch_note_t dbc_epoch_note_i,
    input logic        rqc_epoch_note_valid_i,
    input epoch_note_t rqc_epoch_note_i,

    // Table
    output logic          [   EntIdxW-1:0] view_idx_o,
    input  logic          [    EpochW-1:0] view_epoch_i,
    input  logic                           view_drop_i,
    output logic                           job_done_valid_o,
    input  logic                           job_done_ready_i,
    output sch_job_done_t                  job_done_o,
    output logic                           tk_free_valid_o,
    output logic          [PayTicketW-1:0] tk_free_ticket_o,
    output logic                           tk_stale_valid_o,
    output logic          [PayTicketW-1:0] tk_stale_ticket_o
);

  localparam int unsigned AhCountW = $clog2(IssueDepth + 1);
  localparam int unsigned MttCountW = $clog2(IssueDepth + 1);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  /* verilator lint_off PINCONNECTEMPTY */
  // The segmenter pushes only against the item queue's free space, and the
  // lookup queues never hold more than the item queue, so no push is refused.
  logic                    item_valid;
  logic                    item_pop;
  sch_issue_t              item;
  logic       [SpaceW-1:0] item_count;

  cps_fifo #(
      .Width($bits(sch_issue_t)),
      .Depth(IssueDepth)
  ) u_item_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i),
      .push_ready_o(),
      .push_data_i (push_i),
      .pop_valid_o (item_valid),
      .pop_ready_i (item_pop),
      .pop_data_o  (item),
      .count_o     (item_count)
  );

  assign space_o = SpaceW'(IssueDepth) - item_count;

  logic            ah_req_valid;
  logic [AhnW-1:0] ah_req_ahn;
  logic            ah_req_fire;

  cps_fifo #(
      .Width(AhnW),
      .Depth(IssueDepth)
  ) u_ah_req_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i & push_i.need_ah),
      .push_ready_o(),
      .push_data_i (push_ahn_i),
      .pop_valid_o (ah_req_valid),
      .pop_ready_i (ah_req_fire),
      .pop_data_o  (ah_req_ahn),
      .count_o     ()
  );

  logic mtt_req_valid;
  logic mtt_req_pop;

  cps_fifo #(
      .Width($bits(mtt_req_t)),
      .Depth(IssueDepth)
  ) u_mtt_req_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i & push_i.need_mtt),
      .push_ready_o(),
      .push_data_i (push_mtt_i),
      .pop_valid_o (mtt_req_valid),
      .pop_ready_i (mtt_req_pop),
      .pop_data_o  (sch_mtt_req_o),
      .count_o     ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // A request is offered only when no answer is owed, which costs nothing
  // because the unit holds one lookup per port. A dropped packet whose
  // request has not been offered yet then takes it out of the queue unsent.
  // Otherwise, after a rewind, every packet of the old epoch ahead of the
  // retransmission would wait for a translation, and a miss costs two host
  // reads.
  logic                 mtt_skip;
  logic                 li_queued;
  logic                 li_ready;
  logic                 mtt_req_fire;
  logic                 mtt_rsp_fire;
  logic                 mtt_offered_q;
  logic [MttCountW-1:0] mtt_out_q;

  assign sch_mtt_req_valid_o = mtt_req_valid &
      (mtt_offered_q | ((mtt_out_q == '0) & ~mtt_skip & ~li_queued));
  assign mtt_req_fire = sch_mtt_req_valid_o & sch_mtt_req_ready_i;
  assign mtt_rsp_fire = mtt_sch_rsp_valid_i & mtt_sch_rsp_ready_o;
  assign mtt_req_pop = mtt_req_fire | (item_pop & mtt_skip);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtt_out_q     <= '0;
      mtt_offered_q <= 1'b0;
    end else begin
      mtt_out_q     <= mtt_out_q + MttCountW'(mtt_req_fire) - MttCountW'(mtt_rsp_fire);
      mtt_offered_q <= sch_mtt_req_valid_o & ~sch_mtt_req_ready_i;
    end
  end

  // Address-handle requests stay within the response queue's room
  logic    [AhCountW-1:0] ah_inflight_q;
  logic    [AhCountW-1:0] ah_rsp_count;
  logic                   ah_rsp_valid;
  logic                   ah_rsp_pop;
  ah_rsp_t                ah_rsp;

  assign sch_ctx_ah_req_valid_o = ah_req_valid & (32'(ah_inflight_q) < AhOutstanding) &
      (32'(ah_inflight_q) + 32'(ah_rsp_count) < IssueDepth);
  assign sch_ctx_ah_req_o.ahn = ah_req_ahn;
  assign ah_req_fire = sch_ctx_ah_req_valid_o & sch_ctx_ah_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ah_inflight_q <= '0;
    end else begin
      ah_inflight_q <= ah_inflight_q + AhCountW'(ah_req_fire) - AhCountW'(ctx_sch_ah_rsp_valid_i);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Requests are only made with room for their answers
  cps_fifo #(
      .Width($bits(ah_rsp_t)),
      .Depth(IssueDepth)
  ) u_ah_rsp_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(ctx_sch_ah_rsp_valid_i),
      .push_ready_o(),
      .push_data_i (ctx_sch_ah_rsp_i),
      .pop_valid_o (ah_rsp_valid),
      .pop_ready_i (ah_rsp_pop),
      .pop_data_o  (ah_rsp),
      .count_o     (ah_rsp_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  logic    ah_ok;
  logic    mtt_ok;
  logic    stale;
  logic    drop;
  logic    bad_ah;
  logic    bad_mtt;
  logic    failed;
  logic    send;
  logic    need_dma;
  logic    ready_all;
  logic    fire;
  logic    out_ready;
  tx_job_t job;

  assign view_idx_o = EntIdxW'(item.act_idx);
  assign ah_ok = ~item.need_ah | ah_rsp_valid;
  assign mtt_skip = item_valid & item.need_mtt & drop & (mtt_out_q == '0) & ~mtt_offered_q;
  assign mtt_ok = ~item.need_mtt | mtt_sch_rsp_valid_i | mtt_skip;
  assign stale = (view_epoch_i != item.hdr.epoch) | item.stale;
  assign drop = stale | view_drop_i;
  assign bad_ah = item.need_ah & ah_rsp.bad;
  assign bad_mtt = item.need_mtt & (mtt_sch_rsp_i.status != KeyOk);
  assign failed = ~drop & (bad_ah | bad_mtt);
  assign send = ~drop & ~failed;
  assign need_dma = send & (item.need_mtt | item.reread);

  assign ready_all = item_valid & ah_ok & mtt_ok & job_done_ready_i & li_ready &
      (~send | item.li | out_ready) & ~(item.cpl_valid & cpl_hold_i) &
      ~(item.li & send & ~li_cpl_ready_i);
  assign fire = ready_all & (~need_dma | sch_dma_pay_req_ready_i);

  assign item_pop = fire;
  assign ah_rsp_pop = fire & item.need_ah;
  assign mtt_sch_rsp_ready_o = fire & item.need_mtt & ~mtt_skip;

  assign sch_dma_pay_req_valid_o = ready_all & need_dma;

  always_comb begin
    sch_dma_pay_req_o           = '0;
    sch_dma_pay_req_o.seg0_addr = mtt_sch_rsp_i.seg0_addr;
    sch_dma_pay_req_o.seg0_len  = mtt_sch_rsp_i.seg0_len;
    sch_dma_pay_req_o.seg1_addr = mtt_sch_rsp_i.seg1_addr;
    sch_dma_pay_req_o.seg1_len  = mtt_sch_rsp_i.seg1_len;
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
    job.pay_ticket    = (item.need_mtt | item.reread) ? dma_sch_pay_ticket_i : item.hdr.pay_ticket;
    job.pay_offset    = item.need_mtt ? mtt_sch_rsp_i.seg0_addr[BeatOffW-1:0] : '0;
    job.pay_len       = item.hdr.pay_len;
    job.cpl_valid     = item.cpl_valid;
    job.cpl           = item.cpl;
  end

  // ---------------------------------------------------------------------------
  // Local invalidate. The segmenter queues one only into an empty issue queue,
  // so every lookup offered after it belongs to a later packet, and those are
  // held back until it leaves: the invalidation waits for a lookup of its key
  // that is in the unit, whose answer would be taken only behind it.
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LiIdle = 2'd0,
    LiReq  = 2'd1,
    LiWait = 2'd2,
    LiDone = 2'd3
  } li_state_e;

  li_state_e              li_state_q;
  logic                   li_ok_q;
  logic      [SpaceW-1:0] li_count_q;
  logic                   li_start;

  assign li_queued = (li_count_q != '0);
  assign li_start = (li_state_q == LiIdle) & item_valid & item.li & ~drop & (mtt_out_q == '0) &
      ~mtt_offered_q;
  assign li_ready = ~item.li | (li_state_q == LiDone) | ((li_state_q == LiIdle) & drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      li_state_q <= LiIdle;
      li_ok_q    <= 1'b0;
      li_count_q <= '0;
    end else begin
      li_count_q <= li_count_q + SpaceW'(push_valid_i & push_i.li) - SpaceW'(item_pop & item.li);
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
        default: begin
          if (fire) begin
            li_state_q <= LiIdle;
          end
        end
      endcase
    end
  end

  assign sch_mtt_inv_req_valid_o = (li_state_q == LiReq);
  assign sch_mtt_inv_req_o.key = item.hdr.imm_ieth;
  assign sch_mtt_inv_req_o.pd = item.li_pd;
  assign sch_mtt_inv_req_o.check_pd = 1'b1;

  // The completion leaves as the item does, or not at all if the QP's epoch
  // moved meanwhile, and then the WQE is left to the flush
  always_comb begin
    li_cpl_valid_o = item_valid & item.li & (li_state_q == LiDone) & send;
    li_cpl_o = item.cpl;
    li_cpl_o.status = li_ok_q ? StSuccess : StLocProtErr;
  end

  // One output buffer feeds both builder queues, so the jobs of a QP stay
  // in PSN order and at most one sent note leaves per cycle. A job may wait
  // here after its epoch has moved on, when the issue queue no longer sees
  // it, so a job that the epoch notes hit before it is offered is dropped
  // here with its payload ticket freed. A job already offered stays offered,
  // and the builder marks it from the same notes.
  sch_job_side_t side;
  sch_job_side_t head_side_q;
  logic          head_retx_q;
  logic          out_take;
  tx_job_t       head_job_q;

  always_comb begin
    side         = '0;
    side.note    = item.note;
    side.act_idx = item.act_idx;
    side.timeout = item.timeout;
  end

  logic        [1:0] note_valid;
  epoch_note_t [1:0] note;

  assign note_valid = {rqc_epoch_note_valid_i, dbc_epoch_note_valid_i};
  assign note = {rqc_epoch_note_i, dbc_epoch_note_i};

  logic          in_fire;
  logic          out_load;
  logic          buf_ready_q;
  logic          head_valid_q;
  logic          head_stale_q;
  logic          spare_valid_q;
  logic          spare_stale_q;
  logic          spare_retx_q;
  sch_job_side_t spare_side_q;
  tx_job_t       spare_job_q;
  logic          in_hit;
  logic          spare_hit;

  assign out_ready = buf_ready_q;
  assign in_fire   = fire & send & buf_ready_q & ~item.li;
  assign out_load  = ~head_valid_q | out_take;

  assign in_hit    = note_hits(note_valid, note, job.qpn, job.epoch);
  assign spare_hit = note_hits(note_valid, note, spare_job_q.qpn, spare_job_q.epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      head_stale_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      spare_stale_q <= 1'b0;
      buf_ready_q   <= 1'b0;
    end else begin
      buf_ready_q <= out_load | ~(spare_valid_q | in_fire);
      if (out_load) begin
        head_valid_q  <= spare_valid_q | in_fire;
        head_stale_q  <= spare_valid_q ? (spare_stale_q | spare_hit) : in_hit;
        spare_valid_q <= 1'b0;
      end else begin
        if (in_fire) begin
          spare_valid_q <= 1'b1;
        end
      end
      spare_stale_q <= spare_valid_q ? (spare_stale_q | spare_hit) : in_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && spare_valid_q) begin
      head_retx_q <= spare_retx_q;
      head_side_q <= spare_side_q;
      head_job_q  <= spare_job_q;
    end else if (out_load && in_fire) begin
      head_retx_q <= item.hdr.retx;
      head_side_q <= side;
      head_job_q  <= job;
    end
    if (!out_load && in_fire) begin
      spare_retx_q <= item.hdr.retx;
      spare_side_q <= side;
      spare_job_q  <= job;
    end
  end

  assign sch_txb_req_valid_o = head_valid_q & ~head_stale_q & ~head_retx_q;
  assign sch_txb_retx_valid_o = head_valid_q & ~head_stale_q & head_retx_q;
  assign sch_txb_req_o = head_job_q;
  assign sch_txb_retx_o = head_job_q;
  assign out_take = head_stale_q | (head_retx_q ? sch_txb_retx_ready_i : sch_txb_req_ready_i);

  // Sent note in the cycle the builder takes the job
  always_comb begin
    sch_rqc_sent_valid_o   = head_valid_q & ~head_stale_q & out_take & head_side_q.note;
    sch_rqc_sent_o         = '0;
    sch_rqc_sent_o.act_idx = head_side_q.act_idx;
    sch_rqc_sent_o.qpn     = head_job_q.qpn;
    sch_rqc_sent_o.timeout = head_side_q.timeout;
    sch_rqc_sent_o.retx    = head_retx_q;
  end

  assign cpl_issue_o = fire & send & item.cpl_valid;
  assign cpl_stale_o = head_valid_q & head_stale_q & head_job_q.cpl_valid;

  // A stale job gives its payload back
  assign tk_stale_valid_o  = head_valid_q & head_stale_q & (head_job_q.pay_src == PaySrcLanding) &
      (head_job_q.pay_len != '0);
  assign tk_stale_ticket_o = head_job_q.pay_ticket;

  // Table report
  always_comb begin
    job_done_valid_o     = fire;
    job_done_o           = '0;
    job_done_o.idx       = item.act_idx;
    job_done_o.free_head = send & item.free_head;
    job_done_o.error     = failed;
    job_done_o.store_idx = item.store_idx;
    job_done_o.status    = bad_mtt ? StLocProtErr : StLocQpOpErr;
  end

  // An inline payload that will not be sent goes back to the DMA
  assign tk_free_valid_o  = fire & ~send & (item.hdr.pay_src == PaySrcLanding) & ~item.need_mtt &
      ~item.reread;
  assign tk_free_ticket_o = item.hdr.pay_ticket;

endmodule
