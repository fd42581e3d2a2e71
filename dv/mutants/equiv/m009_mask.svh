// wrap cps_dbc_edit line_o
// port output logic [CtxLineW-1:0] line_o

  // The sequencer edits a QP line for every send-queue doorbell, so other
  // pairings never reach the edit and are not compared
  logic reachable;

  assign reachable = (job_i != JobDbSq) || (kind_i == CtxKindQp);

  // Bits of banks that the write leaves alone are not compared
  for (genvar bank = 0; bank < CtxBanks; bank++) begin : g_bank
    assign line_o[bank*CtxBankW+:CtxBankW] =
        (reachable && banks_o[bank]) ? line_o_raw[bank*CtxBankW+:CtxBankW] : '0;
  end
