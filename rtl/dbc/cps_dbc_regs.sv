// Register block of the doorbell unit.
// It holds the configuration, the GID and P_Key tables and the command mailbox,
// decodes every write into a register update, a doorbell push or a counter clear,
// and muxes read data. Only the doorbell push can hold a write off.
module cps_dbc_regs
  import cps_pkg::*;
  import cps_dbc_pkg::*;
#(
    parameter  int unsigned MAX_QPS    = 65536,
    localparam int unsigned CntIndexW  = $clog2(NumCounters),
    localparam int unsigned TableBases = 8
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                 wr_valid_i,
    output logic                 wr_ready_o,
    input  logic [LiteAddrW-1:0] wr_addr_i,
    input  logic [LiteDataW-1:0] wr_data_i,
    input  logic [          3:0] wr_strb_i,
    output logic                 wr_error_o,
    input  logic [LiteAddrW-1:0] rd_addr_i,
    output logic [LiteDataW-1:0] rd_data_o,
    output logic                 rd_error_o,

    // Doorbell queue
    output logic      db_push_valid_o,
    input  logic      db_push_ready_i,
    output db_entry_t db_push_entry_o,

    // Counters
    output logic                 cnt_clear_valid_o,
    output logic [CntIndexW-1:0] cnt_clear_index_o,
    output logic [CntIndexW-1:0] cnt_rd_index_o,
    input  logic [ CounterW-1:0] cnt_rd_data_i,

    // Command mailbox
    output logic               cmd_valid_o,
    input  logic               cmd_ready_i,
    output logic        [ 7:0] cmd_opcode_o,
    output logic        [31:0] cmd_object_o,
    output logic        [63:0] cmd_param_o,
    input  logic               cmd_done_i,
    input  logic               cmd_again_i,
    input  cmd_status_e        cmd_status_i,
    input  logic        [ 3:0] cmd_result_i,

    // Status sources
    input logic db_pending_i,
    input logic defer_pending_i,
    input logic seq_busy_i,
    input logic ring_writes_pending_i,

    // Failed event entry and MSI writes, per event queue
    input logic [NumEqs-1:0] eq_err_i,
    input logic [NumEqs-1:0] msi_err_i,

    // Configuration, for the unit's own logic and for the other units
    output logic [         QpnW:0]            qp_limit_o,
    output logic [  HostAddrW-1:0]            defer_send_base_o,
    output cfg_t                              dbc_cfg_o,
    output logic [PkeyEntries-1:0][PkeyW-1:0] dbc_pkey_table_o,
    output logic [ GidEntries-1:0][ GidW-1:0] dbc_gid_table_o
);

  localparam int unsigned WordW = LiteAddrW - 2;
  localparam logic [QpnW:0] QpLimitMax = (QpnW + 1)'(MAX_QPS);
  localparam logic [TickW-1:0] TimerTickReset = TickW'(1365);
  localparam logic [TickW-1:0] RecoveryLeadReset = TickW'(400);
  localparam logic [PkeyW-1:0] DefaultPkey = 16'hffff;
  localparam int unsigned EqEnableBit = 8;
  localparam int unsigned MsiEnableBit = 9;
  localparam int unsigned EqErrBit = 10;
  localparam int unsigned MsiErrBit = 11;

  // Event queue window: a group of words per queue, the last word of each unmapped
  localparam int unsigned EqWordW = $clog2(RegEqStride) - 2;
  localparam int unsigned EqWindowLow = $clog2(RegEqStride) + EqnW;
  localparam logic [EqWordW-1:0] EqWordBaseLo = EqWordW'(0);
  localparam logic [EqWordW-1:0] EqWordBaseHi = EqWordW'((RegEqBaseHi - RegEqBaseLo) >> 2);
  localparam logic [EqWordW-1:0] EqWordCtrl = EqWordW'((RegEqCtrl - RegEqBaseLo) >> 2);
  localparam logic [EqWordW-1:0] EqWordCi = EqWordW'((RegEqCi - RegEqBaseLo) >> 2);
  localparam logic [EqWordW-1:0] EqWordMsiAddrLo = EqWordW'((RegMsiAddrLo - RegEqBaseLo) >> 2);
  localparam logic [EqWordW-1:0] EqWordMsiAddrHi = EqWordW'((RegMsiAddrHi - RegEqBaseLo) >> 2);
  localparam logic [EqWordW-1:0] EqWordMsiData = EqWordW'((RegMsiData - RegEqBaseLo) >> 2);

  typedef logic [WordW-1:0] word_addr_t;

  /* verilator lint_off UNUSEDSIGNAL */  // byte lanes within a word play no part in decoding
  function automatic word_addr_t word_of(logic [LiteAddrW-1:0] byte_addr);
    return byte_addr[LiteAddrW-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] apply_strobes(logic [31:0] old_value, logic [31:0] new_value,
                                                logic [3:0] strb);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return value;
  endfunction

  // Registers outside the tables and doorbells
  function automatic logic plain_register(word_addr_t word);
    logic hit;
    case (word)
      word_of(RegId): hit = 1'b1;
      word_of(RegCtrl): hit = 1'b1;
      word_of(RegStatus): hit = 1'b1;
      word_of(RegPortLid): hit = 1'b1;
      word_of(RegQpLimit): hit = 1'b1;
      word_of(RegTimerTick): hit = 1'b1;
      word_of(RegRecoveryLead): hit = 1'b1;
      word_of(RegDeferReadLogSize): hit = 1'b1;
      word_of(RegCmdOpcode): hit = 1'b1;
      word_of(RegCmdObject): hit = 1'b1;
      word_of(RegCmdParamLo): hit = 1'b1;
      word_of(RegCmdParamHi): hit = 1'b1;
      word_of(RegCmdStatus): hit = 1'b1;
      word_of(RegCmdResult): hit = 1'b1;
      default: hit = 1'b0;
    endcase
    return hit;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // byte lanes play no part in the event queue decode
  function automatic logic eq_register(logic [LiteAddrW-1:0] byte_addr);
    return (byte_addr[LiteAddrW-1:EqWindowLow] == RegEqBaseLo[LiteAddrW-1:EqWindowLow]) &&
        (32'(byte_addr[EqWindowLow-1-:EqnW]) < NumEqs) && (byte_addr[EqWindowLow-EqnW-1:2] != '1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Register state
  logic                                          enable_q;
  logic        [       LidW-1:0]                 lid_q;
  logic        [            2:0]                 lmc_q;
  logic        [         QpnW:0]                 qp_limit_q;
  logic        [      TickW-1:0]                 timer_tick_q;
  logic        [      TickW-1:0]                 recovery_lead_q;
  logic        [ TableBases-1:0][ HostAddrW-1:0] base_q;
  logic        [ GidEntries-1:0][      GidW-1:0] gid_q;
  logic        [PkeyEntries-1:0][     PkeyW-1:0] pkey_q;
  logic        [     NumEqs-1:0][ HostAddrW-1:0] eq_base_q;
  logic        [     NumEqs-1:0][EqLogSizeW-1:0] eq_log_size_q;
  logic        [     NumEqs-1:0]                 eq_enable_q;
  logic        [     NumEqs-1:0]                 msi_enable_q;
  logic        [     NumEqs-1:0][  RingIdxW-1:0] eq_ci_q;
  logic        [     NumEqs-1:0][ HostAddrW-1:0] msi_addr_q;
  logic        [     NumEqs-1:0][          31:0] msi_data_q;
  logic        [            7:0]                 cmd_opcode_q;
  logic        [           31:0]                 cmd_object_q;
  logic        [           63:0]                 cmd_param_q;
  cmd_status_e                                   cmd_status_q;
  logic                                          cmd_pending_q;

  // Port copies of the configuration
  logic                                          enable_port;
  logic        [       LidW-1:0]                 lid_port;
  logic        [            2:0]                 lmc_port;
  logic        [         QpnW:0]                 qp_limit_port;
  logic        [      TickW-1:0]                 timer_tick_port;
  logic        [      TickW-1:0]                 recovery_lead_port;
  logic        [ TableBases-1:0][ HostAddrW-1:0] base_port;
  logic        [ GidEntries-1:0][      GidW-1:0] gid_port;
  logic        [PkeyEntries-1:0][     PkeyW-1:0] pkey_port;
  logic        [     NumEqs-1:0][ HostAddrW-1:0] eq_base_port;
  logic        [     NumEqs-1:0][EqLogSizeW-1:0] eq_log_size_port;
  logic        [     NumEqs-1:0]                 eq_enable_port;
  logic        [     NumEqs-1:0]                 msi_enable_port;
  logic        [     NumEqs-1:0][  RingIdxW-1:0] eq_ci_port;
  logic        [     NumEqs-1:0][ HostAddrW-1:0] msi_addr_port;
  logic        [     NumEqs-1:0][          31:0] msi_data_port;

  logic                                          cmd_busy;
  assign cmd_busy = (cmd_status_q == CmdStBusy);

  // Write decode
  word_addr_t wr_word;
  logic       wr_take;
  logic       wr_mapped;
  logic       wr_doorbell;
  logic       wr_counter;
  logic       wr_gid;
  logic       wr_pkey;
  logic       wr_base;
  logic       wr_eq;
  db_kind_e   wr_db_kind;

  assign wr_word = word_of(wr_addr_i);
  assign wr_gid = (wr_addr_i[LiteAddrW-1:8] == RegGidBase[LiteAddrW-1:8]);
  assign wr_pkey = (wr_addr_i[LiteAddrW-1:6] == RegPkeyBase[LiteAddrW-1:6]);
  assign wr_base = (wr_word >= word_of(RegQpcBaseLo)) && (wr_word <= word_of(RegDeferReadBaseHi));
  assign wr_eq = eq_register(wr_addr_i);
  assign wr_counter  = (wr_addr_i[LiteAddrW-1:8] == RegCounterBase[LiteAddrW-1:8]) &&
      (32'(wr_addr_i[7:2]) < NumCounters);

  always_comb begin
    wr_doorbell = 1'b1;
    wr_db_kind  = DbSq;
    case (wr_word)
      word_of(RegSqDoorbell): wr_db_kind = DbSq;
      word_of(RegRqDoorbell): wr_db_kind = DbRq;
      word_of(RegSrqDoorbell): wr_db_kind = DbSrq;
      word_of(RegCqDoorbell): wr_db_kind = DbCq;
      word_of(RegCqArm): wr_db_kind = DbCqArm;
      word_of(RegSrqArm): wr_db_kind = DbSrqArm;
      default: wr_doorbell = 1'b0;
    endcase
  end

  assign wr_mapped = plain_register(
      wr_word
  ) || wr_doorbell || wr_counter || wr_gid || wr_pkey || wr_base || wr_eq;

  assign wr_ready_o = !wr_doorbell || db_push_ready_i;
  assign wr_error_o = !wr_mapped;
  assign wr_take = wr_valid_i && wr_ready_o;

  // Doorbells and counter clears
  assign db_push_valid_o = wr_valid_i && wr_doorbell;
  always_comb begin
    db_push_entry_o.kind = wr_db_kind;
    db_push_entry_o.num = wr_data_i[QpnW-1:0];
    db_push_entry_o.index = (wr_db_kind == DbCqArm) ? RingIdxW'(wr_data_i[17:16]) :
        wr_data_i[31:16];
  end

  assign cnt_clear_valid_o = wr_take && wr_counter;
  assign cnt_clear_index_o = wr_addr_i[CntIndexW+1:2];

  // Configuration registers
  logic wr_ctrl;
  logic wr_port_lid;
  logic wr_qp_limit;
  logic wr_timer_tick;
  logic wr_recovery_lead;
  logic wr_defer_read_log;
  logic [31:0] qp_limit_value;
  /* verilator lint_off UNUSEDSIGNAL */  // bits above a field's width are not implemented
  logic [31:0] port_lid_value;
  logic [31:0] timer_tick_value;
  logic [31:0] recovery_lead_value;
  logic [31:0] defer_read_log_value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DeferReadLogW-1:0] defer_read_log_q;
  logic [DeferReadLogW-1:0] defer_read_log_port;
  logic [QpnW:0] qp_limit_d;

  assign wr_ctrl = wr_take && (wr_word == word_of(RegCtrl));
  assign wr_port_lid = wr_take && (wr_word == word_of(RegPortLid));
  assign wr_qp_limit = wr_take && (wr_word == word_of(RegQpLimit));
  assign wr_timer_tick = wr_take && (wr_word == word_of(RegTimerTick));
  assign wr_recovery_lead = wr_take && (wr_word == word_of(RegRecoveryLead));
  assign wr_defer_read_log = wr_take && (wr_word == word_of(RegDeferReadLogSize));
  assign port_lid_value = apply_strobes({13'd0, lmc_q, lid_q}, wr_data_i, wr_strb_i);
  assign timer_tick_value = apply_strobes(32'(timer_tick_q), wr_data_i, wr_strb_i);
  assign recovery_lead_value = apply_strobes(32'(recovery_lead_q), wr_data_i, wr_strb_i);
  assign defer_read_log_value = apply_strobes(32'(defer_read_log_q), wr_data_i, wr_strb_i);
  assign qp_limit_value = apply_strobes(32'(qp_limit_q), wr_data_i, wr_strb_i);
  assign qp_limit_d = (qp_limit_value > 32'(QpLimitMax)) ? QpLimitMax : qp_limit_value[QpnW:0];

  cps_dbc_cfg_reg #(
      .Width(1)
  ) u_enable (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_i (wr_ctrl),
      .value_i(wr_strb_i[0] ? wr_data_i[0] : enable_q),
      .q_o    (enable_q),
      .port_o (enable_port)
  );

  cps_dbc_cfg_reg #(
      .Width(LidW + 3)
  ) u_port_lid (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_i (wr_port_lid),
      .value_i({port_lid_value[18:16], port_lid_value[LidW-1:0]}),
      .q_o    ({lmc_q, lid_q}),
      .port_o ({lmc_port, lid_port})
  );

  cps_dbc_cfg_reg #(
      .Width     (QpnW + 1),
      .ResetValue(QpLimitMax)
  ) u_qp_limit (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_i (wr_qp_limit),
      .value_i(qp_limit_d),
      .q_o    (qp_limit_q),
      .port_o (qp_limit_port)
  );

  cps_dbc_cfg_reg #(
      .Width     (TickW),
      .ResetValue(TimerTickReset)
  ) u_timer_tick (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_i (wr_timer_tick),
      .value_i(timer_tick_value[TickW-1:0]),
      .q_o    (timer_tick_q),
      .port_o (timer_tick_port)
  );

  cps_dbc_cfg_reg #(
      .Width     (TickW),
      .ResetValue(RecoveryLeadReset)
  ) u_recovery_lead (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_i (wr_recovery_lead),
      .value_i(recovery_lead_value[TickW-1:0]),
      .q_o    (recovery_lead_q),
      .port_o (recovery_lead_port)
  );

  // Deferred request ring size of the read responder, held at 2^16 entries at most
  cps_dbc_cfg_reg #(
      .Width(DeferReadLogW)
  ) u_defer_read_log (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(wr_defer_read_log),
      .value_i((defer_read_log_value > 32'(DeferReadLogMax)) ?
          DeferReadLogW'(DeferReadLogMax) : defer_read_log_value[DeferReadLogW-1:0]),
      .q_o(defer_read_log_q),
      .port_o(defer_read_log_port)
  );

  // Event queues and their MSIs
  logic [   EqnW-1:0]       wr_eq_queue;
  logic [EqWordW-1:0]       wr_eq_word;
  /* verilator lint_off UNUSEDSIGNAL */  // bits above a field's width are not implemented
  logic [ NumEqs-1:0][31:0] eq_ctrl_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_eq_queue = wr_addr_i[EqWindowLow-1-:EqnW];
  assign wr_eq_word  = wr_addr_i[EqWindowLow-EqnW-1:2];

  for (genvar q = 0; q < NumEqs; q++) begin : g_eq
    logic wr_queue;
    /* verilator lint_off UNUSEDSIGNAL */  // bits above a field's width are not implemented
    logic [31:0] ctrl_value;
    logic [31:0] ci_value;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_queue = wr_take && wr_eq && (wr_eq_queue == EqnW'(q));

    always_comb begin
      eq_ctrl_word[q] = '0;
      eq_ctrl_word[q][EqLogSizeW-1:0] = eq_log_size_q[q];
      eq_ctrl_word[q][EqEnableBit] = eq_enable_q[q];
      eq_ctrl_word[q][MsiEnableBit] = msi_enable_q[q];
      eq_ctrl_word[q][EqErrBit] = eq_err_i[q];
      eq_ctrl_word[q][MsiErrBit] = msi_err_i[q];
    end

    assign ctrl_value = apply_strobes(eq_ctrl_word[q], wr_data_i, wr_strb_i);
    assign ci_value   = apply_strobes(32'(eq_ci_q[q]), wr_data_i, wr_strb_i);

    cps_dbc_cfg_reg #(
        .Width(32)
    ) u_base_lo (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_queue && wr_eq_word == EqWordBaseLo),
        .value_i(apply_strobes(eq_base_q[q][31:0], wr_data_i, wr_strb_i)),
        .q_o    (eq_base_q[q][31:0]),
        .port_o (eq_base_port[q][31:0])
    );

    cps_dbc_cfg_reg #(
        .Width(32)
    ) u_base_hi (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_queue && wr_eq_word == EqWordBaseHi),
        .value_i(apply_strobes(eq_base_q[q][63:32], wr_data_i, wr_strb_i)),
        .q_o    (eq_base_q[q][63:32]),
        .port_o (eq_base_port[q][63:32])
    );

    cps_dbc_cfg_reg #(
        .Width(EqLogSizeW + 2)
    ) u_ctrl (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_queue && wr_eq_word == EqWordCtrl),
        .value_i({ctrl_value[MsiEnableBit], ctrl_value[EqEnableBit], ctrl_value[EqLogSizeW-1:0]}),
        .q_o    ({msi_enable_q[q], eq_enable_q[q], eq_log_size_q[q]}),
        .port_o ({msi_enable_port[q], eq_enable_port[q], eq_log_size_port[q]})
    );

    cps_dbc_cfg_reg #(
        .Width(RingIdxW)
    ) u_ci (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_queue && wr_eq_word == EqWordCi),
        .value_i(ci_value[RingIdxW-1:0]),
        .q_o    (eq_ci_q[q]),
        .port_o (eq_ci_port[q])
    );

    cps_dbc_cfg_reg #(
        .Width(32)
    ) u_msi_addr_lo (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_queue && wr_eq_word == EqWordMsiAddrLo),
        .value_i(apply_strobes(msi_addr_q[q][31:0], wr_data_i, wr_strb_i)),
        .q_o    (msi_addr_q[q][31:0]),
        .port_o (msi_addr_port[q][31:0])
    );

    cps_dbc_cfg_reg #(
        .Width(32)
    ) u_msi_addr_hi (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_queue && wr_eq_word == EqWordMsiAddrHi),
        .value_i(apply_strobes(msi_addr_q[q][63:32], wr_data_i, wr_strb_i)),
        .q_o    (msi_addr_q[q][63:32]),
        .port_o (msi_addr_port[q][63:32])
    );

    cps_dbc_cfg_reg #(
        .Width(32)
    ) u_msi_data (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_queue && wr_eq_word == EqWordMsiData),
        .value_i(apply_strobes(msi_data_q[q], wr_data_i, wr_strb_i)),
        .q_o    (msi_data_q[q]),
        .port_o (msi_data_port[q])
    );
  end

  // Table bases, low word then high word of each
  for (genvar t = 0; t < TableBases; t++) begin : g_base
    localparam word_addr_t LoWord = word_of(RegQpcBaseLo) + WordW'(2 * t);
    logic wr_lo;
    logic wr_hi;

    assign wr_lo = wr_take && (wr_word == LoWord);
    assign wr_hi = wr_take && (wr_word == LoWord + 1'b1);

    cps_dbc_cfg_reg #(
        .Width(32)
    ) u_lo (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_lo),
        .value_i(apply_strobes(base_q[t][31:0], wr_data_i, wr_strb_i)),
        .q_o    (base_q[t][31:0]),
        .port_o (base_port[t][31:0])
    );

    cps_dbc_cfg_reg #(
        .Width(32)
    ) u_hi (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_hi),
        .value_i(apply_strobes(base_q[t][63:32], wr_data_i, wr_strb_i)),
        .q_o    (base_q[t][63:32]),
        .port_o (base_port[t][63:32])
    );
  end

  // GID table: word 0 of an entry is the most significant
  for (genvar i = 0; i < GidEntries; i++) begin : g_gid
    for (genvar w = 0; w < 4; w++) begin : g_word
      logic wr_gid_word;

      assign wr_gid_word = wr_take && wr_gid && (wr_addr_i[7:4] == 4'(i)) &&
          (wr_addr_i[3:2] == 2'(w));

      cps_dbc_cfg_reg #(
          .Width(32)
      ) u_word (
          .clk    (clk),
          .rst_n  (rst_n),
          .load_i (wr_gid_word),
          .value_i(apply_strobes(gid_q[i][GidW-1-32*w-:32], wr_data_i, wr_strb_i)),
          .q_o    (gid_q[i][GidW-1-32*w-:32]),
          .port_o (gid_port[i][GidW-1-32*w-:32])
      );
    end
  end

  // P_Key table; entry 0 starts as the default full-member key
  for (genvar i = 0; i < PkeyEntries; i++) begin : g_pkey
    localparam logic [PkeyW-1:0] ResetKey = (i == 0) ? DefaultPkey : '0;
    logic        wr_pkey_entry;
    /* verilator lint_off UNUSEDSIGNAL */  // P_Keys are 16 bits
    logic [31:0] pkey_value;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_pkey_entry = wr_take && wr_pkey && (wr_addr_i[5:2] == 4'(i));
    assign pkey_value = apply_strobes(32'(pkey_q[i]), wr_data_i, wr_strb_i);

    cps_dbc_cfg_reg #(
        .Width     (PkeyW),
        .ResetValue(ResetKey)
    ) u_entry (
        .clk    (clk),
        .rst_n  (rst_n),
        .load_i (wr_pkey_entry),
        .value_i(pkey_value[PkeyW-1:0]),
        .q_o    (pkey_q[i]),
        .port_o (pkey_port[i])
    );
  end

  // Command mailbox. Writes while a command runs are ignored so that the
  // sequencer sees stable operands.
  logic wr_cmd_opcode;
  logic wr_cmd_object;
  logic wr_cmd_param_lo;
  logic wr_cmd_param_hi;

  assign wr_cmd_opcode   = wr_take && !cmd_busy && (wr_word == word_of(RegCmdOpcode));
  assign wr_cmd_object   = wr_take && !cmd_busy && (wr_word == word_of(RegCmdObject));
  assign wr_cmd_param_lo = wr_take && !cmd_busy && (wr_word == word_of(RegCmdParamLo));
  assign wr_cmd_param_hi = wr_take && !cmd_busy && (wr_word == word_of(RegCmdParamHi));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_opcode_q <= '0;
    end else if (wr_cmd_opcode) begin
      cmd_opcode_q <= wr_strb_i[0] ? wr_data_i[7:0] : cmd_opcode_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_object_q <= '0;
    end else if (wr_cmd_object) begin
      cmd_object_q <= apply_strobes(cmd_object_q, wr_data_i, wr_strb_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_param_q[31:0] <= '0;
    end else if (wr_cmd_param_lo) begin
      cmd_param_q[31:0] <= apply_strobes(cmd_param_q[31:0], wr_data_i, wr_strb_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_param_q[63:32] <= '0;
    end else if (wr_cmd_param_hi) begin
      cmd_param_q[63:32] <= apply_strobes(cmd_param_q[63:32], wr_data_i, wr_strb_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_status_q <= CmdStIdle;
    end else if (wr_cmd_opcode || cmd_done_i) begin
      cmd_status_q <= wr_cmd_opcode ? CmdStBusy : cmd_status_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pending_q <= 1'b0;
    end else if (wr_cmd_opcode || cmd_again_i || cmd_ready_i) begin
      cmd_pending_q <= wr_cmd_opcode || cmd_again_i;
    end
  end

  assign cmd_valid_o  = cmd_pending_q;
  assign cmd_opcode_o = cmd_opcode_q;
  assign cmd_object_o = cmd_object_q;
  assign cmd_param_o  = cmd_param_q;

  // Read mux
  logic [31:0] status_word;
  assign status_word = {
    27'd0, ring_writes_pending_i, seq_busy_i, defer_pending_i, db_pending_i, cmd_busy
  };

  word_addr_t            rd_word;
  logic       [EqnW-1:0] rd_eq_queue;
  logic       [    31:0] rd_value;
  logic                  rd_unmapped;
  logic                  rd_counter;

  assign rd_word = word_of(rd_addr_i);
  assign rd_eq_queue = rd_addr_i[EqWindowLow-1-:EqnW];
  assign rd_counter = (rd_addr_i[LiteAddrW-1:8] == RegCounterBase[LiteAddrW-1:8]) &&
      (32'(rd_addr_i[7:2]) < NumCounters);
  assign cnt_rd_index_o = rd_addr_i[CntIndexW+1:2];

  always_comb begin
    rd_value    = '0;
    rd_unmapped = 1'b0;
    if (rd_counter) begin
      rd_value = cnt_rd_data_i;
    end else if (rd_addr_i[LiteAddrW-1:8] == RegGidBase[LiteAddrW-1:8]) begin
      rd_value = gid_q[rd_addr_i[7:4]][GidW-1-32*rd_addr_i[3:2]-:32];
    end else if (rd_addr_i[LiteAddrW-1:6] == RegPkeyBase[LiteAddrW-1:6]) begin
      rd_value = 32'(pkey_q[rd_addr_i[5:2]]);
    end else if (eq_register(rd_addr_i)) begin
      case (rd_addr_i[EqWindowLow-EqnW-1:2])
        EqWordBaseLo: rd_value = eq_base_q[rd_eq_queue][31:0];
        EqWordBaseHi: rd_value = eq_base_q[rd_eq_queue][63:32];
        EqWordCtrl: rd_value = eq_ctrl_word[rd_eq_queue];
        EqWordCi: rd_value = 32'(eq_ci_q[rd_eq_queue]);
        EqWordMsiAddrLo: rd_value = msi_addr_q[rd_eq_queue][31:0];
        EqWordMsiAddrHi: rd_value = msi_addr_q[rd_eq_queue][63:32];
        default: rd_value = msi_data_q[rd_eq_queue];
      endcase
    end else if ((rd_word >= word_of(
            RegQpcBaseLo
        )) && (rd_word <= word_of(
            RegDeferReadBaseHi
        ))) begin
      for (int t = 0; t < TableBases; t++) begin
        if (rd_word == word_of(RegQpcBaseLo) + WordW'(2 * t) + WordW'(rd_word[0])) begin
          rd_value = base_q[t][32*rd_word[0]+:32];
        end
      end
    end else if ((rd_word >= word_of(RegSqDoorbell)) && (rd_word <= word_of(RegSrqArm))) begin
      rd_value = '0;
    end else begin
      case (rd_word)
        word_of(RegId): rd_value = EngineId;
        word_of(RegCtrl): rd_value = 32'(enable_q);
        word_of(RegStatus): rd_value = status_word;
        word_of(RegPortLid): rd_value = {13'd0, lmc_q, lid_q};
        word_of(RegQpLimit): rd_value = 32'(qp_limit_q);
        word_of(RegTimerTick): rd_value = 32'(timer_tick_q);
        word_of(RegRecoveryLead): rd_value = 32'(recovery_lead_q);
        word_of(RegDeferReadLogSize): rd_value = 32'(defer_read_log_q);
        word_of(RegCmdOpcode): rd_value = 32'(cmd_opcode_q);
        word_of(RegCmdObject): rd_value = cmd_object_q;
        word_of(RegCmdParamLo): rd_value = cmd_param_q[31:0];
        word_of(RegCmdParamHi): rd_value = cmd_param_q[63:32];
        word_of(RegCmdStatus): rd_value = 32'(cmd_status_q);
        word_of(RegCmdResult): rd_value = 32'(cmd_result_i);
        default: rd_unmapped = 1'b1;
      endcase
    end
  end

  assign rd_data_o = rd_value;
  assign rd_error_o = rd_unmapped;

  // Configuration out
  assign qp_limit_o = qp_limit_q;
  assign defer_send_base_o = base_q[6];

  always_comb begin
    dbc_cfg_o.lid                 = lid_port;
    dbc_cfg_o.lmc                 = lmc_port;
    dbc_cfg_o.qp_limit            = qp_limit_port;
    dbc_cfg_o.timer_tick          = timer_tick_port;
    dbc_cfg_o.recovery_lead       = recovery_lead_port;
    dbc_cfg_o.qpc_base            = base_port[0];
    dbc_cfg_o.cqc_base            = base_port[1];
    dbc_cfg_o.srqc_base           = base_port[2];
    dbc_cfg_o.ah_base             = base_port[3];
    dbc_cfg_o.key_base            = base_port[4];
    dbc_cfg_o.resp_ring_base      = base_port[5];
    dbc_cfg_o.defer_send_base     = base_port[6];
    dbc_cfg_o.defer_read_base     = base_port[7];
    dbc_cfg_o.defer_read_log_size = defer_read_log_port;
    dbc_cfg_o.enable              = enable_port;
    dbc_cfg_o.eq_base             = eq_base_port;
    dbc_cfg_o.eq_log_size         = eq_log_size_port;
    dbc_cfg_o.eq_ci               = eq_ci_port;
    dbc_cfg_o.eq_enable           = eq_enable_port;
    dbc_cfg_o.msi_enable          = msi_enable_port;
    dbc_cfg_o.msi_addr            = msi_addr_port;
    dbc_cfg_o.msi_data            = msi_data_port;
  end

  assign dbc_pkey_table_o = pkey_port;
  assign dbc_gid_table_o  = gid_port;

endmodule
