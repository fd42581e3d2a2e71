// wrap cps_rsp rsp_ctx_req_o
// port output ctx_req_t rsp_ctx_req_name_o
// port output ctx_req_t rsp_ctx_req_data_o

  // A peek names only its kind and number. The request goes out in two
  // parts, so the proof keeps the operation beside the fields it masks.
  always_comb begin
    rsp_ctx_req_name_o      = '0;
    rsp_ctx_req_name_o.op   = rsp_ctx_req_o_raw.op;
    rsp_ctx_req_name_o.kind = rsp_ctx_req_o_raw.kind;
    rsp_ctx_req_name_o.num  = rsp_ctx_req_o_raw.num;
    rsp_ctx_req_data_o      = rsp_ctx_req_o_raw;
    rsp_ctx_req_data_o.op   = CtxOpLock;
    rsp_ctx_req_data_o.kind = CtxKindQp;
    rsp_ctx_req_data_o.num  = '0;
    if (rsp_ctx_req_o_raw.op == CtxOpPeek) begin
      rsp_ctx_req_data_o.line     = '0;
      rsp_ctx_req_data_o.wr_banks = '0;
      rsp_ctx_req_data_o.wdata    = '0;
    end
  end
