// Wrapped 24-bit PSN comparison.
// Two PSNs exactly half the space apart are neither before nor after each
// other; diff_o is then the most negative value, and the caller decides.
module cps_psn_cmp #(
    parameter int unsigned PSN_W = cps_pkg::PsnW
) (
    input  logic        [PSN_W-1:0] psn_a_i,
    input  logic        [PSN_W-1:0] psn_b_i,
    output logic signed [PSN_W-1:0] diff_o,
    output logic                    equal_o,
    output logic                    a_before_b_o,
    output logic                    a_after_b_o
);

  logic [PSN_W-1:0] psn_distance;
  logic             distance_zero;
  logic             distance_half;

  assign psn_distance  = psn_a_i - psn_b_i;
  assign distance_zero = (psn_distance == '0);
  assign distance_half = psn_distance[PSN_W-1] & (psn_distance[PSN_W-2:0] == '0);

  assign diff_o        = psn_distance;
  assign equal_o       = distance_zero;
  assign a_after_b_o   = ~psn_distance[PSN_W-1] & ~distance_zero;
  assign a_before_b_o  = psn_distance[PSN_W-1] & ~distance_half;

endmodule
