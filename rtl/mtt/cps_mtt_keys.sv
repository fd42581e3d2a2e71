// Key cache: 32 region entries, fully associative on the key index.
// Tags, states and the narrow fields are flops; base VA, length and page
// table address sit in a register file read one cycle after the tag match.
// A slot is empty, filling (its key entry read is in flight) or ready, and
// an invalidation can lock it, which makes lookups wait. Slots holding a
// key that is not valid in host memory are dropped by the lookup that sees
// them, so a later registration is always read afresh.
module cps_mtt_keys
  import cps_pkg::*;
  import cps_mtt_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup match
    input  logic        [ KeyIdxW-1:0] lookup_idx_i,
    output logic                       lookup_match_o,
    output logic                       lookup_busy_o,
    output logic        [KeySlotW-1:0] lookup_slot_o,
    output key_fields_t                lookup_fields_o,

    // Body read, data the cycle after
    input  logic                     rd_en_i,
    input  logic      [KeySlotW-1:0] rd_slot_i,
    output key_body_t                rd_body_o,

    // Slot use: a hit clears the fresh mark, a bad entry is dropped
    input logic                use_valid_i,
    input logic [KeySlotW-1:0] use_slot_i,
    input logic                drop_valid_i,
    input logic [KeySlotW-1:0] drop_slot_i,

    // Allocation for a fill; the lookup pipeline wins over the invalidation
    input  logic                pipe_alloc_i,
    input  logic [ KeyIdxW-1:0] pipe_alloc_idx_i,
    input  logic                inv_alloc_i,
    input  logic [ KeyIdxW-1:0] inv_alloc_idx_i,
    output logic                victim_valid_o,
    output logic [KeySlotW-1:0] victim_slot_o,

    // Fill install
    input logic                      install_valid_i,
    input logic       [KeySlotW-1:0] install_slot_i,
    /* verilator lint_off UNUSEDSIGNAL */  // Reserved fields of the host entry are not kept
    input key_entry_t                install_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Invalidation
    input  logic         [ KeyIdxW-1:0] inv_idx_i,
    output logic                        inv_match_o,
    output logic         [KeySlotW-1:0] inv_match_slot_o,
    input  logic         [KeySlotW-1:0] inv_slot_i,
    output slot_status_e                inv_status_o,
    output key_fields_t                 inv_fields_o,
    input  logic                        inv_lock_i,
    input  logic                        inv_release_i,
    input  logic                        inv_drop_i,

    output logic event_o
);

  slot_status_e [KeyCacheEntries-1:0]              status_q;
  logic         [KeyCacheEntries-1:0][KeyIdxW-1:0] idx_q;
  key_fields_t  [KeyCacheEntries-1:0]              fields_q;
  logic         [KeyCacheEntries-1:0]              locked_q;
  logic         [KeyCacheEntries-1:0]              fresh_q;
  logic         [       KeySlotW-1:0]              victim_ptr_q;
  logic                                            victim_valid_q;
  logic                                            victim_evict_q;
  logic         [       KeySlotW-1:0]              victim_slot_q;
  logic         [KeyCacheEntries-1:0]              allocatable;

  logic         [KeyCacheEntries-1:0]              lookup_hits;
  logic         [KeyCacheEntries-1:0]              inv_hits;
  logic         [KeyCacheEntries-1:0]              evictable;
  logic                                            empty_any;
  logic         [       KeySlotW-1:0]              empty_slot;
  logic                                            evict_any;
  logic         [       KeySlotW-1:0]              evict_slot;
  logic                                            alloc;
  logic         [        KeyIdxW-1:0]              alloc_idx;

  // Match
  always_comb begin
    for (int unsigned slot = 0; slot < KeyCacheEntries; slot++) begin
      lookup_hits[slot] = (status_q[slot] != SlotEmpty) && (idx_q[slot] == lookup_idx_i);
      inv_hits[slot]    = (status_q[slot] != SlotEmpty) && (idx_q[slot] == inv_idx_i);
    end
  end

  // A key index sits in at most one slot, so the hits are one-hot and the
  // slot, busy flag and fields are OR-reduced instead of priority-encoded
  always_comb begin
    lookup_slot_o    = '0;
    inv_match_slot_o = '0;
    lookup_busy_o    = 1'b0;
    lookup_fields_o  = '0;
    for (int unsigned slot = 0; slot < KeyCacheEntries; slot++) begin
      lookup_slot_o = lookup_slot_o | ({KeySlotW{lookup_hits[slot]}} & KeySlotW'(slot));
      lookup_busy_o = lookup_busy_o |
          (lookup_hits[slot] && ((status_q[slot] != SlotReady) || locked_q[slot]));
      lookup_fields_o = lookup_fields_o |
          ({$bits(key_fields_t) {lookup_hits[slot]}} & fields_q[slot]);
      inv_match_slot_o = inv_match_slot_o | ({KeySlotW{inv_hits[slot]}} & KeySlotW'(slot));
    end
  end

  assign lookup_match_o = (lookup_hits != '0);
  assign inv_match_o    = (inv_hits != '0);

  assign inv_status_o    = status_q[inv_slot_i];
  assign inv_fields_o    = fields_q[inv_slot_i];

  // Victim: an empty slot, else the next ready slot round robin that is
  // neither locked nor installed since its last use
  always_comb begin
    for (int unsigned slot = 0; slot < KeyCacheEntries; slot++) begin
      evictable[slot] = (status_q[slot] == SlotReady) && !locked_q[slot] && !fresh_q[slot];
    end
  end

  always_comb begin
    empty_any  = 1'b0;
    empty_slot = '0;
    for (int slot = KeyCacheEntries - 1; slot >= 0; slot--) begin
      if (status_q[slot] == SlotEmpty) begin
        empty_any  = 1'b1;
        empty_slot = KeySlotW'(slot);
      end
    end
  end

  always_comb begin
    evict_any  = 1'b0;
    evict_slot = '0;
    for (int step = KeyCacheEntries - 1; step >= 0; step--) begin
      if (evictable[KeySlotW'(victim_ptr_q+KeySlotW'(step))]) begin
        evict_any  = 1'b1;
        evict_slot = KeySlotW'(victim_ptr_q + KeySlotW'(step));
      end
    end
  end

  // The victim is chosen a cycle ahead to keep the search off the fill
  // path. The slot is checked again when used, since a lock, install or
  // allocation in between can take it out of the running, and no victim is
  // offered the cycle after an allocation because its choice was stale.
  always_comb begin
    for (int unsigned slot = 0; slot < KeyCacheEntries; slot++) begin
      allocatable[slot] = (status_q[slot] == SlotEmpty) || evictable[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_valid_q <= 1'b0;
      victim_evict_q <= 1'b0;
      victim_slot_q  <= '0;
    end else begin
      victim_valid_q <= (empty_any || evict_any) && !alloc;
      victim_evict_q <= !empty_any;
      victim_slot_q  <= empty_any ? empty_slot : evict_slot;
    end
  end

  // A slot that an invalidation locks in this cycle is not offered, so a
  // lookup miss cannot take it from under the invalidation
  assign victim_valid_o = victim_valid_q && allocatable[victim_slot_q] &&
      !(inv_lock_i && inv_match_slot_o == victim_slot_q);
  assign victim_slot_o = victim_slot_q;
  assign alloc = (pipe_alloc_i || inv_alloc_i) && victim_valid_o;
  assign alloc_idx = pipe_alloc_i ? pipe_alloc_idx_i : inv_alloc_idx_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_ptr_q <= '0;
    end else if (alloc && victim_evict_q) begin
      victim_ptr_q <= victim_slot_q + 1'b1;
    end
  end

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '{default: SlotEmpty};
      locked_q <= '0;
      fresh_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < KeyCacheEntries; slot++) begin
        if (alloc && victim_slot_o == KeySlotW'(slot)) begin
          status_q[slot] <= SlotFilling;
          locked_q[slot] <= inv_alloc_i && !pipe_alloc_i;
          fresh_q[slot]  <= 1'b0;
        end else begin
          if (install_valid_i && install_slot_i == KeySlotW'(slot)) begin
            status_q[slot] <= SlotReady;
            fresh_q[slot]  <= 1'b1;
          end else if (use_valid_i && use_slot_i == KeySlotW'(slot)) begin
            fresh_q[slot] <= 1'b0;
          end
          if (inv_lock_i && inv_match_slot_o == KeySlotW'(slot)) begin
            locked_q[slot] <= 1'b1;
          end else if ((inv_release_i || inv_drop_i) && inv_slot_i == KeySlotW'(slot)) begin
            locked_q[slot] <= 1'b0;
          end
          if (inv_drop_i && inv_slot_i == KeySlotW'(slot)) begin
            status_q[slot] <= SlotEmpty;
          end else if (drop_valid_i && drop_slot_i == KeySlotW'(slot) && !locked_q[slot] &&
                       !(inv_lock_i && inv_match_slot_o == KeySlotW'(slot))) begin
            status_q[slot] <= SlotEmpty;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < KeyCacheEntries; slot++) begin
      if (alloc && victim_slot_o == KeySlotW'(slot)) begin
        idx_q[slot] <= alloc_idx;
      end
      if (install_valid_i && install_slot_i == KeySlotW'(slot)) begin
        fields_q[slot].generation <= install_entry_i.generation;
        fields_q[slot].page_2m    <= install_entry_i.page_2m;
        fields_q[slot].rights     <= install_entry_i.rights;
        fields_q[slot].state      <= install_entry_i.state;
        fields_q[slot].pd         <= install_entry_i.pd;
        fields_q[slot].key_byte   <= install_entry_i.key_byte;
      end
    end
  end

  // Body RAM
  key_body_t install_body;

  assign install_body.pt_addr = install_entry_i.pt_addr;
  assign install_body.length  = install_entry_i.length;
  assign install_body.base_va = install_entry_i.base_va;

  // A register file rather than a one-port SRAM, because 32 rows would waste
  // most of the smallest SRAM macro
  cps_ram_1r1w #(
      .Depth(KeyCacheEntries),
      .Width($bits(key_body_t))
  ) u_body_ram (
      .clk      (clk),
      .wr_en_i  (install_valid_i),
      .wr_addr_i(install_slot_i),
      .wr_data_i(install_body),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_slot_i),
      .rd_data_o(rd_body_o)
  );

  // Lookups parked on a slot retry after any install or release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_o <= 1'b0;
    end else begin
      event_o <= install_valid_i || inv_release_i || inv_drop_i;
    end
  end

endmodule
