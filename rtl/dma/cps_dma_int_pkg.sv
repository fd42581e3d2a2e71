// Types shared by the DMA submodules
package cps_dma_int_pkg;

  import cps_pkg::*;

  localparam int unsigned LineW = HostAddrW - BeatOffW;
  localparam int unsigned BeatCntW = 8;
  localparam int unsigned TagW = $clog2(ReadTags);
  localparam int unsigned TicketCntW = $clog2(PayTickets + 1);
  localparam int unsigned SlotCntW = $clog2(LandSlots + 1);

  // Read requesters, in arbiter order: the direct-landing clients, then the
  // scheduler's and the read responder's payload ports
  localparam int unsigned RdClients = 8;
  localparam int unsigned RdClientW = $clog2(RdClients);
  localparam int unsigned RdCtx = 0;
  localparam int unsigned RdSch = 1;
  localparam int unsigned RdRsp = 2;
  localparam int unsigned RdMtt = 3;
  localparam int unsigned RdDbc = 4;
  localparam int unsigned RdRdr = 5;
  localparam int unsigned RdPay = 6;
  localparam int unsigned RdDirect = 6;
  localparam int unsigned PayPorts = 2;

  // Write requesters, in arbiter order
  localparam int unsigned WrClients = 7;
  localparam int unsigned WrClientW = $clog2(WrClients);
  localparam int unsigned WrCtx = 0;
  localparam int unsigned WrRsp = 1;
  localparam int unsigned WrCqe = 2;
  localparam int unsigned WrDbc = 3;
  localparam int unsigned WrMtt = 4;
  localparam int unsigned WrRdr = 5;
  localparam int unsigned WrRqc = 6;

  // Placement writes, which fenced writes and the read responder's reads
  // wait for
  localparam logic [(1<<WrClientW)-1:0] WrDataClients = (1 << WrRsp) | (1 << WrCqe) | (1 << WrRqc);

  // Outstanding writes: a ring of plain writes and a ring of fenced ones,
  // each on half of the AXI write IDs. Entries i and i + 16 of a ring share
  // an ID, and their bursts reach AW in ring order, so the B responses of an
  // ID belong to its entries in turn.
  localparam int unsigned WrIdsPerRing = 1 << (AxiIdW - 1);
  localparam int unsigned WrEntries = 32;
  localparam int unsigned WrEntryW = $clog2(WrEntries);
  localparam int unsigned WrSeqW = 8;
  localparam int unsigned WrBurstCntW = 3;

  // Park of fenced writes waiting for earlier placement writes. A fenced
  // write fits in one aligned 32 B half line, so only that half is kept.
  localparam int unsigned ParkEntries = 32;
  localparam int unsigned ParkIdxW = $clog2(ParkEntries);
  localparam int unsigned HalfBytes = BeatBytes / 2;
  localparam int unsigned HalfW = DataW / 2;

  // Line addresses are compared modulo 2^HazardLineW (1 GB)
  localparam int unsigned HazardLineW = 24;

  localparam logic [1:0] AxiRespOkay = 2'b00;

  // AXI attributes of every burst
  localparam logic [2:0] AxiSizeLine = 3'd6;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheBufferable = 4'b0011;
  localparam logic [2:0] AxiProtData = 3'b000;

  // Read request accepted by the front end
  typedef struct packed {
    dma_client_e           client;
    logic [DmaCookieW-1:0] cookie;
    logic                  land_odd;
    logic                  payload;
    logic                  retx;
    logic [PayTicketW-1:0] ticket;
    logic [LineW-1:0]      seg0_line;
    logic [BeatCntW-1:0]   seg0_lines;
    logic [LineW-1:0]      seg1_line;
    logic [BeatCntW-1:0]   seg1_lines;
  } rd_job_t;

  // One read request in flight, indexed by its tag. Every burst of the
  // request carries the tag as its AXI ID, so its beats arrive in order.
  typedef struct packed {
    dma_client_e           client;
    logic [DmaCookieW-1:0] cookie;
    logic [BeatCntW-1:0]   beat_next;
    logic [BeatCntW-1:0]   beat_end;
    logic                  land_odd;
    logic                  payload;
    logic                  retx;
    logic [BeatCntW-1:0]   tail_from;
    logic                  error;
    logic [PayTicketW-1:0] ticket;
    logic [LandSlotW-1:0]  slot;
  } tag_entry_t;

  // Write burst address, queued beside its data; the entry is in the plain
  // or the fenced ring
  typedef struct packed {
    logic                fenced;
    logic [WrEntryW-1:0] entry;
    logic [LineW-1:0]    line;
    logic [AxiLenW-1:0]  len;
    logic                last_burst;
  } wr_aw_t;

  // Parked fenced write
  typedef struct packed {
    logic [LineW-1:0]      line;
    logic                  upper;
    logic [HalfW-1:0]      data;
    logic [HalfBytes-1:0]  strb;
    logic [WrClientW-1:0]  client;
    logic [DmaCookieW-1:0] cookie;
  } park_entry_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] strb;
    logic             last;
  } wr_w_t;

  // Lines touched by len bytes starting at byte offset within a line
  function automatic logic [BeatCntW-1:0] lines_touched(logic [BeatOffW-1:0] offset,
                                                        logic [DmaRdLenW-1:0] len);
    logic [DmaRdLenW:0] span_end;
    if (len == '0) begin
      return '0;
    end
    span_end = {1'b0, len} + (DmaRdLenW + 1)'(offset) - 1'b1;
    return BeatCntW'(span_end >> BeatOffW) + 1'b1;
  endfunction

  // Overlap of two line ranges, exact modulo 2^HazardLineW
  function automatic logic lines_overlap(
      logic [HazardLineW-1:0] start_a, logic [BeatCntW-1:0] count_a,
      logic [HazardLineW-1:0] start_b, logic [BeatCntW-1:0] count_b);
    logic [HazardLineW-1:0] a_from_b;
    logic [HazardLineW-1:0] b_from_a;
    a_from_b = start_a - start_b;
    b_from_a = start_b - start_a;
    return (a_from_b < HazardLineW'(count_b)) || (b_from_a < HazardLineW'(count_a));
  endfunction

endpackage
