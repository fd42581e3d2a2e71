// One client port of the context cache.
// The port keeps the client's single outstanding request and walks it through
// lookup, line lock, fill wait and bank access. While it waits on a line it
// holds a reference, which keeps the line from being chosen as a victim. A
// request that carries write data (write-unlock, create) is accepted only once
// its data is in the banks, so the client keeps the data stable for us.
module cps_ctx_port
  import cps_pkg::*;
  import cps_ctx_pkg::*;
#(
    parameter int unsigned LineW = 8
) (
    input logic clk,
    input logic rst_n,

    // Client request and response
    input  logic                           req_valid_i,
    output logic                           req_ready_o,
    input  ctx_op_e                        req_op_i,
    input  ctx_kind_e                      req_kind_i,
    input  logic            [    QpnW-1:0] req_num_i,
    input  logic            [CtxBanks-1:0] req_banks_i,
    output logic                           rsp_valid_o,
    output ctx_rsp_status_e                rsp_status_o,
    output logic            [   LineW-1:0] rsp_line_o,

    // Lookup pipeline
    output logic                       lkp_valid_o,
    output ctx_op_e                    lkp_op_o,
    output ctx_kind_e                  lkp_kind_o,
    output logic            [QpnW-1:0] lkp_num_o,
    input  logic                       lkp_take_i,
    input  logic                       res_valid_i,
    input  ctx_lookup_res_t            res_i,

    // Line lock
    output logic acq_valid_o,
    input  logic acq_grant_i,
    output logic rel_valid_o,

    // Referenced line and its state
    output logic             ref_valid_o,
    output logic [LineW-1:0] ref_line_o,
    input  logic             line_valid_i,
    input  logic             line_filling_i,
    input  logic             line_dirty_i,

    // Bank access
    output logic [CtxRams-1:0] ram_needs_o,
    output logic               ram_write_o,
    input  logic [CtxRams-1:0] ram_gnt_i,

    // Line state changes
    output logic dirty_set_o,
    output logic drop_o,

    // Flush write-back
    output logic wb_req_o,
    input  logic wb_gnt_i,
    input  logic flush_done_i,
    input  logic drain_done_i
);

  typedef enum logic [3:0] {
    PsStart     = 4'd0,
    PsIdle      = 4'd1,
    PsLookup    = 4'd2,
    PsPipe      = 4'd3,
    PsAcquire   = 4'd4,
    PsWait      = 4'd5,
    PsAccess    = 4'd6,
    PsReadWait  = 4'd7,
    PsWbAlloc   = 4'd8,
    PsFlushWait = 4'd9,
    PsDrain     = 4'd10,
    PsAccept    = 4'd11,
    PsResp      = 4'd12
  } port_state_e;

  port_state_e                   state_q;
  port_state_e                   state_d;
  ctx_op_e                       op_q;
  ctx_kind_e                     kind_q;
  logic            [   QpnW-1:0] num_q;
  logic                          holding_q;
  logic                          holding_d;
  logic                          ref_valid_q;
  logic                          ref_valid_d;
  logic            [  LineW-1:0] ref_line_q;
  logic            [  LineW-1:0] ref_line_d;
  logic                          installed_q;
  logic                          installed_d;
  logic            [CtxRams-1:0] needs_q;
  logic            [CtxRams-1:0] needs_d;
  logic                          write_q;
  logic                          write_d;
  ctx_rsp_status_e               status_q;
  ctx_rsp_status_e               status_d;

  logic                          start_capture;
  logic                          dirty_set_d;
  logic                          dirty_set_q;
  logic                          data_op_in;
  logic                          unlock_only;
  logic                          data_op_q;
  logic                          ref_is_cq;
  logic            [CtxRams-1:0] ref_rams;
  logic            [CtxRams-1:0] unlock_rams;
  logic            [CtxRams-1:0] needs_left;

  // Line part and banks
  assign ref_is_cq = &ref_line_q[LineW-1-:2];
  assign ref_rams = ref_is_cq ? CqRams : QpRams;
  assign unlock_rams = ref_is_cq ? {req_banks_i[0], 3'b000} : {1'b0, req_banks_i};
  assign needs_left = needs_q & ~ram_gnt_i;

  assign data_op_in = (req_op_i == CtxOpWriteUnlock) || (req_op_i == CtxOpCreate);
  assign data_op_q = (op_q == CtxOpWriteUnlock) || (op_q == CtxOpCreate);
  assign start_capture = (state_q == PsIdle) && req_valid_i;

  // Next state
  always_comb begin
    state_d     = state_q;
    holding_d   = holding_q;
    ref_valid_d = ref_valid_q;
    ref_line_d  = ref_line_q;
    installed_d = installed_q;
    needs_d     = needs_q;
    write_d     = write_q;
    status_d    = status_q;
    rel_valid_o = 1'b0;
    dirty_set_d = 1'b0;
    drop_o      = 1'b0;

    case (state_q)
      PsStart: state_d = PsIdle;

      PsIdle: begin
        if (req_valid_i) begin
          status_d    = CtxRspOk;
          installed_d = 1'b0;
          case (req_op_i)
            CtxOpUnlock: begin
              rel_valid_o = holding_q;
              holding_d   = 1'b0;
              state_d     = PsResp;
            end
            CtxOpWriteUnlock: begin
              needs_d = unlock_rams;
              write_d = 1'b1;
              if (unlock_rams == '0) begin
                rel_valid_o = holding_q;
                holding_d   = 1'b0;
                state_d     = PsResp;
              end else begin
                state_d = PsAccess;
              end
            end
            default: state_d = PsLookup;
          endcase
        end
      end

      PsLookup: begin
        if (lkp_take_i) begin
          state_d = PsPipe;
        end
      end

      PsPipe: begin
        if (res_valid_i) begin
          ref_line_d = LineW'(res_i.line);
          case (res_i.act)
            ActRespond: begin
              status_d = res_i.status;
              state_d  = PsResp;
            end
            ActAcquire: begin
              ref_valid_d = 1'b1;
              state_d     = PsAcquire;
            end
            ActWait: begin
              // A peek that hits a valid line goes straight to the banks
              ref_valid_d = 1'b1;
              state_d     = PsWait;
              if (op_q == CtxOpPeek && res_i.line_valid) begin
                needs_d = (&res_i.line[LineW-1-:2]) ? CqRams : QpRams;
                write_d = 1'b0;
                state_d = PsAccess;
              end
            end
            ActDrain: state_d = PsDrain;
            ActInstall: begin
              ref_valid_d = 1'b1;
              installed_d = 1'b1;
              state_d     = PsWait;
            end
            default:  state_d = PsLookup;
          endcase
        end
      end

      PsAcquire: begin
        if (acq_grant_i) begin
          holding_d = 1'b1;
          state_d   = PsWait;
          // A held line cannot be dropped, so a lock of a valid line reads at once
          if (op_q == CtxOpLock && line_valid_i) begin
            needs_d = ref_rams;
            write_d = 1'b0;
            state_d = PsAccess;
          end
        end
      end

      PsWait: begin
        if (line_valid_i) begin
          if (installed_q) begin
            state_d = PsResp;
          end else begin
            case (op_q)
              CtxOpCreate: begin
                needs_d = ref_rams;
                write_d = 1'b1;
                state_d = PsAccess;
              end
              CtxOpFlush: begin
                if (line_dirty_i) begin
                  state_d = PsWbAlloc;
                end else begin
                  drop_o      = 1'b1;
                  rel_valid_o = 1'b1;
                  holding_d   = 1'b0;
                  state_d     = PsResp;
                end
              end
              default: begin
                needs_d = ref_rams;
                write_d = 1'b0;
                state_d = PsAccess;
              end
            endcase
          end
        end else if (!line_filling_i) begin
          // Flushed while we waited: look it up again
          rel_valid_o = holding_q;
          holding_d   = 1'b0;
          ref_valid_d = 1'b0;
          installed_d = 1'b0;
          state_d     = PsLookup;
        end
      end

      PsAccess: begin
        needs_d = needs_left;
        if (needs_left == '0) begin
          if (write_q) begin
            dirty_set_d = 1'b1;
            rel_valid_o = holding_q;
            holding_d   = 1'b0;
            state_d     = PsResp;
          end else begin
            state_d = PsReadWait;
          end
        end
      end

      PsReadWait: state_d = PsResp;

      PsWbAlloc: begin
        if (wb_gnt_i) begin
          drop_o      = 1'b1;
          rel_valid_o = 1'b1;
          holding_d   = 1'b0;
          state_d     = PsFlushWait;
        end
      end

      PsFlushWait: begin
        if (flush_done_i) begin
          state_d = PsResp;
        end
      end

      // A flush that misses still waits for write-backs of its context
      PsDrain: begin
        if (drain_done_i) begin
          state_d = PsResp;
        end
      end

      PsAccept: state_d = PsResp;

      PsResp: begin
        ref_valid_d = holding_q;
        state_d     = PsIdle;
      end

      default: state_d = PsIdle;
    endcase

    // A request with data is taken a cycle before its response, from a state of its own
    if (data_op_q && state_q != PsIdle && state_q != PsAccept && state_d == PsResp) begin
      state_d = PsAccept;
    end
  end

  // Port state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= PsStart;
      holding_q   <= 1'b0;
      ref_valid_q <= 1'b0;
      ref_line_q  <= '0;
      installed_q <= 1'b0;
      needs_q     <= '0;
      write_q     <= 1'b0;
      status_q    <= CtxRspOk;
    end else begin
      state_q     <= state_d;
      holding_q   <= holding_d;
      ref_valid_q <= ref_valid_d;
      ref_line_q  <= ref_line_d;
      installed_q <= installed_d;
      needs_q     <= needs_d;
      write_q     <= write_d;
      status_q    <= status_d;
    end
  end

  // The dirty mark lands a cycle after the write. The line is still
  // referenced then, so it cannot be picked as a victim in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_set_q <= 1'b0;
    end else begin
      dirty_set_q <= dirty_set_d;
    end
  end

  assign dirty_set_o = dirty_set_q;

  // Request fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q   <= CtxOpLock;
      kind_q <= CtxKindQp;
      num_q  <= '0;
    end else if (start_capture) begin
      op_q   <= req_op_i;
      kind_q <= req_kind_i;
      num_q  <= req_num_i;
    end
  end

  // A request with data is taken once its banks are written, so ready never
  // waits on the bank grants of the same cycle
  assign unlock_only = (req_op_i == CtxOpWriteUnlock) && (unlock_rams == '0);
  assign req_ready_o = ((state_q == PsIdle) && (!data_op_in || unlock_only)) ||
      (state_q == PsAccept);

  assign rsp_valid_o = (state_q == PsResp);
  assign rsp_status_o = status_q;
  assign rsp_line_o = ref_line_q;

  assign lkp_valid_o = (state_q == PsLookup);
  assign lkp_op_o = op_q;
  assign lkp_kind_o = kind_q;
  assign lkp_num_o = num_q;

  assign acq_valid_o = (state_q == PsAcquire);
  assign ref_valid_o = ref_valid_q;
  assign ref_line_o = ref_line_q;

  assign ram_needs_o = (state_q == PsAccess) ? needs_q : '0;
  assign ram_write_o = write_q;

  assign wb_req_o = (state_q == PsWbAlloc);

endmodule
