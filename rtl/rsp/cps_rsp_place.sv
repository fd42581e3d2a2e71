// Responder placement: payload from the receive buffer to host memory.
// Jobs come in packet order. A job is cut into up to four pieces, each one
// DMA write with the receive buffer words streamed behind it: the payload in
// each physical segment, preceded by the GRH of a UD packet, which goes into
// the first 40 bytes of the buffer. The packet is freed once its last word is
// read. The completion is queued only after the last beat of the message went
// to the DMA, and the completion unit's CQE write is fenced behind every
// earlier non-fenced write, so the CQE never passes its data. The CQE of a
// SEND with Invalidate waits aside for its answer (cps_rsp_cqeq), while
// placement and the CQEs of other QPs go on.
module cps_rsp_place
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter  bit          Receive   = 1'b1,
    parameter  int unsigned CqeDepth  = 2,
    parameter  int unsigned InvSlots  = 2,
    localparam int unsigned CqeCountW = $clog2(CqeDepth + InvSlots + 1)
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
    /* verilator lint_off UNUSEDSIGNAL */  // The low cookie bits name the write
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
    output logic                           side_taken_o,
    input  logic                           ordered_i,
    output logic          [   CqeNums-1:0] rsp_cqe_failed_o,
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
  localparam int unsigned PieceIdxW = $clog2(Pieces);

  typedef struct packed {
    logic [HostAddrW-1:0]  addr;
    logic [PktLenW-1:0]    len;
    logic [RxBufAddrW-1:0] word;
    logic [BeatOffW-1:0]   src_off;
  } piece_t;

  place_state_e                  state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // atomic hold and segments used before
  place_job_t                    job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  piece_t       [    Pieces-1:0] piece_q;
  logic         [ PieceIdxW-1:0] piece_idx_q;
  logic         [RxBufAddrW-1:0] rd_word_q;
  logic         [    OffW-1-6:0] rd_left_q;
  logic         [DmaCookieW-1:0] cookie_q;

  // Write tags and CQEs
  logic         [    WrTagW-1:0] issue_tag;
  logic                          issue;
  logic                          issue_block;
  logic                          post_cqe;
  logic                          post_err;
  logic                          inv_err;
  logic         [      QpnW-1:0] inv_err_qpn;
  logic                          inv_err_room;
  logic                          err_free;
  logic         [   CqeNumW-1:0] push_num;
  logic         [   CqeNums-1:0] cqe_failed;
  logic                          fail_valid;
  logic         [      QpnW-1:0] fail_qpn;
  logic                          fail_open;

  piece_t                        piece;
  logic         [    Pieces-1:0] piece_left;
  logic         [ PieceIdxW-1:0] piece_next;
  /* verilator lint_off UNUSEDSIGNAL */  // Only the beat count, the upper bits of the span, is kept
  logic         [      OffW-1:0] seg_span;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                          rd_fire;
  logic         [           1:0] rd_pipe_q;
  logic         [           1:0] rd_last_pipe_q;
  logic         [BeatCountW-1:0] beat_count;
  logic                          beat_credit;
  /* verilator lint_off UNUSEDSIGNAL */  // credited reads always find room
  logic                          beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          beat_pop_valid;
  dma_wr_beat_t                  beat_push;
  logic         [     BeatW-1:0] beat_pop_bits;
  logic                          pipe_empty;

  logic                          fail_push;
  qp_err_req_t                   err_push_data;
  logic                          cqe_push_ready;
  logic                          err_push_ready;
  logic                          post_done;
  /* verilator lint_off UNUSEDSIGNAL */  // ready says enough
  logic         [           1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Pieces of a new job. A UD header with a GRH is 68 or 72 bytes, so the
  // payload starts in the packet's second word and the GRH sits at byte 8 of
  // the first. The GRH takes the first 40 bytes of the translated range, which
  // may end in either segment.
  // ---------------------------------------------------------------------------
  piece_t       [    Pieces-1:0] new_pieces;
  logic         [ PieceIdxW-1:0] new_first;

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
  assign rsp_dma_wr_req_valid_o = (state_q == PlReq) && !issue_block;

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
  // A CQE of a failed invalidation that is offered keeps the error queue to
  // itself, so that its request stays valid until it is taken
  assign err_free = err_push_ready && !inv_err;
  assign post_cqe = (state_q == PlPost) && job_q.cqe_valid && (err_free || !job_q.err_valid);
  assign post_err = (state_q == PlPost) && job_q.err_valid && (cqe_push_ready || !job_q.cqe_valid) &&
      err_free;

  cps_rsp_cqeq #(
      .CqeDepth (CqeDepth),
      .SideDepth(InvSlots)
  ) u_cqeq (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid_i   (post_cqe),
      .push_ready_o   (cqe_push_ready),
      .push_side_i    (job_q.inv_wait || job_q.cqe_side),
      .push_inv_wait_i(job_q.inv_wait),
      .push_cqe_i     (job_q.cqe),
      .push_num_o     (push_num),
      .inv_rsp_valid_i(mtt_rsp_inv_rsp_valid_i),
      .inv_rsp_ok_i   (mtt_rsp_inv_rsp_i.ok),
      .inv_taken_o    (inv_taken_o),
      .inv_err_o      (inv_err),
      .inv_err_qpn_o  (inv_err_qpn),
      .inv_err_room_i (inv_err_room),
      .ordered_i      (ordered_i),
      .cqe_failed_i   (cqe_failed),
      .cqe_valid_o    (cqe_valid_o),
      .cqe_ready_i    (cqe_ready_i),
      .cqe_o          (cqe_o),
      .side_taken_o   (side_taken_o),
      .count_o        (cqe_count_o)
  );

  // Failures of placement writes go ahead of a failed invalidation not yet
  // offered
  assign fail_push = fail_valid && !(state_q == PlPost && job_q.err_valid) && !inv_err;
  assign inv_err_room = err_push_ready && !(state_q == PlPost && job_q.err_valid) && !fail_valid;

  cps_fifo #(
      .Width($bits(qp_err_req_t)),
      .Depth(2)
  ) u_err (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(post_err || fail_push || (inv_err && cqe_ready_i)),
      .push_ready_o(err_push_ready),
      .push_data_i (err_push_data),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_data_o  (err_o),
      .count_o     (err_count)
  );

  assign post_done  = (cqe_push_ready || !job_q.cqe_valid) && (err_free || !job_q.err_valid);

  // Every job ends here, its CQE in the queue
  assign job_done_o = (state_q == PlPost) && post_done;

  always_comb begin
    err_push_data = job_q.err;
    if (fail_push) begin
      err_push_data.qpn      = fail_qpn;
      err_push_data.cause    = ErrHostBus;
      err_push_data.msg_open = fail_open;
    end else if (inv_err) begin
      err_push_data.qpn      = inv_err_qpn;
      err_push_data.cause    = ErrRespInvalid;
      err_push_data.msg_open = 1'b0;
    end
  end

  assign fail_pending_o = fail_valid || err_valid_o;

  // ---------------------------------------------------------------------------
  // Failed writes. The low cookie bits name the write.
  // ---------------------------------------------------------------------------
  assign issue_tag = cookie_q[WrTagW-1:0];
  assign issue = rsp_dma_wr_req_valid_o && rsp_dma_wr_req_ready_i;

  cps_rsp_wrfail #(
      .Link(Receive)
  ) u_wrfail (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_i      (issue),
      .issue_tag_i  (issue_tag),
      .issue_qpn_i  (job_q.err.qpn),
      .issue_block_o(issue_block),
      .done_i       (dma_rsp_wr_done_i),
      .done_error_i (dma_rsp_wr_done_error_i),
      .done_tag_i   (dma_rsp_wr_done_cookie_i[WrTagW-1:0]),
      .note_valid_i (note_valid_i),
      .note_qpn_i   (note_qpn_i),
      .link_valid_i (job_done_o && (job_q.msg_end || job_q.cqe_valid || job_q.err_valid)),
      .link_cqe_i   (job_q.cqe_valid),
      .link_qpn_i   (job_q.err.qpn),
      .link_num_i   (push_num),
      .cqe_failed_o (cqe_failed),
      .post_valid_o (fail_valid),
      .post_ready_i (fail_push && err_push_ready),
      .post_qpn_o   (fail_qpn),
      .post_open_o  (fail_open)
  );

  assign rsp_cqe_failed_o = cqe_failed;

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
