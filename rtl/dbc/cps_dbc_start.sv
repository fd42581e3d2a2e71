// First step of a sequencer job: the range checks, then a context request, a host read or
// an invalidation, or the end of the job
module cps_dbc_start
  import cps_pkg::*;
  import cps_dbc_pkg::*;
(
    input job_e            job_i,
    input logic [QpnW-1:0] num_i,
    input logic [  QpnW:0] qp_limit_i,
    input logic [    31:0] cmd_object_i,
    input logic [     6:0] cmd_param_low_i,

    output logic        ctx_o,
    output ctx_op_e     ctx_op_o,
    output ctx_kind_e   ctx_kind_o,
    output logic        read_o,
    output logic        ring_o,
    output logic        object_len_o,
    output logic        inv_o,
    output logic        drop_o,
    output cmd_status_e status_o
);

  logic num_out_of_range;
  logic object_out_of_range;
  logic object_wide;

  assign num_out_of_range = {1'b0, num_i} >= qp_limit_i;
  assign object_out_of_range = cmd_object_i >= 32'(qp_limit_i);
  assign object_wide = (cmd_object_i[31:QpnW] != '0);

  always_comb begin
    ctx_o = 1'b0;
    ctx_op_o = CtxOpLock;
    ctx_kind_o = CtxKindQp;
    read_o = 1'b0;
    ring_o = 1'b0;
    object_len_o = 1'b0;
    inv_o = 1'b0;
    drop_o = 1'b0;
    status_o = CmdStOk;

    case (job_i)
      JobDbSq, JobDbRq: begin
        drop_o = num_out_of_range;
        ctx_o  = !num_out_of_range;
      end
      JobDbSrq, JobDbCq, JobDbArm, JobDbSrqArm: begin
        ctx_o = 1'b1;
        ctx_kind_o = (job_i == JobDbSrq || job_i == JobDbSrqArm) ? CtxKindSrq : CtxKindCq;
      end
      JobErr, JobAppend, JobRingLost, JobOwedAppend: ctx_o = !num_out_of_range;
      JobPop: begin
        read_o = 1'b1;
        ring_o = 1'b1;
      end
      JobCreateQp, JobModifyQp, JobDestroyQp, JobQueryQp, JobRequeueQp: begin
        if (object_out_of_range) begin
          status_o = CmdStBadObject;
        end else if ((job_i == JobCreateQp || job_i == JobModifyQp) && (cmd_param_low_i != '0))
        begin
          status_o = CmdStBadParam;
        end else begin
          ctx_o = 1'b1;
        end
      end
      JobCreateCq, JobCreateSrq: begin
        object_len_o = 1'b1;
        if (object_wide) begin
          status_o = CmdStBadObject;
        end else if (cmd_param_low_i[4:0] != '0) begin
          status_o = CmdStBadParam;
        end else begin
          read_o = 1'b1;
        end
      end
      JobDestroyCq, JobDestroySrq, JobFlushAh: begin
        if (object_wide) begin
          status_o = CmdStBadObject;
        end else begin
          ctx_o = 1'b1;
          if (job_i == JobDestroyCq) begin
            ctx_op_o   = CtxOpFlush;
            ctx_kind_o = CtxKindCq;
          end else if (job_i == JobDestroySrq) begin
            ctx_kind_o = CtxKindSrq;
          end else begin
            ctx_op_o   = CtxOpFlush;
            ctx_kind_o = CtxKindAh;
          end
        end
      end
      JobDeregMr: inv_o = 1'b1;
      JobNop: ;
      default: status_o = CmdStBadOpcode;
    endcase
  end

endmodule
