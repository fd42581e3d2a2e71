// Job arbitration: ACK first, then retransmission, then read response and
// request round robin. A job with payload waits for its landed bit, and
// while a retransmission is queued no read response or request may start.
// The pick goes straight into the header stage's job register.
module cps_txb_sel
  import cps_pkg::*;
  import cps_txb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     ack_valid_i,
    input  txb_job_t ack_job_i,
    input  logic     ack_stale_i,
    output logic     ack_pop_o,

    input  logic     retx_valid_i,
    input  logic     retx_incoming_i,
    input  txb_job_t retx_job_i,
    input  logic     retx_stale_i,
    output logic     retx_pop_o,

    input  logic     rd_valid_i,
    input  txb_job_t rd_job_i,
    input  logic     rd_stale_i,
    output logic     rd_pop_o,

    input  logic     req_valid_i,
    input  txb_job_t req_job_i,
    input  logic     req_stale_i,
    output logic     req_pop_o,

    input logic            [1:0] note_valid_i,
    input epoch_note_t     [1:0] note_i,
    input logic                  retire_valid_i,
    input sq_retire_note_t       retire_note_i,

    input logic [PayTickets-1:0] dma_txb_landed_i,

    output logic     job_valid_o,
    input  logic     job_ready_i,
    output txb_job_t job_o,
    output logic     job_stale_o
);

  /* verilator lint_off UNUSEDSIGNAL */  // Reads only the payload fields of the job
  function automatic logic can_start(txb_job_t job, logic [PayTickets-1:0] landed);
    /* verilator lint_on UNUSEDSIGNAL */
    return !job.payload || landed[job.pay_ticket];
  endfunction

  logic retx_ok;
  logic rd_ok;
  logic req_ok;
  logic [1:0] rr_grant;
  logic rr_idx;

  // A retransmission offered at the queue's input holds the others too, so
  // none starts in the cycle before it is queued
  logic retx_hold;

  assign retx_hold = retx_valid_i | retx_incoming_i;
  assign retx_ok = retx_valid_i && can_start(retx_job_i, dma_txb_landed_i);
  assign rd_ok = rd_valid_i && !retx_hold && can_start(rd_job_i, dma_txb_landed_i);
  assign req_ok = req_valid_i && !retx_hold && can_start(req_job_i, dma_txb_landed_i);

  cps_rr_arb #(
      .N(2)
  ) u_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    ({req_ok, rd_ok}),
      .gnt_o    (rr_grant),
      .gnt_idx_o(rr_idx),
      .advance_i(job_ready_i && !ack_valid_i && !retx_ok)
  );

  assign ack_pop_o  = job_ready_i & ack_valid_i;
  assign retx_pop_o = job_ready_i & ~ack_valid_i & retx_ok;
  assign rd_pop_o   = job_ready_i & ~ack_valid_i & ~retx_ok & rr_grant[0];
  assign req_pop_o  = job_ready_i & ~ack_valid_i & ~retx_ok & rr_grant[1];

  // Chosen job. A queue's flag does not include a note of this cycle, so
  // the notes are checked against each head as well. Responder jobs (ACKs
  // and read responses) hear only the command unit's notes, because a
  // requester rewind leaves the responder's work alone.
  logic [1:0] resp_note_valid;
  logic ack_hit;
  logic retx_hit;
  logic rd_hit;
  logic req_hit;

  assign resp_note_valid = {1'b0, note_valid_i[0]};
  assign ack_hit = note_hits(resp_note_valid, note_i, ack_job_i.qpn, ack_job_i.epoch);
  assign retx_hit = sq_job_hits(
      note_valid_i,
      note_i,
      retire_valid_i,
      retire_note_i,
      retx_job_i.qpn,
      retx_job_i.epoch,
      retx_job_i.psn
  );
  assign rd_hit = note_hits(resp_note_valid, note_i, rd_job_i.qpn, rd_job_i.epoch);
  assign req_hit = sq_job_hits(
      note_valid_i,
      note_i,
      retire_valid_i,
      retire_note_i,
      req_job_i.qpn,
      req_job_i.epoch,
      req_job_i.psn
  );

  always_comb begin
    if (ack_valid_i) begin
      job_o       = ack_job_i;
      job_stale_o = ack_stale_i | ack_hit;
    end else if (retx_ok) begin
      job_o       = retx_job_i;
      job_stale_o = retx_stale_i | retx_hit;
    end else if (!rr_idx) begin
      job_o       = rd_job_i;
      job_stale_o = rd_stale_i | rd_hit;
    end else begin
      job_o       = req_job_i;
      job_stale_o = req_stale_i | req_hit;
    end
  end

  assign job_valid_o = ack_valid_i | retx_ok | rd_ok | req_ok;

endmodule
