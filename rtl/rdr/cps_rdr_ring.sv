// Responder resource ring in host memory. Every new request is written to
// its slot of the QP's ring, pending, and an atomic's slot is written again,
// done with its original value, once the atomic's own write is acknowledged
// and the first slot write is too. A duplicate atomic that misses the replay
// cache reads the QP's whole ring and is answered from the slot with its
// PSN. This unit also owns the write port and shares it with atomic writes.
module cps_rdr_ring
  import cps_pkg::*;
  import cps_rdr_pkg::*;
#(
    parameter int unsigned RESP_RESOURCES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [HostAddrW-1:0] ring_base_i,

    // Slots of accepted requests
    input  logic                          accept_valid_i,
    output logic                          accept_ready_o,
    input  logic       [        QpnW-1:0] accept_qpn_i,
    input  logic       [RespSlotIdxW-1:0] accept_slot_i,
    input  logic                          accept_atomic_i,
    input  logic       [  ReplayIdxW-1:0] accept_replay_i,
    input  resp_slot_t                    accept_entry_i,

    // Atomic results, and which done slots are written
    input  logic                     done_valid_i,
    input  logic [   ReplayIdxW-1:0] done_idx_i,
    input  logic [      AtomicW-1:0] done_orig_i,
    input  logic [              4:0] done_code_i,
    output logic [ReplayEntries-1:0] written_o,

    // A pending slot's write is taken by the write port
    output logic posted_o,

    // Ring lookup of a duplicate atomic
    input  logic               lookup_valid_i,
    input  logic [   QpnW-1:0] lookup_qpn_i,
    input  logic [   PsnW-1:0] lookup_psn_i,
    output logic               result_valid_o,
    output logic               result_found_o,
    output logic               result_done_o,
    output logic [AtomicW-1:0] result_orig_o,
    output logic [        4:0] result_code_o,
    output logic [   MsnW-1:0] result_msn_o,
    input  logic               result_take_i,

    // Atomic data writes
    input  logic         atomic_wr_req_valid_i,
    output logic         atomic_wr_req_ready_o,
    input  dma_wr_req_t  atomic_wr_req_i,
    input  logic         atomic_wr_beat_valid_i,
    output logic         atomic_wr_beat_ready_o,
    input  dma_wr_beat_t atomic_wr_beat_i,

    // Deferred request ring writes, two beats each
    input  logic         spill_wr_req_valid_i,
    output logic         spill_wr_req_ready_o,
    input  dma_wr_req_t  spill_wr_req_i,
    input  logic         spill_wr_beat_valid_i,
    output logic         spill_wr_beat_ready_o,
    input  dma_wr_beat_t spill_wr_beat_i,

    // Ring reads
    output logic        rdr_dma_rd_req_valid_o,
    input  logic        rdr_dma_rd_req_ready_i,
    output dma_rd_req_t rdr_dma_rd_req_o,
    input  logic        dma_rd_rsp_valid_i,
    // Only ring beats are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_rsp_t dma_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write port
    output logic                          rdr_dma_wr_req_valid_o,
    input  logic                          rdr_dma_wr_req_ready_i,
    output dma_wr_req_t                   rdr_dma_wr_req_o,
    output logic                          rdr_dma_wr_beat_valid_o,
    input  logic                          rdr_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  rdr_dma_wr_beat_o,
    input  logic                          dma_rdr_wr_done_i,
    input  logic         [DmaCookieW-1:0] dma_rdr_wr_done_cookie_i
);

  localparam int unsigned SlotBytes = RespRingStride;
  localparam int unsigned RingBytes = RESP_RESOURCES * SlotBytes;
  localparam int unsigned SlotsPerBeat = BeatBytes / SlotBytes;
  localparam int unsigned SlotCountW = $clog2(RESP_RESOURCES + SlotsPerBeat);

  // Cookie of a ring write: bit 11 marks the ring, bit 10 a done slot, bit 9
  // an atomic's slot, and the low bits its replay entry
  function automatic logic [DmaCookieW-1:0] slot_cookie(logic done, logic atomic,
                                                        logic [ReplayIdxW-1:0] idx);
    logic [DmaCookieW-1:0] cookie;
    cookie = '0;
    cookie[DmaCookieW-1] = 1'b1;
    cookie[DmaCookieW-2] = done;
    cookie[DmaCookieW-3] = atomic;
    cookie[ReplayIdxW-1:0] = idx;
    return cookie;
  endfunction

  function automatic logic [HostAddrW-1:0] slot_addr(
      logic [HostAddrW-1:0] base, logic [QpnW-1:0] qpn, logic [RespSlotIdxW-1:0] slot);
    return resp_slot_addr(base, qpn, slot, RESP_RESOURCES);
  endfunction

  // Atomic slots
  logic [QpnW-1:0] atom_qpn_q[ReplayEntries];
  logic [RespSlotIdxW-1:0] atom_slot_q[ReplayEntries];
  logic [PsnW-1:0] atom_psn_q[ReplayEntries];
  logic [MsnW-1:0] atom_msn_q[ReplayEntries];
  logic [AtomicW-1:0] atom_orig_q[ReplayEntries];
  logic [4:0] atom_code_q[ReplayEntries];
  logic [ReplayEntries-1:0] accept_acked_q;
  logic [ReplayEntries-1:0] done_pend_q;
  logic [ReplayEntries-1:0] written_q;

  // Accepted slots wait here for the writer
  typedef struct packed {
    logic [HostAddrW-1:0] addr;
    logic [DmaCookieW-1:0] cookie;
    resp_slot_t entry;
  } slot_wr_t;

  logic accept_fire;
  slot_wr_t accept_wr;
  logic queue_valid;
  logic queue_pop;
  slot_wr_t queue_head;

  assign accept_fire = accept_valid_i && accept_ready_o;
  always_comb begin
    accept_wr.addr   = slot_addr(ring_base_i, accept_qpn_i, accept_slot_i);
    accept_wr.cookie = slot_cookie(1'b0, accept_atomic_i, accept_replay_i);
    accept_wr.entry  = accept_entry_i;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(slot_wr_t)),
      .Depth(4)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(accept_valid_i),
      .push_ready_o(accept_ready_o),
      .push_data_i (accept_wr),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Done slots go first, once their first write is acknowledged
  logic [ReplayEntries-1:0] done_ready;
  logic [ReplayIdxW-1:0] done_pick;
  slot_wr_t done_wr;

  assign done_ready = done_pend_q & accept_acked_q;
  always_comb begin
    done_pick = '0;
    for (int e = ReplayEntries - 1; e >= 0; e--) begin
      if (done_ready[e]) begin
        done_pick = ReplayIdxW'(e);
      end
    end
    done_wr.addr = slot_addr(ring_base_i, atom_qpn_q[done_pick], atom_slot_q[done_pick]);
    done_wr.cookie = slot_cookie(1'b1, 1'b1, done_pick);
    done_wr.entry = '0;
    done_wr.entry.nak_code = atom_code_q[done_pick];
    done_wr.entry.atomic = 1'b1;
    done_wr.entry.state = RespSlotDone;
    done_wr.entry.psn = atom_psn_q[done_pick];
    done_wr.entry.msn = atom_msn_q[done_pick];
    done_wr.entry.va_orig = atom_orig_q[done_pick];
  end

  // Slot writer
  logic rw_valid_q;
  slot_wr_t rw_q;
  logic rw_load;
  logic rw_done_load;
  logic rw_req_valid;
  logic rw_req_ready;
  logic rw_beat_valid;
  logic rw_beat_ready;
  logic rw_req_sent_q;
  logic rw_beat_sent_q;
  logic rw_finish;

  assign rw_load = !rw_valid_q && (done_ready != '0 || queue_valid);
  assign rw_done_load = rw_load && done_ready != '0;
  assign queue_pop = rw_load && done_ready == '0;
  assign rw_req_valid = rw_valid_q && !rw_req_sent_q;
  assign rw_beat_valid = rw_valid_q && !rw_beat_sent_q;
  assign rw_finish = rw_valid_q && (rw_req_sent_q || (rw_req_valid && rw_req_ready)) &&
      (rw_beat_sent_q || (rw_beat_valid && rw_beat_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_valid_q <= 1'b0;
      rw_req_sent_q <= 1'b0;
      rw_beat_sent_q <= 1'b0;
    end else if (rw_finish) begin
      rw_valid_q <= 1'b0;
      rw_req_sent_q <= 1'b0;
      rw_beat_sent_q <= 1'b0;
    end else if (rw_load) begin
      rw_valid_q <= 1'b1;
    end else begin
      rw_req_sent_q  <= rw_req_sent_q || (rw_req_valid && rw_req_ready);
      rw_beat_sent_q <= rw_beat_sent_q || (rw_beat_valid && rw_beat_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (rw_load) begin
      rw_q <= rw_done_load ? done_wr : queue_head;
    end
  end

  // Per-entry state of atomic slots
  logic ack_ring;
  logic [ReplayIdxW-1:0] ack_idx;
  assign ack_ring = dma_rdr_wr_done_i && dma_rdr_wr_done_cookie_i[DmaCookieW-1] &&
      dma_rdr_wr_done_cookie_i[DmaCookieW-3];
  assign ack_idx = dma_rdr_wr_done_cookie_i[ReplayIdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_acked_q <= '0;
      done_pend_q <= '0;
      written_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ReplayEntries; e++) begin
        if (accept_fire && accept_atomic_i && accept_replay_i == ReplayIdxW'(e)) begin
          accept_acked_q[e] <= 1'b0;
          done_pend_q[e] <= 1'b0;
          written_q[e] <= 1'b0;
        end else begin
          if (ack_ring && ack_idx == ReplayIdxW'(e)) begin
            if (dma_rdr_wr_done_cookie_i[DmaCookieW-2]) begin
              written_q[e] <= 1'b1;
            end else begin
              accept_acked_q[e] <= 1'b1;
            end
          end
          if (done_valid_i && done_idx_i == ReplayIdxW'(e)) begin
            done_pend_q[e] <= 1'b1;
          end else if (rw_done_load && done_pick == ReplayIdxW'(e)) begin
            done_pend_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ReplayEntries; e++) begin
      if (accept_fire && accept_atomic_i && accept_replay_i == ReplayIdxW'(e)) begin
        atom_qpn_q[e]  <= accept_qpn_i;
        atom_slot_q[e] <= accept_slot_i;
        atom_psn_q[e]  <= accept_entry_i.psn;
        atom_msn_q[e]  <= accept_entry_i.msn;
      end
      if (done_valid_i && done_idx_i == ReplayIdxW'(e)) begin
        atom_orig_q[e] <= done_orig_i;
        atom_code_q[e] <= done_code_i;
      end
    end
  end

  assign written_o = written_q;
  assign posted_o  = rw_finish && !rw_q.cookie[DmaCookieW-2];

  // Write port, held by one source until its request and last beat are taken
  typedef enum logic [1:0] {
    OwnNone   = 2'd0,
    OwnAtomic = 2'd1,
    OwnRing   = 2'd2,
    OwnSpill  = 2'd3
  } owner_e;

  owner_e owner_q;
  owner_e owner;
  logic   port_req_done_q;
  logic   port_beat_done_q;
  logic   port_req_fire;
  logic   port_beat_fire;
  logic   port_finish;

  always_comb begin
    owner = owner_q;
    if (owner_q == OwnNone) begin
      if (atomic_wr_req_valid_i || atomic_wr_beat_valid_i) begin
        owner = OwnAtomic;
      end else if (rw_valid_q) begin
        owner = OwnRing;
      end else if (spill_wr_req_valid_i || spill_wr_beat_valid_i) begin
        owner = OwnSpill;
      end
    end
  end

  always_comb begin
    rdr_dma_wr_req_valid_o = 1'b0;
    rdr_dma_wr_beat_valid_o = 1'b0;
    rdr_dma_wr_req_o = atomic_wr_req_i;
    rdr_dma_wr_beat_o = atomic_wr_beat_i;
    atomic_wr_req_ready_o = 1'b0;
    atomic_wr_beat_ready_o = 1'b0;
    spill_wr_req_ready_o = 1'b0;
    spill_wr_beat_ready_o = 1'b0;
    rw_req_ready = 1'b0;
    rw_beat_ready = 1'b0;
    if (owner == OwnAtomic) begin
      rdr_dma_wr_req_valid_o  = atomic_wr_req_valid_i;
      rdr_dma_wr_beat_valid_o = atomic_wr_beat_valid_i;
      atomic_wr_req_ready_o   = rdr_dma_wr_req_ready_i;
      atomic_wr_beat_ready_o  = rdr_dma_wr_beat_ready_i;
    end else if (owner == OwnRing) begin
      rdr_dma_wr_req_valid_o = rw_req_valid;
      rdr_dma_wr_beat_valid_o = rw_beat_valid;
      rdr_dma_wr_req_o = '0;
      rdr_dma_wr_req_o.addr = rw_q.addr;
      rdr_dma_wr_req_o.len = DmaRdLenW'(SlotBytes);
      rdr_dma_wr_req_o.cookie = rw_q.cookie;
      rdr_dma_wr_beat_o = '0;
      rdr_dma_wr_beat_o.data[$bits(resp_slot_t)-1:0] = rw_q.entry;
      rdr_dma_wr_beat_o.last = 1'b1;
      rw_req_ready = rdr_dma_wr_req_ready_i;
      rw_beat_ready = rdr_dma_wr_beat_ready_i;
    end else if (owner == OwnSpill) begin
      rdr_dma_wr_req_valid_o  = spill_wr_req_valid_i;
      rdr_dma_wr_beat_valid_o = spill_wr_beat_valid_i;
      rdr_dma_wr_req_o        = spill_wr_req_i;
      rdr_dma_wr_beat_o       = spill_wr_beat_i;
      spill_wr_req_ready_o    = rdr_dma_wr_req_ready_i;
      spill_wr_beat_ready_o   = rdr_dma_wr_beat_ready_i;
    end
  end

  assign port_req_fire = rdr_dma_wr_req_valid_o && rdr_dma_wr_req_ready_i;
  assign port_beat_fire = rdr_dma_wr_beat_valid_o && rdr_dma_wr_beat_ready_i &&
      rdr_dma_wr_beat_o.last;
  assign port_finish = owner != OwnNone && (port_req_done_q || port_req_fire) &&
      (port_beat_done_q || port_beat_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= OwnNone;
      port_req_done_q <= 1'b0;
      port_beat_done_q <= 1'b0;
    end else if (port_finish) begin
      owner_q <= OwnNone;
      port_req_done_q <= 1'b0;
      port_beat_done_q <= 1'b0;
    end else begin
      owner_q <= owner;
      port_req_done_q <= port_req_done_q || port_req_fire;
      port_beat_done_q <= port_beat_done_q || port_beat_fire;
    end
  end

  // Ring lookup
  typedef enum logic [1:0] {
    LookIdle   = 2'd0,
    LookRead   = 2'd1,
    LookWait   = 2'd2,
    LookResult = 2'd3
  } look_state_e;

  look_state_e look_state_q;
  logic look_found_q;
  logic look_done_q;
  logic [AtomicW-1:0] look_orig_q;
  logic [4:0] look_code_q;
  logic [MsnW-1:0] look_msn_q;
  logic [SlotCountW-1:0] look_slot_q;
  logic ring_beat;
  resp_slot_t beat_slot[SlotsPerBeat];

  assign rdr_dma_rd_req_valid_o = look_state_q == LookRead;
  always_comb begin
    rdr_dma_rd_req_o = '0;
    rdr_dma_rd_req_o.addr = slot_addr(ring_base_i, lookup_qpn_i, '0);
    rdr_dma_rd_req_o.len = DmaRdLenW'(RingBytes);
    rdr_dma_rd_req_o.cookie = slot_cookie(1'b0, 1'b0, '0);
  end

  assign ring_beat = look_state_q == LookWait && dma_rd_rsp_valid_i &&
      dma_rd_rsp_i.client == DmaClientRdr && dma_rd_rsp_i.cookie[DmaCookieW-1] &&
      !dma_rd_rsp_i.cookie[DmaCookieW-2];
  for (genvar k = 0; k < SlotsPerBeat; k++) begin : g_slot
    assign beat_slot[k] = dma_rd_rsp_i.data[k*SlotBytes*8+:$bits(resp_slot_t)];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_state_q <= LookIdle;
      look_found_q <= 1'b0;
      look_slot_q  <= '0;
    end else begin
      unique case (look_state_q)
        LookIdle: begin
          if (lookup_valid_i) begin
            look_state_q <= LookRead;
            look_found_q <= 1'b0;
            look_slot_q  <= '0;
          end
        end
        LookRead: begin
          if (rdr_dma_rd_req_ready_i) begin
            look_state_q <= LookWait;
          end
        end
        LookWait: begin
          if (ring_beat) begin
            look_slot_q <= look_slot_q + SlotCountW'(SlotsPerBeat);
            for (int unsigned k = 0; k < SlotsPerBeat; k++) begin
              if (int'(look_slot_q) + k < RESP_RESOURCES && beat_slot[k].atomic &&
                  beat_slot[k].state != RespSlotEmpty && beat_slot[k].psn == lookup_psn_i) begin
                look_found_q <= 1'b1;
              end
            end
            if (dma_rd_rsp_i.last) begin
              look_state_q <= LookResult;
            end
          end
        end
        default: begin
          if (result_take_i) begin
            look_state_q <= LookIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ring_beat) begin
      for (int unsigned k = 0; k < SlotsPerBeat; k++) begin
        if (int'(look_slot_q) + k < RESP_RESOURCES && beat_slot[k].atomic &&
            beat_slot[k].state != RespSlotEmpty && beat_slot[k].psn == lookup_psn_i) begin
          look_done_q <= beat_slot[k].state == RespSlotDone && !dma_rd_rsp_i.error;
          look_orig_q <= beat_slot[k].va_orig;
          look_code_q <= beat_slot[k].nak_code;
          look_msn_q  <= beat_slot[k].msn;
        end
      end
    end
  end

  assign result_valid_o = look_state_q == LookResult;
  assign result_found_o = look_found_q;
  assign result_done_o  = look_done_q;
  assign result_orig_o  = look_orig_q;
  assign result_code_o  = look_code_q;
  assign result_msn_o   = look_msn_q;

endmodule
