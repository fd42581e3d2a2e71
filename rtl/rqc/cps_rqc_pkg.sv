// Types shared by the submodules of requester completion
package cps_rqc_pkg;

  import cps_pkg::*;

  localparam int unsigned Lanes = 2;
  localparam int unsigned LaneIdxW = 1;

  // Timeouts from this code on keep their expiry in the context's coarse form
  localparam int unsigned CoarseTimeoutCode = 25;

  typedef enum logic [3:0] {
    EvAck   = 4'd0,
    EvNak   = 4'd1,
    EvRnr   = 4'd2,
    EvTimer = 4'd3,
    EvCpl   = 4'd4,
    EvSkip  = 4'd5,
    EvBad   = 4'd6,
    EvResp  = 4'd7,
    EvHost  = 4'd8,
    EvHeld  = 4'd9
  } rqc_ev_e;

  // One event for a lane: a response, a scheduler completion, a timer check
  // or a request packet whose payload read failed. A timer check with park
  // set comes early, from a scheduler entry that asks to park, and tick is
  // then the tick of the entry's bucket. A held event comes from an entry
  // admitted with an error NAK in its context, once its WQEs are fetched. A READ response or atomic
  // ACK also carries its payload's place in the receive buffer, or the
  // atomic's original value.
  typedef struct packed {
    rqc_ev_e kind;
    logic from_rx;
    logic [RxPktIdxW-1:0] pkt;
    logic resp_atomic;
    logic resp_last;
    logic [RxBufAddrW-1:0] word;
    logic [BeatOffW-1:0] pay_off;
    logic [PktLenW-1:0] pay_len;
    logic [AtomicW-1:0] atomic_orig;
    logic [QpnW-1:0] qpn;
    logic [PsnW-1:0] psn;
    logic [4:0] code;
    cqe_status_e status;
    logic [TimeW-1:0] delay;
    logic [ActIdxW-1:0] act_idx;
    logic exact;
    logic park;
    logic [TimeW-1:0] tick;
    logic [RingIdxW-1:0] sq_idx;
    wqe_op_e opcode;
    logic signaled;
    logic [MsgLenW-1:0] byte_len;
  } rqc_ev_t;

  // Timer-wheel commands of the decision stage
  typedef enum logic [1:0] {
    WheelNone    = 2'd0,
    WheelRestart = 2'd1,
    WheelStop    = 2'd2,
    WheelRehome  = 2'd3
  } wheel_op_e;

  typedef struct packed {
    wheel_op_e op;
    logic [ActIdxW-1:0] act_idx;
    logic [4:0] timeout;
    logic [TimeW-1:0] expiry;
  } wheel_cmd_t;

  // Which walk the records belong to
  typedef enum logic [1:0] {
    WalkFirst  = 2'd0,
    WalkRewind = 2'd1,
    WalkAnswer = 2'd2,
    WalkFail   = 2'd3
  } walk_phase_e;

  // What follows the first walk
  typedef enum logic [2:0] {
    StopFinish = 3'd0,
    StopRewind = 3'd1,
    StopPlace  = 3'd2,
    StopFail   = 3'd3
  } stop_next_e;

  // What a lane does once the decision and retirement are over
  typedef struct packed {
    logic placed;
    logic write_req;
    logic write_common;
    logic err;
    qp_err_e cause;
    logic [NumCounters-1:0] counts;
  } lane_done_t;

  // What a lane keeps while its READ or atomic waits for its writes' answers
  // outside the shared stage: a local failure found before the wait, and the
  // first PSN that a failing retirement names
  typedef struct packed {
    logic fail;
    cqe_status_e status;
    logic [PsnW-1:0] first_psn;
  } hold_note_t;

  // Status of an error NAK held in the requester bank, zero for none
  function automatic logic [1:0] nak_class(cqe_status_e status);
    logic [1:0] result;
    case (status)
      StRemInvReqErr: result = 2'd1;
      StRemAccessErr: result = 2'd2;
      default:        result = 2'd3;
    endcase
    return result;
  endfunction

  // Completion status of a NAK, by its AETH code
  function automatic cqe_status_e nak_status(logic [4:0] code);
    cqe_status_e result;
    case (code)
      NakInvalidRequest, NakInvalidRdRequest: result = StRemInvReqErr;
      NakRemoteAccess:                        result = StRemAccessErr;
      default:                                result = StRemOpErr;
    endcase
    return result;
  endfunction

  function automatic logic expiry_coarse(logic [4:0] code);
    return code >= 5'(CoarseTimeoutCode);
  endfunction

endpackage
