// Lookup pipeline of the translation unit.
// Each port keeps its lookups in a small ring (cps_mtt_port) and answers them
// from the head in request order, while any of them may run. A lookup enters
// at stage 0, matches the key cache in stage 1, checks the entry and does the
// page arithmetic in stages 2 and 3, matches the translation cache tags at the
// end of stage 3 and registers its answer in stage 4 with the frames read.
// A miss starts a fill and parks the lookup until some fill of that kind
// installs, so a later lookup of the same port can hit meanwhile. Fills
// install through the same stages (key entries in stage 1, page-table lines in
// stage 3), and a lookup that touches the second half of a line queues a
// prefetch of the next one. A key check alone (check) is answered in stage 4
// from the key entry and the bounds, with no frame and no page-table fill.
// A port can cancel its oldest lookup.
module cps_mtt_pipe
  import cps_pkg::*;
  import cps_mtt_int_pkg::*;
#(
    parameter  int unsigned XLATE_ENTRIES = 512,
    localparam int unsigned Sets          = XLATE_ENTRIES / (Ways * PtesPerLine),
    localparam int unsigned SetW          = (Sets > 1) ? $clog2(Sets) : 1
) (
    input logic clk,
    input logic rst_n,

    // Lookup ports, sch then rsp
    input  logic     [Ports-1:0] req_valid_i,
    output logic     [Ports-1:0] req_ready_o,
    input  mtt_req_t [Ports-1:0] req_i,
    output logic     [Ports-1:0] rsp_valid_o,
    input  logic     [Ports-1:0] rsp_ready_i,
    output mtt_rsp_t [Ports-1:0] rsp_o,
    input  logic     [Ports-1:0] cancel_i,

    // Key cache
    output logic        [ KeyIdxW-1:0] key_lookup_idx_o,
    input  logic                       key_lookup_match_i,
    input  logic                       key_lookup_busy_i,
    input  logic        [KeySlotW-1:0] key_lookup_slot_i,
    input  key_fields_t                key_lookup_fields_i,
    output logic                       key_rd_en_o,
    output logic        [KeySlotW-1:0] key_rd_slot_o,
    input  key_body_t                  key_rd_body_i,
    output logic                       key_use_valid_o,
    output logic        [KeySlotW-1:0] key_use_slot_o,
    output logic                       key_drop_valid_o,
    output logic        [KeySlotW-1:0] key_drop_slot_o,
    output logic                       key_alloc_o,
    output logic        [ KeyIdxW-1:0] key_alloc_idx_o,
    input  logic                       key_victim_valid_i,
    input  logic        [KeySlotW-1:0] key_victim_slot_i,
    output logic                       key_install_valid_o,
    output logic        [KeySlotW-1:0] key_install_slot_o,
    output key_entry_t                 key_install_entry_o,
    input  logic                       key_event_i,

    // Translation cache
    output logic                        xlate_rd_en_o,
    output logic          [   SetW-1:0] xlate_rd_set_o,
    output xlate_tag_t                  xlate_rd_tag_o,
    output xlate_tag_t                  xlate_cmp_tag_o,
    input  logic                        xlate_cmp_hit_i,
    input  xlate_frames_t               xlate_cmp_frames_i,
    input  logic                        xlate_cmp_pending_i,
    input  logic                        xlate_cmp_failed_i,
    output logic                        xlate_alloc_valid_o,
    output logic          [   SetW-1:0] xlate_alloc_set_o,
    output xlate_tag_t                  xlate_alloc_tag_o,
    input  logic                        xlate_alloc_ready_i,
    input  logic          [PtFillW-1:0] xlate_alloc_fill_i,
    output logic                        xlate_install_valid_o,
    output logic          [PtFillW-1:0] xlate_install_fill_o,
    output xlate_frames_t               xlate_install_frames_o,
    output logic                        xlate_install_failed_o,
    input  logic                        xlate_event_i,

    // Fill requests
    output logic                 key_fill_valid_o,
    input  logic                 key_fill_ready_i,
    output logic [ KeySlotW-1:0] key_fill_slot_o,
    output logic [  KeyIdxW-1:0] key_fill_idx_o,
    output logic                 pt_fill_valid_o,
    input  logic                 pt_fill_ready_i,
    output logic [  PtFillW-1:0] pt_fill_id_o,
    output logic [HostAddrW-1:0] pt_fill_base_o,
    output logic [  PtLineW-1:0] pt_fill_line_o,

    // Lookups of a key under invalidation wait until it is locked
    input  logic               hold_i,
    input  logic [KeyIdxW-1:0] hold_idx_i,
    // Ports with a lookup of a given key index in the unit, and the take of
    // the last lookup the invalidation must wait for
    input  logic [KeyIdxW-1:0] active_idx_i,
    output logic [  Ports-1:0] port_active_o,
    output logic [  Ports-1:0] port_take_o,

    // Fill data returned by the DMA
    input  logic                  fill_valid_i,
    output logic                  fill_ready_o,
    input  logic [DmaCookieW-1:0] fill_cookie_i,
    input  logic [     DataW-1:0] fill_data_i,
    input  logic                  fill_failed_i
);

  typedef enum logic [2:0] {
    OpNone       = 3'd0,
    OpLookup     = 3'd1,
    OpInstallKey = 3'd2,
    OpInstallPt  = 3'd3,
    OpPrefetch   = 3'd4
  } op_e;

  typedef struct packed {
    xlate_tag_t           tag;
    logic [HostAddrW-1:0] pt_addr;
  } prefetch_t;

  // Ports
  logic                                          alive_q;
  logic                                          hold_q;
  logic                                          hold_start;
  mtt_req_t      [     Ports-1:0]                port_pick_req;
  logic          [     Ports-1:0]                port_pick_phase2;
  logic          [     Ports-1:0][  LookupW-1:0] port_pick_lookup;
  logic          [     Ports-1:0][HostAddrW-1:0] port_s4_seg0_addr;

  // Stage 0
  logic          [     Ports-1:0]                port_wants;
  logic          [     PortW-1:0]                port_pick;
  logic                                          take_install;
  logic                                          take_port;
  logic                                          take_prefetch;
  logic                                          fill_is_pt;
  logic                                          prefetch_valid_q;
  prefetch_t                                     prefetch_q;

  // Stage 1
  op_e                                           s1_op_q;
  logic          [     PortW-1:0]                s1_port_q;
  logic          [   LookupW-1:0]                s1_lookup_q;
  mtt_req_t                                      s1_req_q;
  logic                                          s1_phase2_q;
  /* verilator lint_off UNUSEDSIGNAL */  // fill kind decoded at stage 0, low bits name the slot
  logic          [DmaCookieW-1:0]                s1_cookie_q;
  logic                                          s1_failed_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     DataW-1:0]                s1_data_q;
  prefetch_t                                     s1_prefetch_q;
  logic                                          s1_zero;
  logic                                          s1_hit;
  logic                                          s1_park;
  logic                                          s1_retry;
  logic                                          s1_alloc;

  // Stage 2
  op_e                                           s2_op_q;
  logic          [     PortW-1:0]                s2_port_q;
  logic          [   LookupW-1:0]                s2_lookup_q;
  /* verilator lint_off UNUSEDSIGNAL */  // Rights are checked from need alone, so the remote flag is not used
  mtt_req_t                                      s2_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          s2_phase2_q;
  logic                                          s2_zero_q;
  key_fields_t                                   s2_fields_q;
  logic                                          s2_small_q;
  logic          [   PtFillW-1:0]                s2_fill_q;
  logic                                          s2_failed_q;
  xlate_frames_t                                 s2_frames_q;
  prefetch_t                                     s2_prefetch_q;
  key_status_e                                   s2_status;
  logic          [  PageNumW-1:0]                s2_page_idx;
  logic          [  PageOffW-1:0]                s2_page_off;
  logic          [   HostAddrW:0]                s2_region_end;
  logic          [   PteSelW-1:0]                s2_pt_entry;

  // Stage 3
  op_e                                           s3_op_q;
  logic          [     PortW-1:0]                s3_port_q;
  logic          [   LookupW-1:0]                s3_lookup_q;
  logic          [   KeyIdxW-1:0]                s3_key_idx_q;
  logic          [   PktLenW-1:0]                s3_len_q;
  logic          [   MsgLenW-1:0]                s3_span_q;
  logic                                          s3_check_only_q;
  logic                                          s3_phase2_q;
  logic                                          s3_zero_q;
  logic                                          s3_page_2m_q;
  logic          [           7:0]                s3_generation_q;
  key_status_e                                   s3_check_q;
  logic          [ HostAddrW-1:0]                s3_pt_addr_q;
  logic          [ HostAddrW-1:0]                s3_length_q;
  logic          [   HostAddrW:0]                s3_offset;
  logic          [  PageNumW-1:0]                s3_page_idx_q;
  logic          [  PageOffW-1:0]                s3_page_off_q;
  logic          [   HostAddrW:0]                s3_region_end_q;
  logic          [   PtFillW-1:0]                s3_fill_q;
  logic                                          s3_failed_q;
  xlate_frames_t                                 s3_frames_q;
  prefetch_t                                     s3_prefetch_q;
  logic          [   HostAddrW:0]                s3_end;
  logic                                          s3_bounds_ok;
  key_status_e                                   s3_status;
  logic          [    PageOffW:0]                s3_page_size;
  logic                                          s3_cross;
  logic          [   PktLenW-1:0]                s3_seg0_len;
  logic          [  PageNumW-1:0]                s3_target;
  logic          [   PtLineW-1:0]                s3_line;
  logic          [   PtLineW-1:0]                s3_last_line;
  logic          [   HostAddrW:0]                s3_region_last;
  xlate_tag_t                                    s3_tag;
  logic          [      SetW-1:0]                s3_set;

  // Stage 4
  op_e                                           s4_op_q;
  logic          [     PortW-1:0]                s4_port_q;
  logic          [   LookupW-1:0]                s4_lookup_q;
  logic          [   PktLenW-1:0]                s4_len_q;
  logic                                          s4_phase2_q;
  logic                                          s4_zero_q;
  logic                                          s4_check_only_q;
  logic                                          s4_page_2m_q;
  key_status_e                                   s4_status_q;
  logic                                          s4_cross_q;
  logic          [   PktLenW-1:0]                s4_seg0_len_q;
  logic          [  PageOffW-1:0]                s4_page_off_q;
  logic          [   PteSelW-1:0]                s4_sel_q;
  xlate_tag_t                                    s4_tag_q;
  logic          [      SetW-1:0]                s4_set_q;
  logic          [ HostAddrW-1:0]                s4_pt_addr_q;
  logic                                          s4_next_in_region_q;
  logic                                          s4_hit;
  logic                                          s4_answer;
  logic                                          s4_second_pass;
  logic                                          s4_park;
  logic                                          s4_retry;
  logic                                          s4_alloc;
  logic                                          s4_prefetch;
  mtt_rsp_t                                      s4_rsp;
  logic          [ HostAddrW-1:0]                s4_frame0_addr;
  logic          [ HostAddrW-1:0]                s4_frame1_addr;
  logic          [ HostAddrW-1:0]                s4_seg0_addr;
  logic          [   PteSelW-1:0]                s4_top_sel;

  function automatic logic [HostAddrW-1:0] frame_addr(logic [FrameW-1:0] frame, logic page_2m);
    logic [HostAddrW-1:0] addr;
    addr = {frame, SmallPageShift'(0)};
    if (page_2m) begin
      addr[LargePageShift-1:0] = '0;
    end
    return addr;
  endfunction

  // -------------------------------------------------------------------------
  // Stage 0: installs first, then the ports round robin, then a prefetch
  // -------------------------------------------------------------------------
  assign fill_is_pt = fill_cookie_i[CookieKindBit];

  assign take_install = fill_valid_i;
  assign take_port = !take_install && (port_wants != '0);
  assign take_prefetch = !take_install && !take_port && prefetch_valid_q;
  assign fill_ready_o = take_install;

  logic     [  Ports-1:0] port_grant;
  logic     [LookupW-1:0] pick_lookup;
  mtt_req_t               pick_req;
  logic                   pick_phase2;

  cps_rr_arb #(
      .N(Ports)
  ) u_port_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (port_wants),
      .gnt_o    (port_grant),
      .gnt_idx_o(port_pick),
      .advance_i(take_port)
  );

  // One-hot select, as the port count is not a power of two
  always_comb begin
    pick_lookup = '0;
    pick_req    = '0;
    pick_phase2 = 1'b0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (port_grant[port]) begin
        pick_lookup = pick_lookup | port_pick_lookup[port];
        pick_req    = pick_req | port_pick_req[port];
        pick_phase2 = pick_phase2 | port_pick_phase2[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_op_q <= OpNone;
    end else if (take_install) begin
      s1_op_q <= fill_is_pt ? OpInstallPt : OpInstallKey;
    end else if (take_port) begin
      s1_op_q <= OpLookup;
    end else if (take_prefetch) begin
      s1_op_q <= OpPrefetch;
    end else begin
      s1_op_q <= OpNone;
    end
  end

  always_ff @(posedge clk) begin
    if (take_install) begin
      s1_cookie_q <= fill_cookie_i;
      s1_data_q   <= fill_data_i;
      s1_failed_q <= fill_failed_i;
    end
    if (take_port) begin
      s1_port_q   <= port_pick;
      s1_lookup_q <= pick_lookup;
      s1_req_q    <= pick_req;
      s1_phase2_q <= pick_phase2;
    end
    if (take_prefetch) begin
      s1_prefetch_q <= prefetch_q;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1: key cache
  // -------------------------------------------------------------------------
  assign key_lookup_idx_o = s1_req_q.key[KeyW-1:KeyW-KeyIdxW];
  // A check always has bytes, even when its low length bits are zero
  assign s1_zero = (s1_req_q.len == '0) && !s1_req_q.check;
  assign s1_hit = (s1_op_q == OpLookup) && !s1_zero && key_lookup_match_i && !key_lookup_busy_i;
  assign s1_alloc = (s1_op_q == OpLookup) && !s1_zero && !key_lookup_match_i &&
      key_victim_valid_i && key_fill_ready_i;
  assign s1_park = (s1_op_q == OpLookup) && !s1_zero &&
      ((key_lookup_match_i && key_lookup_busy_i) || s1_alloc);
  assign s1_retry = (s1_op_q == OpLookup) && !s1_zero && !key_lookup_match_i && !s1_alloc;

  assign key_rd_en_o = s1_hit;
  assign key_rd_slot_o = key_lookup_slot_i;
  assign key_use_valid_o = s1_hit;
  assign key_use_slot_o = key_lookup_slot_i;
  assign key_drop_valid_o = s1_hit && (key_lookup_fields_i.state != KeyStateValid);
  assign key_drop_slot_o = key_lookup_slot_i;
  assign key_alloc_o = s1_alloc;
  assign key_alloc_idx_o = key_lookup_idx_o;
  assign key_fill_valid_o = s1_alloc;
  assign key_fill_slot_o = key_victim_slot_i;
  assign key_fill_idx_o = key_lookup_idx_o;

  assign key_install_valid_o = (s1_op_q == OpInstallKey);
  assign key_install_slot_o = KeySlotW'(s1_cookie_q);
  assign key_install_entry_o = key_entry_t'(s1_data_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_op_q <= OpNone;
    end else if (s1_hit || (s1_op_q == OpLookup && s1_zero)) begin
      s2_op_q <= OpLookup;
    end else if (s1_op_q == OpInstallPt || s1_op_q == OpPrefetch) begin
      s2_op_q <= s1_op_q;
    end else begin
      s2_op_q <= OpNone;
    end
  end

  always_ff @(posedge clk) begin
    s2_port_q     <= s1_port_q;
    s2_lookup_q   <= s1_lookup_q;
    s2_req_q      <= s1_req_q;
    s2_phase2_q   <= s1_phase2_q;
    s2_zero_q     <= s1_zero;
    s2_fields_q   <= key_lookup_fields_i;
    s2_small_q    <= !key_lookup_fields_i.page_2m;
    s2_fill_q     <= PtFillW'(s1_cookie_q);
    s2_failed_q   <= s1_failed_q;
    s2_frames_q   <= frames_of(s1_data_q);
    s2_prefetch_q <= s1_prefetch_q;
  end

  // -------------------------------------------------------------------------
  // Stage 2: entry checks and page arithmetic
  // -------------------------------------------------------------------------
  always_comb begin
    if (s2_fields_q.state != KeyStateValid) begin
      s2_status = KeyErrState;
    end else if (s2_fields_q.key_byte != s2_req_q.key[7:0]) begin
      s2_status = KeyErrKeyByte;
    end else if (s2_fields_q.pd != s2_req_q.pd) begin
      s2_status = KeyErrPd;
    end else if ((s2_req_q.need & ~s2_fields_q.rights) != '0) begin
      s2_status = KeyErrRights;
    end else begin
      s2_status = KeyOk;
    end
  end

  // The offset subtract is split at bit 32 and its halves are joined in the
  // next stage, because the base arrives late from the body RAM and a 65-bit
  // borrow chain after it misses the clock. Both high halves are made, with
  // and without the borrow from the low half.
  localparam int unsigned OffsetSplit = 32;
  localparam int unsigned OffsetHighW = HostAddrW - OffsetSplit + 1;

  logic [  OffsetSplit:0] s2_offset_low;
  logic [OffsetHighW-1:0] s2_offset_high;
  logic [OffsetHighW-1:0] s2_offset_high_borrow;
  logic [  OffsetSplit:0] s3_offset_low_q;
  logic [OffsetHighW-1:0] s3_offset_high_q;
  logic [OffsetHighW-1:0] s3_offset_high_borrow_q;

  assign s2_offset_low = {1'b0, s2_req_q.va[OffsetSplit-1:0]} -
      {1'b0, key_rd_body_i.base_va[OffsetSplit-1:0]};
  assign s2_offset_high = {1'b0, s2_req_q.va[HostAddrW-1:OffsetSplit]} -
      {1'b0, key_rd_body_i.base_va[HostAddrW-1:OffsetSplit]};
  assign s2_offset_high_borrow = {1'b0, s2_req_q.va[HostAddrW-1:OffsetSplit]} +
      ~{1'b0, key_rd_body_i.base_va[HostAddrW-1:OffsetSplit]};
  // Page index for both page sizes at once, so the size select comes after
  // the subtract and not ahead of it. The small-page select has a flop of its
  // own, which halves the fanout of the page size on this path.
  logic [PageNumW-1:0] s2_page_idx_small;
  logic [PageNumW-1:0] s2_page_idx_large;

  assign s2_page_idx_small = PageNumW'(s2_req_q.va >> SmallPageShift) -
      PageNumW'(key_rd_body_i.base_va >> SmallPageShift);
  assign s2_page_idx_large = PageNumW'(s2_req_q.va >> LargePageShift) -
      PageNumW'(key_rd_body_i.base_va >> LargePageShift);
  assign s2_page_idx = ({PageNumW{s2_fields_q.page_2m}} & s2_page_idx_large) |
      ({PageNumW{s2_small_q}} & s2_page_idx_small);
  assign s2_page_off = s2_fields_q.page_2m ? s2_req_q.va[PageOffW-1:0] :
      PageOffW'(s2_req_q.va[SmallPageShift-1:0]);
  // The entry offset of the table inside its line counts as pages ahead of the
  // region, so that lines and entries follow host memory lines. It sits above
  // the in-page bits of the base and joins them without an adder.
  assign s2_pt_entry = key_rd_body_i.pt_addr[BeatOffW-1:BeatOffW-PteSelW];
  assign s2_region_end = (s2_fields_q.page_2m ?
      (HostAddrW + 1)'({s2_pt_entry, key_rd_body_i.base_va[LargePageShift-1:0]}) :
      (HostAddrW + 1)'({s2_pt_entry, key_rd_body_i.base_va[SmallPageShift-1:0]})) +
      (HostAddrW + 1)'(key_rd_body_i.length);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_op_q <= OpNone;
    end else begin
      s3_op_q <= s2_op_q;
    end
  end

  // Whole length of a key check, packet length otherwise
  logic [MsgLenW-1:0] s2_span;

  assign s2_span = {s2_req_q.check ? s2_req_q.len_high : (MsgLenW - PktLenW)'(0), s2_req_q.len};

  always_ff @(posedge clk) begin
    s3_port_q               <= s2_port_q;
    s3_lookup_q             <= s2_lookup_q;
    s3_key_idx_q            <= s2_req_q.key[KeyW-1:KeyW-KeyIdxW];
    s3_len_q                <= s2_req_q.len;
    s3_span_q               <= s2_span;
    s3_check_only_q         <= s2_req_q.check;
    s3_phase2_q             <= s2_phase2_q;
    s3_zero_q               <= s2_zero_q;
    s3_page_2m_q            <= s2_fields_q.page_2m;
    s3_generation_q         <= s2_fields_q.generation;
    s3_check_q              <= s2_status;
    s3_pt_addr_q            <= key_rd_body_i.pt_addr;
    s3_length_q             <= key_rd_body_i.length;
    s3_offset_low_q         <= s2_offset_low;
    s3_offset_high_q        <= s2_offset_high;
    s3_offset_high_borrow_q <= s2_offset_high_borrow;
    s3_page_idx_q           <= s2_page_idx;
    s3_page_off_q           <= s2_page_off;
    s3_region_end_q         <= s2_region_end;
    s3_fill_q               <= s2_fill_q;
    s3_failed_q             <= s2_failed_q;
    s3_frames_q             <= s2_frames_q;
    s3_prefetch_q           <= s2_prefetch_q;
  end

  // -------------------------------------------------------------------------
  // Stage 3: bounds, segments and the translation cache tags
  // -------------------------------------------------------------------------
  assign s3_offset = {
    s3_offset_low_q[OffsetSplit] ? s3_offset_high_borrow_q : s3_offset_high_q,
    s3_offset_low_q[OffsetSplit-1:0]
  };
  assign s3_end = (HostAddrW + 1)'(s3_offset[HostAddrW-1:0]) + (HostAddrW + 1)'(s3_span_q);
  assign s3_bounds_ok = !s3_offset[HostAddrW] && (s3_end <= (HostAddrW + 1)'(s3_length_q));
  assign s3_status = s3_zero_q ? KeyOk :
      ((s3_check_q != KeyOk) ? s3_check_q : (s3_bounds_ok ? KeyOk : KeyErrBounds));

  assign s3_page_size = s3_page_2m_q ? (PageOffW + 1)'(1 << LargePageShift) :
      (PageOffW + 1)'(1 << SmallPageShift);
  assign s3_cross = ((PageOffW + 1)'(s3_page_off_q) + (PageOffW + 1)'(s3_len_q)) > s3_page_size;
  assign s3_seg0_len = s3_cross ? PktLenW'(s3_page_size - (PageOffW + 1)'(s3_page_off_q)) :
      s3_len_q;

  assign s3_target = s3_page_idx_q + PageNumW'(s3_pt_addr_q[BeatOffW-1:BeatOffW-PteSelW]) +
      PageNumW'(s3_phase2_q);
  assign s3_region_last = s3_region_end_q - 1'b1;
  assign s3_last_line = s3_page_2m_q ?
      PtLineW'(s3_region_last >> (LargePageShift + PteSelW)) :
      PtLineW'(s3_region_last >> (SmallPageShift + PteSelW));

  always_comb begin
    if (s3_op_q == OpPrefetch) begin
      s3_tag = s3_prefetch_q.tag;
    end else begin
      s3_tag.key_idx    = s3_key_idx_q;
      s3_tag.generation = s3_generation_q;
      s3_tag.line       = s3_target[PageNumW-1:PteSelW];
    end
  end

  assign s3_line = s3_tag.line;
  assign s3_set = SetW'(s3_line) ^ SetW'(s3_tag.key_idx);

  assign xlate_rd_en_o = (s3_op_q == OpLookup && !s3_zero_q) || (s3_op_q == OpPrefetch);
  assign xlate_rd_set_o = s3_set;
  assign xlate_rd_tag_o = s3_tag;
  assign xlate_install_valid_o = (s3_op_q == OpInstallPt);
  assign xlate_install_fill_o = s3_fill_q;
  assign xlate_install_frames_o = s3_frames_q;
  assign xlate_install_failed_o = s3_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_op_q <= OpNone;
    end else if (s3_op_q == OpLookup || s3_op_q == OpPrefetch) begin
      s4_op_q <= s3_op_q;
    end else begin
      s4_op_q <= OpNone;
    end
  end

  always_ff @(posedge clk) begin
    s4_port_q           <= s3_port_q;
    s4_lookup_q         <= s3_lookup_q;
    s4_len_q            <= s3_len_q;
    s4_phase2_q         <= s3_phase2_q;
    s4_zero_q           <= s3_zero_q;
    s4_check_only_q     <= s3_check_only_q;
    s4_page_2m_q        <= s3_page_2m_q;
    s4_status_q         <= s3_status;
    s4_cross_q          <= s3_cross;
    s4_seg0_len_q       <= s3_seg0_len;
    s4_page_off_q       <= s3_page_off_q;
    s4_sel_q            <= s3_target[PteSelW-1:0];
    s4_tag_q            <= s3_tag;
    s4_set_q            <= s3_set;
    s4_pt_addr_q        <= (s3_op_q == OpPrefetch) ? s3_prefetch_q.pt_addr : s3_pt_addr_q;
    s4_next_in_region_q <= (s3_line < s3_last_line);
  end

  // -------------------------------------------------------------------------
  // Stage 4: frames and the answer
  // -------------------------------------------------------------------------
  assign xlate_cmp_tag_o = s4_tag_q;
  assign s4_hit = xlate_cmp_hit_i;

  logic s4_lookup;
  logic s4_needs_frame;
  logic s4_miss_path;
  logic s4_bad_frame;

  // A line whose page-table read failed answers with a host error
  assign s4_lookup = (s4_op_q == OpLookup);
  assign s4_needs_frame = s4_lookup && !s4_zero_q && !s4_check_only_q && (s4_status_q == KeyOk);
  assign s4_bad_frame = s4_needs_frame && s4_hit && xlate_cmp_failed_i;
  assign s4_second_pass = s4_needs_frame && s4_hit && !xlate_cmp_failed_i && s4_cross_q &&
      !s4_phase2_q && (s4_sel_q == PteSelW'(PtesPerLine - 1));
  assign s4_answer = s4_lookup && (!s4_needs_frame || (s4_hit && !s4_second_pass));
  assign s4_miss_path = (s4_needs_frame || s4_op_q == OpPrefetch) && !s4_hit &&
      !xlate_cmp_pending_i;
  assign s4_alloc = s4_miss_path && xlate_alloc_ready_i && pt_fill_ready_i;
  assign s4_park = s4_needs_frame && !s4_hit && (xlate_cmp_pending_i || s4_alloc);
  assign s4_retry = s4_needs_frame && !s4_hit && !xlate_cmp_pending_i && !s4_alloc;

  assign xlate_alloc_valid_o = s4_alloc;
  assign xlate_alloc_set_o = s4_set_q;
  assign xlate_alloc_tag_o = s4_tag_q;
  assign pt_fill_valid_o = s4_alloc;
  assign pt_fill_id_o = xlate_alloc_fill_i;
  assign pt_fill_base_o = s4_pt_addr_q;
  assign pt_fill_line_o = s4_tag_q.line;

  // Frames of the first page and, within the line, of the next one
  assign s4_frame0_addr = frame_addr(xlate_cmp_frames_i[s4_sel_q], s4_page_2m_q);
  assign s4_frame1_addr = frame_addr(xlate_cmp_frames_i[s4_sel_q+1'b1], s4_page_2m_q);
  assign s4_seg0_addr = s4_frame0_addr | HostAddrW'(s4_page_off_q);

  always_comb begin
    s4_rsp        = '0;
    s4_rsp.status = s4_bad_frame ? KeyErrHost : s4_status_q;
    if (s4_needs_frame && !s4_bad_frame) begin
      if (s4_phase2_q) begin
        for (int unsigned port = 0; port < Ports; port++) begin
          if (s4_port_q == PortW'(port)) begin
            s4_rsp.seg0_addr = port_s4_seg0_addr[port];
          end
        end
        s4_rsp.seg1_addr = s4_frame0_addr;
      end else begin
        s4_rsp.seg0_addr = s4_seg0_addr;
        s4_rsp.seg1_addr = s4_cross_q ? s4_frame1_addr : '0;
      end
      s4_rsp.seg0_len = s4_seg0_len_q;
      s4_rsp.seg1_len = s4_len_q - s4_seg0_len_q;
    end
  end

  // Prefetch the next line when the access reaches the upper half
  assign s4_top_sel = s4_sel_q + PteSelW'(s4_cross_q && !s4_phase2_q &&
                                          s4_sel_q != PteSelW'(PtesPerLine - 1));
  assign s4_prefetch = s4_needs_frame && s4_hit && !xlate_cmp_failed_i && s4_top_sel[PteSelW-1] &&
      s4_next_in_region_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_valid_q <= 1'b0;
    end else if (s4_prefetch && !prefetch_valid_q) begin
      prefetch_valid_q <= 1'b1;
    end else if (take_prefetch) begin
      prefetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_prefetch && !prefetch_valid_q) begin
      prefetch_q.tag <= '{
          key_idx: s4_tag_q.key_idx,
          generation: s4_tag_q.generation,
          line: s4_tag_q.line + 1'b1
      };
      prefetch_q.pt_addr <= s4_pt_addr_q;
    end
  end

  // -------------------------------------------------------------------------
  // Port state
  // -------------------------------------------------------------------------
  // Ready stays low in reset and rises the cycle after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
      hold_q  <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      hold_q  <= hold_i;
    end
  end

  // The invalidation engine holds lookups of its key from the cycle after it
  // accepts a request, so the first cycle of the hold marks the acceptance
  assign hold_start = hold_i && !hold_q;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic picked;
    logic at_s1;
    logic at_s4;

    assign picked = take_port && (port_pick == PortW'(port));
    assign at_s1  = (s1_op_q == OpLookup) && (s1_port_q == PortW'(port));
    assign at_s4  = (s4_op_q == OpLookup) && (s4_port_q == PortW'(port));

    cps_mtt_port #(
        .PORT(port)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .alive_i         (alive_q),
        .req_valid_i     (req_valid_i[port]),
        .req_ready_o     (req_ready_o[port]),
        .req_i           (req_i[port]),
        .rsp_valid_o     (rsp_valid_o[port]),
        .rsp_ready_i     (rsp_ready_i[port]),
        .rsp_o           (rsp_o[port]),
        .cancel_i        (cancel_i[port]),
        .pick_valid_o    (port_wants[port]),
        .pick_lookup_o   (port_pick_lookup[port]),
        .pick_req_o      (port_pick_req[port]),
        .pick_phase2_o   (port_pick_phase2[port]),
        .pick_take_i     (picked),
        .s1_valid_i      (at_s1),
        .s1_lookup_i     (s1_lookup_q),
        .s1_retry_i      (s1_retry),
        .s1_park_i       (s1_park),
        .key_event_i     (key_event_i),
        .s4_valid_i      (at_s4),
        .s4_lookup_i     (s4_lookup_q),
        .s4_retry_i      (s4_retry),
        .s4_second_pass_i(s4_second_pass),
        .s4_park_i       (s4_park),
        .s4_answer_i     (s4_answer),
        .s4_rsp_i        (s4_rsp),
        .s4_seg0_addr_i  (s4_seg0_addr),
        .s4_saved_seg0_o (port_s4_seg0_addr[port]),
        .xlate_event_i   (xlate_event_i),
        .hold_i          (hold_i),
        .hold_start_i    (hold_start),
        .hold_idx_i      (hold_idx_i),
        .active_idx_i    (active_idx_i),
        .active_o        (port_active_o[port]),
        .take_o          (port_take_o[port])
    );
  end

endmodule
