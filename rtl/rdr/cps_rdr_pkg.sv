// Types shared inside the read and atomic responder
package cps_rdr_pkg;
  import cps_pkg::*;

  localparam int unsigned WinIdxW = $clog2(ReadWindowEntries);
  localparam int unsigned WinCountW = $clog2(ReadWindowEntries + 1);
  localparam int unsigned ReplayIdxW = $clog2(ReplayEntries);
  localparam int unsigned LockIdxW = $clog2(AtomicLockEntries);

  typedef enum logic [1:0] {
    WinRead   = 2'd0,
    WinAtomic = 2'd1,
    WinReplay = 2'd2,
    WinNak    = 2'd3
  } win_kind_e;

  // Window entry. A READ keeps its RETH in va_orig, rkey and len; a replayed
  // atomic keeps the original value in va_orig; an ACK or NAK keeps its AETH
  // syndrome.
  typedef struct packed {
    win_kind_e kind;
    logic duplicate;
    logic [QpnW-1:0] qpn;
    logic [EpochW-1:0] epoch;
    logic [PsnW-1:0] psn;
    logic [MsnW-1:0] msn;
    mtu_code_t mtu;
    logic [PkeyIdxW-1:0] pkey_index;
    logic [WireQpnW-1:0] remote_qpn;
    logic [PdW-1:0] pd;
    tx_path_t path;
    logic [63:0] va_orig;
    logic [KeyW-1:0] rkey;
    logic [MsgLenW-1:0] len;
    logic [ReplayIdxW-1:0] replay_idx;
    logic [7:0] syndrome;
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
  } seg_pkt_t;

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
