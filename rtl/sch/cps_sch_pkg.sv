// Types shared by the send scheduler and requester completion
package cps_sch_pkg;
  import cps_pkg::*;

  localparam int unsigned StoreIdxW = WqeStoreIdxW;
  localparam int unsigned WqeListW = 5;

  // Context fields an active entry keeps for its whole residency; the QPN
  // is kept beside them for the lookups
  typedef struct packed {
    svc_e                 svc;
    mtu_code_t            mtu;
    logic [PkeyIdxW-1:0]  pkey_index;
    logic [WireQpnW-1:0]  remote_qpn;
    logic [AhnW-1:0]      ahn;
    logic [PdW-1:0]       pd;
    logic [4:0]           max_rd_atomic;
    logic [HostAddrW-1:7] sq_base;
    logic [4:0]           sq_log_size;
    logic [4:0]           timeout;
  } sch_qp_static_t;

  // Admission load, taken from the locked context
  typedef struct packed {
    sch_qp_static_t      fixed;
    logic [EpochW-1:0]   epoch;
    logic [RingIdxW-1:0] sq_pi;
    logic [RingIdxW-1:0] sq_ci;
    logic [PsnW-1:0]     next_psn;
    logic [PsnW-1:0]     una_psn;
    logic [MsgLenW-2:0]  send_offset;
    logic                drain;
    logic [RingIdxW-1:0] drain_idx;
    logic                woken;
    logic                held;
    logic [ActIdxW-1:0]  retx_left;
    logic [3:0]          retx_started;
  } sch_adm_load_t;

  // Send state written back when an entry leaves
  typedef struct packed {
    logic [QpnW-1:0]     qpn;
    logic [RingIdxW-1:0] send_idx;
    logic [MsgLenW-2:0]  send_offset;
    logic [PsnW-1:0]     next_psn;
    logic                requeue;
    logic                park;
    logic [3:0]          started;
    logic                drained;
    logic [EpochW-1:0]   epoch;
    logic [TimeW-1:0]    wake_tick;
    logic [ActIdxW-1:0]  retx_left;
  } sch_exit_info_t;

  // Snapshot of an entry for the segmenter
  typedef struct packed {
    logic [QpnW-1:0]       qpn;
    sch_qp_static_t        fixed;
    logic [EpochW-1:0]     epoch;
    logic                  epoch_moved;
    logic [StoreIdxW-1:0]  send_ptr;
    logic [MsgLenW-2:0]    send_offset;
    logic [PsnW-1:0]       next_psn;
    logic [RingIdxW-1:0]   send_idx;
    logic [WqeListW-1:0]   started_unretired;
    logic [WqeListW-1:0]   rd_out;
    logic                  ticket_held;
    logic [PayTicketW-1:0] ticket;
    logic                  retx_active;
    logic [PsnW-1:0]       retx_end;
  } sch_pick_info_t;

  typedef enum logic [1:0] {
    SegPacket = 2'd0,
    SegHold   = 2'd1,
    SegError  = 2'd2
  } seg_action_e;

  // Segmenter result for the table
  typedef struct packed {
    logic [ActIdxW-1:0] idx;
    seg_action_e        action;
    logic               first;
    logic               last;
    logic               rd_atomic;
    logic               counted;
    logic [PsnW-1:0]    next_psn;
    logic [MsgLenW-2:0] send_offset;
    logic [PsnW-1:0]    last_psn;
    logic               ticket_taken;
    logic               retx;
    cqe_status_e        status;
  } sch_seg_upd_t;

  // Go-back-N restart of an entry at the head of its WQE list
  typedef struct packed {
    logic [MsgLenW-2:0] send_offset;
    logic [PsnW-1:0]    psn;
    logic               hold;
    logic               park;
    logic [TimeW-1:0]   wake_tick;
  } sch_rewind_t;

  // Job header as queued ahead of the path and translation lookups
  typedef struct packed {
    logic [QpnW-1:0]       qpn;
    logic [EpochW-1:0]     epoch;
    ib_opcode_t            opcode;
    logic                  se;
    logic [PkeyIdxW-1:0]   pkey_index;
    logic [WireQpnW-1:0]   dest_qp;
    logic                  ack_req;
    logic [PsnW-1:0]       psn;
    reth_t                 reth;
    deth_t                 deth;
    atomic_eth_t           atomic_eth;
    logic [ImmW-1:0]       imm_ieth;
    pay_src_e              pay_src;
    logic [PayTicketW-1:0] pay_ticket;
    logic [PktLenW-1:0]    pay_len;
    logic                  retx;
  } sch_job_hdr_t;

  // One queued packet (or a completion riding behind a QP's packets)
  typedef struct packed {
    logic [ActIdxW-1:0]   act_idx;
    logic [StoreIdxW-1:0] store_idx;
    logic                 need_ah;
    logic                 need_mtt;
    logic                 free_head;
    logic                 reread;
    logic [HostAddrW-1:6] reread_addr;
    logic                 note;
    logic [4:0]           timeout;
    logic                 cpl_valid;
    sch_cpl_req_t         cpl;
    logic                 stale;
    // A local invalidate of key imm_ieth in protection domain li_pd
    logic                 li;
    logic [PdW-1:0]       li_pd;
    sch_job_hdr_t         hdr;
  } sch_issue_t;

  // Sideband that travels with a job to the builder
  typedef struct packed {
    logic               note;
    logic [ActIdxW-1:0] act_idx;
    logic [4:0]         timeout;
  } sch_job_side_t;

  // Merge result for the table
  typedef struct packed {
    logic [ActIdxW-1:0]   idx;
    logic                 free_head;
    logic                 error;
    logic [StoreIdxW-1:0] store_idx;
    cqe_status_e          status;
  } sch_job_done_t;

endpackage
