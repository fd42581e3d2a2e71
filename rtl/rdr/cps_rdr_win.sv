// Read-response window and segmenter. Entries sit in a 32-entry RAM, taken
// from a free mask and linked into one list per QPN, so each QP keeps its
// arrival order. Each list has a segmenter lane that loads its oldest entry,
// and one packet is cut per cycle from the lanes in round robin, so the
// responses of different QPs interleave. A duplicate READ cuts the same QP's
// older READs at its PSN as it is written in, kills the QP's plain ACKs at or
// after it, and leaves whole a READ with a NAK or atomic answer behind it. A
// plain ACK that is still its QP's newest entry and not yet loaded is
// overwritten by the QP's next plain ACK.
module cps_rdr_win
  import cps_pkg::*;
  import cps_rdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry intake
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  win_entry_t            push_entry_i,
    input  logic                  push_cut_i,
    input  logic       [QpnW-1:0] push_qpn_i,
    input  logic       [PsnW-1:0] push_end_psn_i,

    // ACK folded into the QP's newest entry
    output logic       [HdrEntries-1:0] fold_ready_o,
    input  logic                        fold_valid_i,
    input  win_entry_t                  fold_entry_i,

    // QP header of the current entry, and MTU of the entry a lane loads
    output logic    [HdrIdxW-1:0] hdr_idx_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the lane keeps its own MTU
    input  qp_hdr_t               hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [HdrIdxW-1:0] load_hdr_idx_o,
    input  mtu_code_t             load_mtu_i,

    // Replay cache state of the current atomic
    output logic [ReplayIdxW-1:0] replay_rd_idx_o,
    input  logic                  replay_rd_done_i,
    input  logic [   AtomicW-1:0] replay_rd_orig_i,
    input  logic [           4:0] replay_rd_code_i,
    output logic                  replay_sent_valid_o,
    output logic [ReplayIdxW-1:0] replay_sent_idx_o,

    // Response packets
    output logic     pkt_valid_o,
    input  logic     pkt_ready_i,
    input  logic     pkt_lookup_ready_i,
    input  logic     pkt_pay_room_i,
    output seg_pkt_t pkt_o,

    output logic [WinCountW-1:0] count_o
);

  localparam int unsigned Lanes = HdrEntries;
  localparam int unsigned LaneIdxW = HdrIdxW;

  // Free entries
  logic [ReadWindowEntries-1:0] free_q;
  logic [WinIdxW-1:0] push_idx;
  logic [WinCountW-1:0] count_q;
  logic push_fire;
  logic seg_done;
  logic [WinIdxW-1:0] done_idx;

  assign push_ready_o = count_q != WinCountW'(ReadWindowEntries);
  assign push_fire = push_valid_i && push_ready_o;
  assign count_o = count_q;

  always_comb begin
    push_idx = '0;
    for (int e = ReadWindowEntries - 1; e >= 0; e--) begin
      if (free_q[e]) begin
        push_idx = WinIdxW'(e);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q  <= '1;
      count_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ReadWindowEntries; e++) begin
        if (push_fire && push_idx == WinIdxW'(e)) begin
          free_q[e] <= 1'b0;
        end else if (seg_done && done_idx == WinIdxW'(e)) begin
          free_q[e] <= 1'b1;
        end
      end
      if (push_fire != seg_done) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Lists of entries per QPN
  logic [Lanes-1:0] list_valid_q;
  logic [QpnW-1:0] list_qpn_q[Lanes];
  logic [WinIdxW-1:0] list_head_q[Lanes];
  logic [WinIdxW-1:0] list_tail_q[Lanes];
  logic [WinIdxW-1:0] next_q[ReadWindowEntries];
  logic [Lanes-1:0] list_hit;
  logic list_hit_any;
  logic [WinIdxW-1:0] list_hit_tail;
  logic [LaneIdxW-1:0] list_free_idx;
  logic [LaneIdxW-1:0] cur_q;

  always_comb begin
    list_hit_any  = 1'b0;
    list_hit_tail = '0;
    list_free_idx = '0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      list_hit[l] = list_valid_q[l] && list_qpn_q[l] == push_qpn_i;
      if (list_hit[l]) begin
        list_hit_any  = 1'b1;
        list_hit_tail = list_tail_q[l];
      end
      if (!list_valid_q[l]) begin
        list_free_idx = LaneIdxW'(l);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (push_fire && !list_hit_any && list_free_idx == LaneIdxW'(l)) begin
          list_valid_q[l] <= 1'b1;
        end else if (seg_done && cur_q == LaneIdxW'(l) && list_head_q[l] == list_tail_q[l] &&
                     !(push_fire && list_hit[l])) begin
          list_valid_q[l] <= 1'b0;
        end
      end
    end
  end

  // List fields are only read while the list is valid. A push that appends to
  // a list whose last entry leaves in the same cycle becomes its head.
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (push_fire && !list_hit_any && list_free_idx == LaneIdxW'(l)) begin
        list_qpn_q[l]  <= push_qpn_i;
        list_head_q[l] <= push_idx;
        list_tail_q[l] <= push_idx;
      end else begin
        if (push_fire && list_hit[l]) begin
          list_tail_q[l] <= push_idx;
        end
        if (seg_done && cur_q == LaneIdxW'(l)) begin
          list_head_q[l] <= list_head_q[l] == list_tail_q[l] ? push_idx : next_q[list_head_q[l]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ReadWindowEntries; e++) begin
      if (push_fire && list_hit_any && list_hit_tail == WinIdxW'(e)) begin
        next_q[e] <= push_idx;
      end
    end
  end

  logic push_plain_ack;
  // Only the syndrome tells a plain ACK
  /* verilator lint_off UNUSEDSIGNAL */
  win_tag_t push_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_tag = win_tag_t'(push_entry_i.rkey);
  assign push_plain_ack = push_entry_i.kind == WinNak && push_tag.syndrome[7:5] == AethAck;

  logic [HdrEntries-1:0] fold_ok_q;
  logic [WinIdxW-1:0] fold_idx_q[HdrEntries];

  // Per-entry range for the duplicate cut
  logic [ReadWindowEntries-1:0] ent_read_q;
  logic [ReadWindowEntries-1:0] ent_ack_q;
  logic [ReadWindowEntries-1:0] ent_killed_q;
  logic [QpnW-1:0] ent_qpn_q[ReadWindowEntries];
  logic [PsnW-1:0] ent_first_q[ReadWindowEntries];
  logic [PsnW-1:0] ent_end_q[ReadWindowEntries];
  logic [ReadWindowEntries-1:0] cut_kill;
  logic [ReadWindowEntries-1:0] cut_trim;
  logic cut_valid;

  // The sort stage flags a duplicate READ it pushes with a shallower term than
  // its push valid, to keep the cut off the sort stage's ready path
  assign cut_valid = push_cut_i;

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar e = 0; e < ReadWindowEntries; e++) begin : g_cut
    logic first_before;
    logic end_before;

    cps_psn_cmp u_first_cmp (
        .psn_a_i     (ent_first_q[e]),
        .psn_b_i     (push_entry_i.psn),
        .diff_o      (),
        .equal_o     (),
        .a_before_b_o(first_before),
        .a_after_b_o ()
    );

    cps_psn_cmp u_end_cmp (
        .psn_a_i     (ent_end_q[e]),
        .psn_b_i     (push_entry_i.psn),
        .diff_o      (),
        .equal_o     (),
        .a_before_b_o(end_before),
        .a_after_b_o ()
    );

    // Entries that left the window keep ent_read_q and ent_ack_q clear. A plain
    // ACK at or after the duplicate's PSN is killed with the READs, because the
    // requester sends its request again.
    assign cut_kill[e] = cut_valid && (ent_read_q[e] || ent_ack_q[e]) && ent_qpn_q[e] == push_qpn_i &&
        !first_before;
    assign cut_trim[e] = cut_valid && ent_read_q[e] && ent_qpn_q[e] == push_qpn_i && first_before &&
        !end_before;
  end
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_read_q   <= '0;
      ent_ack_q    <= '0;
      ent_killed_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ReadWindowEntries; e++) begin
        if (push_fire && push_idx == WinIdxW'(e)) begin
          ent_read_q[e]   <= push_entry_i.kind == WinRead;
          ent_ack_q[e]    <= push_plain_ack;
          ent_killed_q[e] <= 1'b0;
        end else if (seg_done && done_idx == WinIdxW'(e)) begin
          ent_read_q[e] <= 1'b0;
          ent_ack_q[e]  <= 1'b0;
        end else if (push_fire && push_entry_i.kind != WinRead && !push_plain_ack &&
                     ent_qpn_q[e] == push_qpn_i) begin
          // A NAK or atomic answer of the QP behind a READ was owed after that
          // READ's whole response, so a later duplicate must not cut the READ
          // short. A plain ACK behind it is killed with the cut instead.
          ent_read_q[e] <= 1'b0;
          ent_ack_q[e]  <= 1'b0;
        end else if (cut_kill[e]) begin
          ent_killed_q[e] <= 1'b1;
        end
      end
    end
  end

  // Ranges are only read while ent_read_q or ent_ack_q is set, so they need no reset
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ReadWindowEntries; e++) begin
      if (push_fire && push_idx == WinIdxW'(e)) begin
        ent_qpn_q[e]   <= push_qpn_i;
        ent_first_q[e] <= push_entry_i.psn;
        ent_end_q[e]   <= push_end_psn_i;
      end else if (cut_trim[e]) begin
        ent_end_q[e] <= push_entry_i.psn - 1'b1;
      end else if (fold_valid_i && fold_idx_q[fold_entry_i.hdr] == WinIdxW'(e)) begin
        ent_first_q[e] <= fold_entry_i.psn;
      end
    end
  end

  // Newest entry of each QP header, while it is a plain ACK that no lane has
  // loaded. An ACK is never folded in the cycle a lane reads it.
  logic ram_rd_en;
  logic [WinIdxW-1:0] load_addr;
  for (genvar h = 0; h < HdrEntries; h++) begin : g_fold
    assign fold_ready_o[h] = fold_ok_q[h] && !(ram_rd_en && load_addr == fold_idx_q[h]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_ok_q <= '0;
    end else begin
      for (int unsigned h = 0; h < HdrEntries; h++) begin
        if (push_fire && push_entry_i.hdr == HdrIdxW'(h)) begin
          fold_ok_q[h] <= push_plain_ack;
        end else if (ram_rd_en && load_addr == fold_idx_q[h]) begin
          fold_ok_q[h] <= 1'b0;
        end
      end
    end
  end

  // Indices are only read while their flag is set
  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HdrEntries; h++) begin
      if (push_fire && push_entry_i.hdr == HdrIdxW'(h)) begin
        fold_idx_q[h] <= push_idx;
      end
    end
  end

  // Entry store
  win_entry_t ram_rd_data;

  cps_ram_1r1w #(
      .Depth(ReadWindowEntries),
      .Width($bits(win_entry_t))
  ) u_ram (
      .clk      (clk),
      .wr_en_i  (push_fire || fold_valid_i),
      .wr_addr_i(fold_valid_i ? fold_idx_q[fold_entry_i.hdr] : push_idx),
      .wr_data_i(fold_valid_i ? fold_entry_i : push_entry_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(load_addr),
      .rd_data_o(ram_rd_data)
  );

  // Lanes
  typedef enum logic [1:0] {
    LaneIdle   = 2'd0,
    LaneLoad   = 2'd1,
    LaneActive = 2'd2
  } lane_state_e;

  // What a lane keeps of its entry besides the progress
  typedef struct packed {
    win_kind_e kind;
    logic duplicate;
    logic [HdrIdxW-1:0] hdr;
    logic [PsnW-1:0] psn;
    logic [MsnW-1:0] msn;
    logic [KeyW-1:0] rkey;
  } lane_entry_t;

  lane_state_e lane_state_q[Lanes];
  lane_entry_t lane_entry_q[Lanes];
  logic [PsnW-1:0] lane_psn_q[Lanes];
  logic [MsgLenW-1:0] lane_remain_q[Lanes];
  logic [63:0] lane_va_q[Lanes];
  logic [PktLenW-1:0] lane_mtu_len_q[Lanes];
  logic [Lanes-1:0] lane_first_q;
  logic [Lanes-1:0] load_req;
  logic [Lanes-1:0] lane_active;
  logic [LaneIdxW-1:0] load_lane;
  logic [LaneIdxW-1:0] load_lane_q;
  logic load_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assign load_req[l] = lane_state_q[l] == LaneIdle && list_valid_q[l];
    assign lane_active[l] = lane_state_q[l] == LaneActive;
  end

  // Load of a lane's oldest entry
  /* verilator lint_off PINCONNECTEMPTY */
  cps_rr_arb #(
      .N(Lanes)
  ) u_load_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (load_req),
      .gnt_o    (),
      .gnt_idx_o(load_lane),
      .advance_i(1'b1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ram_rd_en = load_req != '0;
  assign load_addr = list_head_q[load_lane];
  assign load_hdr_idx_o = ram_rd_data.hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      load_lane_q <= '0;
    end else begin
      load_q <= ram_rd_en;
      if (ram_rd_en) begin
        load_lane_q <= load_lane;
      end
    end
  end

  // Current lane
  lane_entry_t seg_entry;
  logic [PsnW-1:0] seg_psn;
  logic [MsgLenW-1:0] seg_remain;
  logic [63:0] seg_va;
  logic [PktLenW-1:0] seg_mtu_len;
  logic seg_first;
  logic [LaneIdxW-1:0] next_lane;
  logic cur_hold;

  assign seg_entry = lane_entry_q[cur_q];
  assign seg_psn = lane_psn_q[cur_q];
  assign seg_remain = lane_remain_q[cur_q];
  assign seg_va = lane_va_q[cur_q];
  assign seg_mtu_len = lane_mtu_len_q[cur_q];
  assign seg_first = lane_first_q[cur_q];
  assign done_idx = list_head_q[cur_q];

  // Next packet of the current lane
  logic [PktLenW-1:0] mtu_len;
  logic fits;
  logic [PktLenW-1:0] pkt_len;
  logic at_cut;
  logic past_cut;
  logic read_silent;
  logic atomic_wait;
  logic lookup_offered_q;
  logic pkt_send;
  logic pkt_fire;
  logic [4:0] read_op;
  tx_job_t job;

  /* verilator lint_off UNUSEDSIGNAL */  // The tag's spare bits stay zero
  win_tag_t tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hdr_idx_o = seg_entry.hdr;
  assign tag = win_tag_t'(seg_entry.rkey);
  assign mtu_len = seg_mtu_len;
  assign fits = seg_remain <= MsgLenW'(mtu_len);
  assign pkt_len = fits ? seg_remain[PktLenW-1:0] : mtu_len;

  // A lane's next VA and remainder are summed for both packet lengths, and the compare
  // picks one, to keep the compare and the 64-bit add in parallel
  logic [63:0] va_after_mtu;
  logic [63:0] va_after_rest;
  logic [63:0] va_next;
  logic [MsgLenW-1:0] remain_next;

  assign va_after_mtu = seg_va + 64'(mtu_len);
  assign va_after_rest = seg_va + 64'(seg_remain[PktLenW-1:0]);
  assign va_next = fits ? va_after_rest : va_after_mtu;
  assign remain_next = fits ? seg_remain - MsgLenW'(seg_remain[PktLenW-1:0]) :
      seg_remain - MsgLenW'(mtu_len);

  /* verilator lint_off PINCONNECTEMPTY */
  cps_psn_cmp u_cut_cmp (
      .psn_a_i     (seg_psn),
      .psn_b_i     (ent_end_q[done_idx]),
      .diff_o      (),
      .equal_o     (at_cut),
      .a_before_b_o(),
      .a_after_b_o (past_cut)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A packet whose key check is on offer goes out even if a duplicate READ kills or cuts its
  // entry meanwhile, so the offer to the translation port is never withdrawn.
  assign read_silent = (seg_entry.kind == WinRead && !lookup_offered_q &&
                        (ent_killed_q[done_idx] || past_cut)) ||
      (seg_entry.kind == WinNak && ent_killed_q[done_idx]);
  assign atomic_wait = seg_entry.kind == WinAtomic && !replay_rd_done_i;
  assign pkt_send = !read_silent;
  assign replay_rd_idx_o = tag.replay_idx;

  always_comb begin
    if (seg_first && fits) begin
      read_op = OpReadRespOnly;
    end else if (seg_first) begin
      read_op = OpReadRespFirst;
    end else if (fits) begin
      read_op = OpReadRespLast;
    end else begin
      read_op = OpReadRespMiddle;
    end
  end

  always_comb begin
    job = '0;
    job.qpn = hdr_i.qpn;
    job.epoch = hdr_i.epoch;
    job.dlid = hdr_i.path.dlid;
    job.src_path_bits = hdr_i.path.src_path_bits;
    job.sl = hdr_i.path.sl;
    job.grh = hdr_i.path.grh;
    job.sgid_index = hdr_i.path.sgid_index;
    job.dgid = hdr_i.path.dgid;
    job.flow_label = hdr_i.path.flow_label;
    job.tclass = hdr_i.path.tclass;
    job.hop_limit = hdr_i.path.hop_limit;
    job.pkey_index = hdr_i.pkey_index;
    job.dest_qp = hdr_i.remote_qpn;
    job.psn = seg_psn;
    job.aeth.msn = seg_entry.msn;
    job.aeth.syndrome = {AethAck, CreditInvalid};
    job.pay_src = PaySrcNone;
    unique case (seg_entry.kind)
      WinRead: begin
        job.opcode  = {TransRc, read_op};
        job.pay_len = pkt_len;
        job.pay_src = pkt_len != '0 ? PaySrcLanding : PaySrcNone;
        // Middle packets carry no AETH. Their MSN stays for a NAK that may
        // replace them.
        if (read_op == OpReadRespMiddle) begin
          job.aeth.syndrome = '0;
        end
      end
      WinAtomic: begin
        if (replay_rd_code_i != '0) begin
          job.opcode = {TransRc, OpAcknowledge};
          job.aeth.syndrome = {AethNak, replay_rd_code_i};
        end else begin
          job.opcode = {TransRc, OpAtomicAck};
          job.atomic_orig = replay_rd_orig_i;
        end
      end
      WinReplay: begin
        // A replayed atomic keeps its original value in the VA
        job.opcode = {TransRc, OpAtomicAck};
        job.atomic_orig = seg_va;
      end
      default: begin
        job.opcode = {TransRc, OpAcknowledge};
        job.aeth.syndrome = tag.syndrome;
      end
    endcase
  end

  always_comb begin
    pkt_o = '0;
    pkt_o.job = job;
    pkt_o.send = pkt_send;
    pkt_o.lookup = pkt_send && seg_entry.kind == WinRead && pkt_len != '0;
    pkt_o.rkey = seg_entry.rkey;
    pkt_o.pd = hdr_i.pd;
    pkt_o.va = seg_va;
    pkt_o.entry_end = seg_entry.kind != WinRead || read_silent || fits || at_cut;
    pkt_o.duplicate = seg_entry.duplicate;
    pkt_o.entry_psn = seg_entry.psn;
    pkt_o.hdr = seg_entry.hdr;
  end

  // A READ packet that finds the output queue full of payload is passed over
  // like a waiting atomic, so the other lanes go on
  assign pkt_valid_o = lane_active[cur_q] && !atomic_wait && (!pkt_o.lookup || pkt_pay_room_i);
  assign pkt_fire = pkt_valid_o && pkt_ready_i && (!pkt_o.lookup || pkt_lookup_ready_i);
  assign seg_done = pkt_fire && pkt_o.entry_end;
  assign replay_sent_valid_o = pkt_fire && seg_entry.kind == WinAtomic;
  assign replay_sent_idx_o = tag.replay_idx;

  // After every packet the next loaded lane in turn becomes current. A packet
  // on offer keeps its lane current until it is taken.
  assign cur_hold = pkt_valid_o && !pkt_fire;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_rr_arb #(
      .N(Lanes)
  ) u_cur_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (lane_active),
      .gnt_o    (),
      .gnt_idx_o(next_lane),
      .advance_i(!cur_hold)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= '0;
      lookup_offered_q <= 1'b0;
    end else begin
      if (!cur_hold) begin
        cur_q <= next_lane;
      end
      lookup_offered_q <= pkt_valid_o && pkt_o.lookup && pkt_ready_i && !pkt_lookup_ready_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        lane_state_q[l] <= LaneIdle;
      end
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (ram_rd_en && load_lane == LaneIdxW'(l)) begin
          lane_state_q[l] <= LaneLoad;
        end else if (load_q && load_lane_q == LaneIdxW'(l)) begin
          lane_state_q[l] <= LaneActive;
        end else if (seg_done && cur_q == LaneIdxW'(l)) begin
          lane_state_q[l] <= LaneIdle;
        end
      end
    end
  end

  // Lane data is only used while the lane is active, which a load always precedes
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (load_q && load_lane_q == LaneIdxW'(l)) begin
        lane_entry_q[l].kind <= ram_rd_data.kind;
        lane_entry_q[l].duplicate <= ram_rd_data.duplicate;
        lane_entry_q[l].hdr <= ram_rd_data.hdr;
        lane_entry_q[l].psn <= ram_rd_data.psn;
        lane_entry_q[l].msn <= ram_rd_data.msn;
        lane_entry_q[l].rkey <= ram_rd_data.rkey;
        lane_psn_q[l] <= ram_rd_data.psn;
        lane_remain_q[l] <= ram_rd_data.len;
        lane_va_q[l] <= ram_rd_data.va_orig;
        lane_mtu_len_q[l] <= mtu_bytes(load_mtu_i);
        lane_first_q[l] <= 1'b1;
      end else if (pkt_fire && cur_q == LaneIdxW'(l)) begin
        lane_psn_q[l] <= seg_psn + 1'b1;
        lane_remain_q[l] <= remain_next;
        lane_va_q[l] <= va_next;
        lane_first_q[l] <= 1'b0;
      end
    end
  end

endmodule
