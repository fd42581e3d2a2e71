// Receive WQE cache: the second WQE of each pair read from a receive queue.
// Tags sit in flops and are compared in parallel, the WQEs in a small RAM.
// Entries are replaced in insertion order. Taking an entry reads it and
// drops every entry with that key, so a WQE read twice leaves no stale copy.
// A clear drops every entry of one queue, whatever its epoch or index. A look
// reads an entry without dropping it, in a cycle with no take.
module cps_rsp_rwqe_cache
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter  int unsigned Entries    = RecvWqeCacheEntries,
    parameter  int unsigned ClearPorts = 2,
    localparam int unsigned EntryW     = $clog2(Entries)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Fill
    input  logic                       insert_valid_i,
    input  rwqe_key_t                  insert_key_i,
    input  rwqe_t                      insert_data_i,
    // Presence check, no side effect
    input  rwqe_key_t                  probe_key_i,
    output logic                       probe_hit_o,
    // Take: data follows one cycle after a hit, of a take or a look
    input  logic                       take_valid_i,
    input  rwqe_key_t                  take_key_i,
    output logic                       take_hit_o,
    output rwqe_t                      take_data_o,
    input  logic                       look_valid_i,
    input  rwqe_key_t                  look_key_i,
    output logic                       look_hit_o,
    // Queues destroyed or given a new epoch; the epoch field is ignored
    input  logic      [ClearPorts-1:0] clear_valid_i,
    input  rq_id_t    [ClearPorts-1:0] clear_ring_i
);

  logic      [Entries-1:0] entry_valid_q;
  rwqe_key_t [Entries-1:0] entry_key_q;
  logic      [ EntryW-1:0] insert_ptr_q;

  logic      [Entries-1:0] probe_match;
  logic      [Entries-1:0] take_match;
  logic      [Entries-1:0] look_match;
  logic      [ EntryW-1:0] look_index;
  logic      [Entries-1:0] clear_match;
  logic      [ EntryW-1:0] take_index;

  // Tag compare
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      probe_match[i] = entry_valid_q[i] && (entry_key_q[i] == probe_key_i);
      take_match[i]  = entry_valid_q[i] && (entry_key_q[i] == take_key_i);
      look_match[i]  = entry_valid_q[i] && (entry_key_q[i] == look_key_i);
      clear_match[i] = 1'b0;
      for (int unsigned port = 0; port < ClearPorts; port++) begin
        if (clear_valid_i[port] && entry_key_q[i].ring.srq == clear_ring_i[port].srq &&
            entry_key_q[i].ring.num == clear_ring_i[port].num) begin
          clear_match[i] = 1'b1;
        end
      end
    end
  end

  assign probe_hit_o = |probe_match;
  assign take_hit_o  = |take_match;
  assign look_hit_o  = |look_match;

  always_comb begin
    take_index = '0;
    look_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (take_match[i]) begin
        take_index = EntryW'(i);
      end
      if (look_match[i]) begin
        look_index = EntryW'(i);
      end
    end
  end

  // Tags and replacement pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      insert_ptr_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < Entries; i++) begin
        if (insert_valid_i && insert_ptr_q == EntryW'(i)) begin
          entry_valid_q[i] <= 1'b1;
        end else if ((take_valid_i && take_match[i]) || clear_match[i]) begin
          entry_valid_q[i] <= 1'b0;
        end
      end
      if (insert_valid_i) begin
        insert_ptr_q <= insert_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid_i) begin
      entry_key_q[insert_ptr_q] <= insert_key_i;
    end
  end

  // WQE storage. A take in the cycle of an insert to the same entry reads
  // the old WQE, which is the one the tag compare matched.
  cps_ram_1r1w #(
      .Depth(Entries),
      .Width(RwqeW)
  ) u_data (
      .clk      (clk),
      .wr_en_i  (insert_valid_i),
      .wr_addr_i(insert_ptr_q),
      .wr_data_i(insert_data_i),
      .rd_en_i  ((take_valid_i && take_hit_o) || (look_valid_i && look_hit_o)),
      .rd_addr_i(take_valid_i ? take_index : look_index),
      .rd_data_o(take_data_o)
  );

endmodule
