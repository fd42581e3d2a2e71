// QP header table of the read-response window. Window entries of one QP share
// one entry here, which holds the path and BTH fields of their responses, so
// the window RAM keeps only the fields of each request. An entry counts the
// requests that name it until the builder has taken their last response, so a
// match also tells the responder that an ACK of the QP must queue behind them.
// A requester rewind moves the QP's epoch but not its entry. Only the command
// unit's epoch note retires an entry from matching. While every entry is taken
// by other QPs, a new QP's request waits at intake.
module cps_rdr_hdr
  import cps_pkg::*;
  import cps_rdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup and take, from the intake's sort stage
    input  qp_hdr_t                  find_hdr_i,
    output logic                     find_ready_o,
    output logic    [   HdrIdxW-1:0] find_idx_o,
    output logic    [HdrEntries-1:0] find_match_o,
    input  logic                     take_i,

    // A request's last response has been taken by the builder
    input logic               release_i,
    input logic [HdrIdxW-1:0] release_idx_i,

    // QP whose epoch the command unit moved
    input logic        note_valid_i,
    input epoch_note_t note_i,

    // Does a QP have responses here
    input  logic [QpnW-1:0] query_qpn_i,
    output logic            query_hit_o,

    // Header of the segmenter's entry
    input  logic    [HdrIdxW-1:0] rd_idx_i,
    output qp_hdr_t               rd_hdr_o,

    // Header of the QP whose deferred READs are read back
    input  logic    [HdrIdxW-1:0] issue_idx_i,
    output qp_hdr_t               issue_hdr_o,
    input  logic    [HdrIdxW-1:0] load_idx_i,
    output mtu_code_t             load_mtu_o
);

  logic    [HdrEntries-1:0]              used;
  logic    [HdrEntries-1:0]              stale_q;
  logic    [HdrEntries-1:0]              live;
  logic    [HdrEntries-1:0][HdrRefW-1:0] ref_q;
  qp_hdr_t                               hdr_q    [HdrEntries];
  logic    [HdrEntries-1:0]              match;
  logic                                  hit;
  logic                                  free_any;
  logic    [   HdrIdxW-1:0]              hit_idx;
  logic    [   HdrIdxW-1:0]              free_idx;

  // A QP re-created under the same number gets its own entry
  always_comb begin
    hit      = 1'b0;
    free_any = 1'b0;
    hit_idx  = '0;
    free_idx = '0;
    for (int e = HdrEntries - 1; e >= 0; e--) begin
      used[e]  = ref_q[e] != '0;
      live[e]  = used[e] && !stale_q[e];
      match[e] = live[e] && hdr_q[e].qpn == find_hdr_i.qpn;
      if (match[e]) begin
        hit     = 1'b1;
        hit_idx = HdrIdxW'(e);
      end
      if (!used[e]) begin
        free_any = 1'b1;
        free_idx = HdrIdxW'(e);
      end
    end
  end

  always_comb begin
    query_hit_o = 1'b0;
    for (int unsigned e = 0; e < HdrEntries; e++) begin
      if (live[e] && hdr_q[e].qpn == query_qpn_i) begin
        query_hit_o = 1'b1;
      end
    end
  end

  assign find_ready_o = hit || free_any;
  assign find_match_o = match;
  assign find_idx_o   = hit ? hit_idx : free_idx;

  // Counts. A take and a release of one entry in a cycle cancel.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q <= '0;
    end else begin
      for (int unsigned e = 0; e < HdrEntries; e++) begin
        if (take_i && find_idx_o == HdrIdxW'(e) && !(release_i && release_idx_i == HdrIdxW'(e))) begin
          ref_q[e] <= ref_q[e] + 1'b1;
        end else if (!(take_i && find_idx_o == HdrIdxW'(e)) && release_i &&
                     release_idx_i == HdrIdxW'(e)) begin
          ref_q[e] <= ref_q[e] - 1'b1;
        end
      end
    end
  end

  // Stale entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int unsigned e = 0; e < HdrEntries; e++) begin
        if (take_i && !hit && free_idx == HdrIdxW'(e)) begin
          stale_q[e] <= 1'b0;
        end else if (note_valid_i && note_i.qpn == hdr_q[e].qpn && note_i.epoch != hdr_q[e].epoch) begin
          stale_q[e] <= 1'b1;
        end
      end
    end
  end

  // A free entry's header is only compared once it is taken again
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < HdrEntries; e++) begin
      if (take_i && !hit && free_idx == HdrIdxW'(e)) begin
        hdr_q[e] <= find_hdr_i;
      end
    end
  end

  assign rd_hdr_o = hdr_q[rd_idx_i];
  assign issue_hdr_o = hdr_q[issue_idx_i];
  assign load_mtu_o = hdr_q[load_idx_i].mtu;

endmodule
