// Responder placement write failures.
// Every write takes the next of 32 tags, which is safe because the DMA's plain
// ring holds 32 writes. A tag keeps its QP, and it stays open until the job that
// ends its message is posted: a receive CQE then links every open tag of its QP
// to the CQE's number, and a message end without a CQE closes them. A failure
// sets the failed bit of the CQE number it is linked to, however late it comes,
// and the DMA reads that bit again when the CQE write leaves its park. Every
// failure also waits in its tag until its QP's error request is queued.
module cps_rsp_wrfail
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter bit Link = 1'b1
) (
    input  logic               clk,
    input  logic               rst_n,
    // Writes taken by the DMA
    input  logic               issue_i,
    input  logic [ WrTagW-1:0] issue_tag_i,
    input  logic [   QpnW-1:0] issue_qpn_i,
    output logic               issue_block_o,
    // Their answers
    input  logic               done_i,
    input  logic               done_error_i,
    input  logic [ WrTagW-1:0] done_tag_i,
    // QPs whose epoch the command unit moved
    input  logic               note_valid_i,
    input  logic [   QpnW-1:0] note_qpn_i,
    // Job that ends a message, with or without a receive CQE
    input  logic               link_valid_i,
    input  logic               link_cqe_i,
    input  logic [   QpnW-1:0] link_qpn_i,
    input  logic [CqeNumW-1:0] link_num_i,
    // Failed bit of every CQE number
    output logic [CqeNums-1:0] cqe_failed_o,
    // Error requests of failed writes
    output logic               post_valid_o,
    input  logic               post_ready_i,
    output logic [   QpnW-1:0] post_qpn_o,
    output logic               post_open_o
);

  localparam int unsigned WrTags = 1 << WrTagW;

  logic [ WrTags-1:0][   QpnW-1:0] qpn_q;
  logic [ WrTags-1:0][CqeNumW-1:0] num_q;
  logic [ WrTags-1:0]              open_q;
  logic [ WrTags-1:0]              open_failed_q;
  logic [ WrTags-1:0]              linked_q;
  logic [ WrTags-1:0]              gone_q;
  logic [ WrTags-1:0]              post_q;
  logic [CqeNums-1:0]              cqe_failed_q;

  logic [ WrTags-1:0]              done_hit;
  logic [ WrTags-1:0]              link_hit;
  logic [ WrTags-1:0]              note_hit;
  logic                            done_bad;
  logic                            done_posts;
  logic                            link_failed;
  logic [ WrTagW-1:0]              post_tag;

  assign done_bad = done_i && done_error_i;

  always_comb begin
    for (int t = 0; t < WrTags; t++) begin
      done_hit[t] = done_i && done_tag_i == WrTagW'(t);
      link_hit[t] = link_valid_i && open_q[t] && qpn_q[t] == link_qpn_i;
      note_hit[t] = note_valid_i && note_qpn_i == qpn_q[t];
    end
  end

  // A failed open tag keeps its QP and its failure until its message ends. A
  // job of the QP can still be on its way to the post when the epoch moves, so
  // the first note does not close it, but from then on the tag may be taken
  // again. A second note (the reset after the error) closes it, so a QP
  // created again never takes it.
  assign issue_block_o = post_q[issue_tag_i] ||
      (Link && open_failed_q[issue_tag_i] && !gone_q[issue_tag_i]);

  // Failures of the tags a CQE links, those answered in this cycle included
  assign link_failed = ((link_hit & (open_failed_q | (done_bad ? done_hit : '0))) != '0);

  always_ff @(posedge clk) begin
    for (int t = 0; t < WrTags; t++) begin
      if (issue_i && issue_tag_i == WrTagW'(t)) begin
        qpn_q[t] <= issue_qpn_i;
      end
      if (link_hit[t]) begin
        num_q[t] <= link_num_i;
      end
    end
  end

  // Tag states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= '0;
      open_failed_q <= '0;
      linked_q      <= '0;
      gone_q        <= '0;
    end else begin
      for (int t = 0; t < WrTags; t++) begin
        if (issue_i && issue_tag_i == WrTagW'(t)) begin
          open_q[t]        <= 1'b1;
          open_failed_q[t] <= 1'b0;
          linked_q[t]      <= 1'b0;
          gone_q[t]        <= 1'b0;
        end else begin
          if (link_hit[t]) begin
            open_q[t]        <= 1'b0;
            open_failed_q[t] <= 1'b0;
            linked_q[t]      <= link_cqe_i && !open_failed_q[t] && !done_hit[t];
          end else if (note_hit[t] && (!open_failed_q[t] || gone_q[t])) begin
            open_q[t]        <= 1'b0;
            open_failed_q[t] <= 1'b0;
          end else if (done_hit[t] && open_q[t]) begin
            open_q[t]        <= done_error_i;
            open_failed_q[t] <= done_error_i;
          end
          if (done_hit[t] && linked_q[t]) begin
            linked_q[t] <= 1'b0;
          end
          if (note_hit[t]) begin
            gone_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // Failed bits. A number is only used again once its previous CQE has been
  // looked up by the DMA (see the number window in the placement stage).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_failed_q <= '0;
    end else begin
      if (link_valid_i && link_cqe_i) begin
        cqe_failed_q[link_num_i] <= link_failed;
      end
      if (done_bad && linked_q[done_tag_i]) begin
        cqe_failed_q[num_q[done_tag_i]] <= 1'b1;
      end
    end
  end

  assign cqe_failed_o = cqe_failed_q;

  // ---------------------------------------------------------------------------
  // Error requests. Once an epoch note names a tag's QP, the QP that wrote it
  // has already left its state or may be gone, so its failure moves no QP.
  // Otherwise a QP destroyed and created again within a write latency could be
  // moved.
  // ---------------------------------------------------------------------------
  assign done_posts   = done_bad && !gone_q[done_tag_i] && !note_hit[done_tag_i];

  always_comb begin
    post_tag = '0;
    for (int t = WrTags - 1; t >= 0; t--) begin
      if (post_q[t]) begin
        post_tag = WrTagW'(t);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_q <= '0;
    end else begin
      for (int t = 0; t < WrTags; t++) begin
        if (done_posts && done_tag_i == WrTagW'(t)) begin
          post_q[t] <= 1'b1;
        end else if (post_valid_o && post_ready_i && post_tag == WrTagW'(t)) begin
          post_q[t] <= 1'b0;
        end
      end
    end
  end

  assign post_valid_o = (post_q != '0);
  assign post_qpn_o   = qpn_q[post_tag];

  // A failure whose tag is still open at the post belongs to a message that has
  // not ended, which the QP's ERR may cut before its CQE
  assign post_open_o  = Link && open_failed_q[post_tag];

endmodule
