// Command parameter blocks: the working line after each beat of CREATE_QP, MODIFY_QP,
// CREATE_CQ and CREATE_SRQ
module cps_dbc_load
  import cps_pkg::*;
  import cps_dbc_pkg::*;
(
    input job_e                     job_i,
    input logic                     first_beat_i,
    input logic      [   DataW-1:0] data_i,
    input logic      [CtxLineW-1:0] line_i,
    input mod_sel_t                 sel_i,
    input qp_state_e                cur_state_i,
    input logic      [  EpochW-1:0] old_epoch_i,
    input logic                     object_high_i,

    output logic      [CtxLineW-1:0] line_o,
    output mod_sel_t                 sel_o,
    output qp_state_e                new_state_o,
    output logic                     params_ok_o
);

  qpc_t                       line_qp;
  qpc_common_t                block_common;
  qpc_t                       create_block;
  qpc_t                       created_qp;
  srqc_t                      created_srq;
  logic        [CtxBankW-1:0] object_block;

  assign line_qp = qpc_t'(line_i);
  assign block_common = qpc_common_t'(data_i[DataW-1:CtxBankW]);
  assign create_block = qpc_t'({data_i, line_i[CtxBankW-1:0]});
  assign created_qp = create_qp_context(create_block, old_epoch_i);
  assign object_block = object_high_i ? data_i[DataW-1:CtxBankW] : data_i[CtxBankW-1:0];
  assign params_ok_o = qp_params_ok(created_qp.common);
  assign sel_o = data_i[ModGroups-1:0];
  assign new_state_o = data_i[ModState] ? block_common.state : cur_state_i;

  always_comb begin
    created_srq = srqc_t'(object_block);
    created_srq.valid = 1'b1;
  end

  always_comb begin
    qpc_t qp_next;

    qp_next = line_qp;
    case (job_i)
      // The first beat holds the common bank in its upper half
      JobCreateQp: begin
        if (first_beat_i) begin
          line_o = line_i;
          line_o[CtxBankW-1:0] = data_i[DataW-1:CtxBankW];
        end else begin
          line_o = created_qp;
        end
      end

      // The first beat holds the mask and the common bank, the second the other two banks
      JobModifyQp: begin
        if (first_beat_i) begin
          qp_next.common = merge_common(line_qp.common, block_common, sel_o);
        end else begin
          qp_next.req  = merge_req(line_qp.req, qpc_req_t'(data_i[CtxBankW-1:0]), sel_i);
          qp_next.resp = merge_resp(line_qp.resp, qpc_resp_t'(data_i[DataW-1:CtxBankW]), sel_i);
        end
        line_o = qp_next;
      end

      // CreateCq and CreateSrq
      default: begin
        line_o = {
          {(CtxLineW - CtxBankW) {1'b0}},
          (job_i == JobCreateSrq) ? CtxBankW'(created_srq) : object_block
        };
      end
    endcase
  end

endmodule
