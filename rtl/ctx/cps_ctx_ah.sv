// Read-only address-handle cache of the context cache.
// Thirty-two entries, fully associative, with tags in flops and the handles in
// a small 1R1W RAM. A miss takes the next entry that no port is using, reads
// ah_base + ahn*32 through the shared DMA read port and writes the returning
// half beat into the RAM. An invalidation that meets an entry still filling
// marks it stale, so the fill lands but the entry stays invalid.
module cps_ctx_ah
  import cps_pkg::*;
#(
    localparam int unsigned AhPorts = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [HostAddrW-1:0] ah_base_i,

    input  logic    [AhPorts-1:0] req_valid_i,
    output logic    [AhPorts-1:0] req_ready_o,
    input  ah_req_t [AhPorts-1:0] req_i,
    output logic    [AhPorts-1:0] rsp_valid_o,
    output ah_rsp_t [AhPorts-1:0] rsp_o,

    // Invalidation by handle number
    input logic            inv_valid_i,
    input logic [AhnW-1:0] inv_ahn_i,

    // Fill reads
    output logic                 rd_valid_o,
    output logic [HostAddrW-1:0] rd_addr_o,
    output logic [          4:0] rd_entry_o,
    input  logic                 rd_take_i,
    input  logic                 beat_valid_i,
    input  logic [          4:0] beat_entry_i,
    input  logic                 beat_error_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the handle's half of the beat, less its reserved bits
    input  logic [    DataW-1:0] beat_data_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Entries = AhCacheEntries;
  localparam int unsigned EntryW = $clog2(Entries);
  // The handle without its top reserved bits
  localparam int unsigned AhKeptW = $bits(ah_t) - 57;

  typedef enum logic [2:0] {
    AsStart    = 3'd0,
    AsIdle     = 3'd1,
    AsLookup   = 3'd2,
    AsFetch    = 3'd3,
    AsWait     = 3'd4,
    AsRead     = 3'd5,
    AsReadWait = 3'd6,
    AsResp     = 3'd7
  } ah_state_e;

  // Entry state
  logic      [Entries-1:0]                valid_q;
  logic      [Entries-1:0]                filling_q;
  logic      [Entries-1:0]                stale_q;
  logic      [Entries-1:0]                half_q;
  logic      [Entries-1:0][     AhnW-1:0] tag_q;
  logic      [ EntryW-1:0]                victim_ptr_q;

  // Port state
  ah_state_e [AhPorts-1:0]                state_q;
  logic      [AhPorts-1:0][     AhnW-1:0] ahn_q;
  logic      [AhPorts-1:0][HostAddrW-1:0] addr_q;
  logic      [AhPorts-1:0][   EntryW-1:0] entry_q;

  logic                                   lookup_turn_q;
  logic      [AhPorts-1:0]                lookup_pick;
  logic                                   lookup_valid;
  logic      [   AhnW-1:0]                lookup_ahn;
  logic      [Entries-1:0]                lookup_match;
  logic                                   lookup_hit;
  logic      [ EntryW-1:0]                lookup_entry;
  logic      [Entries-1:0]                entry_used;
  logic                                   victim_found;
  logic      [ EntryW-1:0]                victim_entry;
  logic      [Entries-1:0]                victim_onehot;
  logic                                   alloc;

  logic                                   read_turn_q;
  logic      [AhPorts-1:0]                read_pick;
  logic                                   read_valid;
  logic      [ EntryW-1:0]                read_entry;
  logic      [AhPorts-1:0]                fetch_pick;
  // A handle whose read failed is kept with its failed flag, and every
  // lookup of it answers bad until it is evicted or invalidated
  logic      [  AhKeptW:0]                ram_rdata;
  logic      [  AhKeptW:0]                rdata_q;
  logic      [AhKeptW-1:0]                beat_kept;
  logic      [Entries-1:0]                inv_match;

  // ---------------------------------------------------------------------------
  // Lookup, one port a cycle, alternating
  // ---------------------------------------------------------------------------
  always_comb begin
    lookup_pick = '0;
    if (state_q[lookup_turn_q] == AsLookup) begin
      lookup_pick[lookup_turn_q] = 1'b1;
    end else if (state_q[!lookup_turn_q] == AsLookup) begin
      lookup_pick[!lookup_turn_q] = 1'b1;
    end
  end

  assign lookup_valid = |lookup_pick;
  assign lookup_ahn   = lookup_pick[1] ? ahn_q[1] : ahn_q[0];

  always_comb begin
    lookup_hit   = 1'b0;
    lookup_entry = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      lookup_match[entry] = (valid_q[entry] || filling_q[entry]) && tag_q[entry] == lookup_ahn;
      if (lookup_match[entry]) begin
        lookup_hit   = 1'b1;
        lookup_entry = EntryW'(entry);
      end
    end
  end

  // Entries a port still points at
  always_comb begin
    entry_used = filling_q;
    for (int unsigned port = 0; port < AhPorts; port++) begin
      if (state_q[port] == AsFetch || state_q[port] == AsWait || state_q[port] == AsRead ||
          state_q[port] == AsReadWait) begin
        entry_used[entry_q[port]] = 1'b1;
      end
    end
  end

  // The lowest set bit, found by OR-ing in what lies below in doubling spans, so the search is
  // five gates deep and no chain through the entries
  function automatic logic [Entries-1:0] lowest_set(logic [Entries-1:0] bits);
    logic [Entries-1:0] below;
    below = bits << 1;
    for (int unsigned span = 1; span < Entries; span *= 2) begin
      below |= below << span;
    end
    return bits & ~below;
  endfunction

  // The first free entry from the pointer on: the lowest free one at or above the pointer, else
  // the lowest free one
  always_comb begin
    logic [Entries-1:0] free;
    logic [Entries-1:0] free_above;
    free = ~entry_used;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_above[entry] = free[entry] && EntryW'(entry) >= victim_ptr_q;
    end
    victim_found  = free != '0;
    victim_onehot = (free_above != '0) ? lowest_set(free_above) : lowest_set(free);
    victim_entry  = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (victim_onehot[entry]) begin
        victim_entry |= EntryW'(entry);
      end
    end
  end

  assign alloc = lookup_valid && !lookup_hit && victim_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_turn_q <= 1'b0;
    end else if (lookup_valid) begin
      lookup_turn_q <= !lookup_pick[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_ptr_q <= '0;
    end else if (alloc) begin
      victim_ptr_q <= victim_entry + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      inv_match[entry] = inv_valid_i && tag_q[entry] == inv_ahn_i;
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic alloc_here;
    logic fill_here;

    assign alloc_here = alloc && victim_onehot[entry];
    assign fill_here  = beat_valid_i && beat_entry_i == EntryW'(entry);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[entry]   <= 1'b0;
        filling_q[entry] <= 1'b0;
        stale_q[entry]   <= 1'b0;
      end else if (alloc_here) begin
        valid_q[entry]   <= 1'b0;
        filling_q[entry] <= 1'b1;
        stale_q[entry]   <= inv_valid_i && inv_ahn_i == lookup_ahn;
      end else if (fill_here) begin
        valid_q[entry]   <= !stale_q[entry] && !inv_match[entry];
        filling_q[entry] <= 1'b0;
      end else if (inv_match[entry]) begin
        valid_q[entry] <= 1'b0;
        stale_q[entry] <= filling_q[entry];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_q[entry]  <= '0;
        half_q[entry] <= 1'b0;
      end else if (alloc_here) begin
        tag_q[entry]  <= lookup_ahn;
        half_q[entry] <= ah_base_i[5] ^ lookup_ahn[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  always_comb begin
    fetch_pick = '0;
    if (state_q[0] == AsFetch) begin
      fetch_pick[0] = 1'b1;
    end else if (state_q[1] == AsFetch) begin
      fetch_pick[1] = 1'b1;
    end
  end

  assign rd_valid_o = |fetch_pick;
  assign rd_addr_o  = fetch_pick[1] ? addr_q[1] : addr_q[0];
  assign rd_entry_o = fetch_pick[1] ? entry_q[1] : entry_q[0];

  always_comb begin
    read_pick = '0;
    if (state_q[read_turn_q] == AsRead) begin
      read_pick[read_turn_q] = 1'b1;
    end else if (state_q[!read_turn_q] == AsRead) begin
      read_pick[!read_turn_q] = 1'b1;
    end
  end

  assign read_valid = |read_pick;
  assign read_entry = read_pick[1] ? entry_q[1] : entry_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_turn_q <= 1'b0;
    end else if (read_valid) begin
      read_turn_q <= !read_pick[1];
    end
  end

  // Entry address, the base plus 32 B a handle. The handle reaches bit 20
  // only, so the bits above take the base or the base plus one by the carry
  // of the low sum, which keeps the long carry off the request's path. The
  // sum is taken from the registered handle while the port looks up, because
  // the request comes from the border behind hold buffers; the address is
  // first read in the fetch state, and the half of the beat (address bit 5)
  // is the base's bit 5 flipped by the handle's bit 0.
  localparam int unsigned AhLowW = AhnW + 5;

  logic [HostAddrW-1:AhLowW] ah_base_high_next;

  assign ah_base_high_next = ah_base_i[HostAddrW-1:AhLowW] + 1'b1;

  for (genvar port = 0; port < AhPorts; port++) begin : g_port
    logic [AhLowW:0] addr_low;

    assign addr_low = {1'b0, ah_base_i[AhLowW-1:0]} + {1'b0, ahn_q[port], 5'b0};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[port] <= AsStart;
        entry_q[port] <= '0;
      end else begin
        case (state_q[port])
          AsStart: state_q[port] <= AsIdle;
          AsIdle: begin
            if (req_valid_i[port]) begin
              state_q[port] <= AsLookup;
            end
          end
          AsLookup: begin
            if (lookup_pick[port]) begin
              if (lookup_hit) begin
                entry_q[port] <= lookup_entry;
                state_q[port] <= valid_q[lookup_entry] ? AsRead : AsWait;
              end else if (victim_found) begin
                entry_q[port] <= victim_entry;
                state_q[port] <= AsFetch;
              end
            end
          end
          AsFetch: begin
            if (rd_take_i && fetch_pick[port]) begin
              state_q[port] <= AsWait;
            end
          end
          AsWait: begin
            if (valid_q[entry_q[port]]) begin
              state_q[port] <= AsRead;
            end else if (!filling_q[entry_q[port]]) begin
              state_q[port] <= AsLookup;
            end
          end
          AsRead: begin
            if (read_pick[port]) begin
              state_q[port] <= AsReadWait;
            end
          end
          AsReadWait: state_q[port] <= AsResp;
          AsResp: state_q[port] <= AsIdle;
          default: state_q[port] <= AsIdle;
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ahn_q[port]  <= '0;
        addr_q[port] <= '0;
      end else if (state_q[port] == AsIdle && req_valid_i[port]) begin
        ahn_q[port] <= req_i[port].ahn;
      end else if (state_q[port] == AsLookup) begin
        addr_q[port] <= {
          addr_low[AhLowW] ? ah_base_high_next : ah_base_i[HostAddrW-1:AhLowW], addr_low[AhLowW-1:0]
        };
      end
    end

    assign req_ready_o[port] = (state_q[port] == AsIdle);
    assign rsp_valid_o[port] = (state_q[port] == AsResp);
    assign rsp_o[port].bad   = rdata_q[AhKeptW];
    assign rsp_o[port].ah    = ah_t'({57'b0, rdata_q[AhKeptW-1:0]});
  end

  // ---------------------------------------------------------------------------
  // Handle RAM
  // ---------------------------------------------------------------------------
  assign beat_kept = half_q[beat_entry_i] ? beat_data_i[CtxBankW+AhKeptW-1:CtxBankW] :
      beat_data_i[AhKeptW-1:0];

  cps_ram_1r1w #(
      .Depth(Entries),
      .Width(AhKeptW + 1)
  ) u_ram (
      .clk      (clk),
      .wr_en_i  (beat_valid_i),
      .wr_addr_i(beat_entry_i),
      .wr_data_i({beat_error_i, beat_kept}),
      .rd_en_i  (read_valid),
      .rd_addr_i(read_entry),
      .rd_data_o(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (state_q[0] == AsReadWait || state_q[1] == AsReadWait) begin
      rdata_q <= ram_rdata;
    end
  end

endmodule
