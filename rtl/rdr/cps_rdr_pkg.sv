// Types shared inside the read and atomic responder
package cps_rdr_pkg;
  import cps_pkg::*;

  localparam int unsigned WinIdxW = $clog2(ReadWindowEntries);
  localparam int unsigned WinCountW = $clog2(ReadWindowEntries + 1);
  localparam int unsigned ReplayIdxW = $clog2(ReplayEntries);
  localparam int unsigned LockIdxW = $clog2(AtomicLockEntries);

  // QP headers shared by the window entries of one QP
  localparam int unsigned HdrEntries = 8;
  localparam int unsigned HdrIdxW = $clog2(HdrEntries);
  // An entry is held from intake until the builder has taken the last response
  // of every request that names it: up to 32 window entries, 16 deferred READs,
  // 8 packets and 8 notes past the window, and an owed ACK
  localparam int unsigned HdrRefW = 7;

  typedef enum logic [1:0] {
    WinRead   = 2'd0,
    WinAtomic = 2'd1,
    WinReplay = 2'd2,
    WinNak    = 2'd3
  } win_kind_e;

  // What every response of a QP carries besides its own fields
  typedef struct packed {
    logic [QpnW-1:0] qpn;
    logic [EpochW-1:0] epoch;
    mtu_code_t mtu;
    logic [PkeyIdxW-1:0] pkey_index;
    logic [WireQpnW-1:0] remote_qpn;
    logic [PdW-1:0] pd;
    tx_path_t path;
  } qp_hdr_t;

  // Fields that only an atomic or an ACK entry uses, in the place of a
  // READ's R_Key
  typedef struct packed {
    logic [KeyW-ReplayIdxW-8-1:0] rsvd;
    logic [ReplayIdxW-1:0] replay_idx;
    logic [7:0] syndrome;
  } win_tag_t;

  // Window entry. A READ keeps its RETH in va_orig, rkey and len; a replayed
  // atomic keeps the original value in va_orig; an atomic or an ACK or NAK
  // keeps its tag in the place of rkey. The QP's own fields sit in the
  // header table entry named by hdr.
  typedef struct packed {
    win_kind_e kind;
    logic duplicate;
    logic [HdrIdxW-1:0] hdr;
    logic [PsnW-1:0] psn;
    logic [MsnW-1:0] msn;
    logic [63:0] va_orig;
    logic [KeyW-1:0] rkey;
    logic [MsgLenW-1:0] len;
  } win_entry_t;

  // One response packet on its way from the segmenter to the builder
  typedef struct packed {
    tx_job_t job;
    logic send;
    logic lookup;
    logic [KeyW-1:0] rkey;
    logic [PdW-1:0] pd;
    logic [63:0] va;
    logic entry_end;
    logic duplicate;
    logic [PsnW-1:0] entry_psn;
    logic [HdrIdxW-1:0] hdr;
  } seg_pkt_t;

  // PSNs a READ response spans beyond its first, a shift so that lengths up to
  // 2^31 bytes need no divider
  function automatic logic [PsnW-1:0] read_span(logic [MsgLenW-1:0] len, mtu_code_t mtu);
    logic [MsgLenW-1:0] len_less_one;
    logic [PsnW-1:0] span;
    len_less_one = len - 1'b1;
    unique case (mtu)
      3'd1: span = PsnW'(len_less_one >> 8);
      3'd2: span = PsnW'(len_less_one >> 9);
      3'd3: span = PsnW'(len_less_one >> 10);
      3'd4: span = PsnW'(len_less_one >> 11);
      default: span = PsnW'(len_less_one >> 12);
    endcase
    if (len == '0) begin
      span = '0;
    end
    return span;
  endfunction

  // Slot of a QP's resource ring
  function automatic logic [HostAddrW-1:0] resp_slot_addr(
      logic [HostAddrW-1:0] base, logic [QpnW-1:0] qpn, logic [RespSlotIdxW-1:0] slot,
      int unsigned resources);
    return base + HostAddrW'(qpn) * HostAddrW'(resources * RespRingStride) +
        HostAddrW'(slot) * HostAddrW'(RespRingStride);
  endfunction

  // Atomic waiting for translation
  typedef struct packed {
    logic [ReplayIdxW-1:0] replay_idx;
    logic compare_swap;
    logic [63:0] va;
    logic [KeyW-1:0] rkey;
    logic [PdW-1:0] pd;
    logic [AtomicW-1:0] swap_add;
    logic [AtomicW-1:0] compare;
  } atomic_op_t;

  // Write of an atomic's result
  typedef struct packed {
    logic [LockIdxW-1:0]  lock_idx;
    logic [HostAddrW-1:0] addr;
    logic [AtomicW-1:0]   value;
  } atomic_wr_t;

endpackage
