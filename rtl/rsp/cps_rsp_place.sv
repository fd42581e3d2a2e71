// Responder placement: payload from the receive buffer to host memory.
// Jobs come in packet order. For each physical segment we issue one DMA write
// and stream the receive buffer words behind it, then free the packet once
// its last word is read. The completion is posted only after the last beat
// of the message went to the DMA, and the completion unit's CQE write is
// fenced behind every earlier non-fenced write, so the CQE never passes its data.
module cps_rsp_place
  import cps_pkg::*;
  import cps_rsp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Jobs
    input  logic                          job_valid_i,
    output logic                          job_ready_o,
    input  place_job_t                    job_i,
    // Receive buffer
    output logic                          rsp_rxp_rd_valid_o,
    input  logic                          rsp_rxp_rd_ready_i,
    output rxbuf_rd_req_t                 rsp_rxp_rd_o,
    input  logic          [    DataW-1:0] rxp_rsp_rd_data_i,
    output logic                          rsp_rxp_free_valid_o,
    output logic          [RxPktIdxW-1:0] rsp_rxp_free_pkt_o,
    // Host writes
    output logic                          rsp_dma_wr_req_valid_o,
    input  logic                          rsp_dma_wr_req_ready_i,
    output dma_wr_req_t                   rsp_dma_wr_req_o,
    output logic                          rsp_dma_wr_beat_valid_o,
    input  logic                          rsp_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  rsp_dma_wr_beat_o,
    // Completions and errors
    output logic                          cqe_valid_o,
    input  logic                          cqe_ready_i,
    output cqe_req_t                      cqe_o,
    output logic                          err_valid_o,
    input  logic                          err_ready_i,
    output qp_err_req_t                   err_o,
    output logic                          job_done_o,
    output logic          [          1:0] cqe_count_o,
    // Translations handed to the DMA, and the invalidation answers
    output logic                          rsp_mtt_used_o,
    input  logic                          inv_asked_i,
    input  logic                          mtt_rsp_inv_rsp_valid_i,
    input  mtt_inv_rsp_t                  mtt_rsp_inv_rsp_i,
    output logic                          inv_free_o
);

  localparam int unsigned BeatFifoDepth = 4;
  localparam int unsigned BeatCountW = $clog2(BeatFifoDepth + 1);
  localparam int unsigned OffW = PktLenW + 1;
  localparam int unsigned BeatW = $bits(dma_wr_beat_t);

  typedef enum logic [2:0] {
    PlIdle,
    PlReq,
    PlStream,
    PlDrain,
    PlInv,
    PlPost
  } place_state_e;

  place_state_e                  state_q;
  place_job_t                    job_q;
  logic                          seg_second_q;
  logic         [RxBufAddrW-1:0] rd_word_q;
  logic         [    OffW-1-6:0] rd_left_q;
  logic         [DmaCookieW-1:0] cookie_q;
  logic                          inv_open_q;
  logic                          inv_answered_q;
  logic                          inv_ok_q;

  logic         [      OffW-1:0] seg1_start;
  logic         [   PktLenW-1:0] seg_len;
  logic         [  BeatOffW-1:0] seg_src_off;
  logic         [RxBufAddrW-1:0] seg_word;
  // Only the beat count, the upper bits of the span, is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [      OffW-1:0] seg_span;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ HostAddrW-1:0] seg_addr;

  logic                          rd_fire;
  logic         [           1:0] rd_pipe_q;
  logic         [           1:0] rd_last_pipe_q;
  logic         [BeatCountW-1:0] beat_count;
  logic                          beat_credit;
  // Reads are credited against the beat FIFO, so a push always finds room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          beat_pop_valid;
  dma_wr_beat_t                  beat_push;
  logic         [     BeatW-1:0] beat_pop_bits;
  logic                          pipe_empty;

  logic                          cqe_push_ready;
  logic                          err_push_ready;
  logic                          post_done;
  logic         [           1:0] cqe_count;
  // Occupancy of the error queue is not needed, ready says enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [           1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Segment in hand
  // ---------------------------------------------------------------------------
  assign seg1_start = OffW'(job_q.pay_off) + OffW'(job_q.seg0_len);
  assign seg_len = seg_second_q ? job_q.seg1_len : job_q.seg0_len;
  assign seg_addr = seg_second_q ? job_q.seg1_addr : job_q.seg0_addr;
  assign seg_src_off = seg_second_q ? seg1_start[BeatOffW-1:0] : job_q.pay_off;
  assign seg_word    = seg_second_q ? job_q.word + RxBufAddrW'(seg1_start[OffW-1:BeatOffW]) :
      job_q.word;
  assign seg_span = OffW'(seg_src_off) + OffW'(seg_len) + OffW'(BeatBytes - 1);

  always_comb begin
    rsp_dma_wr_req_o         = '0;
    rsp_dma_wr_req_o.addr    = seg_addr;
    rsp_dma_wr_req_o.len     = DmaRdLenW'(seg_len);
    rsp_dma_wr_req_o.src_off = seg_src_off;
    rsp_dma_wr_req_o.fence   = 1'b0;
    rsp_dma_wr_req_o.cookie  = cookie_q;
  end
  assign rsp_dma_wr_req_valid_o = (state_q == PlReq);

  // ---------------------------------------------------------------------------
  // Receive buffer reads, credited against the beat FIFO
  // ---------------------------------------------------------------------------
  assign beat_credit = (32'(beat_count) + 32'(rd_pipe_q[0]) + 32'(rd_pipe_q[1])) < BeatFifoDepth;
  assign rsp_rxp_rd_valid_o = (state_q == PlStream) && (rd_left_q != '0) && beat_credit;
  assign rsp_rxp_rd_o.word = rd_word_q;
  assign rd_fire = rsp_rxp_rd_valid_o && rsp_rxp_rd_ready_i;

  assign beat_push.data = rxp_rsp_rd_data_i;
  assign beat_push.last = rd_last_pipe_q[1];

  cps_fifo #(
      .Width(BeatW),
      .Depth(BeatFifoDepth)
  ) u_beats (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(rd_pipe_q[1]),
      .push_ready_o(beat_push_ready),
      .push_data_i (beat_push),
      .pop_valid_o (beat_pop_valid),
      .pop_ready_i (rsp_dma_wr_beat_ready_i),
      .pop_data_o  (beat_pop_bits),
      .count_o     (beat_count)
  );

  assign rsp_dma_wr_beat_valid_o = beat_pop_valid;
  assign rsp_dma_wr_beat_o = dma_wr_beat_t'(beat_pop_bits);
  assign pipe_empty = (rd_pipe_q == '0) && !beat_pop_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pipe_q      <= '0;
      rd_last_pipe_q <= '0;
    end else begin
      rd_pipe_q      <= {rd_pipe_q[0], rd_fire};
      rd_last_pipe_q <= {rd_last_pipe_q[0], rd_fire && (rd_left_q == (OffW - 6)'(1))};
    end
  end

  // ---------------------------------------------------------------------------
  // Completion and error queues
  // ---------------------------------------------------------------------------
  cps_fifo #(
      .Width($bits(cqe_req_t)),
      .Depth(2)
  ) u_cqe (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(state_q == PlPost && job_q.cqe_valid && (err_push_ready || !job_q.err_valid)),
      .push_ready_o(cqe_push_ready),
      .push_data_i (job_q.cqe),
      .pop_valid_o (cqe_valid_o),
      .pop_ready_i (cqe_ready_i),
      .pop_data_o  (cqe_o),
      .count_o     (cqe_count)
  );

  cps_fifo #(
      .Width($bits(qp_err_req_t)),
      .Depth(2)
  ) u_err (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(state_q == PlPost && job_q.err_valid && (cqe_push_ready || !job_q.cqe_valid)),
      .push_ready_o(err_push_ready),
      .push_data_i (job_q.err),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_data_o  (err_o),
      .count_o     (err_count)
  );

  assign post_done   = (cqe_push_ready || !job_q.cqe_valid) && (err_push_ready || !job_q.err_valid);

  // Every job ends here, its CQE in the queue
  assign job_done_o  = (state_q == PlPost) && post_done;
  assign cqe_count_o = cqe_count;

  // ---------------------------------------------------------------------------
  // Invalidation of a SEND with Invalidate. The answer may come before the
  // job gets here, so it is kept until used. It comes only once the writes of
  // this job and of every job before it have finished.
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_open_q     <= 1'b0;
      inv_answered_q <= 1'b0;
      inv_ok_q       <= 1'b0;
    end else begin
      if (inv_asked_i) begin
        inv_open_q <= 1'b1;
      end else if (state_q == PlInv && inv_answered_q) begin
        inv_open_q <= 1'b0;
      end
      if (mtt_rsp_inv_rsp_valid_i) begin
        inv_answered_q <= 1'b1;
        inv_ok_q       <= mtt_rsp_inv_rsp_i.ok;
      end else if (state_q == PlInv) begin
        inv_answered_q <= 1'b0;
      end
    end
  end

  assign inv_free_o = !inv_open_q;

  // The job's last segment request carries its translation to the DMA
  assign rsp_mtt_used_o = (state_q == PlReq) && rsp_dma_wr_req_ready_i &&
      (seg_second_q || job_q.seg1_len == '0);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  assign job_ready_o = (state_q == PlIdle);
  assign rsp_rxp_free_valid_o = (state_q == PlDrain) && pipe_empty;
  assign rsp_rxp_free_pkt_o = job_q.pkt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= PlIdle;
      job_q        <= '0;
      seg_second_q <= 1'b0;
      rd_word_q    <= '0;
      rd_left_q    <= '0;
      cookie_q     <= '0;
    end else begin
      unique case (state_q)
        PlIdle: begin
          if (job_valid_i) begin
            job_q        <= job_i;
            seg_second_q <= (job_i.seg0_len == '0);
            if (job_i.seg0_len != '0 || job_i.seg1_len != '0) begin
              state_q <= PlReq;
            end else begin
              state_q <= PlDrain;
            end
          end
        end
        PlReq: begin
          if (rsp_dma_wr_req_ready_i) begin
            rd_word_q <= seg_word;
            rd_left_q <= seg_span[OffW-1:BeatOffW];
            cookie_q  <= cookie_q + 1'b1;
            state_q   <= PlStream;
          end
        end
        PlStream: begin
          if (rd_fire) begin
            rd_word_q <= rd_word_q + 1'b1;
            rd_left_q <= rd_left_q - 1'b1;
          end
          if (rd_left_q == '0 || (rd_fire && rd_left_q == (OffW - 6)'(1))) begin
            if (!seg_second_q && job_q.seg1_len != '0) begin
              seg_second_q <= 1'b1;
              state_q      <= PlReq;
            end else begin
              state_q <= PlDrain;
            end
          end
        end
        PlDrain: begin
          if (pipe_empty) begin
            state_q <= job_q.inv_wait ? PlInv : PlPost;
          end
        end
        PlInv: begin
          if (inv_answered_q) begin
            state_q <= PlPost;
            if (!inv_ok_q) begin
              job_q.cqe.status    <= StRemInvReqErr;
              job_q.cqe.inv_valid <= 1'b0;
              job_q.err_valid     <= 1'b1;
              job_q.err.cause     <= ErrRespInvalid;
            end
          end
        end
        PlPost: begin
          if (post_done) begin
            state_q <= PlIdle;
          end
        end
        default: state_q <= PlIdle;
      endcase
    end
  end

endmodule
