// One lane of requester completion.
// A lane carries one event through its own context client: the QP lock, the
// wait for the shared decision and retirement stage, the write-back with the
// unlock, and the post of frees, counts and errors. Two lanes keep two QPs in
// flight, so one QP's lock and write-back overlap another QP's retirement.
// When the intake already holds the next event of the same QP, the lane posts
// the finished event and takes the next one under the same lock. A READ or
// atomic that must wait for its writes' answers waits here, with its lock,
// and asks for the shared stage again to retire.
module cps_rqc_lane
  import cps_pkg::*;
  import cps_rqc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Intake
    input  logic               take_i,
    input  rqc_ev_t            ev_i,
    input  logic               chain_avail_i,
    output logic               idle_o,
    output logic               open_o,
    output logic               linger_o,
    output logic    [QpnW-1:0] qpn_o,

    // Context client
    output logic     ctx_req_valid_o,
    input  logic     ctx_req_ready_i,
    output ctx_req_t ctx_req_o,
    input  logic     ctx_rsp_valid_i,
    input  ctx_rsp_t ctx_rsp_i,

    // Decision and retirement stage
    output logic                       exec_req_o,
    input  logic                       exec_grant_i,
    output rqc_ev_t                    ev_o,
    output qpc_common_t                common_o,
    output qpc_req_t                   req_bank_o,
    input  logic                       dec_upd_i,
    input  qpc_req_t                   dec_req_bank_i,
    input  logic        [  EpochW-1:0] dec_epoch_i,
    input  logic                       sq_ci_upd_i,
    input  logic        [RingIdxW-1:0] sq_ci_i,
    input  logic                       exec_done_i,
    input  lane_done_t                 exec_result_i,
    input  logic                       exec_hold_i,
    input  hold_note_t                 exec_note_i,
    input  logic                       settled_i,
    output logic                       hold_o,
    output hold_note_t                 note_o,

    // Post
    output logic       post_req_o,
    input  logic       post_grant_i,
    output lane_done_t post_o
);

  typedef enum logic [3:0] {
    LaneIdle      = 4'd0,
    LaneLock      = 4'd1,
    LaneLockWait  = 4'd2,
    LaneExec      = 4'd3,
    LaneWrite     = 4'd4,
    LaneWriteWait = 4'd5,
    LanePost      = 4'd6,
    LaneLinger    = 4'd7,
    LaneSettle    = 4'd8
  } lane_state_e;

  lane_state_e                  state_q;
  rqc_ev_t                      ev_q;
  qpc_common_t                  lock_common_q;
  qpc_req_t                     lock_req_q;
  logic                         lock_copy_q;
  qpc_req_t                     req_q;
  logic        [    EpochW-1:0] epoch_q;
  qpc_common_t                  common;
  qpc_req_t                     req_bank;
  logic        [CtxLineIdW-1:0] line_q;
  lane_done_t                   done_q;
  hold_note_t                   note_q;
  logic                         chain_write_q;
  logic                         chain_common_q;
  logic        [           2:0] chain_count_q;
  logic                         chain_ok;

  logic                         ctx_fire;
  logic                         ev_locks;
  logic                         exec_end;
  logic                         chain_take;
  logic                         write_req;
  logic                         ev_is_response;
  /* verilator lint_off UNUSEDSIGNAL */  // The responder bank is not ours
  qpc_t                         rsp_qpc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctx_fire       = ctx_req_valid_o & ctx_req_ready_i;
  assign rsp_qpc        = qpc_t'(ctx_rsp_i.rdata);
  assign ev_locks       = ~((ev_i.kind == EvSkip) | (ev_i.kind == EvBad));
  assign ev_is_response = (ev_q.kind == EvAck) | (ev_q.kind == EvNak) | (ev_q.kind == EvRnr);
  assign exec_end       = exec_grant_i & exec_done_i;
  assign chain_take     = (state_q == LaneLinger) & take_i;
  assign write_req      = done_q.write_req | chain_write_q;
  // Other clients wait for the line meanwhile, so only short events chain,
  // eight at most under one lock
  assign chain_ok       = (ev_q.kind != EvResp) & (chain_count_q != 3'd7);

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LaneIdle;
    end else begin
      case (state_q)
        LaneIdle: begin
          if (take_i && !ev_locks) begin
            state_q <= LanePost;
          end else if (take_i) begin
            state_q <= ctx_fire ? LaneLockWait : LaneLock;
          end
        end
        LaneLock: begin
          if (ctx_fire) begin
            state_q <= LaneLockWait;
          end
        end
        LaneLockWait: begin
          if (ctx_rsp_valid_i) begin
            state_q <= (ctx_rsp_i.status == CtxRspOk) ? LaneExec : LanePost;
          end
        end
        LaneExec: begin
          if (exec_end && exec_hold_i) begin
            state_q <= LaneSettle;
          end else if (exec_end) begin
            state_q <= (exec_result_i.err || !chain_ok) ? LaneWrite : LaneLinger;
          end
        end
        LaneSettle: begin
          if (exec_end) begin
            state_q <= LaneWrite;
          end
        end
        // An error is posted only after the unlock, so only an event without
        // one lingers for the next event of its QP
        LaneLinger: begin
          if (take_i) begin
            state_q <= LaneExec;
          end else if (!chain_avail_i) begin
            state_q <= ctx_fire ? LaneWriteWait : LaneWrite;
          end
        end
        LaneWrite: begin
          if (ctx_fire) begin
            state_q <= LaneWriteWait;
          end
        end
        LaneWriteWait: begin
          if (ctx_rsp_valid_i) begin
            state_q <= post_grant_i ? LaneIdle : LanePost;
          end
        end
        LanePost: begin
          if (post_grant_i) begin
            state_q <= LaneIdle;
          end
        end
        default: begin
          state_q <= LaneIdle;
        end
      endcase
    end
  end

  // Event, context copy and outcome
  always_ff @(posedge clk) begin
    if ((state_q == LaneIdle || state_q == LaneLinger) && take_i) begin
      ev_q <= ev_i;
    end

    if (state_q == LaneExec && exec_end && exec_hold_i) begin
      note_q <= exec_note_i;
    end

    if (state_q == LaneLockWait && ctx_rsp_valid_i) begin
      line_q        <= ctx_rsp_i.line;
      lock_common_q <= rsp_qpc.common;
      lock_req_q    <= rsp_qpc.req;
    end

    if (exec_grant_i && dec_upd_i) begin
      req_q   <= dec_req_bank_i;
      epoch_q <= dec_epoch_i;
    end else if (exec_grant_i && sq_ci_upd_i) begin
      req_q       <= req_bank;
      req_q.sq_ci <= sq_ci_i;
      epoch_q     <= common.epoch;
    end
  end

  // Banks as the lock read them, until the first update. The context port and
  // the decision load separate registers, because hold repair on a shared data
  // pin would pad the decision's path from the scheduler as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_copy_q <= 1'b0;
    end else if (exec_grant_i && (dec_upd_i || sq_ci_upd_i)) begin
      lock_copy_q <= 1'b0;
    end else if (state_q == LaneLockWait && ctx_rsp_valid_i) begin
      lock_copy_q <= 1'b1;
    end
  end

  assign req_bank = lock_copy_q ? lock_req_q : req_q;

  always_comb begin
    common = lock_common_q;
    if (!lock_copy_q) begin
      common.epoch = epoch_q;
    end
  end

  // A response whose QP is not in the cache's range is dropped and counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if ((state_q == LaneIdle || state_q == LaneLinger) && take_i) begin
      done_q                     <= '0;
      done_q.counts[CntAckDrops] <= (ev_i.kind == EvBad);
    end else if (state_q == LaneLockWait && ctx_rsp_valid_i && ctx_rsp_i.status != CtxRspOk) begin
      done_q.counts[CntAckDrops] <= ev_is_response;
    end else if ((state_q == LaneExec || state_q == LaneSettle) && exec_end) begin
      done_q <= exec_result_i;
    end
  end

  // Banks written by the events already posted under this lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_write_q  <= 1'b0;
      chain_common_q <= 1'b0;
      chain_count_q  <= '0;
    end else if (state_q == LaneIdle && take_i) begin
      chain_write_q  <= 1'b0;
      chain_common_q <= 1'b0;
      chain_count_q  <= '0;
    end else if (chain_take) begin
      chain_write_q  <= write_req;
      chain_common_q <= chain_common_q | done_q.write_common;
      chain_count_q  <= chain_count_q + 1'b1;
    end
  end

  // Context requests. The lock is offered in the cycle the event arrives. The
  // line and banks are not loaded before the first lock answer, so a lock
  // carries zero in the fields it does not use.
  always_comb begin
    ctx_req_valid_o = (state_q == LaneLock) | (state_q == LaneWrite) |
        ((state_q == LaneLinger) & ~chain_avail_i) | ((state_q == LaneIdle) & take_i & ev_locks);
    ctx_req_o = '0;
    ctx_req_o.kind = CtxKindQp;
    ctx_req_o.num = (state_q == LaneIdle) ? ev_i.qpn : ev_q.qpn;
    if (state_q == LaneIdle || state_q == LaneLock) begin
      ctx_req_o.op = CtxOpLock;
    end else if (write_req) begin
      ctx_req_o.op       = CtxOpWriteUnlock;
      ctx_req_o.line     = line_q;
      ctx_req_o.wr_banks = {1'b0, 1'b1, done_q.write_common | chain_common_q};
      ctx_req_o.wdata    = {CtxBankW'(0), req_bank, common};
    end else begin
      ctx_req_o.op   = CtxOpUnlock;
      ctx_req_o.line = line_q;
    end
  end

  assign idle_o = (state_q == LaneIdle);
  // Between the lock and the end of the decision, when CQEs can still come
  assign open_o     = (state_q == LaneLock) | (state_q == LaneLockWait) | (state_q == LaneExec) |
      (state_q == LaneSettle);
  assign linger_o = (state_q == LaneLinger);
  assign hold_o = (state_q == LaneSettle);
  assign note_o = note_q;
  assign qpn_o = ev_q.qpn;
  assign exec_req_o = (state_q == LaneExec) | ((state_q == LaneSettle) & settled_i);
  assign ev_o = ev_q;
  assign common_o = common;
  assign req_bank_o = req_bank;
  // The post is asked for with the write-back's response, to save a cycle. A
  // lingering lane asks for it to hand over the event it has finished.
  assign post_req_o = (state_q == LanePost) | ((state_q == LaneWriteWait) & ctx_rsp_valid_i) |
      ((state_q == LaneLinger) & chain_avail_i);
  assign post_o = done_q;

endmodule
