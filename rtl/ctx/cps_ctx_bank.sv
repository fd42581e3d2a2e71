// Bank RAMs of the context cache and their per-cycle arbitration.
// Each RAM serves one claimant a cycle. Fill beats always win, then posted
// writes that lost a cycle, the write-back entries and the install, then the
// ports round robin, and new posted writes last. A claimant
// marked partial takes whatever of its RAMs are free; the others take all of
// their RAMs in one cycle or none, because their read data shares one capture
// register per RAM.
module cps_ctx_bank
  import cps_pkg::*;
  import cps_ctx_pkg::*;
#(
    parameter  int unsigned Entries      = 256,
    // Claimant whose needs the late hold input withdraws
    parameter  int unsigned HeldClaimant = ClaimPort + PortRsp,
    localparam int unsigned LineW        = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,

    input  logic [Claimants-1:0][CtxRams-1:0]               needs_i,
    input  logic                                            hold_i,
    input  logic [Claimants-1:0]                            write_i,
    input  logic [Claimants-1:0]                            partial_i,
    input  logic [Claimants-1:0][  LineW-1:0]               line_i,
    input  logic [Claimants-1:0][CtxRams-1:0][CtxBankW-1:0] wdata_i,
    output logic [Claimants-1:0][CtxRams-1:0]               gnt_o,

    // Read data, the cycle after the grant
    output logic [Claimants-1:0][ CtxRams-1:0] back_o,
    output logic [  CtxRams-1:0][CtxBankW-1:0] rdata_o
);

  localparam int unsigned QpLines = Entries / 4 * 3;
  localparam int unsigned CqLines = Entries / 4;
  localparam int unsigned QpAddrW = $clog2(QpLines);
  localparam int unsigned CqAddrW = $clog2(CqLines);

  logic [   CtxPorts-1:0]              port_first_q;
  logic [  Claimants-1:0][CtxRams-1:0] gnt;
  logic [  Claimants-1:0][CtxRams-1:0] gnt_open;
  logic [  Claimants-1:0][CtxRams-1:0] gnt_held;
  logic [  Claimants-1:0][CtxRams-1:0] needs_held;
  logic [  Claimants-1:0][CtxRams-1:0] back_q;
  logic                                port_granted;

  // Greedy claim in priority order. The ports go round robin from the one marked in first. Their
  // requests are rotated into that order first and their grants rotated back, so the claim chain
  // passes each port once rather than in two passes over all of them. The first port is kept one
  // hot, so each rotation is a single AND-OR.
  function automatic logic [Claimants-1:0][CtxRams-1:0] claim(
      logic [Claimants-1:0][CtxRams-1:0] needs, logic [Claimants-1:0] partial,
      logic [CtxPorts-1:0] first);
    logic [Claimants-1:0][CtxRams-1:0] granted;
    logic [CtxPorts-1:0][CtxRams-1:0] turn_needs;
    logic [CtxPorts-1:0] turn_partial;
    logic [CtxPorts-1:0][CtxRams-1:0] turn_gnt;
    logic [CtxRams-1:0] claimed;
    logic [CtxRams-1:0] free_needed;
    logic qp_free;
    logic qp_asked;

    // Port p takes turn t when the first port is p - t
    turn_needs   = '0;
    turn_partial = '0;
    for (int unsigned turn = 0; turn < CtxPorts; turn++) begin
      for (int unsigned port = 0; port < CtxPorts; port++) begin
        if (first[(port+CtxPorts-turn)%CtxPorts]) begin
          turn_needs[turn]   |= needs[ClaimPort+port];
          turn_partial[turn] |= partial[ClaimPort+port];
        end
      end
    end

    granted  = '0;
    turn_gnt = '0;
    claimed  = '0;
    for (int unsigned claimant = 0; claimant < ClaimPort; claimant++) begin
      free_needed = needs[claimant] & ~claimed;
      if (partial[claimant] || free_needed == needs[claimant]) begin
        granted[claimant] = free_needed;
      end
      claimed |= granted[claimant];
    end
    // A port's needs lie in one part, the QP RAMs or the CQ RAM, and a port that is not partial
    // needs the whole part (cps_ctx_chk). The RAMs taken before a turn then follow from the needs
    // alone, not from the grants of the turns before: a partial port adds its needs, a CQ port
    // leaves the CQ RAM taken either way, and a whole QP port takes its part only as the first
    // port to ask for a QP RAM while the claimants above left the part free. This keeps the
    // turns' grants off a chain through each other.
    qp_free  = (claimed & QpRams) == '0;
    qp_asked = 1'b0;
    for (int unsigned turn = 0; turn < CtxPorts; turn++) begin
      free_needed = turn_needs[turn] & ~claimed;
      if (turn_partial[turn] || free_needed == turn_needs[turn]) begin
        turn_gnt[turn] = free_needed;
      end
      if (turn_partial[turn]) begin
        claimed |= turn_needs[turn];
      end else begin
        claimed |= turn_needs[turn] & (CqRams | ((qp_free && !qp_asked) ? QpRams : '0));
      end
      qp_asked |= (turn_needs[turn] & QpRams) != '0;
    end
    for (int unsigned port = 0; port < CtxPorts; port++) begin
      for (int unsigned turn = 0; turn < CtxPorts; turn++) begin
        if (first[(port+CtxPorts-turn)%CtxPorts]) begin
          granted[ClaimPort+port] |= turn_gnt[turn];
        end
      end
    end
    for (int unsigned claimant = ClaimPostNew; claimant < Claimants; claimant++) begin
      free_needed = needs[claimant] & ~claimed;
      if (partial[claimant] || free_needed == needs[claimant]) begin
        granted[claimant] = free_needed;
      end
      claimed |= granted[claimant];
    end
    return granted;
  endfunction

  // The hold comes from a client's input late in the cycle, so the claim is made both with and
  // without the held claimant and the hold only picks one.
  always_comb begin
    needs_held               = needs_i;
    needs_held[HeldClaimant] = '0;
  end

  assign gnt_open = claim(needs_i, partial_i, port_first_q);
  assign gnt_held = claim(needs_held, partial_i, port_first_q);
  assign gnt = hold_i ? gnt_held : gnt_open;

  assign gnt_o = gnt;

  always_comb begin
    port_granted = 1'b0;
    for (int unsigned port = 0; port < CtxPorts; port++) begin
      if (gnt[ClaimPort+port] != '0) begin
        port_granted = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_first_q <= CtxPorts'(1);
    end else if (port_granted) begin
      port_first_q <= {port_first_q[CtxPorts-2:0], port_first_q[CtxPorts-1]};
    end
  end

  // Reads come back one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_q <= '0;
    end else begin
      for (int unsigned claimant = 0; claimant < Claimants; claimant++) begin
        back_q[claimant] <= write_i[claimant] ? '0 : gnt[claimant];
      end
    end
  end

  assign back_o = back_q;

  // RAMs
  for (genvar ram = 0; ram < CtxRams; ram++) begin : g_ram
    localparam int unsigned Depth = (ram == RamCq) ? CqLines : QpLines;
    localparam int unsigned AddrW = (ram == RamCq) ? CqAddrW : QpAddrW;

    logic                en;
    logic                we;
    /* verilator lint_off UNUSEDSIGNAL */  // the top line bits name the part, which the RAM address leaves out
    logic [   LineW-1:0] line;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CtxBankW-1:0] wdata;

    always_comb begin
      en    = 1'b0;
      we    = 1'b0;
      line  = '0;
      wdata = '0;
      for (int unsigned claimant = 0; claimant < Claimants; claimant++) begin
        if (gnt[claimant][ram]) begin
          en    = 1'b1;
          we    = write_i[claimant];
          line  = line_i[claimant];
          wdata = wdata_i[claimant][ram];
        end
      end
    end

    cps_ram_sp #(
        .Depth(Depth),
        .Width(CtxBankW)
    ) u_ram (
        .clk    (clk),
        .en_i   (en),
        .we_i   (we),
        .addr_i (line[AddrW-1:0]),
        .wdata_i(wdata),
        .rdata_o(rdata_o[ram])
    );
  end

endmodule
