// Read-response window and segmenter. Accepted requests are kept in a 32-entry
// ring in arrival order, and the segmenter turns the head entry into response
// packets, one per cycle, each cut to the QP's MTU. A duplicate READ cuts
// the same QP's older READs at its PSN as it is written in: an older READ
// that starts at or after that PSN is killed and one that spans it ends just
// before it. Plain ACKs of the QP at or after that PSN are killed too, and a
// READ with a NAK or atomic answer of its QP behind it is not cut. A plain
// ACK that is still the newest entry of its QP and not yet loaded by the
// segmenter is overwritten by the QP's next plain ACK.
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

    // QP header of the segmenter's entry
    output logic    [HdrIdxW-1:0] hdr_idx_o,
    input  qp_hdr_t               hdr_i,

    // Replay cache state of the head atomic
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
    output seg_pkt_t pkt_o,

    output logic [WinCountW-1:0] count_o
);

  // Ring pointers
  logic [WinIdxW-1:0] head_q;
  logic [WinIdxW-1:0] tail_q;
  logic [WinCountW-1:0] count_q;
  logic push_fire;
  logic head_done;

  assign push_ready_o = count_q != WinCountW'(ReadWindowEntries);
  assign push_fire = push_valid_i && push_ready_o;
  assign count_o = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_fire) begin
        tail_q <= tail_q + 1'b1;
      end
      if (head_done) begin
        head_q <= head_q + 1'b1;
      end
      if (push_fire != head_done) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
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
        if (push_fire && tail_q == WinIdxW'(e)) begin
          ent_read_q[e]   <= push_entry_i.kind == WinRead;
          ent_ack_q[e]    <= push_plain_ack;
          ent_killed_q[e] <= 1'b0;
        end else if (head_done && head_q == WinIdxW'(e)) begin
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
      if (push_fire && tail_q == WinIdxW'(e)) begin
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

  // Newest entry of each QP header, while it is a plain ACK that the segmenter
  // has not loaded. Loading is a read of the head, so an ACK at the head is
  // never folded in the cycle it is read.
  logic ram_rd_en;
  for (genvar h = 0; h < HdrEntries; h++) begin : g_fold
    assign fold_ready_o[h] = fold_ok_q[h] && !(ram_rd_en && head_q == fold_idx_q[h]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_ok_q <= '0;
    end else begin
      for (int unsigned h = 0; h < HdrEntries; h++) begin
        if (push_fire && push_entry_i.hdr == HdrIdxW'(h)) begin
          fold_ok_q[h] <= push_plain_ack;
        end else if (ram_rd_en && head_q == fold_idx_q[h]) begin
          fold_ok_q[h] <= 1'b0;
        end
      end
    end
  end

  // Indices are only read while their flag is set
  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HdrEntries; h++) begin
      if (push_fire && push_entry_i.hdr == HdrIdxW'(h)) begin
        fold_idx_q[h] <= tail_q;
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
      .wr_addr_i(fold_valid_i ? fold_idx_q[fold_entry_i.hdr] : tail_q),
      .wr_data_i(fold_valid_i ? fold_entry_i : push_entry_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(head_q),
      .rd_data_o(ram_rd_data)
  );

  // Segmenter state
  typedef enum logic [1:0] {
    SegIdle   = 2'd0,
    SegLoad   = 2'd1,
    SegActive = 2'd2
  } seg_state_e;

  seg_state_e seg_state_q;
  // The length is counted down in seg_remain_q
  /* verilator lint_off UNUSEDSIGNAL */
  win_entry_t seg_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PsnW-1:0] seg_psn_q;
  logic [MsgLenW-1:0] seg_remain_q;
  logic [63:0] seg_va_q;
  logic seg_first_q;

  assign ram_rd_en = seg_state_q == SegIdle && count_q != '0;

  // Next packet of the head entry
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

  assign hdr_idx_o = seg_entry_q.hdr;
  assign tag = win_tag_t'(seg_entry_q.rkey);
  assign mtu_len = mtu_bytes(hdr_i.mtu);
  assign fits = seg_remain_q <= MsgLenW'(mtu_len);
  assign pkt_len = fits ? seg_remain_q[PktLenW-1:0] : mtu_len;

  /* verilator lint_off PINCONNECTEMPTY */
  cps_psn_cmp u_cut_cmp (
      .psn_a_i     (seg_psn_q),
      .psn_b_i     (ent_end_q[head_q]),
      .diff_o      (),
      .equal_o     (at_cut),
      .a_before_b_o(),
      .a_after_b_o (past_cut)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A packet whose key check is on offer goes out even if a duplicate READ kills or cuts its
  // entry meanwhile, so the offer to the translation port is never withdrawn.
  assign read_silent = (seg_entry_q.kind == WinRead && !lookup_offered_q &&
                        (ent_killed_q[head_q] || past_cut)) ||
      (seg_entry_q.kind == WinNak && ent_killed_q[head_q]);
  assign atomic_wait = seg_entry_q.kind == WinAtomic && !replay_rd_done_i;
  assign pkt_send = !read_silent;
  assign replay_rd_idx_o = tag.replay_idx;

  always_comb begin
    if (seg_first_q && fits) begin
      read_op = OpReadRespOnly;
    end else if (seg_first_q) begin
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
    job.psn = seg_psn_q;
    job.aeth.msn = seg_entry_q.msn;
    job.aeth.syndrome = {AethAck, CreditInvalid};
    job.pay_src = PaySrcNone;
    unique case (seg_entry_q.kind)
      WinRead: begin
        job.opcode  = {TransRc, read_op};
        job.pay_len = pkt_len;
        job.pay_src = pkt_len != '0 ? PaySrcLanding : PaySrcNone;
        // Middle packets carry no AETH
        if (read_op == OpReadRespMiddle) begin
          job.aeth = '0;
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
        job.opcode = {TransRc, OpAtomicAck};
        job.atomic_orig = seg_entry_q.va_orig;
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
    pkt_o.lookup = pkt_send && seg_entry_q.kind == WinRead && pkt_len != '0;
    pkt_o.rkey = seg_entry_q.rkey;
    pkt_o.pd = hdr_i.pd;
    pkt_o.va = seg_va_q;
    pkt_o.entry_end = seg_entry_q.kind != WinRead || read_silent || fits || at_cut;
    pkt_o.duplicate = seg_entry_q.duplicate;
    pkt_o.entry_psn = seg_entry_q.psn;
    pkt_o.hdr = seg_entry_q.hdr;
  end

  assign pkt_valid_o = seg_state_q == SegActive && !atomic_wait;
  assign pkt_fire = pkt_valid_o && pkt_ready_i && (!pkt_o.lookup || pkt_lookup_ready_i);
  assign head_done = pkt_fire && pkt_o.entry_end;
  assign replay_sent_valid_o = pkt_fire && seg_entry_q.kind == WinAtomic;
  assign replay_sent_idx_o = tag.replay_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_state_q <= SegIdle;
    end else begin
      unique case (seg_state_q)
        SegIdle: begin
          if (ram_rd_en) begin
            seg_state_q <= SegLoad;
          end
        end
        SegLoad: begin
          seg_state_q <= SegActive;
        end
        default: begin
          if (head_done) begin
            seg_state_q <= SegIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_offered_q <= 1'b0;
    end else begin
      lookup_offered_q <= pkt_valid_o && pkt_o.lookup && pkt_ready_i && !pkt_lookup_ready_i;
    end
  end

  // Segmenter data is only used in SegActive, which a load always precedes
  always_ff @(posedge clk) begin
    if (seg_state_q == SegLoad) begin
      seg_entry_q  <= ram_rd_data;
      seg_psn_q    <= ram_rd_data.psn;
      seg_remain_q <= ram_rd_data.len;
      seg_va_q     <= ram_rd_data.va_orig;
      seg_first_q  <= 1'b1;
    end else if (pkt_fire) begin
      seg_psn_q    <= seg_psn_q + 1'b1;
      seg_remain_q <= seg_remain_q - MsgLenW'(pkt_len);
      seg_va_q     <= seg_va_q + 64'(pkt_len);
      seg_first_q  <= 1'b0;
    end
  end

endmodule
