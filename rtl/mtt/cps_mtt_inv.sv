// Key invalidation, for deregistration commands, SENDs with Invalidate and
// local invalidate WQEs. One invalidation runs at a time. We find or fill the key's cache slot and
// lock it, check the entry, poison pending page-table fills of the key and
// rewrite bytes 3 to 6 of the host entry with the invalid state and the next
// generation. Once that write has its B, the slot is emptied so that the next
// lookup reads the host entry again. The answer waits until every
// translation handed out before the lock has reached the DMA and a DMA
// fence behind them has completed.
module cps_mtt_inv
  import cps_pkg::*;
  import cps_mtt_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests: deregistration from dbc, SEND with Invalidate from rsp, local
    // invalidate from sch
    input  logic                         dbc_mtt_inv_req_valid_i,
    output logic                         dbc_mtt_inv_req_ready_o,
    input  mtt_inv_req_t                 dbc_mtt_inv_req_i,
    output logic                         mtt_dbc_inv_rsp_valid_o,
    output mtt_inv_rsp_t                 mtt_dbc_inv_rsp_o,
    input  logic                         rsp_mtt_inv_req_valid_i,
    output logic                         rsp_mtt_inv_req_ready_o,
    input  mtt_inv_req_t                 rsp_mtt_inv_req_i,
    output logic                         mtt_rsp_inv_rsp_valid_o,
    output mtt_inv_rsp_t                 mtt_rsp_inv_rsp_o,
    input  logic                         sch_mtt_inv_req_valid_i,
    output logic                         sch_mtt_inv_req_ready_o,
    input  mtt_inv_req_t                 sch_mtt_inv_req_i,
    output logic                         mtt_sch_inv_rsp_valid_o,
    output mtt_inv_rsp_t                 mtt_sch_inv_rsp_o,
    input  logic         [HostAddrW-1:0] key_base_i,

    // Key cache
    output logic         [ KeyIdxW-1:0] key_idx_o,
    input  logic                        key_match_i,
    input  logic         [KeySlotW-1:0] key_match_slot_i,
    output logic         [KeySlotW-1:0] key_slot_o,
    input  slot_status_e                key_status_i,
    input  key_fields_t                 key_fields_i,
    output logic                        key_alloc_o,
    input  logic                        key_pipe_alloc_i,
    input  logic                        key_victim_valid_i,
    input  logic         [KeySlotW-1:0] key_victim_slot_i,
    output logic                        key_lock_o,
    output logic                        key_release_o,
    output logic                        key_drop_o,
    // Lookups of the key wait from acceptance until the lock
    output logic                        hold_o,

    // Fill request for a key that is not cached
    output logic                key_fill_valid_o,
    input  logic                key_fill_ready_i,
    input  logic                key_fill_pipe_i,
    output logic [KeySlotW-1:0] key_fill_slot_o,

    // Translation cache
    output logic               poison_valid_o,
    output logic [KeyIdxW-1:0] poison_idx_o,
    output logic               flush_o,

    // Translations handed out: the lookup ports, and those that the
    // responder, the atomic unit and requester completion keep for later
    output logic               accept_o,
    output logic [KeyIdxW-1:0] accept_idx_o,
    input  logic [  Ports-1:0] port_active_i,
    input  logic [  Ports-1:0] port_take_i,
    input  logic               rsp_mtt_active_i,
    input  logic               rsp_mtt_settle_i,
    input  logic               rsp_mtt_keep_i,
    input  logic               rsp_mtt_used_i,
    input  logic [        1:0] rsp_mtt_drop_i,
    input  logic               rdr_mtt_keep_i,
    input  logic               rdr_mtt_used_i,
    input  logic               rdr_mtt_drop_i,
    input  logic               rqc_mtt_keep_i,
    input  logic               rqc_mtt_used_i,

    // Host entry write
    output logic                          mtt_dma_wr_req_valid_o,
    input  logic                          mtt_dma_wr_req_ready_i,
    output dma_wr_req_t                   mtt_dma_wr_req_o,
    output logic                          mtt_dma_wr_beat_valid_o,
    input  logic                          mtt_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  mtt_dma_wr_beat_o,
    input  logic                          dma_mtt_wr_done_i,
    input  logic                          dma_mtt_wr_done_error_i,
    /* verilator lint_off UNUSEDSIGNAL */  // one write at a time, no cookie check
    input  logic         [DmaCookieW-1:0] dma_mtt_wr_done_cookie_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // DMA fence behind the translations handed out before the lock
    output logic mtt_dma_fence_valid_o,
    input  logic mtt_dma_fence_ready_i,
    input  logic dma_mtt_fence_done_i
);

  typedef enum logic [3:0] {
    InvIdle      = 4'd0,
    InvFind      = 4'd1,
    InvWait      = 4'd2,
    InvCheck     = 4'd3,
    InvWrite     = 4'd4,
    InvDone      = 4'd5,
    InvDrain     = 4'd6,
    InvFence     = 4'd7,
    InvFenceWait = 4'd8,
    InvAnswer    = 4'd9
  } inv_state_e;

  // Bytes 3 to 6 of the key entry
  localparam int unsigned PatchOffset = 3;
  localparam int unsigned PatchBytes = 4;

  // Holders of translations that reach the DMA after their answer. The
  // responder holds at most one in its lock stage, four in its job queue and
  // one in placement, the atomic unit one per lock entry and one in hand, and
  // requester completion one in its decision stage and one in placement.
  // Index 0 is the responder, 1 the atomic unit and 2 requester completion.
  localparam int unsigned Holders = 3;
  localparam int unsigned HeldW = 4;

  inv_state_e                             state_q;
  logic                                   alive_q;
  mtt_inv_req_t                           req_q;
  inv_src_e                               from_q;
  inv_src_e                               turn_q;
  logic         [KeySlotW-1:0]            slot_q;
  logic                                   req_sent_q;
  logic                                   beat_sent_q;
  logic         [        31:0]            patch_q;
  logic                                   ok_q;
  logic                                   accept;
  logic                                   rights_ok;
  logic                                   entry_ok;
  logic                                   can_alloc;
  logic                                   written;

  logic         [   Ports-1:0]            track_q;
  logic                                   rsp_table_q;
  logic         [ Holders-1:0]            keep;
  logic         [ Holders-1:0]            keep_tracked;
  logic         [ Holders-1:0]            used;
  logic         [ Holders-1:0]            drop_oldest;
  logic         [ Holders-1:0][      1:0] drop_newest;
  logic         [ Holders-1:0][HeldW-1:0] held_q;
  logic         [ Holders-1:0][HeldW-1:0] owed_q;
  logic         [ Holders-1:0][HeldW-1:0] held_next;
  logic         [ Holders-1:0][HeldW-1:0] owed_next;
  logic                                   drained;

  // ---------------------------------------------------------------------------
  // Requests. The turn passes among the three on every idle cycle, so no
  // ready depends on another requester's valid.
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  mtt_inv_req_t turn_req;

  assign dbc_mtt_inv_req_ready_o = alive_q && (state_q == InvIdle) && (turn_q == InvFromDbc);
  assign rsp_mtt_inv_req_ready_o = alive_q && (state_q == InvIdle) && (turn_q == InvFromRsp);
  assign sch_mtt_inv_req_ready_o = alive_q && (state_q == InvIdle) && (turn_q == InvFromSch);
  assign accept = (dbc_mtt_inv_req_valid_i && dbc_mtt_inv_req_ready_o) ||
      (rsp_mtt_inv_req_valid_i && rsp_mtt_inv_req_ready_o) ||
      (sch_mtt_inv_req_valid_i && sch_mtt_inv_req_ready_o);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= InvFromDbc;
    end else if (alive_q && state_q == InvIdle) begin
      unique case (turn_q)
        InvFromDbc: turn_q <= InvFromRsp;
        InvFromRsp: turn_q <= InvFromSch;
        default:    turn_q <= InvFromDbc;
      endcase
    end
  end

  always_comb begin
    unique case (turn_q)
      InvFromRsp: turn_req = rsp_mtt_inv_req_i;
      InvFromSch: turn_req = sch_mtt_inv_req_i;
      default:    turn_req = dbc_mtt_inv_req_i;
    endcase
  end

  assign accept_idx_o = turn_req.key[KeyW-1:KeyW-KeyIdxW];
  assign accept_o = accept;

  always_ff @(posedge clk) begin
    if (accept) begin
      req_q  <= turn_req;
      from_q <= turn_q;
    end
  end

  assign key_idx_o = req_q.key[KeyW-1:KeyW-KeyIdxW];
  assign hold_o = (state_q == InvFind);
  // The lock taken while finding goes to the matched slot directly
  assign key_slot_o = slot_q;

  // ---------------------------------------------------------------------------
  // Slot and checks
  // ---------------------------------------------------------------------------
  // The pipeline has the allocator and the fill queue first
  assign can_alloc = !key_match_i && !key_pipe_alloc_i && !key_fill_pipe_i &&
      key_victim_valid_i && key_fill_ready_i;
  assign key_alloc_o = (state_q == InvFind) && can_alloc;
  assign key_fill_valid_o = key_alloc_o;
  assign key_fill_slot_o = key_victim_slot_i;
  assign key_lock_o = (state_q == InvFind) && key_match_i;

  // A remote invalidation needs a region that grants remote access
  assign rights_ok = (from_q != InvFromRsp) || key_fields_i.rights.remote_write ||
      key_fields_i.rights.remote_read || key_fields_i.rights.remote_atomic;
  assign entry_ok = (key_fields_i.state == KeyStateValid) &&
      (key_fields_i.key_byte == req_q.key[7:0]) &&
      (!req_q.check_pd || key_fields_i.pd == req_q.pd) && rights_ok;

  assign key_release_o = (state_q == InvCheck) && !entry_ok &&
      (key_fields_i.state == KeyStateValid);
  assign key_drop_o = ((state_q == InvCheck) && !entry_ok &&
                       (key_fields_i.state != KeyStateValid)) ||
      ((state_q == InvDone) && dma_mtt_wr_done_i);
  assign poison_valid_o = (state_q == InvCheck) && entry_ok;
  assign poison_idx_o = key_idx_o;

  // A generation that wraps clears the translation cache only once the host
  // entry has it, so that a failed write leaves the cache as it was
  assign written = (state_q == InvDone) && dma_mtt_wr_done_i && !dma_mtt_wr_done_error_i;
  assign flush_o = written && (key_fields_i.generation == 8'hff);

  // ---------------------------------------------------------------------------
  // Translations handed out before the lock
  // ---------------------------------------------------------------------------
  // At acceptance we note every port with a lookup of the key in the unit,
  // and owe every translation that a holder keeps. A noted lookup is settled
  // when its answer is taken. An answer that goes to the DMA in that cycle
  // (the scheduler's, and the read responder's READ payload) needs nothing
  // more, and one that a holder keeps joins those owed. Each holder uses its
  // translations in order, so those owed are its oldest and never more than
  // it holds. The responder drops only its newest, and the atomic unit drops
  // a translation whose read failed, which is its oldest. The responder keeps
  // a translation only when its lock stage takes it, in packet order, and its
  // key check table stands in for a port until the checks of the key that it
  // held at acceptance have left it.
  assign keep = {rqc_mtt_keep_i, rdr_mtt_keep_i, rsp_mtt_keep_i};
  assign keep_tracked = keep &
      {track_q[PortRqc], track_q[PortRdr], track_q[PortRsp] || rsp_table_q};
  assign used = {rqc_mtt_used_i, rdr_mtt_used_i, rsp_mtt_used_i};
  assign drop_oldest = {1'b0, rdr_mtt_drop_i, 1'b0};
  assign drop_newest = {2'b0, 2'b0, rsp_mtt_drop_i};

  always_comb begin
    for (int unsigned holder = 0; holder < Holders; holder++) begin
      held_next[holder] = held_q[holder] + HeldW'(keep[holder]) - HeldW'(used[holder]) -
          HeldW'(drop_oldest[holder]) - HeldW'(drop_newest[holder]);
      owed_next[holder] = owed_q[holder] + HeldW'(keep_tracked[holder]) -
          HeldW'((used[holder] || drop_oldest[holder]) && owed_q[holder] != '0);
      if (accept || owed_next[holder] > held_next[holder]) begin
        owed_next[holder] = held_next[holder];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q     <= '0;
      rsp_table_q <= 1'b0;
      held_q      <= '0;
      owed_q      <= '0;
    end else begin
      held_q <= held_next;
      owed_q <= owed_next;
      if (accept) begin
        track_q     <= port_active_i & ~port_take_i;
        rsp_table_q <= rsp_mtt_active_i && !rsp_mtt_settle_i;
      end else begin
        track_q     <= track_q & ~port_take_i;
        rsp_table_q <= rsp_table_q && !rsp_mtt_settle_i;
      end
    end
  end

  assign drained = (track_q == '0) && !rsp_table_q && (owed_q == '0);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= InvIdle;
      req_sent_q  <= 1'b0;
      beat_sent_q <= 1'b0;
      ok_q        <= 1'b0;
    end else begin
      unique case (state_q)
        InvIdle: begin
          if (accept) begin
            state_q <= InvFind;
          end
        end
        InvFind: begin
          if (key_match_i || can_alloc) begin
            state_q <= InvWait;
          end
        end
        InvWait: begin
          if (key_status_i == SlotReady) begin
            state_q <= InvCheck;
          end
        end
        InvCheck: begin
          ok_q <= entry_ok;
          if (entry_ok) begin
            state_q     <= InvWrite;
            req_sent_q  <= 1'b0;
            beat_sent_q <= 1'b0;
          end else begin
            state_q <= InvAnswer;
          end
        end
        InvWrite: begin
          if (mtt_dma_wr_req_valid_o && mtt_dma_wr_req_ready_i) begin
            req_sent_q <= 1'b1;
          end
          if (mtt_dma_wr_beat_valid_o && mtt_dma_wr_beat_ready_i) begin
            beat_sent_q <= 1'b1;
            state_q     <= InvDone;
          end
        end
        // A host entry write that failed fails the invalidation
        InvDone: begin
          if (dma_mtt_wr_done_i) begin
            ok_q    <= ok_q && !dma_mtt_wr_done_error_i;
            state_q <= InvDrain;
          end
        end
        InvDrain: begin
          if (drained) begin
            state_q <= InvFence;
          end
        end
        InvFence: begin
          if (mtt_dma_fence_ready_i) begin
            state_q <= InvFenceWait;
          end
        end
        InvFenceWait: begin
          if (dma_mtt_fence_done_i) begin
            state_q <= InvAnswer;
          end
        end
        InvAnswer: begin
          state_q <= InvIdle;
        end
        default: state_q <= InvIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == InvFind) begin
      slot_q <= key_match_i ? key_match_slot_i : key_victim_slot_i;
    end
    if (state_q == InvCheck && entry_ok) begin
      patch_q <= {
        key_fields_i.generation + 1'b1,
        7'b0,
        key_fields_i.page_2m,
        4'b0,
        key_fields_i.rights,
        6'b0,
        KeyStateInvalid
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Host write of the patched bytes, then the fence
  // ---------------------------------------------------------------------------
  assign mtt_dma_wr_req_valid_o = (state_q == InvWrite) && !req_sent_q;
  assign mtt_dma_wr_req_o.addr = key_base_i +
      HostAddrW'({req_q.key[KeyW-1:KeyW-KeyIdxW], BeatOffW'(PatchOffset)});
  assign mtt_dma_wr_req_o.len = DmaRdLenW'(PatchBytes);
  assign mtt_dma_wr_req_o.src_off = BeatOffW'(PatchOffset);
  assign mtt_dma_wr_req_o.fence = 1'b0;
  assign mtt_dma_wr_req_o.cookie = '0;

  // The beat follows its request
  assign mtt_dma_wr_beat_valid_o = (state_q == InvWrite) && req_sent_q && !beat_sent_q;
  assign mtt_dma_wr_beat_o.data = DataW'({patch_q, 24'b0});
  assign mtt_dma_wr_beat_o.last = 1'b1;

  assign mtt_dma_fence_valid_o = (state_q == InvFence);

  // Answers
  assign mtt_dbc_inv_rsp_valid_o = (state_q == InvAnswer) && (from_q == InvFromDbc);
  assign mtt_rsp_inv_rsp_valid_o = (state_q == InvAnswer) && (from_q == InvFromRsp);
  assign mtt_sch_inv_rsp_valid_o = (state_q == InvAnswer) && (from_q == InvFromSch);
  assign mtt_dbc_inv_rsp_o.ok = ok_q;
  assign mtt_rsp_inv_rsp_o.ok = ok_q;
  assign mtt_sch_inv_rsp_o.ok = ok_q;

endmodule
