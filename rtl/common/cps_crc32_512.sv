// ICRC engine for 512-bit beats. The CRC-32 is linear, so every beat is
// right-aligned (its valid bytes moved to the top of the window) and reduced
// by one fixed XOR matrix, in eight lane partials that are merged a stage
// later. The running state only advances by the fixed 64-byte step, and the
// final beat's shorter step is applied to the state outside the loop.
// The result comes Crc512Latency (6) cycles after the beat that carried
// in_last_i.
module cps_crc32_512
  import cps_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid_i,
    input  logic             in_first_i,
    input  logic             in_last_i,
    input  logic [DataW-1:0] in_data_i,
    input  logic [KeepW-1:0] in_keep_i,
    output logic             out_valid_o,
    output logic [     31:0] out_crc_o
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneW = DataW / Lanes;
  localparam int unsigned ShiftW = $clog2(KeepW);
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  typedef logic [31:0][31:0] state_matrix_t;
  typedef logic [31:0][DataW-1:0] data_matrix_t;

  // Matrices, built at elaboration

  function automatic logic [31:0] zero_bit_step(logic [31:0] state);
    return (state >> 1) ^ (state[0] ? CrcPoly : 32'h0);
  endfunction

  // Row i selects the state bits that feed bit i after the given zero bytes
  function automatic state_matrix_t zero_byte_rows(int unsigned zero_bytes);
    state_matrix_t rows;
    logic [31:0] column;
    rows = '0;
    for (int unsigned j = 0; j < 32; j++) begin
      column = 32'h1 << j;
      for (int unsigned step = 0; step < 8 * zero_bytes; step++) begin
        column = zero_bit_step(column);
      end
      for (int unsigned i = 0; i < 32; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  // Row i selects the data bits of a full window that feed bit i. Data bit b
  // is stream bit b, and a lone one there leaves the polynomial, advanced by
  // the zero bits behind it.
  function automatic data_matrix_t data_rows();
    data_matrix_t rows;
    logic [31:0] column;
    for (int unsigned i = 0; i < 32; i++) begin
      rows[i] = '0;
    end
    column = CrcPoly;
    for (int b = DataW - 1; b >= 0; b--) begin
      for (int unsigned i = 0; i < 32; i++) begin
        rows[i][b] = column[i];
      end
      column = zero_bit_step(column);
    end
    return rows;
  endfunction

  localparam data_matrix_t DataRows = data_rows();
  localparam state_matrix_t StepFull = zero_byte_rows(KeepW);
  localparam state_matrix_t Step32 = zero_byte_rows(32);
  localparam state_matrix_t Step16 = zero_byte_rows(16);
  localparam state_matrix_t Step8 = zero_byte_rows(8);
  localparam state_matrix_t Step4 = zero_byte_rows(4);
  localparam state_matrix_t Step2 = zero_byte_rows(2);
  localparam state_matrix_t Step1 = zero_byte_rows(1);

  function automatic logic [31:0] apply(state_matrix_t rows, logic [31:0] state);
    logic [31:0] result;
    for (int unsigned i = 0; i < 32; i++) begin
      result[i] = ^(rows[i] & state);
    end
    return result;
  endfunction

  // Stage 1: input register
  logic             valid_q1;
  logic             first_q1;
  logic             last_q1;
  logic [DataW-1:0] data_q1;
  logic [KeepW-1:0] keep_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= in_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      first_q1 <= in_first_i;
      last_q1  <= in_last_i;
      data_q1  <= in_data_i;
      keep_q1  <= in_keep_i;
    end
  end

  // Stage 2: right-align the valid bytes. The shift is the count of empty
  // bytes, found from the top of the contiguous keep one bit per step.
  logic [ DataW-1:0] align_data;
  logic [ShiftW-1:0] align_shift;

  always_comb begin
    logic [KeepW-1:0] keep_step;
    align_data = data_q1;
    keep_step  = keep_q1;
    for (int level = ShiftW - 1; level >= 0; level--) begin
      align_shift[level] = ~keep_step[KeepW-(1<<level)];
      if (align_shift[level]) begin
        align_data = align_data << (8 * (1 << level));
        keep_step  = keep_step << (1 << level);
      end
    end
  end

  logic              valid_q2;
  logic              first_q2;
  logic              last_q2;
  logic [ DataW-1:0] data_q2;
  logic [ShiftW-1:0] shift_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      first_q2 <= first_q1;
      last_q2  <= last_q1;
      data_q2  <= align_data;
      shift_q2 <= align_shift;
    end
  end

  // Stage 3: lane partials
  logic [Lanes-1:0][31:0] lane_crc;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned i = 0; i < 32; i++) begin
        lane_crc[lane][i] = ^(data_q2[lane*LaneW+:LaneW] & DataRows[i][lane*LaneW+:LaneW]);
      end
    end
  end

  logic                    valid_q3;
  logic                    first_q3;
  logic                    last_q3;
  logic [ Lanes-1:0][31:0] lane_crc_q3;
  logic [ShiftW-1:0]       shift_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      first_q3    <= first_q2;
      last_q3     <= last_q2;
      lane_crc_q3 <= lane_crc;
      shift_q3    <= shift_q2;
    end
  end

  // Stage 4: merge the lanes
  logic [31:0] beat_crc;

  always_comb begin
    beat_crc = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      beat_crc = beat_crc ^ lane_crc_q3[lane];
    end
  end

  logic              valid_q4;
  logic              first_q4;
  logic              last_q4;
  logic [      31:0] beat_crc_q4;
  logic [ShiftW-1:0] shift_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q4 <= 1'b0;
    end else begin
      valid_q4 <= valid_q3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      first_q4    <= first_q3;
      last_q4     <= last_q3;
      beat_crc_q4 <= beat_crc;
      shift_q4    <= shift_q3;
    end
  end

  // Running state over the full beats of a packet
  logic [31:0] state_q;
  logic [31:0] state_in;

  assign state_in = first_q4 ? CrcInit : state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CrcInit;
    end else if (valid_q4 && !last_q4) begin
      state_q <= apply(StepFull, state_in) ^ beat_crc_q4;
    end
  end

  // Stage 5: the last beat of k bytes advances the state by k zero bytes,
  // and k - 1 is the complement of the alignment shift
  logic [31:0] tail_upper;

  always_comb begin
    tail_upper = state_in;
    if (!shift_q4[5]) tail_upper = apply(Step32, tail_upper);
    if (!shift_q4[4]) tail_upper = apply(Step16, tail_upper);
    if (!shift_q4[3]) tail_upper = apply(Step8, tail_upper);
  end

  logic        valid_q5;
  logic [31:0] tail_state_q5;
  logic [31:0] beat_crc_q5;
  logic [ 2:0] shift_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q5 <= 1'b0;
    end else begin
      valid_q5 <= valid_q4 & last_q4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q4 && last_q4) begin
      tail_state_q5 <= tail_upper;
      beat_crc_q5   <= beat_crc_q4;
      shift_q5      <= shift_q4[2:0];
    end
  end

  // Stage 6: remaining steps, the extra byte and the final complement
  logic [31:0] tail_lower;

  always_comb begin
    tail_lower = tail_state_q5;
    if (!shift_q5[2]) tail_lower = apply(Step4, tail_lower);
    if (!shift_q5[1]) tail_lower = apply(Step2, tail_lower);
    tail_lower = shift_q5[0] ? apply(Step1, tail_lower) : apply(Step2, tail_lower);
  end

  logic        valid_q6;
  logic [31:0] crc_q6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q6 <= 1'b0;
    end else begin
      valid_q6 <= valid_q5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q5) begin
      crc_q6 <= ~(tail_lower ^ beat_crc_q5);
    end
  end

  if (Crc512Latency != 6) begin : g_latency_check
    $error("the ICRC engine has six register stages");
  end

  assign out_valid_o = valid_q6;
  assign out_crc_o   = crc_q6;

endmodule
