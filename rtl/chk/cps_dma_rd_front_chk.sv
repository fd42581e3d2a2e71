// Checker for the DMA read front end's payload ports
module cps_dma_rd_front_chk
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [  PayPorts-1:0] pay_req_valid_i,
    input logic [  PayPorts-1:0] pay_req_ready_o,
    input logic                  pay_ticket_valid_i,
    input logic [PayTicketW-1:0] pay_ticket_i,
    input logic                  reserve_pay_ticket_o,
    input logic                  accept,
    input logic [ RdClientW-1:0] check_client_q,
    input logic [PayTicketW-1:0] check_ticket_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar port = 0; port < PayPorts; port++) begin : g_port
    // Registered ready
    pay_ready_after_accept :
    assert property (pay_req_ready_o[port] |-> $past(
        accept && check_client_q == RdClientW'(RdPay + port)
    ));

    pay_ready_while_held :
    assert property (pay_req_ready_o[port] |-> pay_req_valid_i[port]);

    pay_ready_not_twice :
    assert property (pay_req_ready_o[port] |=> !pay_req_ready_o[port]);

    cover_back_to_back_payload :
    cover property (pay_req_ready_o[port] ##[1:4] pay_req_ready_o[port]);
  end

  pay_ready_one_port :
  assert property ($onehot0(pay_req_ready_o));

  // The client takes the ticket at its ready, so the staged ticket must
  // still be the one that was reserved
  pay_ticket_at_ready :
  assert property (pay_req_ready_o != '0 |-> !pay_ticket_valid_i && pay_ticket_i == $past(
      check_ticket_q
  ));

  pay_reserve_once :
  assert property (reserve_pay_ticket_o |-> check_client_q >= RdClientW'(RdPay));

endmodule

bind cps_dma_rd_front cps_dma_rd_front_chk u_rd_front_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pay_req_valid_i     (pay_req_valid_i),
    .pay_req_ready_o     (pay_req_ready_o),
    .pay_ticket_valid_i  (pay_ticket_valid_i),
    .pay_ticket_i        (pay_ticket_i),
    .reserve_pay_ticket_o(reserve_pay_ticket_o),
    .accept              (accept),
    .check_client_q      (check_client_q),
    .check_ticket_q      (check_job_q.ticket)
);
