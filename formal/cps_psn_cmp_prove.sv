// Proof harness for the wrapped PSN comparison
//
// The reference below works on 64-bit integers and follows the definitions
// directly, so it shares no arithmetic with the design. Both inputs are free,
// and the design has no state, so a one-step proof covers every input pair.
//
// Exactly half the PSN space apart (b - a = a - b = 2^23 mod 2^24) neither
// a_before_b_o nor a_after_b_o is asserted, equal_o is low and diff_o reads
// -2^23. The responder takes that point as a duplicate: a request PSN that is
// neither equal to nor after the expected PSN is up to 2^23 behind it.
module cps_psn_cmp_prove #(
    parameter int unsigned PSN_W = cps_pkg::PsnW
) (
    input logic [PSN_W-1:0] psn_a_i,
    input logic [PSN_W-1:0] psn_b_i
);

  localparam longint PsnSpace = 64'sd1 << PSN_W;
  localparam longint PsnHalf = 64'sd1 << (PSN_W - 1);

  logic signed [PSN_W-1:0] forward_diff;
  logic                    forward_equal;
  logic                    forward_before;
  logic                    forward_after;
  logic signed [PSN_W-1:0] reverse_diff;
  logic                    reverse_equal;
  logic                    reverse_before;
  logic                    reverse_after;

  cps_psn_cmp #(
      .PSN_W(PSN_W)
  ) u_forward (
      .psn_a_i     (psn_a_i),
      .psn_b_i     (psn_b_i),
      .diff_o      (forward_diff),
      .equal_o     (forward_equal),
      .a_before_b_o(forward_before),
      .a_after_b_o (forward_after)
  );

  cps_psn_cmp #(
      .PSN_W(PSN_W)
  ) u_reverse (
      .psn_a_i     (psn_b_i),
      .psn_b_i     (psn_a_i),
      .diff_o      (reverse_diff),
      .equal_o     (reverse_equal),
      .a_before_b_o(reverse_before),
      .a_after_b_o (reverse_after)
  );

  // Reference in wide integers
  longint a_value;
  longint b_value;
  longint ahead_distance;
  longint behind_distance;
  longint reference_diff;
  logic   reference_equal;
  logic   reference_before;
  logic   reference_after;
  logic   half_apart;

  always_comb begin
    a_value          = longint'(psn_a_i);
    b_value          = longint'(psn_b_i);
    ahead_distance   = (a_value - b_value + PsnSpace) % PsnSpace;
    behind_distance  = (b_value - a_value + PsnSpace) % PsnSpace;
    reference_diff   = (ahead_distance < PsnHalf) ? ahead_distance : ahead_distance - PsnSpace;
    reference_equal  = (a_value == b_value);
    reference_before = (behind_distance > 0) && (behind_distance < PsnHalf);
    reference_after  = (ahead_distance >= 1) && (ahead_distance <= PsnHalf - 1);
    half_apart       = (ahead_distance == PsnHalf);
  end

  // Against the reference
  always_comb begin
    assert (longint'(forward_diff) == reference_diff);
    assert (forward_equal == reference_equal);
    assert (forward_before == reference_before);
    assert (forward_after == reference_after);
  end

  // Symmetry and the half point
  always_comb begin
    assert (forward_before == reverse_after);
    assert (forward_after == reverse_before);
    assert (forward_equal == reverse_equal);
    assert (32'(forward_equal) + 32'(forward_before) + 32'(forward_after) + 32'(half_apart) == 1);
    assert (!half_apart || (longint'(forward_diff) == -PsnHalf && longint'(reverse_diff) == -PsnHalf));
  end

  // Reachability
  always_comb begin
    cover (half_apart && !forward_before && !forward_after);
    cover (forward_before && psn_a_i > psn_b_i);
    cover (forward_after && psn_a_i < psn_b_i);
    cover (forward_equal);
  end

endmodule
