// Job arbitration: ACK first, then retransmission, then read response and
// request round robin. A job with payload waits for its landed bit, and
// while a retransmission is queued no read response or request may start.
// A retransmission starts on its early bit instead, which the DMA sets once
// the rest of its payload will arrive ahead of the link.
module cps_txb_sel
  import cps_pkg::*;
  import cps_txb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    ack_valid_i,
    input  tx_job_t ack_job_i,
    input  logic    ack_stale_i,
    output logic    ack_pop_o,

    input  logic    retx_valid_i,
    input  logic    retx_incoming_i,
    input  tx_job_t retx_job_i,
    input  logic    retx_stale_i,
    output logic    retx_pop_o,

    input  logic    rd_valid_i,
    input  tx_job_t rd_job_i,
    input  logic    rd_stale_i,
    output logic    rd_pop_o,

    input  logic    req_valid_i,
    input  tx_job_t req_job_i,
    input  logic    req_stale_i,
    output logic    req_pop_o,

    input logic        [1:0] note_valid_i,
    input epoch_note_t [1:0] note_i,

    input logic [PayTickets-1:0] dma_txb_landed_i,
    input logic [PayTickets-1:0] dma_txb_early_i,

    output logic    job_valid_o,
    input  logic    job_ready_i,
    output tx_job_t job_o,
    output logic    job_stale_o
);

  // Reads only the payload fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic can_start(tx_job_t job, logic [PayTickets-1:0] landed);
    /* verilator lint_on UNUSEDSIGNAL */
    return !job_has_payload(job.pay_src, job.pay_len) || landed[job.pay_ticket];
  endfunction

  logic retx_ok;
  logic rd_ok;
  logic req_ok;
  logic [1:0] rr_grant;
  logic rr_idx;
  logic take;

  // A retransmission offered at the queue's input holds the others too, so
  // none starts in the cycle before it is queued
  logic retx_hold;

  assign retx_hold = retx_valid_i | retx_incoming_i;
  assign retx_ok = retx_valid_i && can_start(retx_job_i, dma_txb_early_i);
  assign rd_ok = rd_valid_i && !retx_hold && can_start(rd_job_i, dma_txb_landed_i);
  assign req_ok = req_valid_i && !retx_hold && can_start(req_job_i, dma_txb_landed_i);

  assign take = ~job_valid_o | job_ready_i;

  cps_rr_arb #(
      .N(2)
  ) u_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    ({req_ok, rd_ok}),
      .gnt_o    (rr_grant),
      .gnt_idx_o(rr_idx),
      .advance_i(take && !ack_valid_i && !retx_ok)
  );

  assign ack_pop_o  = take & ack_valid_i;
  assign retx_pop_o = take & ~ack_valid_i & retx_ok;
  assign rd_pop_o   = take & ~ack_valid_i & ~retx_ok & rr_grant[0];
  assign req_pop_o  = take & ~ack_valid_i & ~retx_ok & rr_grant[1];

  // Chosen job
  logic    valid_q;
  tx_job_t job_q;
  logic    stale_q;
  logic    any_pop;

  assign any_pop = ack_pop_o | retx_pop_o | rd_pop_o | req_pop_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (take) begin
      valid_q <= any_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (any_pop) begin
      if (ack_pop_o) begin
        job_q <= ack_job_i;
      end else if (retx_pop_o) begin
        job_q <= retx_job_i;
      end else if (!rr_idx) begin
        job_q <= rd_job_i;
      end else begin
        job_q <= req_job_i;
      end
    end
  end

  // A job waiting here for the header stage still hears the epoch notes.
  // Its queue flag does not include a note of the cycle it was popped in, so
  // the notes are also kept for one cycle and checked against the job.
  // Responder jobs (ACKs and read responses) hear only the command unit's
  // notes, because a requester rewind leaves the responder's work alone.
  logic        [1:0] note_valid_q;
  epoch_note_t [1:0] note_q;
  logic              held_hit;
  logic              held_resp_q;
  logic        [1:0] note_mask;

  assign note_mask = held_resp_q ? 2'b01 : 2'b11;

  always_ff @(posedge clk) begin
    if (any_pop) begin
      held_resp_q <= ack_pop_o || rd_pop_o;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid_q <= '0;
    end else begin
      note_valid_q <= note_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    note_q <= note_i;
  end

  assign held_hit = note_hits(
      note_valid_i & note_mask, note_i, job_q.qpn, job_q.epoch
  ) || note_hits(
      note_valid_q & note_mask, note_q, job_q.qpn, job_q.epoch
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else if (any_pop) begin
      if (ack_pop_o) begin
        stale_q <= ack_stale_i;
      end else if (retx_pop_o) begin
        stale_q <= retx_stale_i;
      end else if (!rr_idx) begin
        stale_q <= rd_stale_i;
      end else begin
        stale_q <= req_stale_i;
      end
    end else if (valid_q && held_hit) begin
      stale_q <= 1'b1;
    end
  end

  assign job_valid_o = valid_q;
  assign job_o       = job_q;
  assign job_stale_o = stale_q | held_hit;

endmodule
