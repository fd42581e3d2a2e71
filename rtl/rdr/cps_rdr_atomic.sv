// Atomic execution. Atomics are translated one at a time in arrival order,
// then each takes an entry of the 8-entry physical address lock, reads its
// 8 bytes, computes compare-and-swap or fetch-and-add and writes the result.
// An atomic whose address is locked waits at the head, so atomics on one
// address run strictly in order while up to eight others overlap. The lock
// entry is freed and the replay cache told once the write is acknowledged.
module cps_rdr_atomic
  import cps_pkg::*;
  import cps_rdr_pkg::*;
#(
    localparam int unsigned WordOffW = 3
) (
    input logic clk,
    input logic rst_n,

    // Accepted atomics
    input  logic       op_valid_i,
    output logic       op_ready_o,
    input  atomic_op_t op_i,

    // Translation
    output logic     mtt_req_valid_o,
    input  logic     mtt_req_ready_i,
    output mtt_req_t mtt_req_o,
    input  logic     mtt_rsp_valid_i,
    output logic     mtt_rsp_ready_o,
    // An aligned 8-byte access never crosses a page, so only segment 0 is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtt_rsp_t mtt_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Host read of the old value
    output logic        rdr_dma_rd_req_valid_o,
    input  logic        rdr_dma_rd_req_ready_i,
    output dma_rd_req_t rdr_dma_rd_req_o,
    input  logic        dma_rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // Ticket fields are idle for a one-beat read
    input  dma_rd_rsp_t dma_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Host write of the new value
    output logic                          rdr_dma_wr_req_valid_o,
    input  logic                          rdr_dma_wr_req_ready_i,
    output dma_wr_req_t                   rdr_dma_wr_req_o,
    output logic                          rdr_dma_wr_beat_valid_o,
    input  logic                          rdr_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  rdr_dma_wr_beat_o,
    input  logic                          dma_rdr_wr_done_i,
    input  logic                          dma_rdr_wr_done_error_i,
    // Cookies carry a lock index
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [DmaCookieW-1:0] dma_rdr_wr_done_cookie_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Result to the replay cache
    output logic                  done_valid_o,
    output logic [ReplayIdxW-1:0] done_idx_o,
    output logic [   AtomicW-1:0] done_orig_o,
    output logic [           4:0] done_code_o,

    // Lock table, for READs that cover a held word
    output logic [AtomicLockEntries-1:0] lock_valid_o,
    output logic [ HostAddrW-1:WordOffW] lock_addr_o [AtomicLockEntries],

    // A translation given up because its read failed
    output logic xl_drop_o
);


  // Arrival queue
  logic op_valid;
  logic op_pop;
  atomic_op_t op;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(atomic_op_t)),
      .Depth(4)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(op_valid_i),
      .push_ready_o(op_ready_o),
      .push_data_i (op_i),
      .pop_valid_o (op_valid),
      .pop_ready_i (op_pop),
      .pop_data_o  (op),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Translation of the head atomic
  logic xl_issued_q;
  logic xl_have_q;
  logic [HostAddrW-1:0] xl_addr_q;
  logic xl_error;
  logic xl_error_done;

  assign mtt_req_valid_o = op_valid && !xl_issued_q;
  always_comb begin
    mtt_req_o = '0;
    mtt_req_o.key = op.rkey;
    mtt_req_o.va = op.va;
    mtt_req_o.len = PktLenW'(AtomicW / 8);
    mtt_req_o.pd = op.pd;
    mtt_req_o.need.remote_atomic = 1'b1;
    mtt_req_o.remote = 1'b1;
  end

  // A failed translation finishes at once on the replay port, so its
  // response is only taken in a cycle the write completions leave free
  logic wr_skip_pop;
  assign mtt_rsp_ready_o = xl_issued_q && !xl_have_q && !dma_rdr_wr_done_i && !wr_skip_pop;
  assign xl_error = mtt_rsp_valid_i && mtt_rsp_ready_o && mtt_rsp_i.status != KeyOk;

  // Lock table
  logic [AtomicLockEntries-1:0] lock_valid_q;
  logic [AtomicLockEntries-1:0] lock_hit;
  logic [HostAddrW-1:WordOffW] lock_addr_q[AtomicLockEntries];
  logic [ReplayIdxW-1:0] lock_replay_q[AtomicLockEntries];
  logic [AtomicLockEntries-1:0] lock_cas_q;
  logic [AtomicW-1:0] lock_swap_q[AtomicLockEntries];
  logic [AtomicW-1:0] lock_compare_q[AtomicLockEntries];
  logic [AtomicW-1:0] lock_orig_q[AtomicLockEntries];
  logic [LockIdxW-1:0] lock_free_idx;
  logic lock_free_any;
  logic lock_take;
  logic lock_release;
  logic [LockIdxW-1:0] lock_release_idx;

  always_comb begin
    lock_free_idx = '0;
    lock_free_any = 1'b0;
    for (int e = AtomicLockEntries - 1; e >= 0; e--) begin
      lock_hit[e] = lock_valid_q[e] && lock_addr_q[e] == xl_addr_q[HostAddrW-1:WordOffW];
      if (!lock_valid_q[e]) begin
        lock_free_idx = LockIdxW'(e);
        lock_free_any = 1'b1;
      end
    end
  end

  // The free entry is picked once and held, so a release during the offer
  // cannot change the read's cookie
  logic offer_q;
  logic [LockIdxW-1:0] offer_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      offer_idx_q <= '0;
    end else if (lock_take) begin
      offer_q <= 1'b0;
    end else if (xl_have_q && !offer_q && lock_hit == '0 && lock_free_any) begin
      offer_q <= 1'b1;
      offer_idx_q <= lock_free_idx;
    end
  end

  assign rdr_dma_rd_req_valid_o = offer_q;
  always_comb begin
    rdr_dma_rd_req_o = '0;
    rdr_dma_rd_req_o.addr = xl_addr_q;
    rdr_dma_rd_req_o.len = DmaRdLenW'(AtomicW / 8);
    rdr_dma_rd_req_o.cookie = DmaCookieW'(offer_idx_q);
  end
  assign lock_take = rdr_dma_rd_req_valid_o && rdr_dma_rd_req_ready_i;

  assign xl_error_done = xl_error;
  assign op_pop = lock_take || xl_error_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xl_issued_q <= 1'b0;
      xl_have_q   <= 1'b0;
    end else begin
      if (op_pop) begin
        xl_issued_q <= 1'b0;
        xl_have_q   <= 1'b0;
      end else begin
        if (mtt_req_valid_o && mtt_req_ready_i) begin
          xl_issued_q <= 1'b1;
        end
        if (mtt_rsp_valid_i && mtt_rsp_ready_o && !xl_error) begin
          xl_have_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mtt_rsp_valid_i && mtt_rsp_ready_o) begin
      xl_addr_q <= mtt_rsp_i.seg0_addr;
    end
  end

  // Old value returns
  logic rd_valid_q;
  logic rd_error_q;
  logic [LockIdxW-1:0] rd_idx_q;
  logic [AtomicW-1:0] rd_orig_q;
  logic [LockIdxW-1:0] rsp_idx;
  logic [DataW/AtomicW-1:0][AtomicW-1:0] rsp_words;

  assign rsp_idx   = dma_rd_rsp_i.cookie[LockIdxW-1:0];
  assign rsp_words = dma_rd_rsp_i.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= dma_rd_rsp_valid_i && dma_rd_rsp_i.client == DmaClientRdr &&
          !dma_rd_rsp_i.cookie[DmaCookieW-1] && !dma_rd_rsp_i.cookie[DmaCookieW-2] &&
          dma_rd_rsp_i.last;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_rd_rsp_valid_i) begin
      rd_idx_q   <= rsp_idx;
      rd_error_q <= dma_rd_rsp_i.error;
      rd_orig_q  <= rsp_words[lock_addr_q[rsp_idx][5:WordOffW]];
    end
  end

  // New value
  atomic_wr_t wr_push;
  logic wr_push_skip;
  logic wr_valid;
  logic wr_pop;
  atomic_wr_t wr_head;
  logic wr_head_skip;
  logic wr_req_sent_q;
  logic wr_beat_sent_q;

  always_comb begin
    wr_push.lock_idx = rd_idx_q;
    wr_push.addr = {lock_addr_q[rd_idx_q], WordOffW'(0)};
    if (lock_cas_q[rd_idx_q]) begin
      wr_push.value = rd_orig_q == lock_compare_q[rd_idx_q] ? lock_swap_q[rd_idx_q] : rd_orig_q;
    end else begin
      wr_push.value = rd_orig_q + lock_swap_q[rd_idx_q];
    end
  end
  assign wr_push_skip = rd_error_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // One entry per lock entry, so the push never waits
  cps_fifo #(
      .Width($bits(atomic_wr_t) + 1),
      .Depth(AtomicLockEntries)
  ) u_wr_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(rd_valid_q),
      .push_ready_o(),
      .push_data_i ({wr_push_skip, wr_push}),
      .pop_valid_o (wr_valid),
      .pop_ready_i (wr_pop),
      .pop_data_o  ({wr_head_skip, wr_head}),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rdr_dma_wr_req_valid_o  = wr_valid && !wr_head_skip && !wr_req_sent_q;
  assign rdr_dma_wr_beat_valid_o = wr_valid && !wr_head_skip && !wr_beat_sent_q;
  always_comb begin
    rdr_dma_wr_req_o = '0;
    rdr_dma_wr_req_o.addr = wr_head.addr;
    rdr_dma_wr_req_o.len = DmaRdLenW'(AtomicW / 8);
    rdr_dma_wr_req_o.cookie = DmaCookieW'(wr_head.lock_idx);
    rdr_dma_wr_beat_o = '0;
    rdr_dma_wr_beat_o.data[AtomicW-1:0] = wr_head.value;
    rdr_dma_wr_beat_o.last = 1'b1;
  end

  logic wr_req_fire;
  logic wr_beat_fire;
  assign wr_req_fire = rdr_dma_wr_req_valid_o && rdr_dma_wr_req_ready_i;
  assign wr_beat_fire = rdr_dma_wr_beat_valid_o && rdr_dma_wr_beat_ready_i;
  assign wr_skip_pop = wr_valid && wr_head_skip && !dma_rdr_wr_done_i;
  assign wr_pop = wr_skip_pop ||
      (wr_valid && !wr_head_skip && (wr_req_sent_q || wr_req_fire) && (wr_beat_sent_q || wr_beat_fire));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_sent_q  <= 1'b0;
      wr_beat_sent_q <= 1'b0;
    end else if (wr_pop) begin
      wr_req_sent_q  <= 1'b0;
      wr_beat_sent_q <= 1'b0;
    end else begin
      wr_req_sent_q  <= wr_req_sent_q || wr_req_fire;
      wr_beat_sent_q <= wr_beat_sent_q || wr_beat_fire;
    end
  end

  // Completion: a write response, a failed read, or a failed translation
  always_comb begin
    lock_release = 1'b0;
    lock_release_idx = '0;
    done_valid_o = 1'b0;
    done_idx_o = op.replay_idx;
    done_orig_o = '0;
    done_code_o = NakRemoteAccess;
    if (dma_rdr_wr_done_i) begin
      lock_release = 1'b1;
      lock_release_idx = dma_rdr_wr_done_cookie_i[LockIdxW-1:0];
      done_valid_o = 1'b1;
      done_idx_o = lock_replay_q[lock_release_idx];
      done_orig_o = lock_orig_q[lock_release_idx];
      done_code_o = dma_rdr_wr_done_error_i ? NakRemoteOperational : '0;
    end else if (wr_skip_pop) begin
      lock_release = 1'b1;
      lock_release_idx = wr_head.lock_idx;
      done_valid_o = 1'b1;
      done_idx_o = lock_replay_q[lock_release_idx];
      done_code_o = NakRemoteOperational;
    end else if (xl_error_done) begin
      done_valid_o = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < AtomicLockEntries; e++) begin
        if (lock_take && offer_idx_q == LockIdxW'(e)) begin
          lock_valid_q[e] <= 1'b1;
        end else if (lock_release && lock_release_idx == LockIdxW'(e)) begin
          lock_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < AtomicLockEntries; e++) begin
      if (lock_take && offer_idx_q == LockIdxW'(e)) begin
        lock_addr_q[e]    <= xl_addr_q[HostAddrW-1:WordOffW];
        lock_replay_q[e]  <= op.replay_idx;
        lock_cas_q[e]     <= op.compare_swap;
        lock_swap_q[e]    <= op.swap_add;
        lock_compare_q[e] <= op.compare;
      end
      if (rd_valid_q && rd_idx_q == LockIdxW'(e)) begin
        lock_orig_q[e] <= rd_orig_q;
      end
    end
  end

  assign lock_valid_o = lock_valid_q;
  assign lock_addr_o  = lock_addr_q;
  assign xl_drop_o    = wr_skip_pop;

endmodule
