// Checker for cps_rsp: handshakes, one context request at a time, key lookups, packet frees and write beats
module cps_rsp_chk
  import cps_pkg::*;
  import cps_rsp_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rxp_rsp_desc_valid_i,
    input logic                            rxp_rsp_desc_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // packet index and a few fields only
    input rx_desc_t                        rxp_rsp_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            rsp_rxp_rd_valid_o,
    input logic                            rsp_rxp_rd_ready_i,
    input rxbuf_rd_req_t                   rsp_rxp_rd_o,
    input logic                            rsp_rxp_free_valid_o,
    input logic          [  RxPktIdxW-1:0] rsp_rxp_free_pkt_o,
    input logic                            rsp_ctx_req_valid_o,
    input logic                            rsp_ctx_req_ready_i,
    input ctx_req_t                        rsp_ctx_req_o,
    input logic                            ctx_rsp_rsp_valid_i,
    input logic                            rsp_ctx_ah_req_valid_o,
    input logic                            rsp_ctx_ah_req_ready_i,
    input ah_req_t                         rsp_ctx_ah_req_o,
    input logic                            ctx_rsp_ah_rsp_valid_i,
    input logic                            rsp_dma_rd_req_valid_o,
    input logic                            rsp_dma_rd_req_ready_i,
    input dma_rd_req_t                     rsp_dma_rd_req_o,
    input logic                            rsp_dma_wr_req_valid_o,
    input logic                            rsp_dma_wr_req_ready_i,
    input dma_wr_req_t                     rsp_dma_wr_req_o,
    input logic                            rsp_dma_wr_beat_valid_o,
    input logic                            rsp_dma_wr_beat_ready_i,
    input dma_wr_beat_t                    rsp_dma_wr_beat_o,
    input logic                            dma_rsp_wr_done_i,
    input logic                            rsp_mtt_req_valid_o,
    input logic                            rsp_mtt_req_ready_i,
    input mtt_req_t                        rsp_mtt_req_o,
    input logic                            mtt_rsp_rsp_valid_i,
    input logic                            mtt_rsp_rsp_ready_o,
    input logic                            rsp_txb_ack_valid_o,
    /* verilator lint_off UNUSEDSIGNAL */  // only a few job fields are checked
    input tx_job_t                         rsp_txb_ack_job_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            rsp_cqe_req_valid_o,
    input logic                            rsp_cqe_req_ready_i,
    input cqe_req_t                        rsp_cqe_req_o,
    input logic                            rsp_dbc_err_valid_o,
    input logic                            rsp_dbc_err_ready_i,
    input qp_err_req_t                     rsp_dbc_err_o,
    input logic          [NumCounters-1:0] rsp_cnt_inc_o,
    input logic                            rsp_rdr_req_valid_o,
    input logic                            rsp_rdr_req_ready_i,
    input rsp_rdr_req_t                    rsp_rdr_req_o,
    // Internal: retire notes
    input logic                            retire_keep,
    input logic                            retire_room,

    // Receive WQE cache clears and tags
    input logic      [                    1:0] rwqe_clear_valid,
    input rq_id_t    [                    1:0] rwqe_clear_ring,
    input logic      [RecvWqeCacheEntries-1:0] cache_valid,
    input rwqe_key_t [RecvWqeCacheEntries-1:0] cache_key
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions sample the reset synchronously, the design uses it asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Quiet in reset, sampled from the second clock edge of a reset on, so the
  // asynchronous entry into reset cannot race the check
  logic reset_seen_q;

  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if (!rst_n && reset_seen_q) begin
      desc_ready_low_in_reset : assert (!rxp_rsp_desc_ready_o);
      outputs_low_in_reset :
      assert (!rsp_rxp_rd_valid_o && !rsp_rxp_free_valid_o && !rsp_ctx_req_valid_o &&
              !rsp_ctx_ah_req_valid_o && !rsp_dma_rd_req_valid_o && !rsp_dma_wr_req_valid_o &&
              !rsp_dma_wr_beat_valid_o && !rsp_mtt_req_valid_o && !mtt_rsp_rsp_ready_o &&
              !rsp_txb_ack_valid_o && !rsp_cqe_req_valid_o && !rsp_dbc_err_valid_o);
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // Requests held until taken
  rdr_req_stable :
  assert property (rsp_rdr_req_valid_o && !rsp_rdr_req_ready_i |=> rsp_rdr_req_valid_o && $stable(
      rsp_rdr_req_o
  ));

  // A retire note has no ready, so its queue must never be full when one comes
  retire_never_lost :
  assert property (retire_keep |-> retire_room);

  ctx_req_stable :
  assert property (rsp_ctx_req_valid_o && !rsp_ctx_req_ready_i |=> rsp_ctx_req_valid_o && $stable(
      rsp_ctx_req_o
  ));
  ah_req_stable :
  assert property (rsp_ctx_ah_req_valid_o && !rsp_ctx_ah_req_ready_i |=>
                   rsp_ctx_ah_req_valid_o && $stable(
      rsp_ctx_ah_req_o
  ));
  rd_req_stable :
  assert property (rsp_dma_rd_req_valid_o && !rsp_dma_rd_req_ready_i |=>
                   rsp_dma_rd_req_valid_o && $stable(
      rsp_dma_rd_req_o
  ));
  wr_req_stable :
  assert property (rsp_dma_wr_req_valid_o && !rsp_dma_wr_req_ready_i |=>
                   rsp_dma_wr_req_valid_o && $stable(
      rsp_dma_wr_req_o
  ));
  wr_beat_stable :
  assert property (rsp_dma_wr_beat_valid_o && !rsp_dma_wr_beat_ready_i |=>
                   rsp_dma_wr_beat_valid_o && $stable(
      rsp_dma_wr_beat_o
  ));
  mtt_req_stable :
  assert property (rsp_mtt_req_valid_o && !rsp_mtt_req_ready_i |=> rsp_mtt_req_valid_o && $stable(
      rsp_mtt_req_o
  ));
  rxbuf_req_stable :
  assert property (rsp_rxp_rd_valid_o && !rsp_rxp_rd_ready_i |=> rsp_rxp_rd_valid_o && $stable(
      rsp_rxp_rd_o
  ));
  cqe_req_stable :
  assert property (rsp_cqe_req_valid_o && !rsp_cqe_req_ready_i |=> rsp_cqe_req_valid_o && $stable(
      rsp_cqe_req_o
  ));
  err_req_stable :
  assert property (rsp_dbc_err_valid_o && !rsp_dbc_err_ready_i |=> rsp_dbc_err_valid_o && $stable(
      rsp_dbc_err_o
  ));

  // Only a failed placement write can leave its message open
  err_open_is_host_bus :
  assert property (rsp_dbc_err_valid_o && rsp_dbc_err_o.msg_open |-> rsp_dbc_err_o.cause == ErrHostBus);

  // One context request outstanding, and no more key lookups than the key
  // check table holds
  localparam int unsigned KeyChecks = 8;

  logic ctx_pending_q;
  logic ah_pending_q;
  logic [$clog2(KeyChecks+1)-1:0] mtt_pending_q;
  logic mtt_asked;
  logic mtt_answered;

  assign mtt_asked = rsp_mtt_req_valid_o && rsp_mtt_req_ready_i;
  assign mtt_answered = mtt_rsp_rsp_valid_i && mtt_rsp_rsp_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pending_q <= 1'b0;
      ah_pending_q  <= 1'b0;
      mtt_pending_q <= '0;
    end else begin
      if (rsp_ctx_req_valid_o && rsp_ctx_req_ready_i) begin
        ctx_pending_q <= 1'b1;
      end else if (ctx_rsp_rsp_valid_i) begin
        ctx_pending_q <= 1'b0;
      end
      if (rsp_ctx_ah_req_valid_o && rsp_ctx_ah_req_ready_i) begin
        ah_pending_q <= 1'b1;
      end else if (ctx_rsp_ah_rsp_valid_i) begin
        ah_pending_q <= 1'b0;
      end
      mtt_pending_q <= mtt_pending_q + $bits(
          mtt_pending_q
      )'(mtt_asked) - $bits(
          mtt_pending_q
      )'(mtt_answered);
    end
  end

  ctx_one_outstanding :
  assert property (ctx_pending_q |-> !rsp_ctx_req_valid_o);
  ah_one_outstanding :
  assert property (ah_pending_q |-> !rsp_ctx_ah_req_valid_o);
  mtt_lookups_bounded :
  assert property (32'(mtt_pending_q) <= KeyChecks);
  mtt_answer_asked_for :
  assert property (mtt_rsp_rsp_valid_i |-> mtt_pending_q != '0);

  // Only the responder's own context kinds and operations
  ctx_ops_allowed :
  assert property (rsp_ctx_req_valid_o |->
                   rsp_ctx_req_o.op inside {CtxOpLock, CtxOpWriteUnlock, CtxOpUnlock, CtxOpPeek} &&
                   rsp_ctx_req_o.kind inside {CtxKindQp, CtxKindSrq});
  peek_only_qp :
  assert property (rsp_ctx_req_valid_o && rsp_ctx_req_o.op == CtxOpPeek |->
                   rsp_ctx_req_o.kind == CtxKindQp);

  // Every packet taken is freed exactly once
  logic [RxPktSlots-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned i = 0; i < RxPktSlots; i++) begin
        if (rxp_rsp_desc_valid_i && rxp_rsp_desc_ready_o && rxp_rsp_desc_i.pkt == RxPktIdxW'(i)) begin
          held_q[i] <= 1'b1;
        end else if (rsp_rxp_free_valid_o && rsp_rxp_free_pkt_o == RxPktIdxW'(i)) begin
          held_q[i] <= 1'b0;
        end
      end
    end
  end

  free_of_held_packet :
  assert property (rsp_rxp_free_valid_o |-> held_q[rsp_rxp_free_pkt_o]);

  // Write beats: ceil((src_off + len) / 64) per request, last on the final one
  int unsigned beat_queue[$];
  int unsigned beats_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_queue.delete();
      beats_seen_q <= 0;
    end else begin
      if (rsp_dma_wr_beat_valid_o && rsp_dma_wr_beat_ready_i) begin
        beat_has_request : assert (beat_queue.size() > 0);
        if (beat_queue.size() > 0) begin
          beat_last_matches :
          assert (rsp_dma_wr_beat_o.last == (beats_seen_q + 1 == beat_queue[0]));
          if (beats_seen_q + 1 == beat_queue[0]) begin
            void'(beat_queue.pop_front());
            beats_seen_q <= 0;
          end else begin
            beats_seen_q <= beats_seen_q + 1;
          end
        end
      end
      if (rsp_dma_wr_req_valid_o && rsp_dma_wr_req_ready_i) begin
        beat_queue.push_back(
            (int'(rsp_dma_wr_req_o.src_off) + int'(rsp_dma_wr_req_o.len) + 63) / 64);
      end
    end
  end

  // Write-done pulses only for writes issued
  int unsigned writes_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open_q <= 0;
    end else begin
      if (dma_rsp_wr_done_i) begin
        done_of_issued_write :
        assert (writes_open_q > 0 || (rsp_dma_wr_req_valid_o && rsp_dma_wr_req_ready_i));
      end
      writes_open_q <= writes_open_q + int'(rsp_dma_wr_req_valid_o && rsp_dma_wr_req_ready_i) -
          int'(dma_rsp_wr_done_i);
    end
  end

  wr_len_in_range :
  assert property (rsp_dma_wr_req_valid_o |->
                   rsp_dma_wr_req_o.len != '0 && rsp_dma_wr_req_o.len <= DmaRdLenW'(MaxMtuBytes) &&
                   !rsp_dma_wr_req_o.fence);

  // Receive WQE reads are one or two 32 B entries on a 32 B boundary
  rwqe_read_shape :
  assert property (rsp_dma_rd_req_valid_o |->
                   rsp_dma_rd_req_o.len inside {DmaRdLenW'(32), DmaRdLenW'(64)} &&
                   rsp_dma_rd_req_o.addr[4:0] == '0 && !rsp_dma_rd_req_o.land_odd);

  // ACK jobs and completions
  ack_job_shape :
  assert property (rsp_txb_ack_valid_o |->
                   rsp_txb_ack_job_o.opcode == {TransRc, OpAcknowledge} &&
                   rsp_txb_ack_job_o.pay_src == PaySrcNone && rsp_txb_ack_job_o.pay_len == '0 &&
                   rsp_txb_ack_job_o.aeth.syndrome[7:5] inside {AethAck, AethRnrNak, AethNak});
  cqe_is_recv :
  assert property (rsp_cqe_req_valid_o |->
                   rsp_cqe_req_o.is_recv && rsp_cqe_req_o.opcode inside {CqeOpRecv, CqeOpRecvWriteImm});
  counters_known :
  assert property ((rsp_cnt_inc_o & ~((NumCounters'(1) << CntDupRequests) |
                                      (NumCounters'(1) << CntSeqNaks) |
                                      (NumCounters'(1) << CntRnrNaks))) == '0);

  // A clear leaves no entry of its queue, whatever the epoch
  for (genvar port = 0; port < 2; port++) begin : g_clear
    for (genvar entry = 0; entry < RecvWqeCacheEntries; entry++) begin : g_entry
      cleared_entry_gone :
      assert property (rwqe_clear_valid[port] && cache_valid[entry] &&
                       cache_key[entry].ring.srq == rwqe_clear_ring[port].srq &&
                       cache_key[entry].ring.num == rwqe_clear_ring[port].num |=> !cache_valid[entry]);
    end
  end

  // Progress: a held context request is answered
  ctx_answered :
  assert property (ctx_pending_q |-> ##[0:2000] ctx_rsp_rsp_valid_i);

  // Coverage of the main outcomes
  cover_rnr :
  cover property (rsp_txb_ack_valid_o && rsp_txb_ack_job_o.aeth.syndrome[7:5] == AethRnrNak);
  cover_seq_nak :
  cover property (rsp_txb_ack_valid_o && rsp_txb_ack_job_o.aeth.syndrome == {AethNak, NakPsnSeqError});
  cover_two_segments :
  cover property (rsp_dma_wr_req_valid_o && rsp_dma_wr_req_ready_i && rsp_dma_wr_req_o.src_off != '0);

endmodule

bind cps_rsp cps_rsp_chk u_rsp_chk (
    .*,
    .cache_valid(u_prefetch.u_cache.entry_valid_q),
    .cache_key  (u_prefetch.u_cache.entry_key_q)
);
