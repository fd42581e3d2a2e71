// wrap cps_ctx_tags res_o
// port output logic [CtxLineIdW-1:0] res_line_o
// port output ctx_lookup_res_t res_rest_o

  // Only a result that takes, waits on or installs a line names one. The line
  // goes out on a port of its own, so the proof keeps it beside the action.
  always_comb begin
    res_rest_o      = res_o_raw;
    res_rest_o.line = '0;
    res_line_o      = (res_o_raw.act inside {ActAcquire, ActWait, ActInstall}) ? res_o_raw.line : '0;
  end
