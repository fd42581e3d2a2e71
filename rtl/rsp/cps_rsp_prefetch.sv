// Responder intake and receive WQE prefetch.
// Request descriptors wait here, in order, while their payload stays in the
// receive buffer. For each packet that will take a receive WQE we peek at the
// QP context, predict the ring index (the consumer index plus the older
// packets still waiting for the same queue) and read that WQE and the next
// one, so host latency overlaps across up to InFlight packets. The head goes
// to the lock stage only once its own read has landed. Under the QP lock the
// lock stage asks for the WQE it really needs, which comes from the head's
// landing entry, from the cache, or from a fresh read. A walker behind the
// peeks asks for the key check of every SEND or WRITE that starts a message,
// in packet order, once its WQE is at hand or its PD is known.
module cps_rsp_prefetch
  import cps_pkg::*;
  import cps_rsp_pkg::*;
#(
    parameter  int unsigned InFlight = 32,
    localparam int unsigned SlotW    = $clog2(InFlight)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Descriptors from the parser
    input  logic                    desc_valid_i,
    output logic                    desc_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the fields of SEND and WRITE requests are kept
    input  rx_desc_t                desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Oldest packet, to the lock stage
    output logic                    head_valid_o,
    output rsp_desc_t               head_desc_o,
    output logic                    head_wqe_valid_o,
    output rwqe_key_t               head_wqe_key_o,
    output rwqe_t                   head_wqe_o,
    output logic        [SlotW-1:0] head_slot_o,
    output logic                    head_walked_o,
    input  logic                    head_pop_i,
    input  logic                    head_pop_soon_i,
    input  logic                    head_srq_done_i,
    // Context peeks
    output logic                    peek_valid_o,
    input  logic                    peek_ready_i,
    output logic        [ QpnW-1:0] peek_num_o,
    input  logic                    peek_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // A peek holds no line, so its line number is not needed
    input  ctx_rsp_t                peek_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Queues destroyed or given a new epoch
    input  logic        [      1:0] clear_valid_i,
    input  rq_id_t      [      1:0] clear_ring_i,
    // SRQ state after each claim by the lock stage
    input  logic                    srq_note_valid_i,
    input  logic        [SrqnW-1:0] srq_note_num_i,
    input  srqc_t                   srq_note_ctx_i,
    // WQE for the lock stage
    input  logic                    wqe_req_valid_i,
    input  rwqe_key_t               wqe_req_key_i,
    input  ring_loc_t               wqe_req_loc_i,
    output logic                    wqe_rsp_valid_o,
    output rwqe_t                   wqe_rsp_data_o,
    // Receive WQE reads
    output logic                    rsp_dma_rd_req_valid_o,
    input  logic                    rsp_dma_rd_req_ready_i,
    output dma_rd_req_t             rsp_dma_rd_req_o,
    input  logic                    dma_rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // Payload tickets belong to the scheduler's reads
    input  dma_rd_rsp_t             dma_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Early key checks
    output logic                    early_valid_o,
    input  logic                    early_ready_i,
    output mtt_req_t                early_req_o,
    output logic        [SlotW-1:0] early_slot_o,
    output logic        [ QpnW-1:0] early_qpn_o
);

  localparam int unsigned CountW = $clog2(InFlight + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(InFlight);
  localparam int unsigned DescW = $bits(rsp_desc_ram_t);
  localparam logic [DmaRdLenW-1:0] PairBytes = DmaRdLenW'(2 * RecvWqeStride);
  localparam logic [DmaRdLenW-1:0] OneBytes = DmaRdLenW'(RecvWqeStride);

  typedef enum logic [2:0] {
    PkIdle,
    PkPeek,
    PkWait,
    PkPredict,
    PkProbe,
    PkFetch
  } peek_state_e;

  typedef enum logic [2:0] {
    WsIdle,
    WsCheck,
    WsDemand,
    WsWait,
    WsData
  } wqe_state_e;

  typedef struct packed {
    logic [HostAddrW-1:0] addr;
    logic pair;
    logic [SlotW-1:0] slot;
    rwqe_key_t key;
  } fetch_t;

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------
  logic          [ InFlight-1:0]           slot_valid_q;
  logic          [ InFlight-1:0]           slot_claims_q;
  logic          [ InFlight-1:0]           slot_peeks_q;
  logic          [ InFlight-1:0]           slot_remote_q;
  logic          [ InFlight-1:0]           slot_needs_wqe_q;
  logic          [ InFlight-1:0]           slot_done_q;
  logic          [ InFlight-1:0]           slot_known_q;
  logic          [ InFlight-1:0]           slot_visible_q;
  logic          [ InFlight-1:0][QpnW-1:0] slot_qpn_q;
  logic          [ InFlight-1:0][ PdW-1:0] slot_pd_q;
  rq_id_t        [ InFlight-1:0]           slot_queue_q;
  logic          [ InFlight-1:0]           slot_busy_q;
  logic          [ InFlight-1:0]           slot_landed_q;
  logic          [ InFlight-1:0]           slot_pair_q;
  logic          [ InFlight-1:0]           slot_half_q;
  rwqe_key_t     [ InFlight-1:0]           slot_key_q;
  rwqe_key_t     [ InFlight-1:0]           slot_second_key_q;

  logic          [    SlotW-1:0]           head_q;
  logic          [    SlotW-1:0]           tail_q;
  logic          [    SlotW-1:0]           scan_q;
  logic          [   CountW-1:0]           count_q;
  logic                                    head_loaded_q;
  logic                                    alive_q;

  logic                                    push_fire;
  logic          [    SlotW-1:0]           head_read_slot;
  logic                                    head_ready;
  logic                                    head_read;
  rsp_desc_t                               push_desc;
  rsp_desc_ram_t                           push_stored;
  logic          [    DescW-1:0]           desc_rd_bits;
  logic          [    DescW-1:0]           head_desc_bits;

  // Peek and prediction
  peek_state_e                             peek_state_q;
  rq_id_t                                  pred_queue_q;
  logic                                    pred_loc_ok_q;
  ring_loc_t                               pred_loc_q;
  logic          [ RingIdxW-1:0]           pred_ci_q;
  logic          [ RingIdxW-1:0]           pred_index_q;
  logic                                    pred_pair_q;
  logic          [HostAddrW-1:0]           pred_addr_q;
  /* verilator lint_off UNUSEDSIGNAL */  // state, RQ fields, epoch and PD only
  qpc_common_t                             peek_common;
  /* verilator lint_on UNUSEDSIGNAL */
  rq_id_t                                  peek_queue;
  logic                                    peek_receiving;
  logic          [ InFlight-1:0]           older_match;
  logic          [   CountW-1:0]           older_count;
  logic          [ RingIdxW-1:0]           pred_index;
  logic          [ RingIdxW-1:0]           pred_room;
  logic          [ RingIdxW-1:0]           ring_mask;
  logic                                    pred_sane;
  logic                                    pred_want;
  logic          [ InFlight-1:0]           second_match_pred;
  logic                                    probe_hit;
  logic                                    peek_fetch_taken;

  // Queue clears
  logic                                    clear_any;
  logic                                    shadow_cleared;
  logic                                    pair_block_q;

  // SRQ shadow
  logic                                    shadow_valid_q;
  logic          [    SrqnW-1:0]           shadow_num_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the ring fields of the shadow
  srqc_t                                   shadow_ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read request register
  logic                                    fetch_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // key recorded in its slot at queueing
  fetch_t                                  fetch_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    fetch_load;
  logic                                    fetch_from_demand;
  fetch_t                                  fetch_next;
  fetch_t                                  peek_fetch;
  fetch_t                                  demand_fetch;

  // Read responses
  logic                                    rsp_ours;
  logic          [    SlotW-1:0]           rsp_slot;
  logic                                    rsp_half;
  logic                                    rsp_first_here;
  logic                                    rsp_second_here;
  logic          [    RwqeW-1:0]           rsp_first_bits;
  logic          [    RwqeW-1:0]           rsp_second_bits;
  rwqe_t                                   landing_data;
  rwqe_t                                   landing_now;
  logic                                    desc_fresh_q;
  logic          [    DescW-1:0]           desc_hold_q;
  logic                                    landing_fresh_q;
  rwqe_t                                   landing_hold_q;

  // Key check walker
  typedef enum logic [1:0] {
    WkScan,
    WkForm,
    WkPush
  } walk_state_e;

  walk_state_e                                    walk_state_q;
  logic          [      SlotW-1:0]                walk_slot;
  logic          [     CountW-1:0]                walked_q;
  logic                                           walk_step;
  logic                                           walk_read;
  logic                                           walk_has;
  logic                                           walk_settled;
  logic                                           walk_wants;
  logic                                           walk_cached;
  logic                                           walk_look_hit;
  logic                                           walk_look_hit_q;
  logic                                           head_may_read;
  mtt_req_t                                       walk_req_q;
  mtt_req_t                                       walk_form;
  logic                                           walk_form_ok;
  logic          [   InFlight-1:0]                slot_cached_q;

  // WQE service
  wqe_state_e                                     wqe_state_q;
  rwqe_key_t                                      wqe_key_q;
  ring_loc_t                                      wqe_loc_q;
  logic                                           wqe_from_cache_q;
  logic                                           wqe_own_hit;
  logic                                           wqe_take;
  logic                                           wqe_take_hit;
  rwqe_t                                          wqe_cache_data;
  logic          [   InFlight-1:0]                second_match_wqe;
  logic                                           demand_taken;
  logic          [   RingIdxW-1:0]                demand_mask;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // Atomic operands, kept beside the RAM. The intake stops while every slot is
  // taken, whatever the next opcode, so ready depends on our state alone.
  // ---------------------------------------------------------------------------
  logic          [AtomicSlots-1:0][2*AtomicW-1:0] operand_q;
  logic          [AtomicSlots-1:0]                operand_busy_q;
  logic          [AtomicSlotW-1:0]                operand_free;
  logic                                           push_atomic;
  logic                                           head_atomic;
  rsp_desc_ram_t                                  head_stored;

  assign push_atomic = desc_i.bth.opcode[4:0] == OpCompareSwap ||
      desc_i.bth.opcode[4:0] == OpFetchAdd;
  assign head_stored = rsp_desc_ram_t'(head_desc_bits);

  // The head's descriptor and landed WQE are held in flops once read, so
  // that the walker can use the read ports meanwhile
  assign head_desc_bits = desc_fresh_q ? desc_rd_bits : desc_hold_q;
  assign landing_now = landing_fresh_q ? landing_data : landing_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_fresh_q    <= 1'b0;
      landing_fresh_q <= 1'b0;
    end else begin
      desc_fresh_q    <= head_read;
      landing_fresh_q <= head_read || wqe_own_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_fresh_q) begin
      desc_hold_q <= desc_rd_bits;
    end
    if (landing_fresh_q) begin
      landing_hold_q <= landing_data;
    end
  end
  assign head_atomic = head_stored.op == OpCompareSwap || head_stored.op == OpFetchAdd;

  always_comb begin
    operand_free = '0;
    for (int i = AtomicSlots - 1; i >= 0; i--) begin
      if (!operand_busy_q[i]) begin
        operand_free = AtomicSlotW'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_busy_q <= '0;
    end else begin
      for (int i = 0; i < AtomicSlots; i++) begin
        if (push_fire && push_atomic && operand_free == AtomicSlotW'(i)) begin
          operand_busy_q[i] <= 1'b1;
        end else if (head_pop_i && head_atomic &&
                     head_stored.ext[96+:AtomicSlotW] == AtomicSlotW'(i)) begin
          operand_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire && push_atomic) begin
      operand_q[operand_free] <= {desc_i.atomic_eth.swap_add, desc_i.atomic_eth.compare};
    end
  end

  assign desc_ready_o = alive_q && (count_q != FullCount) && !(&operand_busy_q);
  assign push_fire    = desc_valid_i && desc_ready_o;

  always_comb begin
    push_desc           = '0;
    push_desc.pkt       = desc_i.pkt;
    push_desc.word      = desc_i.word;
    push_desc.pay_off   = desc_i.pay_off;
    push_desc.pay_len   = desc_i.pay_len;
    push_desc.qpn       = desc_i.qpn;
    push_desc.slid      = desc_i.slid;
    push_desc.sl        = desc_i.sl;
    push_desc.opcode    = desc_i.bth.opcode;
    push_desc.se        = desc_i.bth.se;
    push_desc.ack_req   = desc_i.bth.ack_req;
    push_desc.psn       = desc_i.bth.psn;
    push_desc.va        = desc_i.reth.va;
    push_desc.rkey      = desc_i.reth.rkey;
    push_desc.dma_len   = desc_i.reth.dma_len;
    push_desc.src_qp    = desc_i.deth.src_qp;
    push_desc.imm_ieth  = desc_i.imm_ieth;
    push_desc.grh_place = desc_i.grh && (opcode_transport(desc_i.bth.opcode) == TransUd);
    if (desc_i.bth.opcode[4:0] == OpCompareSwap || desc_i.bth.opcode[4:0] == OpFetchAdd) begin
      push_desc.va       = desc_i.atomic_eth.va;
      push_desc.rkey     = desc_i.atomic_eth.rkey;
      push_desc.dma_len  = desc_i.atomic_eth.swap_add[AtomicW-1:32];
      push_desc.imm_ieth = desc_i.atomic_eth.swap_add[31:0];
      push_desc.compare  = desc_i.atomic_eth.compare;
    end
  end

  // ---------------------------------------------------------------------------
  // Stored descriptor. The extension holds, by opcode:
  //   WRITE First, READ      va, rkey, dma_len
  //   WRITE Only (Imm)       va, rkey, whether dma_len equals the payload, imm, slid, sl
  //   atomics                va, rkey, operand slot
  //   the rest               imm_ieth, slid, sl, src_qp
  // A WRITE Only needs dma_len only for its length check, and a READ or
  // atomic no CQE fields.
  // ---------------------------------------------------------------------------
  function automatic logic op_reth(logic [4:0] op);
    return op == OpWriteFirst || op == OpReadRequest;
  endfunction

  function automatic logic op_write_only(logic [4:0] op);
    return op == OpWriteOnly || op == OpWriteOnlyImm;
  endfunction

  function automatic logic op_atomic(logic [4:0] op);
    return op == OpCompareSwap || op == OpFetchAdd;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // compare value goes to its slot
  function automatic rsp_desc_ram_t desc_pack(rsp_desc_t d, logic [AtomicSlotW-1:0] slot);
    rsp_desc_ram_t s;
    logic [4:0] op;
    op          = d.opcode[4:0];
    s           = '0;
    s.pkt       = d.pkt;
    s.word      = d.word;
    s.pay_off   = d.pay_off;
    s.pay_len   = d.pay_len;
    s.qpn       = d.qpn;
    s.op        = op;
    s.se        = d.se;
    s.ack_req   = d.ack_req;
    s.psn       = d.psn;
    s.grh_place = d.grh_place;
    if (op_reth(op)) begin
      s.ext[127:0] = {d.dma_len, d.rkey, d.va};
    end else if (op_write_only(op)) begin
      s.ext = {d.sl, d.slid, d.imm_ieth, d.dma_len == 32'(d.pay_len), d.rkey, d.va};
    end else if (op_atomic(op)) begin
      s.ext[96+AtomicSlotW-1:0] = {slot, d.rkey, d.va};
    end else begin
      s.ext[75:0] = {d.src_qp, d.sl, d.slid, d.imm_ieth};
    end
    return s;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic rsp_desc_t desc_unpack(rsp_desc_ram_t s, logic [2*AtomicW-1:0] operands);
    rsp_desc_t d;
    d           = '0;
    d.pkt       = s.pkt;
    d.word      = s.word;
    d.pay_off   = s.pay_off;
    d.pay_len   = s.pay_len;
    d.qpn       = s.qpn;
    d.opcode    = {3'b000, s.op};
    d.se        = s.se;
    d.ack_req   = s.ack_req;
    d.psn       = s.psn;
    d.grh_place = s.grh_place;
    if (op_reth(s.op)) begin
      {d.dma_len, d.rkey, d.va} = s.ext[127:0];
    end else if (op_write_only(s.op)) begin
      {d.sl, d.slid, d.imm_ieth} = s.ext[148:97];
      {d.rkey, d.va} = s.ext[95:0];
      d.dma_len = s.ext[96] ? 32'(s.pay_len) : '1;
    end else if (op_atomic(s.op)) begin
      {d.rkey, d.va} = s.ext[95:0];
      {d.dma_len, d.imm_ieth, d.compare} = operands;
    end else begin
      {d.src_qp, d.sl, d.slid, d.imm_ieth} = s.ext[75:0];
    end
    return d;
  endfunction

  assign push_stored = desc_pack(push_desc, operand_free);

  function automatic logic op_needs_wqe(logic [4:0] op);
    return op == OpSendFirst || op == OpSendOnly || op == OpSendOnlyImm || op == OpSendOnlyInv;
  endfunction

  function automatic logic op_claims(logic [4:0] op);
    return op_needs_wqe(op) || op == OpWriteLastImm || op == OpWriteOnlyImm;
  endfunction

  function automatic logic op_starts_write(logic [4:0] op);
    return op == OpWriteFirst || op_write_only(op);
  endfunction

  // Requests whose R_Key the lock stage checks
  function automatic logic op_names_rkey(logic [4:0] op);
    return op_starts_write(op) || op == OpReadRequest || op == OpCompareSwap || op == OpFetchAdd;
  endfunction

  cps_ram_1r1w #(
      .Depth(InFlight),
      .Width(DescW)
  ) u_desc_ram (
      .clk      (clk),
      .wr_en_i  (push_fire),
      .wr_addr_i(tail_q),
      .wr_data_i(push_stored),
      .rd_en_i  (head_read || walk_read),
      .rd_addr_i(walk_read ? walk_slot : head_read_slot),
      .rd_data_o(desc_rd_bits)
  );

  // Head, loaded again in the cycle of a pop when the next packet is ready.
  // Its landed WQE is read with it, so the lock stage needs no extra trip. The
  // slot to read comes from registers alone, and the pop only enables the read,
  // because the pop follows the context port's ready late in the cycle.
  assign head_read_slot = head_loaded_q ? head_q + 1'b1 : head_q;
  assign head_ready = slot_valid_q[head_read_slot] && slot_done_q[head_read_slot] &&
      !slot_busy_q[head_read_slot];
  assign head_read = head_ready && (!head_loaded_q || head_pop_i);
  assign head_valid_o = head_loaded_q;
  assign head_desc_o = desc_unpack(head_stored, operand_q[head_stored.ext[96+:AtomicSlotW]]);
  assign head_wqe_valid_o = slot_landed_q[head_q] && !slot_busy_q[head_q];
  assign head_wqe_key_o = slot_key_q[head_q];
  assign head_wqe_o = landing_now;
  assign head_slot_o = head_q;

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      head_loaded_q <= 1'b0;
      alive_q       <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (push_fire) begin
        tail_q <= tail_q + 1'b1;
      end
      if (head_pop_i) begin
        head_q <= head_q + 1'b1;
      end
      if (push_fire != head_pop_i) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (head_read) begin
        head_loaded_q <= 1'b1;
      end else if (head_pop_i) begin
        head_loaded_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Peek and predict
  // ---------------------------------------------------------------------------
  assign peek_common = qpc_common_t'(peek_rsp_i.rdata[CtxBankW-1:0]);
  assign peek_valid_o = (peek_state_q == PkPeek);
  assign peek_num_o = slot_qpn_q[scan_q];

  assign peek_receiving = (peek_common.state == QpsRtr) || (peek_common.state == QpsRts) ||
      (peek_common.state == QpsSqd) || (peek_common.state == QpsSqe);

  always_comb begin
    peek_queue = '0;
    if (peek_common.use_srq) begin
      peek_queue.srq = 1'b1;
      peek_queue.num = peek_common.srqn;
    end else begin
      peek_queue.num   = slot_qpn_q[scan_q];
      peek_queue.epoch = peek_common.epoch;
    end
  end

  // Older packets that will claim from the same queue and whose claim the
  // context does not show yet
  always_comb begin
    logic [SlotW-1:0] scan_age;
    logic [SlotW-1:0] slot_age;
    scan_age    = scan_q - head_q;
    older_count = '0;
    for (int unsigned i = 0; i < InFlight; i++) begin
      slot_age = SlotW'(i) - head_q;
      older_match[i] = slot_valid_q[i] && (slot_age < scan_age) && slot_claims_q[i] &&
          slot_known_q[i] && !slot_visible_q[i] && (slot_queue_q[i] == pred_queue_q);
      older_count = older_count + CountW'(older_match[i]);
    end
  end

  assign ring_mask = RingIdxW'((32'd1 << pred_loc_q.log_size) - 32'd1);
  assign pred_index = pred_ci_q + RingIdxW'(older_count);
  // A queue that shows more posted WQEs than its ring holds is not trusted
  assign pred_room = pred_loc_q.pi - pred_ci_q;
  assign pred_sane = ({1'b0, pred_room} <= ({1'b0, ring_mask} + 1'b1));
  assign pred_want = slot_needs_wqe_q[scan_q] && pred_loc_ok_q && pred_sane &&
      (pred_room > RingIdxW'(older_count));

  always_comb begin
    for (int unsigned i = 0; i < InFlight; i++) begin
      second_match_pred[i] = slot_busy_q[i] && slot_pair_q[i] &&
          (slot_second_key_q[i] == {pred_queue_q, pred_index_q});
      second_match_wqe[i] = slot_busy_q[i] && slot_pair_q[i] && (slot_second_key_q[i] == wqe_key_q);
    end
  end

  cps_rsp_rwqe_cache u_cache (
      .clk           (clk),
      .rst_n         (rst_n),
      .insert_valid_i(rsp_second_here && !clear_any),
      .insert_key_i  (slot_second_key_q[rsp_slot]),
      .insert_data_i (rwqe_t'(rsp_second_bits)),
      .probe_key_i   ({pred_queue_q, pred_index_q}),
      .probe_hit_o   (probe_hit),
      .take_valid_i  (wqe_take),
      .take_key_i    (wqe_key_q),
      .take_hit_o    (wqe_take_hit),
      .take_data_o   (wqe_cache_data),
      .look_valid_i  (walk_read && walk_cached),
      .look_key_i    (slot_key_q[walk_slot]),
      .look_hit_o    (walk_look_hit),
      .clear_valid_i (clear_valid_i),
      .clear_ring_i  (clear_ring_i)
  );

  // A pair read that was predicted or queued before a clear may carry an old
  // epoch, or the ring of a destroyed SRQ, so its second WQE is not cached.
  // We do not compare queues here: clears are rare, and such a read still
  // lands its first WQE, whose key the lock stage checks.
  assign clear_any = |clear_valid_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_block_q <= 1'b0;
    end else if (clear_any && peek_state_q != PkIdle) begin
      pair_block_q <= 1'b1;
    end else if (peek_state_q == PkIdle) begin
      pair_block_q <= 1'b0;
    end
  end

  always_comb begin
    peek_fetch      = '0;
    peek_fetch.addr = pred_addr_q;
    peek_fetch.pair = pred_pair_q && !pair_block_q;
    peek_fetch.slot = scan_q;
    peek_fetch.key  = {pred_queue_q, pred_index_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_state_q  <= PkIdle;
      scan_q        <= '0;
      pred_queue_q  <= '0;
      pred_loc_ok_q <= 1'b0;
      pred_loc_q    <= '0;
      pred_ci_q     <= '0;
      pred_index_q  <= '0;
      pred_pair_q   <= 1'b0;
      pred_addr_q   <= '0;
    end else begin
      unique case (peek_state_q)
        PkIdle: begin
          if (slot_valid_q[scan_q] && !slot_done_q[scan_q]) begin
            if (slot_peeks_q[scan_q]) begin
              peek_state_q <= PkPeek;
            end else begin
              scan_q <= scan_q + 1'b1;
            end
          end
        end
        PkPeek: begin
          if (peek_ready_i) begin
            peek_state_q <= PkWait;
          end
        end
        PkWait: begin
          if (peek_rsp_valid_i) begin
            pred_queue_q <= peek_queue;
            if (peek_rsp_i.status != CtxRspOk) begin
              peek_state_q <= PkIdle;
              scan_q       <= scan_q + 1'b1;
            end else begin
              peek_state_q <= PkPredict;
            end
            // A QP that no longer receives, such as one just destroyed, gets no read
            if (peek_common.use_srq) begin
              pred_loc_ok_q <= peek_receiving && shadow_valid_q &&
                  (shadow_num_q == peek_common.srqn);
              pred_loc_q <= {shadow_ctx_q.base, shadow_ctx_q.log_size, shadow_ctx_q.pi};
              pred_ci_q <= shadow_ctx_q.ci;
            end else begin
              pred_loc_ok_q <= peek_receiving;
              pred_loc_q    <= {peek_common.rq_base, peek_common.rq_log_size, peek_common.rq_pi};
              pred_ci_q     <= peek_common.rq_ci;
            end
          end
        end
        PkPredict: begin
          pred_index_q <= pred_index;
          if (pred_want) begin
            peek_state_q <= PkProbe;
          end else begin
            peek_state_q <= PkIdle;
            scan_q       <= scan_q + 1'b1;
          end
        end
        // The address and the pair flag wait for the registered index,
        // because the count of older claims and the adds behind it do not
        // fit in one cycle together.
        PkProbe: begin
          pred_addr_q <= {pred_loc_q.base, 5'b0} + (HostAddrW'(pred_index_q & ring_mask) << $clog2(
              RecvWqeStride
          ));
          pred_pair_q <= ((pred_loc_q.pi - pred_index_q) > RingIdxW'(1)) &&
              ((pred_index_q & ring_mask) != ring_mask);
          if (probe_hit || (|second_match_pred)) begin
            peek_state_q <= PkIdle;
            scan_q       <= scan_q + 1'b1;
          end else begin
            peek_state_q <= PkFetch;
          end
        end
        PkFetch: begin
          if (peek_fetch_taken) begin
            peek_state_q <= PkIdle;
            scan_q       <= scan_q + 1'b1;
          end
        end
        default: peek_state_q <= PkIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // SRQ shadow, the last SRQ state the lock stage wrote
  // ---------------------------------------------------------------------------
  always_comb begin
    shadow_cleared = 1'b0;
    for (int unsigned port = 0; port < 2; port++) begin
      if (clear_valid_i[port] && clear_ring_i[port].srq &&
          clear_ring_i[port].num == QpnW'(shadow_num_q)) begin
        shadow_cleared = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
      shadow_num_q   <= '0;
      shadow_ctx_q   <= '0;
    end else if (shadow_cleared) begin
      shadow_valid_q <= 1'b0;
    end else if (srq_note_valid_i) begin
      shadow_valid_q <= 1'b1;
      shadow_num_q   <= srq_note_num_i;
      shadow_ctx_q   <= srq_note_ctx_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests: demand reads of the lock stage go first
  // ---------------------------------------------------------------------------
  assign demand_mask = RingIdxW'((32'd1 << wqe_loc_q.log_size) - 32'd1);

  always_comb begin
    demand_fetch = '0;
    demand_fetch.addr = {wqe_loc_q.base, 5'b0} +
        (HostAddrW'(wqe_key_q.index & demand_mask) << $clog2(RecvWqeStride));
    demand_fetch.pair = ((wqe_loc_q.pi - wqe_key_q.index) > RingIdxW'(1)) &&
        ((wqe_key_q.index & demand_mask) != demand_mask);
    demand_fetch.slot = head_q;
    demand_fetch.key = wqe_key_q;
  end

  assign fetch_load = !fetch_valid_q || rsp_dma_rd_req_ready_i;
  assign fetch_from_demand = (wqe_state_q == WsDemand);
  assign fetch_next = fetch_from_demand ? demand_fetch : peek_fetch;
  assign demand_taken = fetch_load && fetch_from_demand;
  assign peek_fetch_taken = fetch_load && !fetch_from_demand && (peek_state_q == PkFetch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_q       <= '0;
    end else if (fetch_load) begin
      fetch_valid_q <= demand_taken || peek_fetch_taken;
      if (demand_taken || peek_fetch_taken) begin
        fetch_q <= fetch_next;
      end
    end
  end

  always_comb begin
    rsp_dma_rd_req_o        = '0;
    rsp_dma_rd_req_o.addr   = fetch_q.addr;
    rsp_dma_rd_req_o.len    = fetch_q.pair ? PairBytes : OneBytes;
    rsp_dma_rd_req_o.cookie = DmaCookieW'(fetch_q.slot);
  end
  assign rsp_dma_rd_req_valid_o = fetch_valid_q;

  // ---------------------------------------------------------------------------
  // Read responses: the first WQE lands in its slot, the second in the cache
  // ---------------------------------------------------------------------------
  assign rsp_ours = dma_rd_rsp_valid_i && (dma_rd_rsp_i.client == DmaClientRwqe);
  assign rsp_slot = SlotW'(dma_rd_rsp_i.cookie);
  assign rsp_half = slot_half_q[rsp_slot];
  assign rsp_first_here = rsp_ours && (dma_rd_rsp_i.beat == '0);
  assign rsp_second_here = rsp_ours && slot_pair_q[rsp_slot] &&
      (dma_rd_rsp_i.beat == (rsp_half ? 6'd1 : 6'd0));
  // A WQE whose read failed keeps only its failed flag, so nothing of it is
  // used and the lock stage completes it in error
  assign rsp_first_bits = dma_rd_rsp_i.error ? {1'b1, RwqeHostW'(0)} :
      {1'b0, rsp_half ? dma_rd_rsp_i.data[RwqeHalfW+:RwqeHostW] : dma_rd_rsp_i.data[0+:RwqeHostW]};
  assign rsp_second_bits = dma_rd_rsp_i.error ? {1'b1, RwqeHostW'(0)} :
      {1'b0, rsp_half ? dma_rd_rsp_i.data[0+:RwqeHostW] : dma_rd_rsp_i.data[RwqeHalfW+:RwqeHostW]};

  cps_ram_1r1w #(
      .Depth(InFlight),
      .Width(RwqeW)
  ) u_landing (
      .clk      (clk),
      .wr_en_i  (rsp_first_here),
      .wr_addr_i(rsp_slot),
      .wr_data_i(rsp_first_bits),
      .rd_en_i  (wqe_own_hit || head_read || walk_read),
      .rd_addr_i((wqe_state_q == WsCheck) ? head_q : walk_read ? walk_slot : head_read_slot),
      .rd_data_o(landing_data)
  );

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q     <= '0;
      slot_claims_q    <= '0;
      slot_peeks_q     <= '0;
      slot_remote_q    <= '0;
      slot_cached_q    <= '0;
      slot_needs_wqe_q <= '0;
      slot_done_q      <= '0;
      slot_known_q     <= '0;
      slot_visible_q   <= '0;
      slot_busy_q      <= '0;
      slot_landed_q    <= '0;
      slot_pair_q      <= '0;
      slot_half_q      <= '0;
    end else begin
      for (int unsigned i = 0; i < InFlight; i++) begin
        // Intake and pop
        if (push_fire && tail_q == SlotW'(i)) begin
          slot_valid_q[i] <= 1'b1;
          slot_claims_q[i] <= op_claims(desc_i.bth.opcode[4:0]);
          slot_peeks_q[i] <= op_claims(
              desc_i.bth.opcode[4:0]
          ) || op_names_rkey(
              desc_i.bth.opcode[4:0]
          );
          slot_remote_q[i] <= op_names_rkey(desc_i.bth.opcode[4:0]);
          slot_cached_q[i] <= 1'b0;
          slot_needs_wqe_q[i] <= op_needs_wqe(desc_i.bth.opcode[4:0]);
          slot_done_q[i] <= 1'b0;
          slot_known_q[i] <= 1'b0;
          slot_visible_q[i] <= 1'b0;
          slot_landed_q[i] <= 1'b0;
        end else if (head_pop_i && head_q == SlotW'(i)) begin
          slot_valid_q[i] <= 1'b0;
        end

        // Scan
        if (scan_q == SlotW'(i)) begin
          if (peek_state_q == PkIdle && slot_valid_q[i] && !slot_done_q[i] && !slot_peeks_q[i]) begin
            slot_done_q[i] <= 1'b1;
          end
          if (peek_state_q == PkWait && peek_rsp_valid_i) begin
            slot_known_q[i] <= (peek_rsp_i.status == CtxRspOk);
            slot_done_q[i]  <= (peek_rsp_i.status != CtxRspOk);
          end
          if ((peek_state_q == PkPredict && !pred_want) ||
              (peek_state_q == PkProbe && (probe_hit || (|second_match_pred))) ||
              peek_fetch_taken) begin
            slot_done_q[i] <= 1'b1;
          end
          if (peek_state_q == PkProbe && (probe_hit || (|second_match_pred))) begin
            slot_cached_q[i] <= 1'b1;
          end
        end

        if (head_srq_done_i && head_q == SlotW'(i)) begin
          slot_visible_q[i] <= 1'b1;
        end

        // Reads
        if ((demand_taken || peek_fetch_taken) && fetch_next.slot == SlotW'(i)) begin
          slot_busy_q[i]   <= 1'b1;
          slot_landed_q[i] <= 1'b0;
          slot_pair_q[i]   <= fetch_next.pair && !clear_any;
          slot_half_q[i]   <= fetch_next.addr[$clog2(RecvWqeStride)];
        end else if (rsp_ours && dma_rd_rsp_i.last && rsp_slot == SlotW'(i)) begin
          slot_busy_q[i]   <= 1'b0;
          slot_landed_q[i] <= 1'b1;
        end else if (clear_any && slot_busy_q[i]) begin
          slot_pair_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < InFlight; i++) begin
      if (push_fire && tail_q == SlotW'(i)) begin
        slot_qpn_q[i] <= desc_i.qpn;
      end
      if (peek_state_q == PkWait && peek_rsp_valid_i && scan_q == SlotW'(i)) begin
        slot_queue_q[i] <= peek_queue;
        slot_pd_q[i]    <= peek_common.pd;
      end
      if (peek_state_q == PkProbe && scan_q == SlotW'(i)) begin
        slot_key_q[i] <= {pred_queue_q, pred_index_q};
      end
      if ((demand_taken || peek_fetch_taken) && fetch_next.slot == SlotW'(i)) begin
        slot_key_q[i]              <= fetch_next.key;
        slot_second_key_q[i].ring  <= fetch_next.key.ring;
        slot_second_key_q[i].index <= fetch_next.key.index + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WQE service for the lock stage
  // ---------------------------------------------------------------------------
  assign wqe_own_hit = (wqe_state_q == WsCheck) && slot_landed_q[head_q] &&
      !slot_busy_q[head_q] && (slot_key_q[head_q] == wqe_key_q);
  assign wqe_take = (wqe_state_q == WsCheck) && !wqe_own_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wqe_state_q      <= WsIdle;
      wqe_key_q        <= '0;
      wqe_loc_q        <= '0;
      wqe_from_cache_q <= 1'b0;
    end else begin
      unique case (wqe_state_q)
        WsIdle: begin
          if (wqe_req_valid_i) begin
            wqe_state_q <= WsCheck;
            wqe_key_q   <= wqe_req_key_i;
            wqe_loc_q   <= wqe_req_loc_i;
          end
        end
        WsCheck: begin
          if (wqe_own_hit || wqe_take_hit) begin
            wqe_state_q      <= WsData;
            wqe_from_cache_q <= !wqe_own_hit;
          end else if (!(|second_match_wqe)) begin
            wqe_state_q <= WsDemand;
          end
        end
        WsDemand: begin
          if (demand_taken) begin
            wqe_state_q <= WsWait;
          end
        end
        WsWait: begin
          if (!slot_busy_q[head_q]) begin
            wqe_state_q <= WsCheck;
          end
        end
        WsData:  wqe_state_q <= WsIdle;
        default: wqe_state_q <= WsIdle;
      endcase
    end
  end

  assign wqe_rsp_valid_o = (wqe_state_q == WsData);

  // ---------------------------------------------------------------------------
  // Key check walker. It follows the peeks in packet order and reads the
  // descriptor and the landed or cached WQE only in cycles that the head and
  // the WQE service leave free. The lock stage starts a packet only once the
  // walker has passed it, so every check of the head is asked for first.
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // length, R_Key and VA only
  rsp_desc_ram_t walk_stored;
  /* verilator lint_on UNUSEDSIGNAL */
  rwqe_t walk_wqe;
  logic [PktLenW-1:0] walk_len;

  assign walk_slot = head_q + SlotW'(walked_q);
  assign walk_has = (walked_q < count_q);
  assign head_walked_o = (walked_q != '0);
  assign walk_settled = slot_done_q[walk_slot] && !slot_busy_q[walk_slot];
  assign walk_cached = !slot_remote_q[walk_slot] && !slot_landed_q[walk_slot];
  assign walk_wants = slot_known_q[walk_slot] && (slot_remote_q[walk_slot] ||
      (slot_needs_wqe_q[walk_slot] && (slot_landed_q[walk_slot] || slot_cached_q[walk_slot])));
  assign head_may_read = head_loaded_q ? head_pop_soon_i : head_ready;
  assign walk_read = (walk_state_q == WkScan) && walk_has && walk_settled && walk_wants &&
      !head_may_read && (wqe_state_q != WsCheck);

  assign walk_stored = rsp_desc_ram_t'(desc_rd_bits);
  assign walk_wqe = slot_landed_q[walk_slot] ? landing_data : wqe_cache_data;
  assign walk_len = walk_stored.pay_len + (walk_stored.grh_place ? PktLenW'(GrhBytes) : '0);

  // A READ is checked over its whole range and an atomic over its 8 bytes,
  // as the lock stage asks
  logic walk_read_op;
  logic walk_atomic_op;

  assign walk_read_op   = (walk_stored.op == OpReadRequest);
  assign walk_atomic_op = (walk_stored.op == OpCompareSwap) || (walk_stored.op == OpFetchAdd);

  always_comb begin
    walk_form     = '0;
    walk_form.len = walk_len;
    walk_form.pd  = slot_pd_q[walk_slot];
    if (slot_remote_q[walk_slot]) begin
      walk_form.key                = walk_stored.ext[95:64];
      walk_form.va                 = walk_stored.ext[63:0];
      walk_form.remote             = 1'b1;
      walk_form.check              = walk_read_op || walk_atomic_op;
      walk_form.need.remote_read   = walk_read_op;
      walk_form.need.remote_atomic = walk_atomic_op;
      walk_form.need.remote_write  = !walk_read_op && !walk_atomic_op;
      if (walk_read_op) begin
        walk_form.len      = walk_stored.ext[96+:PktLenW];
        walk_form.len_high = walk_stored.ext[127:96+PktLenW];
      end else if (walk_atomic_op) begin
        walk_form.len = PktLenW'(AtomicW / 8);
      end
    end else begin
      walk_form.key              = walk_wqe.lkey;
      walk_form.va               = walk_wqe.laddr;
      walk_form.need.local_write = 1'b1;
    end
  end

  // A cached WQE that was replaced meanwhile gets no early check
  assign walk_form_ok = ({walk_form.len_high, walk_form.len} != '0) && (!walk_cached || walk_look_hit_q) &&
      (slot_remote_q[walk_slot] || (!walk_wqe.failed && walk_wqe.length >= 32'(walk_len)));

  assign early_valid_o = (walk_state_q == WkPush);
  assign early_req_o = walk_req_q;
  assign early_slot_o = walk_slot;
  assign early_qpn_o = slot_qpn_q[walk_slot];

  always_comb begin
    walk_step = 1'b0;
    unique case (walk_state_q)
      WkScan:  walk_step = walk_has && walk_settled && !walk_wants;
      WkForm:  walk_step = !walk_form_ok;
      WkPush:  walk_step = early_ready_i;
      default: walk_step = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WkScan;
      walked_q     <= '0;
      walk_req_q   <= '0;
    end else begin
      walked_q <= walked_q + CountW'(walk_step) - CountW'(head_pop_i);
      unique case (walk_state_q)
        WkScan: begin
          if (walk_read) begin
            walk_state_q <= WkForm;
          end
        end
        WkForm: begin
          walk_req_q <= walk_form;
          if (walk_form_ok) begin
            walk_state_q <= WkPush;
          end else begin
            walk_state_q <= WkScan;
          end
        end
        WkPush: begin
          if (early_ready_i) begin
            walk_state_q <= WkScan;
          end
        end
        default: walk_state_q <= WkScan;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_look_hit_q <= 1'b0;
    end else begin
      walk_look_hit_q <= walk_look_hit;
    end
  end
  assign wqe_rsp_data_o = wqe_from_cache_q ? wqe_cache_data : landing_now;

endmodule
