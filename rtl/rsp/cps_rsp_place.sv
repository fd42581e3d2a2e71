// Responder placement: payload from the receive buffer to host memory.
// Jobs come in packet order. A job is cut into up to four pieces, each one
// DMA write with the receive buffer words streamed behind it: the payload in
// each physical segment, preceded by the GRH of a UD packet, which goes into
// the first 40 bytes of the buffer. The packet is freed once its last word is
// read. The completion is queued only after the last beat of the message went
// to the DMA, and the completion unit's CQE write is fenced behind every
// earlier non-fenced write, so the CQE never passes its data. The CQE of a
// SEND with Invalidate waits at the head of that queue for its answer, while
// placement goes on with later jobs.
module cps_rsp_place
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter  int unsigned CqeDepth  = 2,
    parameter  int unsigned InvSlots  = 2,
    localparam int unsigned CqeCountW = $clog2(CqeDepth + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Jobs
    input  logic                           job_valid_i,
    output logic                           job_ready_o,
    input  place_job_t                     job_i,
    // Receive buffer
    output logic                           rsp_rxp_rd_valid_o,
    input  logic                           rsp_rxp_rd_ready_i,
    output rxbuf_rd_req_t                  rsp_rxp_rd_o,
    input  logic          [     DataW-1:0] rxp_rsp_rd_data_i,
    output logic                           rsp_rxp_free_valid_o,
    output logic          [ RxPktIdxW-1:0] rsp_rxp_free_pkt_o,
    // Host writes
    output logic                           rsp_dma_wr_req_valid_o,
    input  logic                           rsp_dma_wr_req_ready_i,
    output dma_wr_req_t                    rsp_dma_wr_req_o,
    output logic                           rsp_dma_wr_beat_valid_o,
    input  logic                           rsp_dma_wr_beat_ready_i,
    output dma_wr_beat_t                   rsp_dma_wr_beat_o,
    input  logic                           dma_rsp_wr_done_i,
    input  logic                           dma_rsp_wr_done_error_i,
    // The low cookie bits name the write
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [DmaCookieW-1:0] dma_rsp_wr_done_cookie_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // QPs whose epoch the command unit moved
    input  logic                           note_valid_i,
    input  logic          [      QpnW-1:0] note_qpn_i,
    // Completions and errors
    output logic                           cqe_valid_o,
    input  logic                           cqe_ready_i,
    output cqe_req_t                       cqe_o,
    output logic                           err_valid_o,
    input  logic                           err_ready_i,
    output qp_err_req_t                    err_o,
    output logic                           job_done_o,
    output logic          [ CqeCountW-1:0] cqe_count_o,
    // A failed write not yet in the error queue, or an error still queued
    output logic                           fail_pending_o,
    // Translations handed to the DMA, and the invalidation answers
    output logic                           rsp_mtt_used_o,
    input  logic                           mtt_rsp_inv_rsp_valid_i,
    input  mtt_inv_rsp_t                   mtt_rsp_inv_rsp_i,
    output logic                           inv_taken_o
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
    PlPost
  } place_state_e;

  localparam int unsigned Pieces = 4;
  localparam int unsigned WrTags = 32;
  localparam int unsigned WrTagW = $clog2(WrTags);
  localparam int unsigned PieceIdxW = $clog2(Pieces);

  typedef struct packed {
    logic [HostAddrW-1:0]  addr;
    logic [PktLenW-1:0]    len;
    logic [RxBufAddrW-1:0] word;
    logic [BeatOffW-1:0]   src_off;
  } piece_t;

  place_state_e                            state_q;
  // The atomic hold is settled before a job gets here, and the segments of
  // the job in hand live on as its pieces
  /* verilator lint_off UNUSEDSIGNAL */
  place_job_t                              job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  piece_t       [    Pieces-1:0]           piece_q;
  logic         [ PieceIdxW-1:0]           piece_idx_q;
  logic         [RxBufAddrW-1:0]           rd_word_q;
  logic         [    OffW-1-6:0]           rd_left_q;
  logic         [DmaCookieW-1:0]           cookie_q;

  // Write tags
  logic         [    WrTagW-1:0]           issue_tag;
  logic         [    WrTags-1:0]           head_marks;
  logic         [    WrTags-1:0][QpnW-1:0] wr_qpn_q;
  logic         [    WrTags-1:0]           wr_gone_q;
  logic         [    WrTags-1:0]           fail_post_q;
  logic         [    WrTags-1:0]           fail_mark_q;
  logic         [    WrTagW-1:0]           done_tag;
  logic                                    issue;
  logic                                    done_failed;
  logic         [    WrTagW-1:0]           post_tag;
  logic                                    fail_valid;

  piece_t                                  piece;
  logic         [    Pieces-1:0]           piece_left;
  logic         [ PieceIdxW-1:0]           piece_next;
  // Only the beat count, the upper bits of the span, is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [      OffW-1:0]           seg_span;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                    rd_fire;
  logic         [           1:0]           rd_pipe_q;
  logic         [           1:0]           rd_last_pipe_q;
  logic         [BeatCountW-1:0]           beat_count;
  logic                                    beat_credit;
  // Reads are credited against the beat FIFO, so a push always finds room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    beat_pop_valid;
  dma_wr_beat_t                            beat_push;
  logic         [     BeatW-1:0]           beat_pop_bits;
  logic                                    pipe_empty;

  logic                                    fail_push;
  logic                                    inv_fail_push;
  qp_err_req_t                             err_push_data;
  logic                                    cqe_push_ready;
  logic                                    err_push_ready;
  logic                                    post_done;
  // Occupancy of the error queue is not needed, ready says enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [           1:0]           err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Pieces of a new job. A UD header with a GRH is 68 or 72 bytes, so the
  // payload starts in the packet's second word and the GRH sits at byte 8 of
  // the first. The GRH takes the first 40 bytes of the translated range, which
  // may end in either segment.
  // ---------------------------------------------------------------------------
  piece_t       [    Pieces-1:0]           new_pieces;
  logic         [ PieceIdxW-1:0]           new_first;

  always_comb begin
    logic [   PktLenW-1:0] grh0_len;
    logic [   PktLenW-1:0] grh1_len;
    logic [   PktLenW-1:0] pay0_len;
    logic [      OffW-1:0] pay1_start;
    logic [RxBufAddrW-1:0] grh_word;

    grh_word = job_i.word - 1'b1;
    grh0_len = '0;
    grh1_len = '0;
    if (job_i.grh) begin
      grh0_len = (job_i.seg0_len < PktLenW'(GrhBytes)) ? job_i.seg0_len : PktLenW'(GrhBytes);
      grh1_len = PktLenW'(GrhBytes) - grh0_len;
    end
    pay0_len = job_i.seg0_len - grh0_len;
    pay1_start = OffW'(job_i.pay_off) + OffW'(pay0_len);

    new_pieces[0] = '{
        addr: job_i.seg0_addr,
        len: grh0_len,
        word: grh_word,
        src_off: BeatOffW'(LrhBytes)
    };
    new_pieces[1] = '{
        addr: job_i.seg1_addr,
        len: grh1_len,
        word: grh_word,
        src_off: BeatOffW'(LrhBytes) + BeatOffW'(grh0_len)
    };
    new_pieces[2] = '{
        addr: job_i.seg0_addr + HostAddrW'(grh0_len),
        len: pay0_len,
        word: job_i.word,
        src_off: job_i.pay_off
    };
    new_pieces[3] = '{
        addr: job_i.seg1_addr + HostAddrW'(grh1_len),
        len: job_i.seg1_len - grh1_len,
        word: job_i.word + RxBufAddrW'(pay1_start[OffW-1:BeatOffW]),
        src_off: pay1_start[BeatOffW-1:0]
    };

    new_first = PieceIdxW'(Pieces - 1);
    for (int i = Pieces - 2; i >= 0; i--) begin
      if (new_pieces[i].len != '0) begin
        new_first = PieceIdxW'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Piece in hand, and the next one with bytes
  // ---------------------------------------------------------------------------
  assign piece = piece_q[piece_idx_q];
  assign seg_span = OffW'(piece.src_off) + OffW'(piece.len) + OffW'(BeatBytes - 1);

  always_comb begin
    piece_next = piece_idx_q;
    for (int i = Pieces - 1; i >= 0; i--) begin
      piece_left[i] = (PieceIdxW'(i) > piece_idx_q) && (piece_q[i].len != '0);
      if (piece_left[i]) begin
        piece_next = PieceIdxW'(i);
      end
    end
  end

  always_comb begin
    rsp_dma_wr_req_o         = '0;
    rsp_dma_wr_req_o.addr    = piece.addr;
    rsp_dma_wr_req_o.len     = DmaRdLenW'(piece.len);
    rsp_dma_wr_req_o.src_off = piece.src_off;
    rsp_dma_wr_req_o.fence   = 1'b0;
    rsp_dma_wr_req_o.cookie  = cookie_q;
  end
  assign rsp_dma_wr_req_valid_o = (state_q == PlReq) && !fail_post_q[issue_tag];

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
  typedef struct packed {
    logic              inv_wait;
    logic [WrTagW-1:0] end_tag;
    cqe_req_t          cqe;
  } held_cqe_t;

  logic                              head_valid;
  held_cqe_t                         head;
  logic      [$bits(held_cqe_t)-1:0] head_bits;
  logic                              head_go;
  logic                              cqe_pop;
  logic                              answer_valid;
  logic                              answer_ok;
  logic                              head_inv_bad;

  cps_fifo #(
      .Width($bits(held_cqe_t)),
      .Depth(CqeDepth)
  ) u_cqe (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(state_q == PlPost && job_q.cqe_valid && (err_push_ready || !job_q.err_valid)),
      .push_ready_o(cqe_push_ready),
      .push_data_i (held_cqe_t'{inv_wait: job_q.inv_wait, end_tag: issue_tag, cqe: job_q.cqe}),
      .pop_valid_o (head_valid),
      .pop_ready_i (cqe_pop),
      .pop_data_o  (head_bits),
      .count_o     (cqe_count_o)
  );

  // Invalidation answers come in request order, which is the order of their
  // CQEs here. One may come before its CQE is queued.
  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width(1),
      .Depth(InvSlots)
  ) u_answers (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(mtt_rsp_inv_rsp_valid_i),
      .push_ready_o(),
      .push_data_i (mtt_rsp_inv_rsp_i.ok),
      .pop_valid_o (answer_valid),
      .pop_ready_i (inv_taken_o),
      .pop_data_o  (answer_ok),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A failed invalidation turns its CQE into a remote invalid request and
  // moves the QP to ERR, so it also needs the error queue to itself
  assign head = held_cqe_t'(head_bits);
  assign head_inv_bad = head.inv_wait && !answer_ok;
  assign head_go = head_valid && (!head.inv_wait || answer_valid) &&
      (!head_inv_bad || inv_fail_push);
  assign cqe_valid_o = head_go;
  assign cqe_pop = head_go && cqe_ready_i;

  // The request must not change while it is offered, so a failure seen
  // after the first offer no longer reaches it
  logic offered_q;
  logic offered_failed_q;
  logic head_failed;

  assign head_failed = offered_q ? offered_failed_q : (head_marks != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q        <= 1'b0;
      offered_failed_q <= 1'b0;
    end else begin
      offered_q        <= head_go && !cqe_ready_i;
      offered_failed_q <= head_failed;
    end
  end
  assign inv_taken_o = cqe_pop && head.inv_wait;

  always_comb begin
    cqe_o = head.cqe;
    if (head_inv_bad) begin
      cqe_o.status    = StRemInvReqErr;
      cqe_o.inv_valid = 1'b0;
    end
    // A failed write of the message outranks a failed invalidation
    if (head_failed && head.cqe.status == StSuccess) begin
      cqe_o.status    = StLocProtErr;
      cqe_o.inv_valid = 1'b0;
    end
  end

  cps_fifo #(
      .Width($bits(qp_err_req_t)),
      .Depth(2)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid_i((state_q == PlPost && job_q.err_valid && (cqe_push_ready || !job_q.cqe_valid)) ||
                    fail_push || (inv_fail_push && cqe_ready_i)),
      .push_ready_o(err_push_ready),
      .push_data_i(err_push_data),
      .pop_valid_o(err_valid_o),
      .pop_ready_i(err_ready_i),
      .pop_data_o(err_o),
      .count_o(err_count)
  );

  assign post_done = (cqe_push_ready || !job_q.cqe_valid) && (err_push_ready || !job_q.err_valid);

  // Every job ends here, its CQE in the queue
  assign job_done_o = (state_q == PlPost) && post_done;

  // ---------------------------------------------------------------------------
  // Failed writes. The DMA's plain ring holds 32 writes, so the low cookie
  // bits name the piece, and we keep the QP of each. Every failure waits in
  // its tag until its QP's error request is queued. A failure also marks its
  // tag, so that a CQE of the QP that is still here when the failure is seen
  // leaves with status 4, unless the tag was written after the CQE's job.
  //
  // The command unit moves a QP's epoch on every error and reset, so once an
  // epoch note names a tag's QP, the QP that wrote it has already left its
  // state or may be gone, and a failure of that tag moves no QP. Otherwise a
  // QP destroyed and created again within a write latency could be moved.
  // ---------------------------------------------------------------------------

  // A tag whose failure is not posted yet still names its QP
  assign issue_tag = cookie_q[WrTagW-1:0];
  assign issue = rsp_dma_wr_req_valid_o && rsp_dma_wr_req_ready_i;
  assign done_tag = dma_rsp_wr_done_cookie_i[WrTagW-1:0];
  assign done_failed = dma_rsp_wr_done_i && dma_rsp_wr_done_error_i && !wr_gone_q[done_tag] &&
      !(note_valid_i && note_qpn_i == wr_qpn_q[done_tag]);

  always_ff @(posedge clk) begin
    if (issue) begin
      wr_qpn_q[issue_tag] <= job_q.err.qpn;
    end
  end

  always_comb begin
    post_tag = '0;
    for (int t = WrTags - 1; t >= 0; t--) begin
      if (fail_post_q[t]) begin
        post_tag = WrTagW'(t);
      end
    end
  end

  assign fail_valid = (fail_post_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_gone_q   <= '0;
      fail_post_q <= '0;
      fail_mark_q <= '0;
    end else begin
      for (int t = 0; t < WrTags; t++) begin
        if (issue && issue_tag == WrTagW'(t)) begin
          wr_gone_q[t]   <= 1'b0;
          fail_mark_q[t] <= 1'b0;
        end else begin
          if (note_valid_i && note_qpn_i == wr_qpn_q[t]) begin
            wr_gone_q[t] <= 1'b1;
          end
          if (done_failed && done_tag == WrTagW'(t)) begin
            fail_mark_q[t] <= 1'b1;
          end else if (cqe_pop && head_failed && head_marks[t]) begin
            fail_mark_q[t] <= 1'b0;
          end
        end
        if (done_failed && done_tag == WrTagW'(t)) begin
          fail_post_q[t] <= 1'b1;
        end else if (fail_push && err_push_ready && post_tag == WrTagW'(t)) begin
          fail_post_q[t] <= 1'b0;
        end
      end
    end
  end

  // Failures of the head CQE's QP in tags written up to the end of its job
  always_comb begin
    logic [WrTagW-1:0] since_end;
    logic [WrTagW-1:0] written_after;
    written_after = issue_tag - head.end_tag;
    for (int t = 0; t < WrTags; t++) begin
      since_end = WrTagW'(t) - head.end_tag;
      head_marks[t] = fail_mark_q[t] && (wr_qpn_q[t] == head.cqe.qpn) &&
          !(since_end < written_after);
    end
  end

  assign fail_push = fail_valid && !(state_q == PlPost && job_q.err_valid);
  assign inv_fail_push = head_valid && head_inv_bad && answer_valid && err_push_ready &&
      !(state_q == PlPost && job_q.err_valid) && !fail_valid;

  always_comb begin
    err_push_data = job_q.err;
    if (fail_push) begin
      err_push_data.qpn   = wr_qpn_q[post_tag];
      err_push_data.cause = ErrHostBus;
    end else if (inv_fail_push) begin
      err_push_data.qpn   = head.cqe.qpn;
      err_push_data.cause = ErrRespInvalid;
    end
  end

  assign fail_pending_o = fail_valid || err_valid_o;

  // The job's last piece request carries its translation to the DMA
  assign rsp_mtt_used_o = issue && (piece_left == '0);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  assign job_ready_o = (state_q == PlIdle);
  assign rsp_rxp_free_valid_o = (state_q == PlDrain) && pipe_empty && !job_q.no_pkt;
  assign rsp_rxp_free_pkt_o = job_q.pkt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= PlIdle;
      job_q       <= '0;
      piece_q     <= '0;
      piece_idx_q <= '0;
      rd_word_q   <= '0;
      rd_left_q   <= '0;
      cookie_q    <= '0;
    end else begin
      unique case (state_q)
        PlIdle: begin
          if (job_valid_i) begin
            job_q       <= job_i;
            piece_q     <= new_pieces;
            piece_idx_q <= new_first;
            state_q     <= (job_i.seg0_len != '0 || job_i.seg1_len != '0) ? PlReq : PlDrain;
          end
        end
        PlReq: begin
          if (issue) begin
            rd_word_q <= piece.word;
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
            if (piece_left != '0) begin
              piece_idx_q <= piece_next;
              state_q     <= PlReq;
            end else begin
              state_q <= PlDrain;
            end
          end
        end
        PlDrain: begin
          if (pipe_empty) begin
            state_q <= PlPost;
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
