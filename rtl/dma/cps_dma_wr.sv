// Host write path.
// Requests are taken round robin, one at a time, and their beats are
// realigned from the client's source offset to the host address with one
// byte rotator: each source beat is rotated as it arrives and merged with
// the previous one. Output beats are cut into bursts at 4 KB boundaries and
// at 64 beats; the burst address is queued in the same cycle as its first
// data beat. Bursts of plain writes go to AXI in the order they were made.
// A fenced write is one half line; it is parked in a RAM with the plain
// ring's tail at its acceptance, released in order once the data head has
// passed that point, and sent ahead of the plain bursts made later. A receive
// CQE released from the park takes status 4 if the responder marked its number
// failed, which it does within a cycle of the B response of such a write. An
// MSI of the completion unit waits until the AW register is empty and then
// takes the address and data that unit gives for its cookie as it is loaded
// there, or leaves the park unwritten when the unit says its queue is disabled.
module cps_dma_wr
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Clients, in WrCtx..WrMtt order
    input  logic         [WrClients-1:0] wr_req_valid_i,
    output logic         [WrClients-1:0] wr_req_ready_o,
    input  dma_wr_req_t  [WrClients-1:0] wr_req_i,
    input  logic         [WrClients-1:0] wr_beat_valid_i,
    output logic         [WrClients-1:0] wr_beat_ready_o,
    input  dma_wr_beat_t [WrClients-1:0] wr_beat_i,

    // Plain ring
    input  logic                   track_ready_i,
    input  logic [   WrEntryW-1:0] track_entry_i,
    input  logic [     WrSeqW-1:0] track_seq_i,
    output logic                   track_alloc_o,
    output logic [  WrClientW-1:0] track_client_o,
    output logic [ DmaCookieW-1:0] track_cookie_o,
    output logic [HazardLineW-1:0] track_start_o,
    output logic [   BeatCntW-1:0] track_count_o,
    input  logic [     WrSeqW-1:0] data_head_i,
    output logic                   aw_issue_o,
    output logic [   WrEntryW-1:0] aw_entry_o,
    output logic                   aw_last_o,

    // Fenced ring
    input  logic                  fenced_ready_i,
    input  logic [  WrEntryW-1:0] fenced_entry_i,
    output logic                  fenced_alloc_o,
    output logic [ WrClientW-1:0] fenced_client_o,
    output logic [DmaCookieW-1:0] fenced_cookie_o,
    output logic [  ParkIdxW+1:0] fenced_waiting_o,
    output logic                  fenced_drop_o,

    // Responder's failed CQE numbers
    input logic [CqeNums-1:0] cqe_failed_i,

    // Completion unit's MSI values for the released head's cookie
    output logic     [DmaCookieW-1:0] msi_cookie_o,
    input  dma_msi_t                  msi_i,

    // AXI write address and data
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    output logic [   AxiIdW-1:0] m_axi_awid_o,
    output logic [HostAddrW-1:0] m_axi_awaddr_o,
    output logic [  AxiLenW-1:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    output logic [          3:0] m_axi_awcache_o,
    output logic [          2:0] m_axi_awprot_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    output logic [    DataW-1:0] m_axi_wdata_o,
    output logic [    KeepW-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o
);

  localparam int unsigned OrderDepth = 4;
  localparam int unsigned ParkSeqW = ParkIdxW + 1;
  localparam logic [ParkSeqW-1:0] ParkFull = ParkSeqW'(ParkEntries);

  // Arbitration
  logic         [ WrClients-1:0] eligible;
  logic         [ WrClients-1:0] grant;
  logic         [ WrClientW-1:0] grant_index;
  logic                          start;
  dma_wr_req_t                   start_req;

  // Request in progress
  logic                          alive_q;
  logic                          active_q;
  logic                          fenced_q;
  logic         [ WrClients-1:0] client_q;
  logic         [  WrEntryW-1:0] entry_q;
  logic         [DmaCookieW-1:0] cookie_q;
  logic         [  BeatCntW-1:0] in_left_q;
  logic         [  BeatCntW-1:0] consumed_q;
  logic         [  BeatCntW-1:0] out_left_q;
  logic         [  BeatCntW-1:0] out_index_q;
  logic         [  BeatCntW-1:0] burst_left_q;
  logic         [     LineW-1:0] line_q;
  logic         [  BeatOffW-1:0] rotate_q;
  logic                          lead_q;
  logic         [     KeepW-1:0] first_strb_q;
  logic         [     KeepW-1:0] last_strb_q;
  logic         [     DataW-1:0] prev_rot_q;

  // Data step
  logic                          in_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // last is for the bound checker
  dma_wr_beat_t                  in_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [     DataW-1:0] in_rot;
  logic         [  BeatCntW-1:0] in_needed;
  logic                          need_in;
  logic                          need_more;
  logic                          out_room;
  logic                          consume;
  logic                          emit;
  logic                          cur_is_low;
  logic         [     DataW-1:0] low_part;
  logic         [     KeepW-1:0] low_bytes;
  logic                          burst_start;
  logic         [  BeatCntW-1:0] to_boundary;
  logic         [  BeatCntW-1:0] burst_beats;
  wr_aw_t                        aw_push_data;
  wr_w_t                         w_push_data;
  logic                          aw_push_ready;
  logic                          w_push_ready;

  // Plain queues
  logic                          plain_aw_ready;
  logic                          plain_w_ready;
  logic                          plain_aw_valid;
  logic                          plain_aw_pop;
  wr_aw_t                        plain_aw;
  logic                          plain_w_valid;
  logic                          plain_w_pop;
  wr_w_t                         plain_w;

  // Park
  logic         [  ParkSeqW-1:0] park_push_q;
  logic         [  ParkSeqW-1:0] park_pop_q;
  logic         [  ParkSeqW-1:0] park_release_q;
  logic         [    WrSeqW-1:0] park_mark_q       [ParkEntries];
  logic         [    WrSeqW-1:0] release_mark;
  logic         [    WrSeqW-1:0] release_ahead;
  logic                          release_step;
  logic                          park_room;
  logic                          park_push;
  logic                          park_pop;
  logic                          park_read;
  logic         [  ParkIdxW-1:0] park_read_addr;
  logic                          park_head_valid_q;
  logic                          park_head_sent_q;
  park_entry_t                   park_entry;
  park_entry_t                   park_head;
  logic                          fenced_go;
  logic                          head_due;
  wr_aw_t                        fenced_aw;
  wr_w_t                         fenced_w;
  logic         [    ParkSeqW:0] fenced_waiting_q;
  logic         [    WrSeqW-1:0] mark_q;
  logic                          upper_q;
  logic         [ WrClientW-1:0] grant_index_q;

  // Receive CQE check
  cqe_t                          head_cqe;
  logic                          head_is_cqe;
  logic                          head_checked_q;
  logic                          head_failed_q;
  cqe_t                          out_cqe;

  // MSI values
  logic                          head_msi;
  logic                          msi_wait;
  logic                          msi_w_q;
  logic         [          31:0] msi_data_q;
  logic         [           3:0] msi_word_q;

  // AW choice and W order
  logic                          aw_pick_valid;
  wr_aw_t                        aw_pick;
  logic                          aw_skid_ready;
  logic                          aw_take;
  wr_aw_t                        aw_out;
  logic                          order_push_ready;
  logic                          order_valid;
  logic                          order_fenced;
  logic                          order_pop;
  wr_w_t                         w_out;

  // -------------------------------------------------------------------------
  // Arbitration and setup
  // -------------------------------------------------------------------------
  // A request is taken while both the plain ring and the park have room, so
  // that its fence bit stays off the arbitration path
  always_comb begin
    for (int unsigned client = 0; client < WrClients; client++) begin
      eligible[client] = wr_req_valid_i[client] && alive_q && !active_q && track_ready_i &&
          park_room;
    end
  end

  assign start = (eligible != '0);

  cps_rr_arb #(
      .N(WrClients)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (eligible),
      .gnt_o    (grant),
      .gnt_idx_o(grant_index),
      .advance_i(start)
  );

  assign wr_req_ready_o = grant;

  // Beat counts of every client's request, worked out beside the arbiter
  typedef struct packed {
    logic [BeatOffW-1:0] end_offset;
    logic [BeatCntW-1:0] in_beats;
    logic [BeatCntW-1:0] out_beats;
  } wr_setup_t;

  wr_setup_t [WrClients-1:0] setup;
  wr_setup_t                 start_setup;

  for (genvar client = 0; client < WrClients; client++) begin : g_setup
    logic [ BeatOffW-1:0] offset;
    logic [DmaRdLenW+1:0] src_end;

    assign offset = wr_req_i[client].addr[BeatOffW-1:0];
    assign src_end = (DmaRdLenW + 2)'(wr_req_i[client].src_off) +
        (DmaRdLenW + 2)'(wr_req_i[client].len) + (DmaRdLenW + 2)'(BeatBytes - 1);
    assign setup[client].end_offset = BeatOffW'(wr_req_i[client].len + DmaRdLenW'(offset) - 1'b1);
    assign setup[client].in_beats = BeatCntW'(src_end >> BeatOffW);
    assign setup[client].out_beats = lines_touched(offset, wr_req_i[client].len);
  end

  // One-hot select, so no index reaches past the five clients
  always_comb begin
    start_req   = '0;
    start_setup = '0;
    for (int unsigned client = 0; client < WrClients; client++) begin
      if (grant[client]) begin
        start_req   = start_req | wr_req_i[client];
        start_setup = start_setup | setup[client];
      end
    end
  end

  // Setup from the granted request
  logic [BeatOffW-1:0] start_offset;
  logic [BeatOffW-1:0] start_end_offset;
  logic [BeatCntW-1:0] start_in_beats;
  logic [BeatCntW-1:0] start_out_beats;

  assign start_offset = start_req.addr[BeatOffW-1:0];
  assign start_end_offset = start_setup.end_offset;
  assign start_in_beats = start_setup.in_beats;
  assign start_out_beats = start_setup.out_beats;

  assign track_alloc_o = start && !start_req.fence;
  assign track_client_o = grant_index;
  assign track_cookie_o = start_req.cookie;
  assign track_start_o = start_req.addr[BeatOffW+:HazardLineW];
  assign track_count_o = start_out_beats;

  // -------------------------------------------------------------------------
  // Realignment
  // -------------------------------------------------------------------------
  assign in_valid = (wr_beat_valid_i & client_q) != '0;

  always_comb begin
    in_beat = '0;
    for (int unsigned client = 0; client < WrClients; client++) begin
      if (client_q[client]) begin
        in_beat = in_beat | wr_beat_i[client];
      end
    end
  end

  // Output beat k takes source beats k-1 and k when the data moves up in the
  // line (lead), else k and k+1.
  assign in_needed = out_index_q + (lead_q ? BeatCntW'(1) : BeatCntW'(2));
  assign need_in = (in_left_q != '0) && (consumed_q < in_needed);
  assign need_more = (in_left_q > BeatCntW'(1)) && (consumed_q + 1'b1 < in_needed);
  assign burst_start = (burst_left_q == '0);
  // The park's room was checked when the fenced request was taken
  assign aw_push_ready = fenced_q || plain_aw_ready;
  assign w_push_ready = fenced_q || plain_w_ready;
  assign out_room = w_push_ready && (!burst_start || aw_push_ready);
  assign consume = active_q && need_in && in_valid && out_room;
  assign emit = active_q && out_room && (need_in ? (in_valid && !need_more) : 1'b1);
  assign cur_is_low = consume && !lead_q && (consumed_q == out_index_q);

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      in_rot[byte_index*8+:8] = in_beat.data[BeatOffW'(BeatOffW'(byte_index)+rotate_q)*8+:8];
      low_bytes[byte_index]   = ((BeatOffW + 1)'(byte_index) < (BeatOffW + 1)'(BeatBytes) - (BeatOffW + 1)'(rotate_q));
    end
  end

  assign low_part = cur_is_low ? in_rot : prev_rot_q;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      w_push_data.data[byte_index*8+:8] = low_bytes[byte_index] ? low_part[byte_index*8+:8] :
          in_rot[byte_index*8+:8];
    end
  end

  always_comb begin
    w_push_data.strb = '1;
    if (out_index_q == '0) begin
      w_push_data.strb = w_push_data.strb & first_strb_q;
    end
    if (out_left_q == BeatCntW'(1)) begin
      w_push_data.strb = w_push_data.strb & last_strb_q;
    end
  end

  always_comb begin
    wr_beat_ready_o = '0;
    for (int unsigned client = 0; client < WrClients; client++) begin
      wr_beat_ready_o[client] = active_q && client_q[client] && need_in && out_room;
    end
  end

  // -------------------------------------------------------------------------
  // Bursts
  // -------------------------------------------------------------------------
  assign to_boundary = BeatCntW'(7'd64 - 7'(line_q[5:0]));
  assign burst_beats = (out_left_q < to_boundary) ? out_left_q : to_boundary;

  assign aw_push_data.fenced = 1'b0;
  assign aw_push_data.entry = entry_q;
  assign aw_push_data.line = line_q;
  assign aw_push_data.len = AxiLenW'(burst_beats - 1'b1);
  assign aw_push_data.last_burst = (burst_beats == out_left_q);
  assign w_push_data.last = burst_start ? (burst_beats == BeatCntW'(1)) :
      (burst_left_q == BeatCntW'(1));

  // -------------------------------------------------------------------------
  // Request state
  // -------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (emit && out_left_q == BeatCntW'(1)) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fenced_q      <= start_req.fence;
      client_q      <= grant;
      grant_index_q <= grant_index;
      entry_q       <= track_entry_i;
      cookie_q      <= start_req.cookie;
      mark_q        <= track_seq_i;
      upper_q       <= start_req.addr[BeatOffW-1];
      in_left_q     <= start_in_beats;
      consumed_q    <= '0;
      out_left_q    <= start_out_beats;
      out_index_q   <= '0;
      burst_left_q  <= '0;
      line_q        <= start_req.addr[HostAddrW-1:BeatOffW];
      rotate_q      <= start_req.src_off - start_offset;
      lead_q        <= (start_req.src_off < start_offset);
      first_strb_q  <= '1 << start_offset;
      last_strb_q   <= '1 >> (BeatOffW'(BeatBytes - 1) - start_end_offset);
    end else begin
      if (consume) begin
        in_left_q  <= in_left_q - 1'b1;
        consumed_q <= consumed_q + 1'b1;
        prev_rot_q <= in_rot;
      end
      if (emit) begin
        out_left_q   <= out_left_q - 1'b1;
        out_index_q  <= out_index_q + 1'b1;
        line_q       <= line_q + 1'b1;
        burst_left_q <= (burst_start ? burst_beats : burst_left_q) - 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Plain queues
  // -------------------------------------------------------------------------
  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width($bits(wr_aw_t)),
      .Depth(2)
  ) u_plain_aw_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(emit && burst_start && !fenced_q),
      .push_ready_o(plain_aw_ready),
      .push_data_i (aw_push_data),
      .pop_valid_o (plain_aw_valid),
      .pop_ready_i (plain_aw_pop),
      .pop_data_o  (plain_aw),
      .count_o     ()
  );

  cps_fifo #(
      .Width($bits(wr_w_t)),
      .Depth(2)
  ) u_plain_w_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(emit && !fenced_q),
      .push_ready_o(plain_w_ready),
      .push_data_i (w_push_data),
      .pop_valid_o (plain_w_valid),
      .pop_ready_i (plain_w_pop),
      .pop_data_o  (plain_w),
      .count_o     ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // -------------------------------------------------------------------------
  // Park
  // -------------------------------------------------------------------------
  assign park_room = (park_push_q - park_pop_q) != ParkFull;
  assign park_push = emit && fenced_q;

  assign park_entry.line = line_q;
  assign park_entry.upper = upper_q;
  assign park_entry.data = upper_q ? w_push_data.data[DataW-1:HalfW] : w_push_data.data[HalfW-1:0];
  assign park_entry.strb   = upper_q ? w_push_data.strb[KeepW-1:HalfBytes] :
      w_push_data.strb[HalfBytes-1:0];
  assign park_entry.client = grant_index_q;
  assign park_entry.cookie = cookie_q;

  always_ff @(posedge clk) begin
    if (park_push) begin
      park_mark_q[park_push_q[ParkIdxW-1:0]] <= mark_q;
    end
  end

  // Release in order: the oldest waiting entry goes once the data head has
  // reached the plain ring's tail at its acceptance. The head is never more
  // than a ring behind a waiting mark, and a released mark is passed within
  // a few cycles, so the distance below never wraps.
  assign release_mark = park_mark_q[park_release_q[ParkIdxW-1:0]];
  assign release_ahead = release_mark - data_head_i;
  assign release_step = (park_release_q != park_push_q) &&
      (release_ahead == '0 || release_ahead > WrSeqW'(WrEntries));

  // The head is read again every cycle it waits, so the RAM output is never
  // relied on to hold
  assign park_read_addr = park_pop_q[ParkIdxW-1:0] + ParkIdxW'(park_pop);
  assign park_read = (park_push_q - park_pop_q) != ParkSeqW'(park_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_push_q       <= '0;
      park_pop_q        <= '0;
      park_release_q    <= '0;
      park_head_valid_q <= 1'b0;
      park_head_sent_q  <= 1'b0;
      fenced_waiting_q  <= '0;
    end else begin
      if (park_push) begin
        park_push_q <= park_push_q + 1'b1;
      end
      if (park_pop) begin
        park_pop_q <= park_pop_q + 1'b1;
      end
      if (release_step) begin
        park_release_q <= park_release_q + 1'b1;
      end
      park_head_valid_q <= park_read;
      if (park_pop) begin
        park_head_sent_q <= 1'b0;
      end else if (fenced_alloc_o) begin
        park_head_sent_q <= 1'b1;
      end
      if ((start && start_req.fence) != (fenced_alloc_o || fenced_drop_o)) begin
        fenced_waiting_q <= (start && start_req.fence) ? fenced_waiting_q + 1'b1 :
            fenced_waiting_q - 1'b1;
      end
    end
  end

  cps_ram_1r1w #(
      .Depth(ParkEntries),
      .Width($bits(park_entry_t))
  ) u_park (
      .clk      (clk),
      .wr_en_i  (park_push),
      .wr_addr_i(park_push_q[ParkIdxW-1:0]),
      .wr_data_i(park_entry),
      .rd_en_i  (park_read),
      .rd_addr_i(park_read_addr),
      .rd_data_o(park_head)
  );

  assign fenced_waiting_o = fenced_waiting_q;

  // The head's CQE number is looked up once it is released, a cycle before it
  // may go, so that a B response taken just before the release has been seen
  assign head_cqe = cqe_t'(park_head.data);
  assign head_is_cqe = (park_head.client == WrClientW'(WrCqe)) && (park_head.strb == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_checked_q <= 1'b0;
      head_failed_q  <= 1'b0;
    end else begin
      head_checked_q <= park_head_valid_q && (park_release_q != park_pop_q) && !park_pop;
      head_failed_q  <= head_is_cqe && head_cqe.place_tag.valid &&
          cqe_failed_i[head_cqe.place_tag.num];
    end
  end

  always_comb begin
    out_cqe = head_cqe;
    if (head_is_cqe) begin
      out_cqe.place_tag = '0;
      if (head_failed_q) begin
        out_cqe.status    = StLocProtErr;
        out_cqe.inv_valid = 1'b0;
      end
    end
  end

  // An MSI reads its queue's registers in the cycle its AW is loaded into the
  // empty AW register, the cycle before awvalid rises. It waits, and holds
  // plain AWs back, while an earlier AW is offered, because the host may hold
  // that one for any time. Its data is kept until its W beat, which may trail
  // plain beats.
  assign msi_cookie_o = park_head.cookie;
  assign head_msi = (park_head.client == WrClientW'(WrCqe)) && msi_i.msi;

  always_ff @(posedge clk) begin
    if (fenced_alloc_o) begin
      msi_w_q <= head_msi;
    end
    if (fenced_alloc_o && head_msi) begin
      msi_data_q <= msi_i.data;
      msi_word_q <= msi_i.addr[BeatOffW-1:2];
    end
  end

  // The released head takes a fenced ring entry at its AW, or leaves the park
  // at once when it is an MSI of a disabled queue
  assign head_due = park_head_valid_q && head_checked_q && !park_head_sent_q &&
      (park_release_q != park_pop_q);
  assign msi_wait = head_due && head_msi && m_axi_awvalid_o;
  assign fenced_go = head_due && fenced_ready_i && !msi_wait && !(head_msi && !msi_i.live);
  assign fenced_drop_o = head_due && head_msi && !msi_i.live;

  assign fenced_aw.fenced = 1'b1;
  assign fenced_aw.entry = fenced_entry_i;
  assign fenced_aw.line = head_msi ? msi_i.addr[HostAddrW-1:BeatOffW] : park_head.line;
  assign fenced_aw.len = '0;
  assign fenced_aw.last_burst = 1'b1;
  assign fenced_w.data = msi_w_q ? {(DataW / 32) {msi_data_q}} :
      (park_head.upper ? {out_cqe, HalfW'(0)} : {HalfW'(0), out_cqe});
  assign fenced_w.strb = msi_w_q ? KeepW'(4'hF) << {msi_word_q, 2'b00} :
      (park_head.upper ? {park_head.strb, HalfBytes'(0)} : {HalfBytes'(0), park_head.strb});
  assign fenced_w.last = 1'b1;

  assign fenced_alloc_o = aw_take && fenced_go;
  assign fenced_client_o = park_head.client;
  assign fenced_cookie_o = park_head.cookie;

  // -------------------------------------------------------------------------
  // AW choice
  // -------------------------------------------------------------------------
  // A released fenced write goes ahead of plain ones, which were made later
  assign aw_pick_valid = fenced_go || (plain_aw_valid && !msi_wait);
  assign aw_pick = fenced_go ? fenced_aw : plain_aw;
  assign aw_take = aw_pick_valid && aw_skid_ready && order_push_ready;
  assign plain_aw_pop = aw_take && !fenced_go;

  cps_skid #(
      .Width($bits(wr_aw_t))
  ) u_aw_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (aw_pick_valid && order_push_ready),
      .in_ready_o (aw_skid_ready),
      .in_data_i  (aw_pick),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_out)
  );

  // -------------------------------------------------------------------------
  // W order
  // -------------------------------------------------------------------------
  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width(1),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(aw_pick_valid && aw_skid_ready),
      .push_ready_o(order_push_ready),
      .push_data_i (fenced_go),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_fenced),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_wvalid_o = order_valid && (order_fenced ? park_head_valid_q : plain_w_valid);
  assign w_out = order_fenced ? fenced_w : plain_w;
  assign plain_w_pop = order_valid && !order_fenced && m_axi_wready_i;
  assign park_pop = (order_valid && order_fenced && park_head_valid_q && m_axi_wready_i) ||
      fenced_drop_o;
  assign order_pop = m_axi_wvalid_o && m_axi_wready_i && w_out.last;

  // -------------------------------------------------------------------------
  // AXI
  // -------------------------------------------------------------------------
  assign m_axi_awid_o = {aw_out.fenced, aw_out.entry[AxiIdW-2:0]};
  assign m_axi_awaddr_o = {aw_out.line, BeatOffW'(0)};
  assign m_axi_awlen_o = aw_out.len;
  assign m_axi_awsize_o = AxiSizeLine;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awcache_o = AxiCacheBufferable;
  assign m_axi_awprot_o = AxiProtData;
  assign m_axi_wdata_o = w_out.data;
  assign m_axi_wstrb_o = w_out.strb;
  assign m_axi_wlast_o = w_out.last;

  assign aw_issue_o = m_axi_awvalid_o && m_axi_awready_i && !aw_out.fenced;
  assign aw_entry_o = aw_out.entry;
  assign aw_last_o = aw_out.last_burst;

endmodule
