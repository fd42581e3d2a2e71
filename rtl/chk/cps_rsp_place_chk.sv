// Checker for the responder's placement pieces
module cps_rsp_place_chk
  import cps_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               load,
    input logic               grh,
    input logic [PktLenW-1:0] seg_total,
    input logic [PktLenW-1:0] piece_total,
    input logic [PktLenW-1:0] grh_total,
    input logic               side_pop,
    input logic               main_pop,
    input logic               side_older,
    input logic               ordered
);

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // The pieces cover the translated range exactly, the GRH its first 40 bytes
  pieces_cover_segments :
  assert property (load |-> piece_total == seg_total);
  grh_pieces_hold_the_grh :
  assert property (load && grh && seg_total >= PktLenW'(GrhBytes) |->
                   grh_total == PktLenW'(GrhBytes));
  no_grh_pieces_without_grh :
  assert property (load && !grh |-> grh_total == '0);
  cover property (load && grh && grh_total != '0);

  // A CQE set aside never passes an older CQE of the main queue, and in strict
  // order the main queue never passes an older one set aside
  side_cqe_is_older :
  assert property (side_pop |-> side_older);
  strict_order_kept :
  assert property (ordered && main_pop |-> !side_older);
  cover property (side_pop);
  cover property (main_pop && side_older);

endmodule

bind cps_rsp_place cps_rsp_place_chk u_rsp_place_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (state_q == PlIdle && job_valid_i),
    .grh        (job_i.grh),
    .seg_total  (job_i.seg0_len + job_i.seg1_len),
    .piece_total(new_pieces[0].len + new_pieces[1].len + new_pieces[2].len + new_pieces[3].len),
    .grh_total  (new_pieces[0].len + new_pieces[1].len),
    .side_pop   (u_cqeq.side_pop),
    .main_pop   (u_cqeq.main_pop),
    .side_older (u_cqeq.side_older),
    .ordered    (ordered_i)
);
