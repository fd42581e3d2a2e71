// Intake of requester completion.
// Responses from the receive parser, completions from the scheduler, timer
// checks and held events from the wheel and failed payload reads from the
// builder are taken round robin, decoded into one event and held in a
// one-entry stage. From there an event goes to an idle lane, unless a lane is
// still busy with the same QP, so the events of one QP stay in order. Such an
// event goes to that lane instead once it has finished its event and lingers
// with the lock.
module cps_rqc_intake
  import cps_pkg::*;
  import cps_rqc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sources
    input  logic          rxp_rqc_desc_valid_i,
    output logic          rxp_rqc_desc_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // BTH, AETH, QPN, buffer place and atomic value only
    input  rx_desc_t      rxp_rqc_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          sch_rqc_cpl_valid_i,
    output logic          sch_rqc_cpl_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // early matters to the scheduler's count only
    input  sch_cpl_req_t  sch_rqc_cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          wheel_check_valid_i,
    output logic          wheel_check_ready_o,
    input  rqc_ev_t       wheel_check_i,
    input  logic          txb_rqc_err_valid_i,
    output logic          txb_rqc_err_ready_o,
    input  txb_host_err_t txb_rqc_err_i,

    // Lanes
    input  logic                          room_i,
    input  logic    [Lanes-1:0]           lane_idle_i,
    input  logic    [Lanes-1:0][QpnW-1:0] lane_qpn_i,
    input  logic    [Lanes-1:0]           lane_chain_i,
    output logic    [Lanes-1:0]           lane_chain_avail_o,
    output logic    [Lanes-1:0]           lane_take_o,
    output rqc_ev_t                       ev_o
);

  // IBA RNR NAK timer values, in units of 10 us
  function automatic int unsigned rnr_timer_10us(int unsigned code);
    int unsigned value;
    case (code)
      0: value = 65536;
      1: value = 1;
      2: value = 2;
      3: value = 3;
      4: value = 4;
      5: value = 6;
      6: value = 8;
      7: value = 12;
      8: value = 16;
      9: value = 24;
      10: value = 32;
      11: value = 48;
      12: value = 64;
      13: value = 96;
      14: value = 128;
      15: value = 192;
      16: value = 256;
      17: value = 384;
      18: value = 512;
      19: value = 768;
      20: value = 1024;
      21: value = 1536;
      22: value = 2048;
      23: value = 3072;
      24: value = 4096;
      25: value = 6144;
      26: value = 8192;
      27: value = 12288;
      28: value = 16384;
      29: value = 24576;
      30: value = 32768;
      default: value = 49152;
    endcase
    return value;
  endfunction

  // The same values in ticks of 4.096 us, rounded up
  function automatic logic [31:0][TimeW-1:0] rnr_tick_table();
    logic [31:0][TimeW-1:0] table_ticks;
    int unsigned ticks;
    for (int unsigned code = 0; code < 32; code++) begin
      ticks = (rnr_timer_10us(code) * 625 + 255) / 256;
      table_ticks[code] = TimeW'(ticks);
    end
    return table_ticks;
  endfunction

  localparam logic [31:0][TimeW-1:0] RnrTicks = rnr_tick_table();

  // ---------------------------------------------------------------------------
  // Response decode
  // ---------------------------------------------------------------------------
  logic              desc_is_ack;
  logic        [2:0] desc_kind;
  logic        [4:0] desc_code;
  cqe_status_e       desc_status;
  rqc_ev_t           desc_ev;

  logic              desc_rc;
  logic              desc_is_read;
  logic              desc_is_atomic;

  assign desc_rc = (opcode_transport(rxp_rqc_desc_i.bth.opcode) == TransRc);
  assign desc_is_ack = desc_rc & (rxp_rqc_desc_i.bth.opcode[4:0] == OpAcknowledge);
  assign desc_is_read = desc_rc & (rxp_rqc_desc_i.bth.opcode[4:0] >= OpReadRespFirst) &
      (rxp_rqc_desc_i.bth.opcode[4:0] <= OpReadRespOnly);
  assign desc_is_atomic = desc_rc & (rxp_rqc_desc_i.bth.opcode[4:0] == OpAtomicAck);
  assign desc_kind = rxp_rqc_desc_i.aeth.syndrome[7:5];
  assign desc_code = rxp_rqc_desc_i.aeth.syndrome[4:0];

  assign desc_status = nak_status(desc_code);

  always_comb begin
    desc_ev = '0;
    desc_ev.from_rx = 1'b1;
    desc_ev.pkt = rxp_rqc_desc_i.pkt;
    desc_ev.qpn = rxp_rqc_desc_i.qpn;
    desc_ev.psn = rxp_rqc_desc_i.bth.psn;
    desc_ev.code = desc_code;
    desc_ev.status = desc_status;
    desc_ev.delay = RnrTicks[desc_code];
    desc_ev.resp_atomic = desc_is_atomic;
    desc_ev.resp_last = desc_is_atomic | (rxp_rqc_desc_i.bth.opcode[4:0] == OpReadRespLast) |
        (rxp_rqc_desc_i.bth.opcode[4:0] == OpReadRespOnly);
    desc_ev.word = rxp_rqc_desc_i.word;
    desc_ev.pay_off = rxp_rqc_desc_i.pay_off;
    desc_ev.pay_len = rxp_rqc_desc_i.pay_len;
    desc_ev.atomic_orig = rxp_rqc_desc_i.atomic_orig;
    if (desc_is_read || desc_is_atomic) begin
      desc_ev.kind = EvResp;
    end else if (!desc_is_ack) begin
      desc_ev.kind = EvSkip;
    end else begin
      case (desc_kind)
        AethAck:    desc_ev.kind = EvAck;
        AethRnrNak: desc_ev.kind = EvRnr;
        AethNak:    desc_ev.kind = EvNak;
        default:    desc_ev.kind = EvBad;
      endcase
    end
  end

  // Scheduler completion
  rqc_ev_t cpl_ev;

  always_comb begin
    cpl_ev          = '0;
    cpl_ev.kind     = EvCpl;
    cpl_ev.qpn      = sch_rqc_cpl_i.qpn;
    cpl_ev.status   = sch_rqc_cpl_i.status;
    cpl_ev.sq_idx   = sch_rqc_cpl_i.sq_idx;
    cpl_ev.opcode   = sch_rqc_cpl_i.opcode;
    cpl_ev.signaled = sch_rqc_cpl_i.signaled;
    cpl_ev.byte_len = sch_rqc_cpl_i.byte_len;
  end

  // Failed payload read of a request packet
  rqc_ev_t host_ev;

  always_comb begin
    host_ev        = '0;
    host_ev.kind   = EvHost;
    host_ev.qpn    = txb_rqc_err_i.qpn;
    host_ev.psn    = txb_rqc_err_i.psn;
    host_ev.code   = NakRemoteOperational;
    host_ev.status = StLocQpOpErr;
  end

  // ---------------------------------------------------------------------------
  // Source pick and event stage
  // ---------------------------------------------------------------------------
  logic          alive_q;
  logic          ev_valid_q;
  rqc_ev_t       ev_q;
  logic          stage_free;
  logic    [3:0] src_req;
  logic    [3:0] src_gnt;
  logic    [1:0] src_idx;
  logic          load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign src_req = {
    txb_rqc_err_valid_i, wheel_check_valid_i, sch_rqc_cpl_valid_i, rxp_rqc_desc_valid_i
  };
  assign load = alive_q & stage_free & (|src_req);

  cps_rr_arb #(
      .N(4)
  ) u_src_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (src_req),
      .gnt_o    (src_gnt),
      .gnt_idx_o(src_idx),
      .advance_i(load)
  );

  assign rxp_rqc_desc_ready_o = load & src_gnt[0];
  assign sch_rqc_cpl_ready_o  = load & src_gnt[1];
  assign wheel_check_ready_o  = load & src_gnt[2];
  assign txb_rqc_err_ready_o  = load & src_gnt[3];

  // Dispatch to the lowest idle lane unless the QP is in a lane already. An
  // event that the room for CQEs lets in may follow its QP's event in a lane.
  logic             hazard;
  logic [Lanes-1:0] same_qp;
  logic [Lanes-1:0] lane_pick;
  logic [Lanes-1:0] chain_take;
  logic             ev_chains;

  // READ responses and atomic ACKs may wait for the host, so they never follow
  assign ev_chains = ~((ev_q.kind == EvSkip) | (ev_q.kind == EvBad) | (ev_q.kind == EvResp));

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      same_qp[lane] = ~lane_idle_i[lane] & (lane_qpn_i[lane] == ev_q.qpn);
    end
  end

  assign hazard = |same_qp;
  assign lane_chain_avail_o = (ev_valid_q & ev_chains & room_i) ? same_qp : '0;
  assign chain_take = lane_chain_avail_o & lane_chain_i;

  always_comb begin
    lane_pick = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (lane_idle_i[lane]) begin
        lane_pick = '0;
        lane_pick[lane] = 1'b1;
      end
    end
  end

  // A chained take frees the stage a cycle late, which keeps the receive
  // parser's ready off the post arbitration
  assign lane_take_o = (ev_valid_q && !hazard && room_i) ? lane_pick : chain_take;
  assign stage_free  = ~ev_valid_q | ((|lane_take_o) & ~hazard);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
    end else if (stage_free) begin
      ev_valid_q <= load;
    end else if (|chain_take) begin
      ev_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      case (src_idx)
        2'd0:    ev_q <= desc_ev;
        2'd1:    ev_q <= cpl_ev;
        2'd2:    ev_q <= wheel_check_i;
        default: ev_q <= host_ev;
      endcase
    end
  end

  assign ev_o = ev_q;

endmodule
