// Responder: local types shared by its stages
package cps_rsp_pkg;

  import cps_pkg::*;

  // Request descriptor as kept while the packet waits in the receive buffer.
  // An atomic keeps its AtomicETH VA and R_Key in va and rkey, its swap or
  // add value in dma_len (high half) and imm_ieth (low half), and its compare
  // value in compare.
  typedef struct packed {
    logic [RxPktIdxW-1:0] pkt;
    logic [RxBufAddrW-1:0] word;
    logic [BeatOffW-1:0] pay_off;
    logic [PktLenW-1:0] pay_len;
    logic [QpnW-1:0] qpn;
    logic [LidW-1:0] slid;
    logic [3:0] sl;
    ib_opcode_t opcode;
    logic se;
    logic ack_req;
    logic [PsnW-1:0] psn;
    logic [63:0] va;
    logic [KeyW-1:0] rkey;
    logic [31:0] dma_len;
    logic [WireQpnW-1:0] src_qp;
    logic [ImmW-1:0] imm_ieth;
    logic [AtomicW-1:0] compare;
    // A UD packet with a GRH, whose GRH is placed ahead of the payload
    logic grh_place;
  } rsp_desc_t;

  // The descriptor as stored in the intake RAM. The extension fields are laid
  // over each other by opcode (see cps_rsp_prefetch), the P_Key index is the
  // QP's own, and an atomic keeps its two operands in a slot beside the RAM.
  localparam int unsigned DescExtW = 149;
  localparam int unsigned AtomicSlots = 4;
  localparam int unsigned AtomicSlotW = $clog2(AtomicSlots);

  typedef struct packed {
    logic [RxPktIdxW-1:0] pkt;
    logic [RxBufAddrW-1:0] word;
    logic [BeatOffW-1:0] pay_off;
    logic [PktLenW-1:0] pay_len;
    logic [QpnW-1:0] qpn;
    logic [4:0] op;
    logic se;
    logic ack_req;
    logic [PsnW-1:0] psn;
    logic grh_place;
    logic [DescExtW-1:0] ext;
  } rsp_desc_ram_t;

  // Receive WQE fields that placement uses (the low half of recv_wqe_t), and
  // whether its read failed
  typedef struct packed {
    logic failed;
    logic [MsgLenW-1:0] length;
    logic [KeyW-1:0] lkey;
    logic [63:0] laddr;
  } rwqe_t;

  localparam int unsigned RwqeW = $bits(rwqe_t);
  localparam int unsigned RwqeHostW = RwqeW - 1;
  localparam int unsigned RwqeHalfW = RecvWqeStride * 8;

  // Receive ring that a WQE belongs to. The QP epoch keeps an entry of an
  // earlier life of the QP from matching; SRQ entries carry epoch zero.
  typedef struct packed {
    logic srq;
    logic [QpnW-1:0] num;
    logic [EpochW-1:0] epoch;
  } rq_id_t;

  typedef struct packed {
    rq_id_t ring;
    logic [RingIdxW-1:0] index;
  } rwqe_key_t;

  // Ring location, for a fetch
  typedef struct packed {
    logic [HostAddrW-1:5] base;
    logic [4:0] log_size;
    logic [RingIdxW-1:0] pi;
  } ring_loc_t;

  // Packet outcome, decided under the QP lock
  typedef enum logic [3:0] {
    OutAccept,
    OutDrop,
    OutDuplicate,
    OutSeqNak,
    OutRnrNak,
    OutInvalid,
    OutAccess,
    OutLength,
    OutProtection,
    OutRead,
    OutReadDup,
    OutHold
  } outcome_e;

  // Hold buckets of open atomics. A count covers every atomic that all QPs of
  // one bucket can hold open.
  localparam int unsigned HoldIdxW = 4;
  localparam int unsigned HoldCountW = QpnW - HoldIdxW + RespSlotIdxW + 1;

  // Placement stage job, one per packet
  typedef struct packed {
    logic no_pkt;
    logic atomic_wait;
    logic [HoldIdxW-1:0] atomic_idx;
    logic [HoldCountW-1:0] atomic_target;
    logic [RxPktIdxW-1:0] pkt;
    logic [RxBufAddrW-1:0] word;
    logic [BeatOffW-1:0] pay_off;
    logic [HostAddrW-1:0] seg0_addr;
    logic [PktLenW-1:0] seg0_len;
    logic [HostAddrW-1:0] seg1_addr;
    logic [PktLenW-1:0] seg1_len;
    logic grh;
    logic msg_end;
    logic cqe_valid;
    logic inv_wait;
    logic cqe_side;
    cqe_req_t cqe;
    logic err_valid;
    qp_err_req_t err;
  } place_job_t;

  // Placement write tags, as many as the DMA's plain ring holds writes
  localparam int unsigned WrTagW = 5;

  // Receive CQE waiting in placement, with the number that links its writes
  typedef struct packed {
    logic inv_wait;
    logic [CqeNumW-1:0] num;
    cqe_req_t cqe;
  } held_cqe_t;

  // Placement jobs are numbered so that a READ or atomic can wait for the
  // placement writes handed off before it
  localparam int unsigned PlaceSeqW = RspSeqW;

  // ACK, NAK or READ and atomic request waiting for its path. A job for the
  // read responder names the request in opcode, and an ACK or NAK goes
  // there too while the QP has READ or atomic responses pending.
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic [EpochW-1:0] epoch;
    logic [AhnW-1:0] ahn;
    logic [WireQpnW-1:0] dest_qp;
    logic [PkeyIdxW-1:0] pkey_index;
    aeth_t aeth;
    logic [PsnW-1:0] psn;
    logic to_rdr;
    logic [4:0] opcode;
    logic duplicate;
    logic [RespSlotIdxW-1:0] resource_slot;
    mtu_code_t mtu;
    logic [PdW-1:0] pd;
    atomic_eth_t eth;
    logic [31:0] dma_len;
    logic [PlaceSeqW-1:0] place_mark;
  } ack_job_t;

  // Note from the read responder that a request's responses have gone
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic duplicate;
    logic error;
    logic [4:0] nak_code;
  } retire_note_t;

endpackage
