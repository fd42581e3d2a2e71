// Shared constants, encodings, host-memory layouts and inter-unit types
package cps_pkg;

  // ---------------------------------------------------------------------------
  // Widths and fixed sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned DataW = 512;
  localparam int unsigned KeepW = DataW / 8;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned HostAddrW = 64;
  localparam int unsigned AxiIdW = 5;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned LiteAddrW = 16;
  localparam int unsigned LiteDataW = 32;

  localparam int unsigned PsnW = 24;
  localparam int unsigned MsnW = 24;
  localparam int unsigned WireQpnW = 24;
  localparam int unsigned QpnW = 16;
  localparam int unsigned CqnW = 16;
  localparam int unsigned SrqnW = 16;
  localparam int unsigned AhnW = 16;
  localparam int unsigned PdW = 16;
  localparam int unsigned KeyW = 32;
  localparam int unsigned KeyIdxW = 24;
  localparam int unsigned PkeyW = 16;
  localparam int unsigned QkeyW = 32;
  localparam int unsigned LidW = 16;
  localparam int unsigned GidW = 128;
  localparam int unsigned RingIdxW = 16;
  localparam int unsigned MsgLenW = 32;
  localparam int unsigned PktLenW = 13;
  localparam int unsigned EpochW = 8;
  localparam int unsigned ImmW = 32;
  localparam int unsigned AtomicW = 64;
  localparam int unsigned TickW = 16;
  // Timer ticks. A timeout of 2^31 ticks must stay within half the counter's range.
  localparam int unsigned TimeW = 33;
  localparam int unsigned ExpiryW = 27;

  localparam int unsigned CtxBankW = 256;
  localparam int unsigned CtxBanks = 3;
  localparam int unsigned CtxLineW = CtxBankW * CtxBanks;

  localparam int unsigned MaxMtuBytes = 4096;
  localparam int unsigned MaxInlineBytes = 64;
  localparam int unsigned PsnWindow = 256;
  localparam int unsigned AckReqInterval = 64;
  localparam int unsigned SentWqeLimit = 8;
  localparam int unsigned MaxRdAtomic = 16;
  localparam int unsigned PrefetchWqes = 2;
  localparam int unsigned WqeStoreEntries = 160;
  localparam int unsigned WqeStoreIdxW = $clog2(WqeStoreEntries);
  localparam int unsigned ResidencyQuantum = 16;

  localparam int unsigned GidEntries = 16;
  localparam int unsigned GidIdxW = $clog2(GidEntries);
  localparam int unsigned PkeyEntries = 16;
  localparam int unsigned PkeyIdxW = $clog2(PkeyEntries);

  localparam int unsigned RxBufWords = 256;
  localparam int unsigned RxBufAddrW = $clog2(RxBufWords);
  localparam int unsigned RxPktSlots = 64;
  localparam int unsigned RxPktIdxW = $clog2(RxPktSlots);
  localparam int unsigned RxBufRdLatency = 2;
  localparam int unsigned Crc512Latency = 6;

  localparam int unsigned LandSlots = 384;
  localparam int unsigned LandSlotW = $clog2(LandSlots);
  localparam int unsigned LandReserveSlots = MaxMtuBytes / BeatBytes + 1;
  localparam int unsigned PayTickets = 128;
  localparam int unsigned PayTicketW = $clog2(PayTickets);
  localparam int unsigned ReadTags = 32;
  localparam int unsigned MaxBurstBeats = 64;

  localparam int unsigned AhCacheEntries = 32;
  localparam int unsigned KeyCacheEntries = 32;
  localparam int unsigned RecvWqeCacheEntries = 32;
  localparam int unsigned ReadWindowEntries = 32;
  localparam int unsigned ReplayEntries = 16;
  localparam int unsigned AtomicLockEntries = 8;
  localparam int unsigned TimerBuckets = 32;

  // Host-memory strides in bytes
  localparam int unsigned QpcStride = 128;
  localparam int unsigned CqcStride = 32;
  localparam int unsigned SrqcStride = 32;
  localparam int unsigned AhStride = 32;
  localparam int unsigned SendWqeStride = 128;
  localparam int unsigned RecvWqeStride = 32;
  localparam int unsigned CqeStride = 32;
  localparam int unsigned KeyStride = 64;
  localparam int unsigned PteStride = 8;
  localparam int unsigned RespRingStride = 32;
  localparam int unsigned DeferStride = 4;
  localparam int unsigned EventStride = 16;

  // ---------------------------------------------------------------------------
  // IBA encodings (opcodes and AETH syndromes as named in scapy's RoCE layer
  // and tshark's InfiniBand dissector)
  // ---------------------------------------------------------------------------
  typedef logic [7:0] ib_opcode_t;

  localparam logic [2:0] TransRc = 3'b000;
  localparam logic [2:0] TransUc = 3'b001;
  localparam logic [2:0] TransRd = 3'b010;
  localparam logic [2:0] TransUd = 3'b011;

  localparam logic [4:0] OpSendFirst = 5'h00;
  localparam logic [4:0] OpSendMiddle = 5'h01;
  localparam logic [4:0] OpSendLast = 5'h02;
  localparam logic [4:0] OpSendLastImm = 5'h03;
  localparam logic [4:0] OpSendOnly = 5'h04;
  localparam logic [4:0] OpSendOnlyImm = 5'h05;
  localparam logic [4:0] OpWriteFirst = 5'h06;
  localparam logic [4:0] OpWriteMiddle = 5'h07;
  localparam logic [4:0] OpWriteLast = 5'h08;
  localparam logic [4:0] OpWriteLastImm = 5'h09;
  localparam logic [4:0] OpWriteOnly = 5'h0a;
  localparam logic [4:0] OpWriteOnlyImm = 5'h0b;
  localparam logic [4:0] OpReadRequest = 5'h0c;
  localparam logic [4:0] OpReadRespFirst = 5'h0d;
  localparam logic [4:0] OpReadRespMiddle = 5'h0e;
  localparam logic [4:0] OpReadRespLast = 5'h0f;
  localparam logic [4:0] OpReadRespOnly = 5'h10;
  localparam logic [4:0] OpAcknowledge = 5'h11;
  localparam logic [4:0] OpAtomicAck = 5'h12;
  localparam logic [4:0] OpCompareSwap = 5'h13;
  localparam logic [4:0] OpFetchAdd = 5'h14;
  localparam logic [4:0] OpSendLastInv = 5'h16;
  localparam logic [4:0] OpSendOnlyInv = 5'h17;

  // AETH syndrome: bits 7:5 select the kind, bits 4:0 carry credits,
  // the RNR timer or the NAK code
  localparam logic [2:0] AethAck = 3'b000;
  localparam logic [2:0] AethRnrNak = 3'b001;
  localparam logic [2:0] AethNak = 3'b011;

  localparam logic [4:0] NakPsnSeqError = 5'd0;
  localparam logic [4:0] NakInvalidRequest = 5'd1;
  localparam logic [4:0] NakRemoteAccess = 5'd2;
  localparam logic [4:0] NakRemoteOperational = 5'd3;
  localparam logic [4:0] NakInvalidRdRequest = 5'd4;

  localparam logic [4:0] CreditInvalid = 5'h1f;

  // LRH, GRH and BTH constants
  localparam logic [3:0] LrhLver = 4'h0;
  localparam logic [1:0] LnhIbaLocal = 2'b10;
  localparam logic [1:0] LnhIbaGlobal = 2'b11;
  localparam logic [3:0] GrhIpVer = 4'h6;
  localparam logic [7:0] GrhNextHdrIba = 8'h1b;
  localparam logic [3:0] BthTver = 4'h0;

  localparam int unsigned LrhBytes = 8;
  localparam int unsigned GrhBytes = 40;
  localparam int unsigned BthBytes = 12;
  localparam int unsigned RethBytes = 16;
  localparam int unsigned DethBytes = 8;
  localparam int unsigned AtomicEthBytes = 28;
  localparam int unsigned AethBytes = 4;
  localparam int unsigned AtomicAckEthBytes = 8;
  localparam int unsigned ImmDtBytes = 4;
  localparam int unsigned IethBytes = 4;
  localparam int unsigned IcrcBytes = 4;

  // Wire header layouts. These are network byte order, so field order here is
  // the order on the wire (first field first), and a header is laid into a
  // beat with its first byte at tdata[7:0].
  typedef struct packed {
    logic [3:0] vl;
    logic [3:0] lver;
    logic [3:0] sl;
    logic [1:0] rsvd0;
    logic [1:0] lnh;
    logic [LidW-1:0] dlid;
    logic [4:0] rsvd1;
    logic [10:0] pkt_len;
    logic [LidW-1:0] slid;
  } lrh_t;

  typedef struct packed {
    logic [3:0] ip_ver;
    logic [7:0] tclass;
    logic [19:0] flow_label;
    logic [15:0] pay_len;
    logic [7:0] next_hdr;
    logic [7:0] hop_limit;
    logic [GidW-1:0] sgid;
    logic [GidW-1:0] dgid;
  } grh_t;

  typedef struct packed {
    ib_opcode_t opcode;
    logic se;
    logic mig_req;
    logic [1:0] pad_cnt;
    logic [3:0] tver;
    logic [PkeyW-1:0] pkey;
    logic [7:0] rsvd0;
    logic [WireQpnW-1:0] dest_qp;
    logic ack_req;
    logic [6:0] rsvd1;
    logic [PsnW-1:0] psn;
  } bth_t;

  typedef struct packed {
    logic [63:0] va;
    logic [KeyW-1:0] rkey;
    logic [31:0] dma_len;
  } reth_t;

  typedef struct packed {
    logic [QkeyW-1:0] qkey;
    logic [7:0] rsvd;
    logic [WireQpnW-1:0] src_qp;
  } deth_t;

  typedef struct packed {
    logic [63:0] va;
    logic [KeyW-1:0] rkey;
    logic [AtomicW-1:0] swap_add;
    logic [AtomicW-1:0] compare;
  } atomic_eth_t;

  typedef struct packed {
    logic [7:0] syndrome;
    logic [MsnW-1:0] msn;
  } aeth_t;

  // ---------------------------------------------------------------------------
  // Engine encodings
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    QpsReset = 3'd0,
    QpsInit  = 3'd1,
    QpsRtr   = 3'd2,
    QpsRts   = 3'd3,
    QpsSqd   = 3'd4,
    QpsSqe   = 3'd5,
    QpsErr   = 3'd6
  } qp_state_e;

  typedef enum logic [1:0] {
    SvcRc = 2'd0,
    SvcUc = 2'd1,
    SvcUd = 2'd2
  } svc_e;

  // IBA MTU code: 1 = 256 B up to 5 = 4096 B
  typedef logic [2:0] mtu_code_t;

  typedef enum logic [3:0] {
    WqeSend     = 4'd0,
    WqeSendImm  = 4'd1,
    WqeSendInv  = 4'd2,
    WqeWrite    = 4'd3,
    WqeWriteImm = 4'd4,
    WqeRead     = 4'd5,
    WqeCmpSwap  = 4'd6,
    WqeFetchAdd = 4'd7,
    WqeLocalInv = 4'd8
  } wqe_op_e;

  typedef enum logic [7:0] {
    CqeOpSend         = 8'd0,
    CqeOpWrite        = 8'd1,
    CqeOpRead         = 8'd2,
    CqeOpCmpSwap      = 8'd3,
    CqeOpFetchAdd     = 8'd4,
    CqeOpLocalInv     = 8'd5,
    CqeOpRecv         = 8'h80,
    CqeOpRecvWriteImm = 8'h81
  } cqe_op_e;

  // Completion status values follow the ibverbs numbering
  typedef enum logic [7:0] {
    StSuccess        = 8'd0,
    StLocLenErr      = 8'd1,
    StLocQpOpErr     = 8'd2,
    StLocProtErr     = 8'd4,
    StWrFlushErr     = 8'd5,
    StBadRespErr     = 8'd7,
    StLocAccessErr   = 8'd8,
    StRemInvReqErr   = 8'd9,
    StRemAccessErr   = 8'd10,
    StRemOpErr       = 8'd11,
    StRetryExcErr    = 8'd12,
    StRnrRetryExcErr = 8'd13
  } cqe_status_e;

  // Access rights, as held in a key entry and as asked for by a lookup
  typedef struct packed {
    logic remote_atomic;
    logic remote_read;
    logic remote_write;
    logic local_write;
  } access_t;

  typedef enum logic [1:0] {
    KeyStateFree    = 2'd0,
    KeyStateValid   = 2'd1,
    KeyStateInvalid = 2'd2
  } key_state_e;

  typedef enum logic [2:0] {
    KeyOk         = 3'd0,
    KeyErrIndex   = 3'd1,
    KeyErrState   = 3'd2,
    KeyErrPd      = 3'd3,
    KeyErrRights  = 3'd4,
    KeyErrBounds  = 3'd5,
    KeyErrKeyByte = 3'd6,
    KeyErrHost    = 3'd7
  } key_status_e;

  // ---------------------------------------------------------------------------
  // Host-memory layouts, little-endian. The last field of each struct is at
  // byte 0, so struct bit i is bit (i mod 8) of byte (i / 8).
  // ---------------------------------------------------------------------------

  // QP context, common bank (bytes 0-31 of the 128 B entry)
  // The responder depth is the QP's negotiated number of responder
  // resources; zero, or a value above RESP_RESOURCES, means RESP_RESOURCES.
  // resp_res_tail is the resource ring slot that the next new READ or atomic
  // takes.
  typedef struct packed {
    logic [6:0] rsvd;
    logic flush_failed;
    logic flush_claim;
    logic flush_owed;
    logic [3:0] flush_cause;
    logic [4:0] resp_depth;
    logic [3:0] resp_res_tail;
    logic [4:0] resp_res_used;
    logic [4:0] min_rnr_timer;
    logic sig_all;
    logic in_defer_ring;
    logic use_srq;
    logic [SrqnW-1:0] srqn;
    logic [CqnW-1:0] send_cqn;
    logic [CqnW-1:0] recv_cqn;
    logic [RingIdxW-1:0] rq_ci;
    logic [RingIdxW-1:0] rq_pi;
    logic [4:0] rq_log_size;
    logic [HostAddrW-1:5] rq_base;
    logic [EpochW-1:0] epoch;
    logic [PdW-1:0] pd;
    logic [AhnW-1:0] ahn;
    logic [WireQpnW-1:0] remote_qpn;
    logic [PkeyIdxW-1:0] pkey_index;
    mtu_code_t mtu;
    svc_e svc;
    qp_state_e state;
  } qpc_common_t;

  // QP context, requester bank (bytes 32-63)
  // park_started counts the WQEs from send_idx that a parked QP had started,
  // and timer_park marks a park that took the transport timeout early.
  typedef struct packed {
    logic [3:0] park_started;
    logic timer_park;
    logic implicit_nak;
    logic [ExpiryW-1:0] expiry_tick;
    logic timer_armed;
    logic rnr_wait;
    logic [4:0] timeout;
    logic [2:0] rnr_retry_left;
    logic [2:0] retry_left;
    logic [2:0] rnr_retry_init;
    logic [2:0] retry_init;
    logic [4:0] max_rd_atomic;
    logic [8:0] act_idx;
    logic active;
    logic [MsgLenW-2:0] send_offset;
    logic [RingIdxW-1:0] send_idx;
    logic [PsnW-1:0] una_psn;
    logic [PsnW-1:0] next_psn;
    logic [RingIdxW-1:0] sq_ci;
    logic [RingIdxW-1:0] sq_pi;
    logic [4:0] sq_log_size;
    logic [HostAddrW-1:7] sq_base;
  } qpc_req_t;

  // An expiry in the requester bank. With bit 26 clear it holds tick bits 25:0
  // of an expiry less than 2^25 ticks from now. With bit 26 set it holds tick
  // bits 32:7, rounded up, which timeouts of 2^25 ticks and more use.
  localparam int unsigned ExpiryValueW = ExpiryW - 1;
  localparam int unsigned ExpiryShift = TimeW - ExpiryValueW;

  function automatic logic [ExpiryW-1:0] expiry_pack(logic [TimeW-1:0] expiry, logic coarse);
    logic [TimeW-1:0] rounded;
    rounded = expiry + TimeW'((1 << ExpiryShift) - 1);
    return coarse ? {1'b1, rounded[TimeW-1:ExpiryShift]} : {1'b0, expiry[ExpiryValueW-1:0]};
  endfunction

  function automatic logic [TimeW-1:0] expiry_unpack(logic [ExpiryW-1:0] expiry,
                                                     logic [TimeW-1:0] now);
    logic [ExpiryValueW-1:0] value;
    logic [ExpiryValueW-1:0] now_low;
    logic [ExpiryValueW-1:0] ahead;
    logic [ ExpiryShift-1:0] high;
    value   = expiry[ExpiryValueW-1:0];
    now_low = now[ExpiryValueW-1:0];
    ahead   = value - now_low;
    high    = now[TimeW-1:ExpiryValueW];
    if (!ahead[ExpiryValueW-1] && value < now_low) begin
      high = high + 1'b1;
    end else if (ahead[ExpiryValueW-1] && value > now_low) begin
      high = high - 1'b1;
    end
    return expiry[ExpiryW-1] ? {value, {ExpiryShift{1'b0}}} : {high, value};
  endfunction

  // The expiry lies after tick t, across the wrap
  function automatic logic expiry_after(logic [ExpiryW-1:0] expiry, logic [TimeW-1:0] t);
    logic [ExpiryValueW-1:0] distance;
    distance = expiry[ExpiryValueW-1:0] -
        (expiry[ExpiryW-1] ? t[TimeW-1:ExpiryShift] : t[ExpiryValueW-1:0]);
    return ~distance[ExpiryValueW-1] & (distance != '0);
  endfunction

  // QP context, responder bank (bytes 64-95)
  typedef struct packed {
    logic [8:0] rsvd;
    // Cause of an RC error whose NAK went to the read responder, posted when
    // the NAK has started
    logic [3:0] err_cause;
    logic owed_ack;
    logic nak_suppress;
    logic rnr_suppress;
    logic [1:0] place_kind;
    // On RC and UC, bits 15:0 hold the receive WQE index that the SEND in
    // progress claimed; only UD QPs check a Q_Key
    logic [QkeyW-1:0] qkey;
    logic [MsgLenW-2:0] recv_bytes;
    logic [MsgLenW-2:0] place_remain;
    logic [KeyW-1:0] place_key;
    logic [63:0] place_va;
    logic [MsnW-1:0] msn;
    logic [PsnW-1:0] epsn;
  } qpc_resp_t;

  typedef struct packed {
    qpc_resp_t resp;
    qpc_req_t req;
    qpc_common_t common;
  } qpc_t;

  localparam logic [1:0] PlaceIdle = 2'd0;
  localparam logic [1:0] PlaceSend = 2'd1;
  localparam logic [1:0] PlaceWrite = 2'd2;

  // CQ context (32 B)
  typedef struct packed {
    logic [132:0] rsvd;
    logic [7:0] eqn;
    logic [1:0] arm;
    logic in_error;
    logic [RingIdxW-1:0] disc_count;
    logic [RingIdxW-1:0] ci;
    logic [RingIdxW-1:0] pi;
    logic [4:0] log_size;
    logic [HostAddrW-1:5] base;
  } cqc_t;

  localparam logic [1:0] CqArmNone = 2'd0;
  localparam logic [1:0] CqArmAny = 2'd1;
  localparam logic [1:0] CqArmSolicited = 2'd2;

  // SRQ context (32 B)
  typedef struct packed {
    logic [126:0] rsvd;
    logic valid;
    logic [PdW-1:0] pd;
    logic [RingIdxW-1:0] limit;
    logic [RingIdxW-1:0] ci;
    logic [RingIdxW-1:0] pi;
    logic [4:0] log_size;
    logic [HostAddrW-1:5] base;
  } srqc_t;

  // Address handle (32 B)
  typedef struct packed {
    logic [56:0] rsvd;
    logic [7:0] hop_limit;
    logic [7:0] tclass;
    logic [19:0] flow_label;
    logic [GidW-1:0] dgid;
    logic [GidIdxW-1:0] sgid_index;
    logic grh;
    logic [2:0] rsvd1;
    logic [6:0] src_path_bits;
    logic [3:0] sl;
    logic [LidW-1:0] dlid;
  } ah_t;

  // Send WQE (64 B), followed in the ring by a 64 B inline payload slot
  typedef struct packed {
    logic [15:0] rsvd0;
    logic [AhnW-1:0] ud_ahn;
    logic [QkeyW-1:0] ud_qkey;
    logic [7:0] rsvd1;
    logic [WireQpnW-1:0] ud_remote_qpn;
    logic [AtomicW-1:0] compare;
    logic [AtomicW-1:0] swap_add;
    logic [63:0] raddr;
    logic [KeyW-1:0] rkey;
    logic [63:0] laddr;
    logic [KeyW-1:0] lkey;
    logic [ImmW-1:0] imm_inv;
    logic [MsgLenW-1:0] length;
    logic [15:0] rsvd2;
    logic fence;
    logic inline_data;
    logic solicited;
    logic signaled;
    logic [3:0] rsvd3;
    logic [3:0] rsvd4;
    wqe_op_e opcode;
  } send_wqe_t;

  // Receive WQE (32 B), one scatter entry
  typedef struct packed {
    logic [127:0] rsvd;
    logic [MsgLenW-1:0] length;
    logic [KeyW-1:0] lkey;
    logic [63:0] laddr;
  } recv_wqe_t;

  // Receive CQE number of the responder, which the DMA looks up when the CQE
  // write leaves its park, so that a placement write failed after the CQE was
  // handed on still gives it status 4. The tag rides in reserved CQE bits and
  // is zeroed before the write.
  localparam int unsigned CqeNumW = 7;
  localparam int unsigned CqeNums = 1 << CqeNumW;

  typedef struct packed {
    logic valid;
    logic [CqeNumW-1:0] num;
  } place_tag_t;

  // CQE (32 B). The owner bit flips on every pass of the ring.
  typedef struct packed {
    logic owner;
    logic [6:0] rsvd0;
    logic [63:0] rsvd1;
    place_tag_t place_tag;
    logic [3:0] rsvd2;
    logic [PkeyIdxW-1:0] pkey_index;
    logic [3:0] sl;
    logic [3:0] rsvd3;
    logic [LidW-1:0] slid;
    logic [WireQpnW-1:0] src_qp;
    logic [ImmW-1:0] imm_inv;
    logic [MsgLenW-1:0] byte_len;
    logic [RingIdxW-1:0] wqe_idx;
    logic [QpnW-1:0] qpn;
    logic [2:0] rsvd4;
    logic grh;
    logic solicited;
    logic is_recv;
    logic inv_valid;
    logic imm_valid;
    cqe_status_e status;
    cqe_op_e opcode;
  } cqe_t;

  // Memory key table entry (64 B)
  typedef struct packed {
    logic [263:0] rsvd;
    logic [63:0] pt_addr;
    logic [63:0] length;
    logic [63:0] base_va;
    logic [7:0] generation;
    logic [6:0] rsvd1;
    logic page_2m;
    logic [3:0] rsvd2;
    access_t rights;
    logic [5:0] rsvd3;
    key_state_e state;
    logic [PdW-1:0] pd;
    logic [7:0] key_byte;
  } key_entry_t;

  // Page-table entry (8 B): physical address of the page, low bits zero
  typedef logic [63:0] pte_t;

  // Event queue entry (16 B)
  typedef enum logic [7:0] {
    EvCompletion         = 8'h00,
    EvCqError            = 8'h01,
    EvQpFatal            = 8'h02,
    EvSqDrained          = 8'h03,
    EvSrqLimit           = 8'h04,
    EvLastWqeReached     = 8'h05,
    EvDeferRingError     = 8'h06,
    EvDeferReadRingError = 8'h07
  } event_type_e;

  typedef struct packed {
    logic owner;
    logic [62:0] rsvd;
    logic [27:0] rsvd1;
    logic [3:0] cause;
    logic [23:0] number;
    event_type_e event_type;
  } event_t;

  localparam int unsigned EqLogSizeW = 4;

  // Event queues, selected by bits EqnW-1:0 of a CQ context's eqn. Their
  // registers repeat every RegEqStride bytes from RegEqBaseLo, and the window
  // below the GID table holds four.
  localparam int unsigned NumEqs = 4;
  localparam int unsigned EqnW = $clog2(NumEqs);

  // Deferred ring entry (4 B)
  typedef struct packed {
    logic [15:0] rsvd;
    logic [QpnW-1:0] qpn;
  } defer_entry_t;

  // Responder resource ring entry (32 B). A READ keeps its VA in va_orig,
  // an atomic its original value once done.
  typedef struct packed {
    logic [71:0] rsvd;
    logic [4:0] nak_code;
    logic atomic;
    logic [1:0] state;
    logic [PsnW-1:0] psn;
    logic [MsnW-1:0] msn;
    logic [63:0] va_orig;
    logic [KeyW-1:0] rkey;
    logic [31:0] len;
  } resp_slot_t;

  localparam logic [1:0] RespSlotEmpty = 2'd0;
  localparam logic [1:0] RespSlotPending = 2'd1;
  localparam logic [1:0] RespSlotDone = 2'd2;

  // ---------------------------------------------------------------------------
  // AXI4-Lite register map (byte offsets)
  // ---------------------------------------------------------------------------
  // Deferred request ring of the read responder: 2^n entries, n up to 16
  localparam int unsigned DeferReadLogW = 5;
  localparam int unsigned DeferReadLogMax = 16;

  localparam logic [LiteAddrW-1:0] RegId = 16'h0000;
  localparam logic [LiteAddrW-1:0] RegCtrl = 16'h0004;
  localparam logic [LiteAddrW-1:0] RegStatus = 16'h0008;
  localparam logic [LiteAddrW-1:0] RegPortLid = 16'h0010;
  localparam logic [LiteAddrW-1:0] RegQpLimit = 16'h0014;
  localparam logic [LiteAddrW-1:0] RegTimerTick = 16'h0018;
  localparam logic [LiteAddrW-1:0] RegRecoveryLead = 16'h001c;
  localparam logic [LiteAddrW-1:0] RegDeferReadLogSize = 16'h0024;
  localparam logic [LiteAddrW-1:0] RegQpcBaseLo = 16'h0040;
  localparam logic [LiteAddrW-1:0] RegQpcBaseHi = 16'h0044;
  localparam logic [LiteAddrW-1:0] RegCqcBaseLo = 16'h0048;
  localparam logic [LiteAddrW-1:0] RegCqcBaseHi = 16'h004c;
  localparam logic [LiteAddrW-1:0] RegSrqcBaseLo = 16'h0050;
  localparam logic [LiteAddrW-1:0] RegSrqcBaseHi = 16'h0054;
  localparam logic [LiteAddrW-1:0] RegAhBaseLo = 16'h0058;
  localparam logic [LiteAddrW-1:0] RegAhBaseHi = 16'h005c;
  localparam logic [LiteAddrW-1:0] RegKeyBaseLo = 16'h0060;
  localparam logic [LiteAddrW-1:0] RegKeyBaseHi = 16'h0064;
  localparam logic [LiteAddrW-1:0] RegRespRingBaseLo = 16'h0068;
  localparam logic [LiteAddrW-1:0] RegRespRingBaseHi = 16'h006c;
  localparam logic [LiteAddrW-1:0] RegDeferSendBaseLo = 16'h0070;
  localparam logic [LiteAddrW-1:0] RegDeferSendBaseHi = 16'h0074;
  localparam logic [LiteAddrW-1:0] RegDeferReadBaseLo = 16'h0078;
  localparam logic [LiteAddrW-1:0] RegDeferReadBaseHi = 16'h007c;
  localparam logic [LiteAddrW-1:0] RegEqBaseLo = 16'h0080;
  localparam logic [LiteAddrW-1:0] RegEqBaseHi = 16'h0084;
  localparam logic [LiteAddrW-1:0] RegEqCtrl = 16'h0088;
  localparam logic [LiteAddrW-1:0] RegEqCi = 16'h008c;
  localparam logic [LiteAddrW-1:0] RegMsiAddrLo = 16'h0090;
  localparam logic [LiteAddrW-1:0] RegMsiAddrHi = 16'h0094;
  localparam logic [LiteAddrW-1:0] RegMsiData = 16'h0098;
  localparam logic [LiteAddrW-1:0] RegEqStride = 16'h0020;
  localparam logic [LiteAddrW-1:0] RegGidBase = 16'h0100;
  localparam logic [LiteAddrW-1:0] RegPkeyBase = 16'h0200;
  localparam logic [LiteAddrW-1:0] RegSqDoorbell = 16'h0400;
  localparam logic [LiteAddrW-1:0] RegRqDoorbell = 16'h0404;
  localparam logic [LiteAddrW-1:0] RegSrqDoorbell = 16'h0408;
  localparam logic [LiteAddrW-1:0] RegCqDoorbell = 16'h040c;
  localparam logic [LiteAddrW-1:0] RegCqArm = 16'h0410;
  localparam logic [LiteAddrW-1:0] RegSrqArm = 16'h0414;
  localparam logic [LiteAddrW-1:0] RegCmdOpcode = 16'h0500;
  localparam logic [LiteAddrW-1:0] RegCmdObject = 16'h0504;
  localparam logic [LiteAddrW-1:0] RegCmdParamLo = 16'h0508;
  localparam logic [LiteAddrW-1:0] RegCmdParamHi = 16'h050c;
  localparam logic [LiteAddrW-1:0] RegCmdStatus = 16'h0510;
  localparam logic [LiteAddrW-1:0] RegCmdResult = 16'h0514;
  localparam logic [LiteAddrW-1:0] RegCounterBase = 16'h0800;

  localparam logic [31:0] EngineId = 32'h4350_0100;

  typedef enum logic [7:0] {
    CmdNop        = 8'h00,
    CmdCreateQp   = 8'h01,
    CmdModifyQp   = 8'h02,
    CmdDestroyQp  = 8'h03,
    CmdCreateCq   = 8'h04,
    CmdDestroyCq  = 8'h05,
    CmdCreateSrq  = 8'h06,
    CmdDestroySrq = 8'h07,
    CmdCreateAh   = 8'h08,
    CmdDestroyAh  = 8'h09,
    CmdDeregMr    = 8'h0a,
    CmdQueryQp    = 8'h0b,
    CmdRequeueQp  = 8'h0c
  } cmd_opcode_e;

  typedef enum logic [7:0] {
    CmdStIdle      = 8'h00,
    CmdStBusy      = 8'h01,
    CmdStOk        = 8'h02,
    CmdStBadOpcode = 8'h10,
    CmdStBadObject = 8'h11,
    CmdStBadState  = 8'h12,
    CmdStBadParam  = 8'h13,
    CmdStHostError = 8'h14
  } cmd_status_e;

  // Modify-QP parameter block (128 B in host memory, named by CMD_PARAM)
  typedef struct packed {
    qpc_resp_t resp;
    qpc_req_t req;
    qpc_common_t common;
    logic [255:0] mask;
  } modify_qp_param_t;

  // Drop counters, in counter-register order
  typedef enum logic [4:0] {
    CntRxPackets       = 5'd0,
    CntTxPackets       = 5'd1,
    CntDropIcrc        = 5'd2,
    CntDropLinkBad     = 5'd3,
    CntDropHeader      = 5'd4,
    CntDropDlid        = 5'd5,
    CntDropDgid        = 5'd6,
    CntDropPkey        = 5'd7,
    CntDropQkey        = 5'd8,
    CntDropQpState     = 5'd9,
    CntDropOpcode      = 5'd10,
    CntDropDestQp      = 5'd11,
    CntDropUnsupported = 5'd13,
    CntAckQueueFull    = 5'd14,
    CntDupRequests     = 5'd15,
    CntSeqNaks         = 5'd16,
    CntRnrNaks         = 5'd17,
    CntCqDiscards      = 5'd18,
    CntStaleJobs       = 5'd19,
    CntDoorbellDrops   = 5'd20,
    CntAckDrops        = 5'd21,
    CntTimeouts        = 5'd22,
    CntRewinds         = 5'd23,
    CntRnrWaits        = 5'd24,
    CntHostErrors      = 5'd25,
    CntEventDrops      = 5'd26,
    CntDupDrops        = 5'd27
  } counter_e;
  localparam int unsigned NumCounters = 28;
  localparam int unsigned CounterW = 32;

  // ---------------------------------------------------------------------------
  // Configuration shared with the units (held in the doorbell unit)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NumEqs-1:0][HostAddrW-1:0] eq_base;
    logic [NumEqs-1:0][EqLogSizeW-1:0] eq_log_size;
    logic [NumEqs-1:0][RingIdxW-1:0] eq_ci;
    logic [NumEqs-1:0] eq_enable;
    logic [NumEqs-1:0] msi_enable;
    logic [NumEqs-1:0][HostAddrW-1:0] msi_addr;
    logic [NumEqs-1:0][31:0] msi_data;
    logic [LidW-1:0] lid;
    logic [2:0] lmc;
    logic [QpnW:0] qp_limit;
    logic [TickW-1:0] timer_tick;
    logic [TickW-1:0] recovery_lead;
    logic [HostAddrW-1:0] qpc_base;
    logic [HostAddrW-1:0] cqc_base;
    logic [HostAddrW-1:0] srqc_base;
    logic [HostAddrW-1:0] ah_base;
    logic [HostAddrW-1:0] key_base;
    logic [HostAddrW-1:0] resp_ring_base;
    logic [HostAddrW-1:0] defer_send_base;
    logic [HostAddrW-1:0] defer_read_base;
    logic [DeferReadLogW-1:0] defer_read_log_size;
    logic enable;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Context cache ports
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CtxKindQp  = 2'd0,
    CtxKindCq  = 2'd1,
    CtxKindSrq = 2'd2,
    CtxKindAh  = 2'd3
  } ctx_kind_e;

  typedef enum logic [3:0] {
    CtxOpLock        = 4'd0,
    CtxOpWriteUnlock = 4'd1,
    CtxOpUnlock      = 4'd2,
    CtxOpPeek        = 4'd3,
    CtxOpPin         = 4'd4,
    CtxOpUnpin       = 4'd5,
    CtxOpCreate      = 4'd6,
    CtxOpFlush       = 4'd7,
    CtxOpWrite       = 4'd8
  } ctx_op_e;

  localparam int unsigned CtxLineIdW = 10;

  typedef struct packed {
    ctx_op_e op;
    ctx_kind_e kind;
    logic [QpnW-1:0] num;
    logic [CtxLineIdW-1:0] line;
    logic [CtxBanks-1:0] wr_banks;
    logic [CtxLineW-1:0] wdata;
  } ctx_req_t;

  typedef enum logic [1:0] {
    CtxRspOk     = 2'd0,
    CtxRspNoPin  = 2'd1,
    CtxRspBadNum = 2'd2,
    CtxRspMiss   = 2'd3
  } ctx_rsp_status_e;

  typedef struct packed {
    ctx_rsp_status_e status;
    logic [CtxLineIdW-1:0] line;
    logic [CtxLineW-1:0] rdata;
  } ctx_rsp_t;

  typedef struct packed {logic [AhnW-1:0] ahn;} ah_req_t;

  // A QP or CQ context whose host read or write-back failed
  typedef struct packed {
    ctx_kind_e kind;
    logic [QpnW-1:0] num;
  } ctx_host_err_t;

  typedef struct packed {
    logic bad;
    ah_t  ah;
  } ah_rsp_t;

  // ---------------------------------------------------------------------------
  // DMA ports
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    DmaClientCtx   = 4'd0,
    DmaClientWqe   = 4'd1,
    DmaClientPay   = 4'd2,
    DmaClientRwqe  = 4'd3,
    DmaClientKey   = 4'd4,
    DmaClientCmd   = 4'd5,
    DmaClientRing  = 4'd6,
    DmaClientPlace = 4'd7,
    DmaClientCqe   = 4'd8,
    DmaClientEvent = 4'd9,
    DmaClientRdr   = 4'd10
  } dma_client_e;

  localparam int unsigned DmaCookieW = 12;
  localparam int unsigned DmaRdLenW = 13;

  // Direct-landing read: the data returns on the response bus to its client
  typedef struct packed {
    logic [HostAddrW-1:0] addr;
    logic [DmaRdLenW-1:0] len;
    logic [DmaCookieW-1:0] cookie;
    logic land_odd;
  } dma_rd_req_t;

  typedef struct packed {
    dma_client_e client;
    logic [DmaCookieW-1:0] cookie;
    logic [5:0] beat;
    logic last;
    logic ticket_valid;
    logic [PayTicketW-1:0] ticket;
    logic [DataW-1:0] data;
    logic error;
  } dma_rd_rsp_t;

  // Payload read into the landing buffer, up to two physical segments
  typedef struct packed {
    logic [HostAddrW-1:0] seg0_addr;
    logic [PktLenW-1:0] seg0_len;
    logic [HostAddrW-1:0] seg1_addr;
    logic [PktLenW-1:0] seg1_len;
    logic retx;
  } dma_pay_req_t;

  typedef struct packed {
    logic [PayTicketW-1:0] ticket;
    logic discard;
  } dma_pay_rd_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic last;
    logic error;
  } dma_pay_beat_t;

  // Host write: data beats follow on the client's data channel, the first
  // payload byte at byte src_off of the first beat
  typedef struct packed {
    logic [HostAddrW-1:0] addr;
    logic [DmaRdLenW-1:0] len;
    logic [BeatOffW-1:0] src_off;
    logic fence;
    logic [DmaCookieW-1:0] cookie;
  } dma_wr_req_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic last;
  } dma_wr_beat_t;

  // MSI values that the completion unit looks up for the DMA by the cookie of
  // a released fenced write, in the cycle its AW is queued
  typedef struct packed {
    logic msi;
    logic live;
    logic [HostAddrW-1:2] addr;
    logic [31:0] data;
  } dma_msi_t;

  // ---------------------------------------------------------------------------
  // Translation and protection
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KeyW-1:0] key;
    logic [63:0] va;
    logic [PktLenW-1:0] len;
    logic [PdW-1:0] pd;
    access_t need;
    logic remote;
    // Key check alone, without a translation, over len_high:len bytes
    logic check;
    logic [MsgLenW-1:PktLenW] len_high;
  } mtt_req_t;

  typedef struct packed {
    key_status_e status;
    logic [HostAddrW-1:0] seg0_addr;
    logic [PktLenW-1:0] seg0_len;
    logic [HostAddrW-1:0] seg1_addr;
    logic [PktLenW-1:0] seg1_len;
  } mtt_rsp_t;

  typedef struct packed {
    logic [KeyW-1:0] key;
    logic [PdW-1:0] pd;
    logic check_pd;
  } mtt_inv_req_t;

  typedef struct packed {logic ok;} mtt_inv_rsp_t;

  // ---------------------------------------------------------------------------
  // Transmit jobs
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PaySrcNone    = 2'd0,
    PaySrcLanding = 2'd1
  } pay_src_e;

  typedef enum logic [1:0] {
    ExtNone = 2'd0,
    ExtImm  = 2'd1,
    ExtIeth = 2'd2
  } ext_tail_e;

  // Completion raised by the scheduler itself (UC and UD sends, local
  // errors); requester completion adds the CQN from the context. A UC or UD
  // send rides on the job of its last packet and the builder posts it once
  // the packet is on the link. The builder also posts the error completion
  // of a UC message at a failed packet before the last one, with early set,
  // and the scheduler does not count that one as handed back.
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic [RingIdxW-1:0] sq_idx;
    wqe_op_e opcode;
    logic signaled;
    logic [MsgLenW-1:0] byte_len;
    cqe_status_e status;
    logic early;
  } sch_cpl_req_t;

  typedef struct packed {
    // Ownership and staleness
    logic [QpnW-1:0] qpn;
    logic [EpochW-1:0] epoch;
    // Path
    logic [LidW-1:0] dlid;
    logic [6:0] src_path_bits;
    logic [3:0] sl;
    logic grh;
    logic [GidIdxW-1:0] sgid_index;
    logic [GidW-1:0] dgid;
    logic [19:0] flow_label;
    logic [7:0] tclass;
    logic [7:0] hop_limit;
    // BTH
    ib_opcode_t opcode;
    logic se;
    logic [PkeyIdxW-1:0] pkey_index;
    logic [WireQpnW-1:0] dest_qp;
    logic ack_req;
    logic [PsnW-1:0] psn;
    // Extension headers, present as the opcode demands
    reth_t reth;
    deth_t deth;
    atomic_eth_t atomic_eth;
    aeth_t aeth;
    logic [AtomicW-1:0] atomic_orig;
    logic [ImmW-1:0] imm_ieth;
    // Payload
    pay_src_e pay_src;
    logic [PayTicketW-1:0] pay_ticket;
    logic [BeatOffW-1:0] pay_offset;
    logic [PktLenW-1:0] pay_len;
    // Completion owed when the packet has been sent
    logic cpl_valid;
    sch_cpl_req_t cpl;
  } tx_job_t;

  // ---------------------------------------------------------------------------
  // Receive dispatch
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [RxPktIdxW-1:0] pkt;
    logic [RxBufAddrW-1:0] word;
    logic [BeatOffW-1:0] pay_off;
    logic [PktLenW-1:0] pay_len;
    logic [QpnW-1:0] qpn;
    logic [LidW-1:0] slid;
    logic [3:0] sl;
    logic grh;
    logic [GidW-1:0] sgid;
    bth_t bth;
    reth_t reth;
    deth_t deth;
    atomic_eth_t atomic_eth;
    aeth_t aeth;
    logic [AtomicW-1:0] atomic_orig;
    logic [ImmW-1:0] imm_ieth;
    logic [PkeyIdxW-1:0] pkey_index;
  } rx_desc_t;

  typedef struct packed {logic [RxBufAddrW-1:0] word;} rxbuf_rd_req_t;

  // Path of a response, as the address handle gives it
  typedef struct packed {
    logic [LidW-1:0] dlid;
    logic [6:0] src_path_bits;
    logic [3:0] sl;
    logic grh;
    logic [GidIdxW-1:0] sgid_index;
    logic [GidW-1:0] dgid;
    logic [19:0] flow_label;
    logic [7:0] tclass;
    logic [7:0] hop_limit;
  } tx_path_t;

  localparam int unsigned RespSlotIdxW = 4;

  // READ or atomic request passed from the responder to the read and atomic
  // responder. The responder has classified it as new or duplicate, msn is
  // the MSN that its responses carry, and a new request names the slot of
  // the QP's resource ring that it takes. An ACK or NAK of a QP with
  // responses pending comes the same way with opcode Acknowledge, its AETH
  // syndrome in syndrome and duplicate set, because it holds no resource.
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic [EpochW-1:0] epoch;
    logic [PsnW-1:0] psn;
    logic [4:0] opcode;
    logic duplicate;
    logic [RespSlotIdxW-1:0] resource_slot;
    logic [7:0] syndrome;
    logic [MsnW-1:0] msn;
    mtu_code_t mtu;
    logic [PkeyIdxW-1:0] pkey_index;
    logic [WireQpnW-1:0] remote_qpn;
    logic [PdW-1:0] pd;
    tx_path_t path;
    reth_t reth;
    atomic_eth_t atomic_eth;
  } rsp_rdr_req_t;

  // A request's responses have all gone to the builder, or it ended early
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic [PsnW-1:0] psn;
    logic duplicate;
    logic error;
    logic [4:0] nak_code;
  } rdr_rsp_retire_t;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CqnW-1:0] cqn;
    logic [QpnW-1:0] qpn;
    logic [RingIdxW-1:0] wqe_idx;
    cqe_op_e opcode;
    cqe_status_e status;
    logic [MsgLenW-1:0] byte_len;
    logic [ImmW-1:0] imm_inv;
    logic imm_valid;
    logic inv_valid;
    logic is_recv;
    logic solicited;
    logic grh;
    logic [WireQpnW-1:0] src_qp;
    logic [LidW-1:0] slid;
    logic [3:0] sl;
    logic [PkeyIdxW-1:0] pkey_index;
    place_tag_t place_tag;
  } cqe_req_t;

  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic cq_error;
  } cqe_done_t;

  // ---------------------------------------------------------------------------
  // Send scheduler, requester completion and command unit
  // ---------------------------------------------------------------------------
  // A note with drain set stops the QP's send queue at the next message
  // boundary for SQD
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic [RingIdxW-1:0] sq_pi;
    logic from_ring;
    logic drain;
  } sq_note_t;

  typedef struct packed {logic [QpnW-1:0] qpn;} defer_req_t;

  typedef struct packed {
    logic [QpnW-1:0]   qpn;
    logic [EpochW-1:0] epoch;
  } epoch_note_t;

  // An ACK or response has retired a QP's WQEs up to psn, exclusive
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic [PsnW-1:0] psn;
  } sq_retire_note_t;

  localparam int unsigned ActIdxW = 9;

  typedef enum logic [1:0] {
    AckKindAck     = 2'd0,
    AckKindNak     = 2'd1,
    AckKindRnr     = 2'd2,
    AckKindTimeout = 2'd3
  } ack_kind_e;

  // Retirement up to a PSN, and the go-back-N rewind that may follow it. A
  // rewind restarts sending at psn under the new epoch, or at the resume
  // point of an unanswered READ or atomic ahead of psn. An RNR rewind also
  // holds the QP until wake_tick, and park lets the scheduler give up its
  // active entry for the wait. A READ response or atomic ACK asks with peek
  // for the WQE at the head once the WQEs before it are retired, and with
  // answer it retires that READ or atomic. An exhausted retry count, or an
  // error NAK inside a READ's responses, fails the WQE at the head even where
  // a READ or atomic there is unanswered. An error NAK at or past the entry's
  // send point comes with ahead: every listed WQE that starts before psn
  // counts as sent, with its last PSN from its cut or from its length.
  typedef struct packed {
    logic [8:0] act_idx;
    logic [QpnW-1:0] qpn;
    logic [PsnW-1:0] psn;
    ack_kind_e kind;
    logic [4:0] code;
    logic rewind;
    logic [EpochW-1:0] epoch;
    logic park;
    logic [TimeW-1:0] wake_tick;
    logic peek;
    logic answer;
    logic exhausted;
    logic ahead;
    logic [PsnW-1:0] resume_psn;
  } sch_retire_req_t;

  // A request packet of an active entry went to the builder
  typedef struct packed {
    logic [ActIdxW-1:0] act_idx;
    logic [QpnW-1:0] qpn;
    logic [4:0] timeout;
    logic retx;
  } sch_sent_note_t;

  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic [RingIdxW-1:0] sq_idx;
    wqe_op_e opcode;
    logic signaled;
    logic [MsgLenW-1:0] byte_len;
    logic failed;
    logic empty;
    logic last;
  } sch_retire_rec_t;

  // Where a retire walk stopped: the WQE then at the head of the list, if it
  // is a sent READ or atomic, where it resumes (resume_psn of the request, or
  // its first PSN if that is later), whether the request's PSN lies beyond
  // it, and the PSN that a rewind went back to. Beyond means from its first
  // PSN on for an ACK, after it for a NAK, and past the resume PSN for a
  // peek, whose PSN is the response's minus one. The WQE fields are read only
  // for a peek.
  typedef struct packed {
    logic rdat;
    logic gap;
    logic implicit;
    logic [PsnW-1:0] first_psn;
    logic [PsnW-1:0] last_psn;
    logic [PsnW-1:0] resume_psn;
    logic [PsnW-1:0] rewind_psn;
    wqe_op_e opcode;
    logic [63:0] laddr;
    logic [KeyW-1:0] lkey;
    logic [MsgLenW-1:0] length;
  } sch_retire_stop_t;

  typedef enum logic [3:0] {
    ErrNone        = 4'd0,
    ErrRemoteNak   = 4'd1,
    ErrRetryExc    = 4'd2,
    ErrRnrRetryExc = 4'd3,
    ErrRespAccess  = 4'd4,
    ErrRespInvalid = 4'd5,
    ErrCqOverflow  = 4'd6,
    ErrLocalOp     = 4'd7,
    ErrLocalProt   = 4'd8,
    ErrLocalLen    = 4'd9,
    ErrHostBus     = 4'd10
  } qp_err_e;

  // msg_open marks a placement write failure whose message had not ended at
  // the post, so the flush owes that message's receive WQE status 4
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    qp_err_e cause;
    logic msg_open;
  } qp_err_req_t;

  // Responder placement progress, modulo 2^RspSeqW: the number of the next job
  // handed to placement and of the oldest job not finished. The second jumps
  // when an older job finishes last. A SEND held behind an atomic lets jobs of
  // other QPs pass it, so the second can trail by more than the placement
  // queue's depth, and the counts are as wide as the responder's own.
  localparam int unsigned RspSeqW = 8;

  // Send CQEs that requester completion holds after the unlock: the most one
  // event can retire, for each of its two lanes
  localparam int unsigned RqcCqeSlots = 2 * SentWqeLimit;
  localparam int unsigned RqcCqeCountW = $clog2(RqcCqeSlots + 1);

  // A QP state change for the completion unit: an optional QP-fatal event,
  // flush-error CQEs for the index ranges [from, to) of each queue, then an
  // optional last-WQE-reached event
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic fatal;
    qp_err_e cause;
    logic [RingIdxW-1:0] sq_from;
    logic [RingIdxW-1:0] sq_to;
    logic [CqnW-1:0] send_cqn;
    logic [RingIdxW-1:0] rq_from;
    logic [RingIdxW-1:0] rq_to;
    logic [CqnW-1:0] recv_cqn;
    // The first receive WQE of the range is that of a message whose placement
    // failed, and it completes with status 4
    logic recv_failed;
    logic last_wqe;
    // No QP: a deferred ring entry was lost, and qpn holds its ring index
    logic ring_error;
  } qp_flush_t;

  // A request packet whose payload read failed went out with a bad ICRC
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic [PsnW-1:0] psn;
  } txb_host_err_t;

  // ---------------------------------------------------------------------------
  // Helpers

  // Either epoch note names the QP with another epoch, so its job is stale
  function automatic logic note_hits(logic [1:0] note_valid, epoch_note_t [1:0] notes,
                                     logic [QpnW-1:0] qpn, logic [EpochW-1:0] epoch);
    return (note_valid[0] && notes[0].qpn == qpn && notes[0].epoch != epoch) ||
        (note_valid[1] && notes[1].qpn == qpn && notes[1].epoch != epoch);
  endfunction

  // The retire note names the QP and the job's PSN lies before its first unretired PSN
  function automatic logic sq_retire_hits(logic note_valid, sq_retire_note_t note,
                                          logic [QpnW-1:0] qpn, logic [PsnW-1:0] psn);
    logic [PsnW-1:0] distance;
    distance = psn - note.psn;
    return note_valid && note.qpn == qpn && distance[PsnW-1];
  endfunction

  // A send-queue job is stale by its epoch or belongs to a retired WQE
  function automatic logic sq_job_hits(
      logic [1:0] note_valid, epoch_note_t [1:0] notes, logic retire_valid, sq_retire_note_t retire,
      logic [QpnW-1:0] qpn, logic [EpochW-1:0] epoch, logic [PsnW-1:0] psn);
    return note_hits(note_valid, notes, qpn, epoch) |
        sq_retire_hits(retire_valid, retire, qpn, psn);
  endfunction

  function automatic logic [PktLenW-1:0] mtu_bytes(mtu_code_t code);
    logic [PktLenW-1:0] bytes;
    unique case (code)
      3'd1: bytes = PktLenW'(256);
      3'd2: bytes = PktLenW'(512);
      3'd3: bytes = PktLenW'(1024);
      3'd4: bytes = PktLenW'(2048);
      default: bytes = PktLenW'(4096);
    endcase
    return bytes;
  endfunction

  function automatic logic [3:0] mtu_shift(mtu_code_t code);
    return 4'(int'(code) + 7);
  endfunction

  // Packets of a message, or responses of a READ, rounded up without an adder
  // ahead of the shift; an empty message takes one
  function automatic logic [PsnW-1:0] psn_span(logic [MsgLenW-1:0] length, mtu_code_t code);
    logic [PsnW-1:0] whole;
    logic            part;
    whole = PsnW'(length >> mtu_shift(code));
    part  = (length & MsgLenW'(mtu_bytes(code) - 1'b1)) != '0;
    return (length == '0) ? PsnW'(1) : whole + PsnW'(part);
  endfunction

  // PSNs a whole WQE takes
  function automatic logic [PsnW-1:0] wqe_psn_count(wqe_op_e opcode, logic [MsgLenW-1:0] length,
                                                    mtu_code_t code);
    logic [PsnW-1:0] count;
    case (opcode)
      WqeCmpSwap, WqeFetchAdd: count = PsnW'(1);
      WqeLocalInv:             count = '0;
      default:                 count = psn_span(length, code);
    endcase
    return count;
  endfunction

  function automatic logic [2:0] opcode_transport(ib_opcode_t opcode);
    return opcode[7:5];
  endfunction

endpackage
