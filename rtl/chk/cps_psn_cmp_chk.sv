// Checker for the wrapped PSN comparison
//
// The comparison has no clock, so the checks are clocked on any change of
// the inputs. Sampling then sees the settled result of the previous pair,
// and the first change after time zero samples unknown inputs, which the
// antecedent skips.
module cps_psn_cmp_chk #(
    parameter int unsigned PSN_W = cps_pkg::PsnW
) (
    input logic        [PSN_W-1:0] psn_a_i,
    input logic        [PSN_W-1:0] psn_b_i,
    input logic signed [PSN_W-1:0] diff_o,
    input logic                    equal_o,
    input logic                    a_before_b_o,
    input logic                    a_after_b_o
);

  localparam logic [PSN_W-1:0] PsnHalf = {1'b1, {(PSN_W - 1) {1'b0}}};

  logic [PSN_W-1:0] ahead_distance;
  logic [PSN_W-1:0] behind_distance;
  logic             inputs_known;

  assign ahead_distance  = psn_a_i - psn_b_i;
  assign behind_distance = psn_b_i - psn_a_i;
  assign inputs_known    = !$isunknown({psn_a_i, psn_b_i});

  default clocking input_change @(psn_a_i or psn_b_i);
  endclocking

  // Results
  diff_matches :
  assert property (inputs_known |-> diff_o == $signed(ahead_distance));

  equal_matches :
  assert property (inputs_known |-> equal_o == (psn_a_i == psn_b_i));

  after_matches :
  assert property (inputs_known |-> a_after_b_o == (ahead_distance != '0 && ahead_distance < PsnHalf));

  before_matches :
  assert property (inputs_known |-> a_before_b_o == (behind_distance != '0 && behind_distance < PsnHalf));

  // Half the space apart
  half_is_neither :
  assert property (inputs_known && ahead_distance == PsnHalf |-> !a_before_b_o && !a_after_b_o && !equal_o);

  half_diff_most_negative :
  assert property (inputs_known && ahead_distance == PsnHalf |-> diff_o == $signed(PsnHalf));

  flags_exclusive :
  assert property (inputs_known |-> $onehot0({equal_o, a_before_b_o, a_after_b_o}));

endmodule

bind cps_psn_cmp cps_psn_cmp_chk #(
    .PSN_W(PSN_W)
) u_psn_cmp_chk (
    .psn_a_i     (psn_a_i),
    .psn_b_i     (psn_b_i),
    .diff_o      (diff_o),
    .equal_o     (equal_o),
    .a_before_b_o(a_before_b_o),
    .a_after_b_o (a_after_b_o)
);
