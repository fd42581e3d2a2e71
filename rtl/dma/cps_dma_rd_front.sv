// Read request front end.
// We pick one requester per cycle round robin, with the payload port as one
// of them, among those whose landing and ticket needs fit the free credits.
// A retransmission's payload read skips the round robin, and while one has
// not fully landed the other payload reads wait. Only the scheduler's port
// carries retransmissions. A request is taken only
// when a read tag is sure to be free for it, and one tag is kept for
// retransmissions, so the splitter never holds a request waiting for a tag.
// Landing room is checked one cycle ahead from the held request, against the
// credits less the reservation still pending, which keeps the adders off the
// arbitration path. The winner is held one cycle
// while its lines are compared against the outstanding writes. A request that
// overlaps one is dropped back to its client and that client sits out until
// some write retires; otherwise the request is accepted, its landing room is
// reserved and it goes to the burst splitter. A payload port sees its ready
// from a register one cycle after acceptance, while the staged ticket still
// names the reserved one, so the hazard check stays out of the clients.
module cps_dma_rd_front
  import cps_pkg::*;
  import cps_dma_int_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Direct-landing clients, in RdCtx..RdDbc order
    input  logic        [RdDirect-1:0] rd_req_valid_i,
    output logic        [RdDirect-1:0] rd_req_ready_o,
    input  dma_rd_req_t [RdDirect-1:0] rd_req_i,

    // Payload ports, the scheduler's first
    input  logic         [PayPorts-1:0] pay_req_valid_i,
    output logic         [PayPorts-1:0] pay_req_ready_o,
    output logic         [PayPorts-1:0] pay_req_taken_o,
    input  dma_pay_req_t [PayPorts-1:0] pay_req_i,

    // Credits from the landing buffer
    input logic [  SlotCntW-1:0] slot_free_i,
    input logic [TicketCntW-1:0] ticket_free_i,
    input logic                  pay_ticket_valid_i,
    input logic [PayTicketW-1:0] pay_ticket_i,

    output logic                reserve_valid_o,
    output logic [BeatCntW-1:0] reserve_slots_o,
    output logic [BeatCntW-1:0] reserve_tickets_o,
    output logic                reserve_pay_ticket_o,

    // Outstanding write check
    output logic [HazardLineW-1:0] hazard_start0_o,
    output logic [   BeatCntW-1:0] hazard_count0_o,
    output logic [HazardLineW-1:0] hazard_start1_o,
    output logic [   BeatCntW-1:0] hazard_count1_o,
    input  logic                   hazard_i,
    input  logic                   write_retired_i,

    // A retransmission's last beat has landed
    input logic retx_landed_i,

    // Free read tags, and a job in the splitter that has not taken one yet
    input logic [TagW:0] tag_count_i,
    input logic          rd_untagged_i,

    // Accepted job to the splitter
    output logic    job_valid_o,
    input  logic    job_ready_i,
    output rd_job_t job_o
);

  localparam logic [SlotCntW-1:0] ReserveSlots = SlotCntW'(LandReserveSlots);

  localparam int unsigned RetxCntW = $clog2(ReadTags + 1);
  localparam int unsigned PendW = SlotCntW + 1;

  // Arbitration stage
  logic    [RdClients-1:0] requester_valid;
  logic    [RdClients-1:0] requester_fits;
  logic    [RdClients-1:0] requester_eligible;
  logic    [RdClients-1:0] arb_grant;
  logic    [RdClientW-1:0] arb_index;
  logic    [RdClients-1:0] pick;
  logic    [RdClientW-1:0] pick_index;
  logic                    retx_first;
  rd_job_t [RdClients-1:0] requester_job;
  logic    [ BeatCntW-1:0] requester_slots    [RdClients];
  logic    [ BeatCntW-1:0] requester_tickets  [RdClients];
  rd_job_t                 pick_job;
  logic    [ BeatCntW-1:0] pick_slots;
  logic    [ BeatCntW-1:0] pick_tickets;
  logic                    capture;
  logic    [ RetxCntW-1:0] retx_open_q;

  // Check stage
  logic                    check_valid_q;
  logic    [RdClientW-1:0] check_client_q;
  rd_job_t                 check_job_q;
  logic    [ BeatCntW-1:0] check_slots_q;
  logic    [ BeatCntW-1:0] check_tickets_q;
  logic                    accept;
  logic                    reject;
  logic    [RdClients-1:0] blocked_q;

  // The reservation of the request in the check stage, which the credits do
  // not show yet
  logic    [    PendW-1:0] pending_slots;
  logic    [    PendW-1:0] pending_tickets;

  assign pending_slots   = check_valid_q ? PendW'(check_slots_q) : '0;
  assign pending_tickets = check_valid_q ? PendW'(check_tickets_q) : '0;

  // Direct requests as jobs
  for (genvar client = 0; client < RdDirect; client++) begin : g_direct
    logic [BeatCntW-1:0] request_lines;

    assign request_lines = lines_touched(rd_req_i[client].addr[BeatOffW-1:0], rd_req_i[client].len);

    always_comb begin
      requester_job[client]            = '0;
      requester_job[client].cookie     = rd_req_i[client].cookie;
      requester_job[client].land_odd   = rd_req_i[client].land_odd && (client == RdSch);
      requester_job[client].seg0_line  = rd_req_i[client].addr[HostAddrW-1:BeatOffW];
      requester_job[client].seg0_lines = request_lines;
      case (client)
        RdCtx:   requester_job[client].client = DmaClientCtx;
        RdSch:   requester_job[client].client = DmaClientWqe;
        RdRsp:   requester_job[client].client = DmaClientRwqe;
        RdMtt:   requester_job[client].client = DmaClientKey;
        RdRdr:   requester_job[client].client = DmaClientRdr;
        default: requester_job[client].client = DmaClientCmd;
      endcase
    end

    // Inline slots of a WQE read take a ticket and a slot each. One ticket
    // more is kept, because the payload port's staged ticket may be refilled
    // before the request is taken.
    logic odd_room;
    logic odd_room_q;

    always_comb begin
      requester_slots[client]   = '0;
      requester_tickets[client] = '0;
      if (requester_job[client].land_odd) begin
        requester_slots[client]   = request_lines >> 1;
        requester_tickets[client] = request_lines >> 1;
      end
    end

    assign odd_room =
        (PendW'(request_lines >> 1) + PendW'(ReserveSlots) + pending_slots <= PendW'(slot_free_i)) &&
        (PendW'(request_lines >> 1) + pending_tickets < PendW'(ticket_free_i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        odd_room_q <= 1'b0;
      end else begin
        odd_room_q <= rd_req_valid_i[client] && !rd_req_ready_o[client] && odd_room;
      end
    end

    assign requester_fits[client]  = !requester_job[client].land_odd || odd_room_q;

    assign requester_valid[client] = rd_req_valid_i[client];
  end

  // Payload requests as jobs
  logic retx_wanted;

  assign retx_wanted = pay_req_i[0].retx;

  for (genvar port = 0; port < PayPorts; port++) begin : g_pay
    localparam int unsigned Client = RdPay + port;

    logic [BeatCntW-1:0] seg0_lines;
    logic [BeatCntW-1:0] seg1_lines;
    logic [BeatCntW-1:0] lines;
    logic retx;
    logic room;
    logic room_q;
    logic ready_q;

    assign seg0_lines = lines_touched(
        pay_req_i[port].seg0_addr[BeatOffW-1:0], pay_req_i[port].seg0_len
    );
    assign seg1_lines = lines_touched(
        pay_req_i[port].seg1_addr[BeatOffW-1:0], pay_req_i[port].seg1_len
    );
    assign lines = seg0_lines + seg1_lines;
    assign retx = (port == 0) && pay_req_i[port].retx;

    always_comb begin
      requester_job[Client]            = '0;
      requester_job[Client].client     = DmaClientPay;
      requester_job[Client].payload    = 1'b1;
      requester_job[Client].retx       = retx;
      requester_job[Client].ticket     = pay_ticket_i;
      requester_job[Client].seg0_line  = pay_req_i[port].seg0_addr[HostAddrW-1:BeatOffW];
      requester_job[Client].seg0_lines = seg0_lines;
      requester_job[Client].seg1_line  = pay_req_i[port].seg1_addr[HostAddrW-1:BeatOffW];
      requester_job[Client].seg1_lines = seg1_lines;
    end

    // Retransmissions may dip into the reserve
    assign requester_slots[Client] = lines;
    assign requester_tickets[Client] = '0;
    assign room = PendW'(lines) + (retx ? '0 : PendW'(ReserveSlots)) + pending_slots <=
        PendW'(slot_free_i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        room_q <= 1'b0;
      end else begin
        room_q <= pay_req_valid_i[port] && !ready_q && room;
      end
    end

    assign requester_fits[Client]  = pay_ticket_valid_i && room_q && (retx || retx_open_q == '0);
    assign requester_valid[Client] = pay_req_valid_i[port] && !ready_q;

    // The client holds its request until this ready, and the landing buffer
    // refills the staged ticket one cycle after the reservation at the earliest
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q <= 1'b0;
      end else begin
        ready_q <= accept && (check_client_q == RdClientW'(Client));
      end
    end

    assign pay_req_ready_o[port] = ready_q;

    // The request is in the check stage or answered, so its client must keep
    // it. Before that the client may offer another one in its place.
    assign pay_req_taken_o[port] = ready_q ||
        (check_valid_q && check_client_q == RdClientW'(Client));
  end

  // Retransmissions not yet landed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_open_q <= '0;
    end else if ((accept && check_job_q.retx) != retx_landed_i) begin
      retx_open_q <= retx_landed_i ? retx_open_q - 1'b1 : retx_open_q + 1'b1;
    end
  end

  // Tags left once the splitter's job has taken one; the last is for a
  // retransmission
  logic [TagW:0] tags_left;
  logic          tag_for_any;
  logic          tag_for_retx;

  assign tags_left = tag_count_i - (TagW + 1)'(rd_untagged_i);
  assign tag_for_any = (tags_left > (TagW + 1)'(1));
  assign tag_for_retx = (tags_left != '0);

  // Round robin, with a retransmission first
  always_comb begin
    requester_eligible = requester_valid & requester_fits & ~blocked_q;
    if (!tag_for_any) begin
      requester_eligible = requester_eligible & (RdClients'(tag_for_retx && retx_wanted) << RdPay);
    end
  end

  assign retx_first = requester_eligible[RdPay] && retx_wanted;
  assign capture = !check_valid_q && (requester_eligible != '0);

  cps_rr_arb #(
      .N(RdClients)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (requester_eligible),
      .gnt_o    (arb_grant),
      .gnt_idx_o(arb_index),
      .advance_i(capture && !retx_first)
  );

  assign pick = retx_first ? RdClients'(1) << RdPay : arb_grant;
  assign pick_index = retx_first ? RdClientW'(RdPay) : arb_index;

  // One-hot select, so no index reaches past the last requester
  always_comb begin
    pick_job     = '0;
    pick_slots   = '0;
    pick_tickets = '0;
    for (int unsigned client = 0; client < RdClients; client++) begin
      if (pick[client]) begin
        pick_job     = pick_job | requester_job[client];
        pick_slots   = pick_slots | requester_slots[client];
        pick_tickets = pick_tickets | requester_tickets[client];
      end
    end
  end

  // Check stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else if (capture) begin
      check_valid_q <= 1'b1;
    end else if (accept || reject) begin
      check_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      check_client_q  <= pick_index;
      check_job_q     <= pick_job;
      check_slots_q   <= pick_slots;
      check_tickets_q <= pick_tickets;
    end
  end

  // Hazard query
  assign hazard_start0_o = check_job_q.seg0_line[HazardLineW-1:0];
  assign hazard_count0_o = check_job_q.seg0_lines;
  assign hazard_start1_o = check_job_q.seg1_line[HazardLineW-1:0];
  assign hazard_count1_o = check_job_q.seg1_lines;

  assign reject = check_valid_q && hazard_i;
  assign accept = check_valid_q && !hazard_i && job_ready_i;

  // A rejected client waits for the next write to retire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= '0;
    end else if (write_retired_i) begin
      blocked_q <= '0;
    end else if (reject) begin
      blocked_q[check_client_q] <= 1'b1;
    end
  end

  // Handshakes back to the clients
  always_comb begin
    rd_req_ready_o = '0;
    for (int unsigned client = 0; client < RdDirect; client++) begin
      rd_req_ready_o[client] = accept && (check_client_q == RdClientW'(client));
    end
  end


  // Landing reservation
  assign reserve_valid_o = accept;
  assign reserve_slots_o = check_slots_q;
  assign reserve_tickets_o = check_tickets_q;
  assign reserve_pay_ticket_o = accept && check_job_q.payload;

  assign job_valid_o = check_valid_q && !hazard_i;
  assign job_o = check_job_q;

endmodule
