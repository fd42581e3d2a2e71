// Outstanding write rings.
// Plain writes take an entry of the plain ring when accepted, fenced writes
// take one of the fenced ring when their address issues, and both rings
// allocate in order, so the B responses of a shared AXI ID are matched to
// entries by a generation bit per ID. An entry is freed by its last B, and
// the rings answer which client gets a done pulse, whether a read overlaps a
// plain write still outstanding, and how far the placement writes have
// completed in acceptance order (the data head that releases parked CQEs).
module cps_dma_wr_track
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Plain allocation at acceptance
    output logic                   alloc_ready_o,
    output logic [   WrEntryW-1:0] alloc_entry_o,
    output logic [     WrSeqW-1:0] alloc_seq_o,
    input  logic                   alloc_valid_i,
    input  logic [  WrClientW-1:0] alloc_client_i,
    input  logic [ DmaCookieW-1:0] alloc_cookie_i,
    input  logic [HazardLineW-1:0] alloc_start_i,
    input  logic [   BeatCntW-1:0] alloc_count_i,
    output logic [     WrSeqW-1:0] data_head_o,

    // Plain AW handshakes
    input logic                aw_issue_i,
    input logic [WrEntryW-1:0] aw_entry_i,
    input logic                aw_last_i,

    // Fenced allocation at AW
    output logic                  fenced_ready_o,
    output logic [  WrEntryW-1:0] fenced_entry_o,
    input  logic                  fenced_alloc_i,
    input  logic [ WrClientW-1:0] fenced_client_i,
    input  logic [DmaCookieW-1:0] fenced_cookie_i,

    // AXI write response
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,

    // Read hazard query
    input  logic [HazardLineW-1:0] hazard_start0_i,
    input  logic [   BeatCntW-1:0] hazard_count0_i,
    input  logic [HazardLineW-1:0] hazard_start1_i,
    input  logic [   BeatCntW-1:0] hazard_count1_i,
    output logic                   hazard_o,
    output logic                   retired_o,

    // Entries for the invalidation fence
    output logic [WrEntries-1:0] plain_busy_o,
    output logic [WrEntries-1:0] plain_retire_o,
    output logic [WrEntries-1:0] fenced_busy_o,
    output logic [WrEntries-1:0] fenced_retire_o,

    // Completions
    output logic [WrClients-1:0]                 done_valid_o,
    output logic [WrClients-1:0]                 done_error_o,
    output logic [WrClients-1:0][DmaCookieW-1:0] done_cookie_o,
    output logic                                 error_o
);

  localparam int unsigned IdLowW = AxiIdW - 1;
  localparam logic [WrSeqW-1:0] RingSize = WrSeqW'(WrEntries);

  typedef struct packed {
    logic [WrClientW-1:0]   client;
    logic [DmaCookieW-1:0]  cookie;
    logic [HazardLineW-1:0] start;
    logic [BeatCntW-1:0]    count;
    logic [WrBurstCntW-1:0] bursts;
    logic                   all_issued;
    logic                   error;
  } plain_t;

  typedef struct packed {
    logic [WrClientW-1:0]  client;
    logic [DmaCookieW-1:0] cookie;
  } fenced_t;

  logic                       alive_q;

  // Plain ring
  plain_t  [   WrEntries-1:0] plain_q;
  logic    [   WrEntries-1:0] plain_live_q;
  logic    [   WrEntries-1:0] plain_data_q;
  logic    [      WrSeqW-1:0] plain_tail_q;
  logic    [      WrSeqW-1:0] data_head_q;
  logic    [WrIdsPerRing-1:0] plain_gen_q;
  logic    [    WrEntryW-1:0] plain_tail_entry;
  logic    [    WrEntryW-1:0] data_head_entry;

  // Fenced ring
  fenced_t [   WrEntries-1:0] fenced_q;
  logic    [   WrEntries-1:0] fenced_live_q;
  logic    [    WrEntryW-1:0] fenced_tail_q;
  logic    [WrIdsPerRing-1:0] fenced_gen_q;

  // Registered B
  logic                       b_valid_q;
  logic                       b_fenced_q;
  logic    [      IdLowW-1:0] b_id_q;
  logic                       b_error_q;
  logic    [    WrEntryW-1:0] b_plain_entry;
  logic    [    WrEntryW-1:0] b_fenced_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // client, cookie, bursts and error only
  plain_t                     b_plain;
  /* verilator lint_on UNUSEDSIGNAL */
  fenced_t                    b_fenced;
  logic    [ WrBurstCntW-1:0] b_bursts_after;
  logic                       b_all_issued;
  logic                       plain_retire;
  logic                       fenced_retire;
  logic    [   WrClientW-1:0] retire_client;
  logic    [  DmaCookieW-1:0] retire_cookie;
  logic                       retire_error;
  logic    [   WrEntries-1:0] overlap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign m_axi_bready_o = alive_q;

  // -------------------------------------------------------------------------
  // Plain ring
  // -------------------------------------------------------------------------
  // The tail never laps the data head, so sequence numbers between the two
  // name distinct entries, and the entry it reuses must have retired
  assign plain_tail_entry = plain_tail_q[WrEntryW-1:0];
  assign data_head_entry = data_head_q[WrEntryW-1:0];
  assign alloc_entry_o = plain_tail_entry;
  assign alloc_seq_o = plain_tail_q;
  assign alloc_ready_o = alive_q && (plain_tail_q - data_head_q != RingSize) &&
      !plain_live_q[plain_tail_entry];
  assign data_head_o = data_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_tail_q <= '0;
      data_head_q  <= '0;
    end else begin
      if (alloc_valid_i) begin
        plain_tail_q <= plain_tail_q + 1'b1;
      end
      // The head steps over retired entries and over writes that fence nothing
      if (data_head_q != plain_tail_q &&
          (!plain_live_q[data_head_entry] || !plain_data_q[data_head_entry])) begin
        data_head_q <= data_head_q + 1'b1;
      end
    end
  end

  // B responses are registered before they count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && alive_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid_i && alive_q) begin
      b_fenced_q <= m_axi_bid_i[AxiIdW-1];
      b_id_q     <= m_axi_bid_i[IdLowW-1:0];
      b_error_q  <= (m_axi_bresp_i != AxiRespOkay);
    end
  end

  assign b_plain_entry = {plain_gen_q[b_id_q], b_id_q};
  assign b_fenced_entry = {fenced_gen_q[b_id_q], b_id_q};

  // A burst of the same entry may reach AW in the cycle its sibling's B counts
  assign b_plain = plain_q[b_plain_entry];
  assign b_all_issued = b_plain.all_issued ||
      (aw_issue_i && aw_entry_i == b_plain_entry && aw_last_i);
  assign b_bursts_after = b_plain.bursts - 1'b1 +
      WrBurstCntW'(aw_issue_i && aw_entry_i == b_plain_entry);
  assign plain_retire = b_valid_q && !b_fenced_q && b_all_issued && (b_bursts_after == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_live_q <= '0;
      plain_data_q <= '0;
      plain_gen_q  <= '0;
    end else begin
      for (int unsigned entry = 0; entry < WrEntries; entry++) begin
        if (alloc_valid_i && plain_tail_entry == WrEntryW'(entry)) begin
          plain_live_q[entry] <= 1'b1;
          plain_data_q[entry] <= WrDataClients[alloc_client_i];
        end else if (plain_retire && b_plain_entry == WrEntryW'(entry)) begin
          plain_live_q[entry] <= 1'b0;
        end
      end
      if (plain_retire) begin
        plain_gen_q[b_id_q] <= !plain_gen_q[b_id_q];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < WrEntries; entry++) begin
      if (alloc_valid_i && plain_tail_entry == WrEntryW'(entry)) begin
        plain_q[entry].client     <= alloc_client_i;
        plain_q[entry].cookie     <= alloc_cookie_i;
        plain_q[entry].start      <= alloc_start_i;
        plain_q[entry].count      <= alloc_count_i;
        plain_q[entry].bursts     <= '0;
        plain_q[entry].all_issued <= 1'b0;
        plain_q[entry].error      <= 1'b0;
      end else begin
        if (b_valid_q && !b_fenced_q && b_plain_entry == WrEntryW'(entry)) begin
          plain_q[entry].bursts <= b_bursts_after;
          plain_q[entry].error  <= plain_q[entry].error || b_error_q;
        end else if (aw_issue_i && aw_entry_i == WrEntryW'(entry)) begin
          plain_q[entry].bursts <= plain_q[entry].bursts + 1'b1;
        end
        if (aw_issue_i && aw_entry_i == WrEntryW'(entry) && aw_last_i) begin
          plain_q[entry].all_issued <= 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Fenced ring
  // -------------------------------------------------------------------------
  assign fenced_entry_o = fenced_tail_q;
  assign fenced_ready_o = alive_q && !fenced_live_q[fenced_tail_q];
  assign b_fenced = fenced_q[b_fenced_entry];
  assign fenced_retire = b_valid_q && b_fenced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_tail_q <= '0;
      fenced_live_q <= '0;
      fenced_gen_q  <= '0;
    end else begin
      if (fenced_alloc_i) begin
        fenced_tail_q <= fenced_tail_q + 1'b1;
      end
      for (int unsigned entry = 0; entry < WrEntries; entry++) begin
        if (fenced_alloc_i && fenced_tail_q == WrEntryW'(entry)) begin
          fenced_live_q[entry] <= 1'b1;
        end else if (fenced_retire && b_fenced_entry == WrEntryW'(entry)) begin
          fenced_live_q[entry] <= 1'b0;
        end
      end
      if (fenced_retire) begin
        fenced_gen_q[b_id_q] <= !fenced_gen_q[b_id_q];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < WrEntries; entry++) begin
      if (fenced_alloc_i && fenced_tail_q == WrEntryW'(entry)) begin
        fenced_q[entry].client <= fenced_client_i;
        fenced_q[entry].cookie <= fenced_cookie_i;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Completions
  // -------------------------------------------------------------------------
  assign retire_client = b_fenced_q ? b_fenced.client : b_plain.client;
  assign retire_cookie = b_fenced_q ? b_fenced.cookie : b_plain.cookie;
  assign retire_error  = b_error_q || (!b_fenced_q && b_plain.error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_o <= '0;
      error_o      <= 1'b0;
      retired_o    <= 1'b0;
    end else begin
      retired_o <= plain_retire;
      error_o   <= (plain_retire || fenced_retire) && retire_error;
      for (int unsigned client = 0; client < WrClients; client++) begin
        done_valid_o[client] <= (plain_retire || fenced_retire) &&
            retire_client == WrClientW'(client);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned client = 0; client < WrClients; client++) begin
      if ((plain_retire || fenced_retire) && retire_client == WrClientW'(client)) begin
        done_cookie_o[client] <= retire_cookie;
        done_error_o[client]  <= retire_error;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Reads against every plain write outstanding
  // -------------------------------------------------------------------------
  always_comb begin
    for (int unsigned entry = 0; entry < WrEntries; entry++) begin
      overlap[entry] = plain_live_q[entry] && (
          lines_overlap(hazard_start0_i, hazard_count0_i, plain_q[entry].start, plain_q[entry].count
              ) || (hazard_count1_i != '0 && lines_overlap(
                    hazard_start1_i, hazard_count1_i, plain_q[entry].start, plain_q[entry].count)));
    end
  end

  assign hazard_o = (overlap != '0);

  // -------------------------------------------------------------------------
  // Invalidation fence
  // -------------------------------------------------------------------------
  always_comb begin
    for (int unsigned entry = 0; entry < WrEntries; entry++) begin
      plain_retire_o[entry]  = plain_retire && b_plain_entry == WrEntryW'(entry);
      fenced_retire_o[entry] = fenced_retire && b_fenced_entry == WrEntryW'(entry);
    end
  end

  assign plain_busy_o  = plain_live_q;
  assign fenced_busy_o = fenced_live_q;

endmodule
