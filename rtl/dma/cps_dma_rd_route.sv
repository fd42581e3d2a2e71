// Read response routing and tag table.
// Every R beat is registered, then looked up in the tag table by its ID.
// Direct-landing beats go out on the shared response bus with their client,
// cookie and beat index; payload beats and the odd beats of a WQE read with
// land_odd go into landing slots popped as they arrive. A request's beats
// arrive in order on its one ID, so a payload's slots are chained beat by
// beat. RREADY is high whenever we are out of reset because every beat
// already has its room.
module cps_dma_rd_route
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tag allocation from the splitter
    input  logic                      alloc_valid_i,
    input  logic       [    TagW-1:0] alloc_tag_i,
    input  tag_entry_t                alloc_entry_i,
    output logic       [ReadTags-1:0] tag_free_o,
    output logic       [      TagW:0] tag_count_o,

    // AXI read data
    input  logic              m_axi_rvalid_i,
    output logic              m_axi_rready_o,
    input  logic [AxiIdW-1:0] m_axi_rid_i,
    input  logic [ DataW-1:0] m_axi_rdata_i,
    input  logic [       1:0] m_axi_rresp_i,
    input  logic              m_axi_rlast_i,

    // Landing buffer
    output logic                  slot_pop_o,
    input  logic [ LandSlotW-1:0] slot_pop_slot_i,
    output logic                  ticket_pop_o,
    input  logic [PayTicketW-1:0] ticket_pop_ticket_i,
    output logic                  land_wr_valid_o,
    output logic [ LandSlotW-1:0] land_wr_slot_o,
    output logic [     DataW-1:0] land_wr_data_o,
    output logic                  link_wr_valid_o,
    output logic [ LandSlotW-1:0] link_wr_slot_o,
    output logic [ LandSlotW-1:0] link_wr_next_o,
    output logic                  ticket_head_valid_o,
    output logic [PayTicketW-1:0] ticket_head_ticket_o,
    output logic [ LandSlotW-1:0] ticket_head_slot_o,
    output logic                  ticket_beat_valid_o,
    output logic [PayTicketW-1:0] ticket_beat_ticket_o,
    output logic                  ticket_odd_valid_o,
    output logic [PayTicketW-1:0] ticket_odd_ticket_o,
    output logic                  ticket_early_valid_o,
    output logic [PayTicketW-1:0] ticket_early_ticket_o,
    output logic                  ticket_error_valid_o,
    output logic [PayTicketW-1:0] ticket_error_ticket_o,

    // A request ended with a host error on one of its beats
    output logic rd_error_o,

    // A retransmission's payload has landed
    output logic retx_landed_o,

    // Shared response bus
    output logic        dma_rd_rsp_valid_o,
    output dma_rd_rsp_t dma_rd_rsp_o
);

  // Captured beat
  logic                       beat_valid_q;
  logic                       beat_error_q;
  logic                       request_error;
  logic        [    TagW-1:0] beat_tag_q;
  logic        [   DataW-1:0] beat_data_q;
  // Bursts end on RLAST, but requests end on the tag's beat count; the
  // bound checker compares the two
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic                       beat_last_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       alive_q;

  // Tag table
  tag_entry_t  [ReadTags-1:0] tag_table_q;
  logic        [ReadTags-1:0] tag_free_q;
  tag_entry_t                 entry;

  // Beat decisions
  logic                       request_end;
  logic                       beat_is_odd;
  logic                       to_slot;
  logic                       to_bus;
  logic                       bus_last;

  // Response bus
  logic                       rsp_valid_q;
  dma_rd_rsp_t                rsp_q;

  // RREADY comes from a flop that rises once after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = alive_q;

  // Capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= m_axi_rvalid_i && alive_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid_i && alive_q) begin
      beat_tag_q   <= TagW'(m_axi_rid_i);
      beat_data_q  <= m_axi_rdata_i;
      beat_last_q  <= m_axi_rlast_i;
      beat_error_q <= (m_axi_rresp_i != AxiRespOkay);
    end
  end

  // Lookup
  assign entry = tag_table_q[beat_tag_q];
  assign request_end = (entry.beat_next == entry.beat_end);
  assign beat_is_odd = entry.beat_next[0];
  assign to_slot = entry.payload || (entry.land_odd && beat_is_odd);
  assign to_bus = !to_slot;

  // With land_odd the final bus beat is the last even one
  assign bus_last = request_end || (entry.land_odd && entry.beat_next + 1'b1 == entry.beat_end);

  // Landing buffer actions
  assign slot_pop_o = beat_valid_q && to_slot;
  assign land_wr_valid_o = beat_valid_q && to_slot;
  assign land_wr_slot_o = slot_pop_slot_i;
  assign land_wr_data_o = beat_data_q;

  assign link_wr_valid_o = beat_valid_q && entry.payload && (entry.beat_next != '0);
  assign link_wr_slot_o = entry.slot;
  assign link_wr_next_o = slot_pop_slot_i;

  assign ticket_head_valid_o = beat_valid_q && to_slot && (!entry.payload || entry.beat_next == '0);
  assign ticket_head_ticket_o = entry.ticket;
  assign ticket_head_slot_o = slot_pop_slot_i;
  assign ticket_beat_valid_o = beat_valid_q && entry.payload;
  assign ticket_beat_ticket_o = entry.ticket;
  assign ticket_odd_valid_o = beat_valid_q && entry.land_odd && beat_is_odd;
  assign ticket_odd_ticket_o = entry.ticket;

  // Early start: a beat of the last burst lands, and at least as many beats
  // have landed as are still to come
  logic [BeatCntW:0] landed_twice;

  assign landed_twice = {entry.beat_next, 1'b0} + (BeatCntW + 1)'(2);
  assign ticket_early_valid_o = beat_valid_q && entry.payload &&
      (entry.beat_next >= entry.tail_from) && (landed_twice > (BeatCntW + 1)'(entry.beat_end));
  assign ticket_early_ticket_o = entry.ticket;

  assign retx_landed_o = beat_valid_q && entry.retx && request_end;

  // Host errors stick to the request from the failing beat on
  assign request_error = entry.error || beat_error_q;
  assign rd_error_o = beat_valid_q && request_end && request_error;
  assign ticket_error_valid_o = beat_valid_q && to_slot && beat_error_q;
  assign ticket_error_ticket_o = entry.ticket;

  // An even beat followed by an odd one names that odd beat's ticket
  assign ticket_pop_o = beat_valid_q && entry.land_odd && !beat_is_odd && !request_end;

  // Tag table: allocation and per-beat progress never hit one tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_q <= '1;
    end else begin
      for (int unsigned tag = 0; tag < ReadTags; tag++) begin
        if (alloc_valid_i && alloc_tag_i == TagW'(tag)) begin
          tag_free_q[tag] <= 1'b0;
        end else if (beat_valid_q && request_end && beat_tag_q == TagW'(tag)) begin
          tag_free_q[tag] <= 1'b1;
        end
      end
    end
  end

  assign tag_free_o = tag_free_q;

  // Free tags, counted alongside
  logic [TagW:0] tag_count_q;
  logic          tag_release;

  assign tag_release = beat_valid_q && request_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count_q <= (TagW + 1)'(ReadTags);
    end else if (alloc_valid_i != tag_release) begin
      tag_count_q <= alloc_valid_i ? tag_count_q - 1'b1 : tag_count_q + 1'b1;
    end
  end

  assign tag_count_o = tag_count_q;

  always_ff @(posedge clk) begin
    for (int unsigned tag = 0; tag < ReadTags; tag++) begin
      if (alloc_valid_i && alloc_tag_i == TagW'(tag)) begin
        tag_table_q[tag] <= alloc_entry_i;
      end else if (beat_valid_q && beat_tag_q == TagW'(tag)) begin
        tag_table_q[tag].beat_next <= entry.beat_next + 1'b1;
        tag_table_q[tag].error     <= request_error;
        if (to_slot) begin
          tag_table_q[tag].slot <= slot_pop_slot_i;
        end
        if (ticket_pop_o) begin
          tag_table_q[tag].ticket <= ticket_pop_ticket_i;
        end
      end
    end
  end

  // Response bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= beat_valid_q && to_bus;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_q && to_bus) begin
      rsp_q.client       <= entry.client;
      rsp_q.cookie       <= entry.cookie;
      rsp_q.beat         <= entry.beat_next[5:0];
      rsp_q.last         <= bus_last;
      rsp_q.ticket_valid <= ticket_pop_o;
      rsp_q.ticket       <= ticket_pop_o ? ticket_pop_ticket_i : '0;
      rsp_q.data         <= beat_data_q;
      rsp_q.error        <= request_error;
    end
  end

  assign dma_rd_rsp_valid_o = rsp_valid_q;
  assign dma_rd_rsp_o = rsp_q;

endmodule
