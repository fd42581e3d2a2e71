// Key invalidation.
// One invalidation at a time: we find or fill the key's cache slot and lock
// it, which also keeps a fill that was already in flight from serving any
// lookup. If the key byte, state and (when asked) PD match, the slot is
// marked invalid with the next generation, pending page-table fills of the
// key are poisoned, and bytes 3 to 6 of the host entry (state, rights, page
// size, generation) are rewritten. The answer goes back after that write's
// B response, and the slot is then emptied so the next lookup reads the
// host entry again.
module cps_mtt_inv
  import cps_pkg::*;
  import cps_mtt_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                         dbc_mtt_inv_req_valid_i,
    output logic                         dbc_mtt_inv_req_ready_o,
    input  mtt_inv_req_t                 dbc_mtt_inv_req_i,
    output logic                         mtt_dbc_inv_rsp_valid_o,
    output mtt_inv_rsp_t                 mtt_dbc_inv_rsp_o,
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
    output logic                        key_mark_o,
    output logic                        key_release_o,
    output logic                        key_drop_o,

    // Fill request for a key that is not cached
    output logic                key_fill_valid_o,
    input  logic                key_fill_ready_i,
    input  logic                key_fill_pipe_i,
    output logic [KeySlotW-1:0] key_fill_slot_o,

    // Translation cache
    output logic               poison_valid_o,
    output logic [KeyIdxW-1:0] poison_idx_o,
    output logic               flush_o,

    // Host entry write
    output logic                          mtt_dma_wr_req_valid_o,
    input  logic                          mtt_dma_wr_req_ready_i,
    output dma_wr_req_t                   mtt_dma_wr_req_o,
    output logic                          mtt_dma_wr_beat_valid_o,
    input  logic                          mtt_dma_wr_beat_ready_i,
    output dma_wr_beat_t                  mtt_dma_wr_beat_o,
    input  logic                          dma_mtt_wr_done_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // One write is outstanding at a time, so the cookie needs no check
    input  logic         [DmaCookieW-1:0] dma_mtt_wr_done_cookie_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    InvIdle  = 3'd0,
    InvFind  = 3'd1,
    InvWait  = 3'd2,
    InvCheck = 3'd3,
    InvWrite = 3'd4,
    InvDone  = 3'd5
  } inv_state_e;

  // Bytes 3 to 6 of the key entry
  localparam int unsigned PatchOffset = 3;
  localparam int unsigned PatchBytes = 4;

  inv_state_e                  state_q;
  logic                        alive_q;
  mtt_inv_req_t                req_q;
  logic         [KeySlotW-1:0] slot_q;
  logic                        req_sent_q;
  logic                        beat_sent_q;
  logic         [        31:0] patch_q;
  logic                        entry_ok;
  logic                        can_alloc;
  logic                        rsp_valid_q;
  logic                        rsp_ok_q;

  assign dbc_mtt_inv_req_ready_o = alive_q && (state_q == InvIdle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end
  assign key_idx_o = req_q.key[KeyW-1:KeyW-KeyIdxW];
  // The lock taken while finding goes to the matched slot directly
  assign key_slot_o = slot_q;

  // The pipeline has the allocator and the fill queue first
  assign can_alloc = !key_match_i && !key_pipe_alloc_i && !key_fill_pipe_i &&
      key_victim_valid_i && key_fill_ready_i;
  assign key_alloc_o = (state_q == InvFind) && can_alloc;
  assign key_fill_valid_o = key_alloc_o;
  assign key_fill_slot_o = key_victim_slot_i;
  assign key_lock_o = (state_q == InvFind) && key_match_i;

  assign entry_ok = (key_fields_i.state == KeyStateValid) &&
      (key_fields_i.key_byte == req_q.key[7:0]) &&
      (!req_q.check_pd || key_fields_i.pd == req_q.pd);

  assign key_mark_o = (state_q == InvCheck) && entry_ok;
  assign key_release_o = (state_q == InvCheck) && !entry_ok && (key_fields_i.state == KeyStateValid);
  assign key_drop_o = ((state_q == InvCheck) && !entry_ok && (key_fields_i.state != KeyStateValid)) ||
      ((state_q == InvDone) && dma_mtt_wr_done_i);
  assign poison_valid_o = key_mark_o;
  assign poison_idx_o = key_idx_o;
  assign flush_o = key_mark_o && (key_fields_i.generation == 8'hff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= InvIdle;
      req_sent_q  <= 1'b0;
      beat_sent_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_ok_q    <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      case (state_q)
        InvIdle: begin
          if (dbc_mtt_inv_req_valid_i && alive_q) begin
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
          if (entry_ok) begin
            state_q     <= InvWrite;
            req_sent_q  <= 1'b0;
            beat_sent_q <= 1'b0;
          end else begin
            state_q     <= InvIdle;
            rsp_valid_q <= 1'b1;
            rsp_ok_q    <= 1'b0;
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
        InvDone: begin
          if (dma_mtt_wr_done_i) begin
            state_q     <= InvIdle;
            rsp_valid_q <= 1'b1;
            rsp_ok_q    <= 1'b1;
          end
        end
        default: state_q <= InvIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (dbc_mtt_inv_req_valid_i && dbc_mtt_inv_req_ready_o) begin
      req_q <= dbc_mtt_inv_req_i;
    end
    if (state_q == InvFind) begin
      slot_q <= key_match_i ? key_match_slot_i : key_victim_slot_i;
    end
    if (key_mark_o) begin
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

  // Host write of the patched bytes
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

  assign mtt_dbc_inv_rsp_valid_o = rsp_valid_q;
  assign mtt_dbc_inv_rsp_o.ok = rsp_ok_q;

endmodule
