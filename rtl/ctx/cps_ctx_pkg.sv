// Types shared by the context cache's own submodules
package cps_ctx_pkg;

  import cps_pkg::*;

  // Client ports, in port order
  localparam int unsigned CtxPorts = 8;
  localparam int unsigned CtxPortIdxW = $clog2(CtxPorts);
  localparam int unsigned LockClients = 7;
  localparam int unsigned PortDbc = 0;
  localparam int unsigned PortSch = 1;
  localparam int unsigned PortRsp = 2;
  localparam int unsigned PeekPort = 7;

  // RAMs: the three QP banks, then the CQ and SRQ part
  localparam int unsigned CtxRams = 4;
  localparam int unsigned RamCommon = 0;
  localparam int unsigned RamReq = 1;
  localparam int unsigned RamResp = 2;
  localparam int unsigned RamCq = 3;
  localparam logic [CtxRams-1:0] QpRams = 4'b0111;
  localparam logic [CtxRams-1:0] CqRams = 4'b1000;

  // Fills and write-backs
  localparam int unsigned MshrCount = 4;
  localparam int unsigned MshrIdxW = $clog2(MshrCount);
  localparam int unsigned WbEntries = 2;
  localparam int unsigned WbIdxW = $clog2(WbEntries);

  // Bank claimants in priority order: the fill beat, posted writes that lost a cycle, the
  // write-back entries, the install, the ports' ordered accesses round robin, new posted writes
  localparam int unsigned ClaimFill = 0;
  localparam int unsigned ClaimPostLate = 1;
  localparam int unsigned ClaimWb = ClaimPostLate + CtxPorts;
  localparam int unsigned ClaimInstall = ClaimWb + WbEntries;
  localparam int unsigned ClaimPort = ClaimInstall + 1;
  localparam int unsigned ClaimPostNew = ClaimPort + CtxPorts;
  localparam int unsigned Claimants = ClaimPostNew + CtxPorts;

  // DMA cookies
  localparam int unsigned CookieAhBit = 5;
  localparam int unsigned WbTrackers = 8;
  localparam int unsigned TrackerIdxW = $clog2(WbTrackers);
  localparam int unsigned CookieFlushBit = 4;

  localparam int unsigned QpFillBytes = 96;
  localparam int unsigned SmallFillBytes = 32;

  // What the lookup stage tells a port to do next
  typedef enum logic [2:0] {
    ActRetry   = 3'd0,
    ActRespond = 3'd1,
    ActAcquire = 3'd2,
    ActWait    = 3'd3,
    ActInstall = 3'd4,
    ActDrain   = 3'd5
  } ctx_act_e;

  typedef struct packed {
    ctx_act_e act;
    ctx_rsp_status_e status;
    logic [CtxLineIdW-1:0] line;
    logic line_valid;
  } ctx_lookup_res_t;

  // Line allocation handed to the fill engine
  typedef struct packed {
    logic [MshrIdxW-1:0] mshr;
    logic [CtxLineIdW-1:0] line;
    ctx_kind_e kind;
    logic [QpnW-1:0] num;
    logic victim_dirty;
    ctx_kind_e victim_kind;
    logic [QpnW-1:0] victim_num;
    logic install;
  } ctx_alloc_t;

  // Host address of a context
  typedef struct packed {
    logic [HostAddrW-1:0] qpc;
    logic [HostAddrW-1:0] cqc;
    logic [HostAddrW-1:0] srqc;
  } ctx_bases_t;

  // The offset of a context reaches bit 22 only, so the bits above take the
  // base or the base plus one by the carry of the low sum, which keeps the
  // 64-bit carry off the path from the context number.
  localparam int unsigned CtxOffsetW = QpnW + 7;

  function automatic logic [HostAddrW-1:0] ctx_base_plus(logic [HostAddrW-1:0] base,
                                                         logic [CtxOffsetW-1:0] offset);
    logic [CtxOffsetW:0] low;
    logic [HostAddrW-1:CtxOffsetW] high;
    logic [HostAddrW-1:CtxOffsetW] high_next;
    low       = {1'b0, base[CtxOffsetW-1:0]} + {1'b0, offset};
    high      = base[HostAddrW-1:CtxOffsetW];
    high_next = high + 1'b1;
    return {low[CtxOffsetW] ? high_next : high, low[CtxOffsetW-1:0]};
  endfunction

  function automatic logic [HostAddrW-1:0] ctx_host_addr(ctx_bases_t bases, ctx_kind_e kind,
                                                         logic [QpnW-1:0] num);
    logic [HostAddrW-1:0] addr;
    case (kind)
      CtxKindCq: addr = ctx_base_plus(bases.cqc, CtxOffsetW'({num, 5'b0}));
      CtxKindSrq: addr = ctx_base_plus(bases.srqc, CtxOffsetW'({num, 5'b0}));
      default: addr = ctx_base_plus(bases.qpc, {num, 7'b0});
    endcase
    return addr;
  endfunction

endpackage
