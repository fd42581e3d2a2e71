// Response packets from the segmenter wait here for their key check, in
// order. A packet whose check passes asks the DMA for its payload and goes to
// the builder with the landing ticket in the same cycle. A failed check turns
// the packet into a remote access NAK and drops the rest of its response,
// whose packets may be interleaved with those of other QPs.
module cps_rdr_out
  import cps_pkg::*;
  import cps_rdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Packets from the segmenter
    input  logic     pkt_valid_i,
    output logic     pkt_ready_o,
    input  seg_pkt_t pkt_i,
    output logic     pay_room_o,

    // Key check answers, in request order
    input  logic     mtt_rsp_valid_i,
    output logic     mtt_rsp_ready_o,
    input  mtt_rsp_t mtt_rsp_i,

    // Words held by atomics
    input logic [AtomicLockEntries-1:0] lock_valid_i,
    input logic [HostAddrW-1:3] lock_addr_i[AtomicLockEntries],

    // Payload
    output logic                          rdr_dma_pay_req_valid_o,
    input  logic                          rdr_dma_pay_req_ready_i,
    output dma_pay_req_t                  rdr_dma_pay_req_o,
    input  logic         [PayTicketW-1:0] dma_rdr_pay_ticket_i,

    // Read-response queue of the builder
    output logic    rdr_txb_rd_valid_o,
    input  logic    rdr_txb_rd_ready_i,
    output tx_job_t rdr_txb_rd_job_o,

    // Finished requests
    input  logic                          txb_rdr_rd_pop_i,
    output logic                          rdr_rsp_retire_valid_o,
    output rdr_rsp_retire_t               rdr_rsp_retire_o,
    output logic            [HdrIdxW-1:0] release_hdr_o
);

  localparam int unsigned PktQueueDepth = 8;
  localparam int unsigned NoteDepth = 8;
  localparam int unsigned JobSeqW = 6;

  logic head_valid;
  logic head_pop;
  // The key check fields were used when the packet was cut
  /* verilator lint_off UNUSEDSIGNAL */
  seg_pkt_t head;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(seg_pkt_t)),
      .Depth(PktQueueDepth)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(pkt_valid_i),
      .push_ready_o(pkt_ready_o),
      .push_data_i (pkt_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Payload bytes queued. A READ packet with payload is cut only while the
  // queue holds less than half an MTU of 4 KB, so the responses of other QPs
  // never wait behind more than one long packet here. The count falls while
  // no packet enters, so a key check on offer stays on offer.
  localparam int unsigned QueuedW = $clog2(PktQueueDepth * MaxMtuBytes + 1);

  logic [QueuedW-1:0] queued_q;
  logic queue_push;

  assign queue_push = pkt_valid_i && pkt_ready_o;
  assign pay_room_o = queued_q < QueuedW'(MaxMtuBytes / 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else if ((queue_push && pkt_i.lookup) || (head_pop && head.lookup)) begin
      queued_q <= queued_q + (queue_push && pkt_i.lookup ? QueuedW'(pkt_i.job.pay_len) : '0) -
          (head_pop && head.lookup ? QueuedW'(head.job.pay_len) : '0);
    end
  end

  // Key check answer as it was offered in the cycle before. An answer stays on offer until
  // it is taken, so from its second cycle on these flops hold it.
  logic peek_valid_q;
  mtt_rsp_t peek_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_valid_q <= 1'b0;
    end else begin
      peek_valid_q <= mtt_rsp_valid_i && !mtt_rsp_ready_o;
    end
  end

  always_ff @(posedge clk) begin
    if (mtt_rsp_valid_i) begin
      peek_q <= mtt_rsp_i;
    end
  end

  // Outcome of the head packet
  logic [HdrEntries-1:0] abort_q;
  logic aborted;
  logic key_bad;
  logic send;
  logic payload;
  logic payload_seen;
  logic job_valid;
  logic job_ready;
  tx_job_t job;

  assign key_bad = head.lookup && mtt_rsp_i.status != KeyOk;
  assign aborted = abort_q[head.hdr];
  assign send = head.send && !aborted;
  assign payload = send && head.lookup && !key_bad;
  assign payload_seen = send && head.lookup && peek_q.status == KeyOk;

  always_comb begin
    job = head.job;
    if (payload) begin
      job.pay_ticket = dma_rdr_pay_ticket_i;
      job.pay_offset = mtt_rsp_i.seg0_addr[BeatOffW-1:0];
    end
    if (send && key_bad) begin
      job.opcode = {TransRc, OpAcknowledge};
      job.aeth.syndrome = {AethNak, NakRemoteAccess};
      job.pay_src = PaySrcNone;
      job.pay_len = '0;
    end
  end

  // A payload read waits while an atomic holds a word it covers
  // Word addresses only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HostAddrW-1:0] seg0_end;
  logic [HostAddrW-1:0] seg1_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic locked;

  assign seg0_end = peek_q.seg0_addr + HostAddrW'(peek_q.seg0_len) - 1'b1;
  assign seg1_end = peek_q.seg1_addr + HostAddrW'(peek_q.seg1_len) - 1'b1;

  always_comb begin
    locked = 1'b0;
    for (int unsigned e = 0; e < AtomicLockEntries; e++) begin
      if (lock_valid_i[e] && lock_addr_i[e] >= peek_q.seg0_addr[HostAddrW-1:3] &&
          lock_addr_i[e] <= seg0_end[HostAddrW-1:3]) begin
        locked = 1'b1;
      end
      if (lock_valid_i[e] && peek_q.seg1_len != '0 &&
          lock_addr_i[e] >= peek_q.seg1_addr[HostAddrW-1:3] &&
          lock_addr_i[e] <= seg1_end[HostAddrW-1:3]) begin
        locked = 1'b1;
      end
    end
  end

  // The head waits for its key check, then for the job queue, then for the
  // payload request, and all three move in one cycle. The last packet of an
  // entry also needs room for its retire note.
  //
  // The port's ready must not wait on the answer's own bits, so an answer is taken in its
  // first cycle only while no atomic holds a word and both the job queue and the payload
  // port are ready, whatever the check says. Otherwise it is taken from its second cycle on,
  // decided from the flops. The translation still goes to the DMA in the cycle it is taken,
  // which the invalidation drain relies on.
  logic mtt_ok;
  logic first_ok;
  logic seen_ok;
  logic note_room;

  assign first_ok = lock_valid_i == '0 && (!send || (job_ready && rdr_dma_pay_req_ready_i));
  assign seen_ok = peek_valid_q && !(payload_seen && locked);
  assign mtt_ok = (!head.lookup || (mtt_rsp_valid_i && (first_ok || seen_ok))) &&
      (!head.entry_end || note_room);
  assign rdr_dma_pay_req_valid_o = head_valid && mtt_ok && payload && job_ready;
  always_comb begin
    rdr_dma_pay_req_o = '0;
    rdr_dma_pay_req_o.seg0_addr = mtt_rsp_i.seg0_addr;
    rdr_dma_pay_req_o.seg0_len = mtt_rsp_i.seg0_len;
    rdr_dma_pay_req_o.seg1_addr = mtt_rsp_i.seg1_addr;
    rdr_dma_pay_req_o.seg1_len = mtt_rsp_i.seg1_len;
  end

  assign job_valid = head_valid && mtt_ok && send && (!payload_seen || rdr_dma_pay_req_ready_i);
  assign head_pop = head_valid && mtt_ok &&
      (!send || (job_ready && (!payload_seen || rdr_dma_pay_req_ready_i)));
  assign mtt_rsp_ready_o = head_valid && head.lookup && head_pop;

  cps_skid #(
      .Width($bits(tx_job_t))
  ) u_job (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (job_valid),
      .in_ready_o (job_ready),
      .in_data_i  (job),
      .out_valid_o(rdr_txb_rd_valid_o),
      .out_ready_i(rdr_txb_rd_ready_i),
      .out_data_o (rdr_txb_rd_job_o)
  );

  // A failed check ends the response, and the packets of that entry already
  // cut are dropped. The abort is kept per header entry, because the entries
  // of one header entry never interleave.
  logic fail_now;

  assign fail_now = head_pop && send && key_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= '0;
    end else begin
      for (int unsigned h = 0; h < HdrEntries; h++) begin
        if (head_pop && head.hdr == HdrIdxW'(h) && head.entry_end) begin
          abort_q[h] <= 1'b0;
        end else if (fail_now && head.hdr == HdrIdxW'(h)) begin
          abort_q[h] <= 1'b1;
        end
      end
    end
  end

  // Retire note with the entry's outcome. It waits until the builder has
  // taken the entry's last job from its queue, because a job still queued
  // there can be overtaken by an ACK that the responder sends once the note
  // has given the resource back, or once the QP's header entry is released
  // with it. Jobs leave that queue in order, so a count of jobs handed over
  // and of jobs taken is enough.
  typedef struct packed {
    rdr_rsp_retire_t note;
    logic [HdrIdxW-1:0] hdr;
    logic [JobSeqW-1:0] after;
  } note_wait_t;

  note_wait_t note_push;
  note_wait_t note_head;
  logic note_valid;
  logic note_release;
  logic [JobSeqW-1:0] handed_q;
  logic [JobSeqW-1:0] taken_q;
  logic [JobSeqW-1:0] note_ahead;

  always_comb begin
    note_push = '0;
    note_push.note.qpn = head.job.qpn;
    note_push.note.psn = head.entry_psn;
    note_push.note.duplicate = head.duplicate;
    note_push.hdr = head.hdr;
    note_push.note.error = aborted || fail_now || head.job.aeth.syndrome[7:5] == AethNak;
    if (fail_now || aborted) begin
      note_push.note.nak_code = NakRemoteAccess;
    end else if (head.job.aeth.syndrome[7:5] == AethNak) begin
      note_push.note.nak_code = head.job.aeth.syndrome[4:0];
    end
    note_push.after = handed_q + JobSeqW'(job_valid && job_ready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_q <= '0;
      taken_q  <= '0;
    end else begin
      if (job_valid && job_ready) begin
        handed_q <= handed_q + 1'b1;
      end
      if (txb_rdr_rd_pop_i) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(note_wait_t)),
      .Depth(NoteDepth)
  ) u_notes (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(head_pop && head.entry_end),
      .push_ready_o(note_room),
      .push_data_i (note_push),
      .pop_valid_o (note_valid),
      .pop_ready_i (note_release),
      .pop_data_o  (note_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The builder never takes more jobs than were handed over, so the mark is
  // at most a few jobs ahead of the taken count and never far behind it
  assign note_ahead = note_head.after - taken_q;
  assign note_release = note_valid && (note_ahead == '0 || note_ahead[JobSeqW-1]);
  assign rdr_rsp_retire_valid_o = note_release;
  assign rdr_rsp_retire_o = note_head.note;
  assign release_hdr_o = note_head.hdr;

endmodule
