// Types shared by the translation submodules
package cps_mtt_int_pkg;

  import cps_pkg::*;

  localparam int unsigned KeySlotW = $clog2(KeyCacheEntries);
  localparam int unsigned SmallPageShift = 12;
  localparam int unsigned LargePageShift = 21;
  localparam int unsigned PageOffW = LargePageShift;
  localparam int unsigned PageNumW = HostAddrW - SmallPageShift;
  localparam int unsigned FrameW = HostAddrW - SmallPageShift;
  localparam int unsigned PtesPerLine = BeatBytes / PteStride;
  localparam int unsigned PteSelW = $clog2(PtesPerLine);
  localparam int unsigned PtLineW = PageNumW - PteSelW;
  localparam int unsigned Ways = 4;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned PtFills = 4;
  localparam int unsigned PtFillW = $clog2(PtFills);
  // Lookup ports: scheduler, responder, read responder, requester completion
  // and the scheduler's retransmission lane
  localparam int unsigned Ports = 5;
  localparam int unsigned PortW = $clog2(Ports);
  localparam int unsigned PortSch = 0;
  localparam int unsigned PortRsp = 1;
  localparam int unsigned PortRdr = 2;
  localparam int unsigned PortRqc = 3;
  localparam int unsigned PortRetx = 4;

  // Lookups a port may have in the unit, a power of two. The scheduler's
  // packet port keeps one per issue queue entry, so a hit can pass a miss.
  // The responder's port holds four so that the key fills of its READ and
  // atomic checks overlap, while its translations still go one at a time
  // (with four translations in flight a WRITE of lossy_random was placed
  // with wrong data).
  localparam int unsigned SchLookups = 4;
  localparam int unsigned RspLookups = 4;
  localparam int unsigned MaxLookups = SchLookups;
  localparam int unsigned LookupW = $clog2(MaxLookups);

  function automatic int unsigned port_lookups(int unsigned port);
    return (port == PortSch) ? SchLookups : (port == PortRsp) ? RspLookups : 1;
  endfunction

  // Fill cookies: the top bit tells a page-table line from a key entry
  localparam int unsigned CookieKindBit = DmaCookieW - 1;

  typedef enum logic [1:0] {
    SlotEmpty   = 2'd0,
    SlotFilling = 2'd1,
    SlotReady   = 2'd2
  } slot_status_e;

  // Requester of an invalidation
  typedef enum logic [1:0] {
    InvFromDbc = 2'd0,
    InvFromRsp = 2'd1,
    InvFromSch = 2'd2
  } inv_src_e;

  // Key cache: the small fields sit in flops, the wide ones in RAM
  typedef struct packed {
    logic [7:0]     generation;
    logic           page_2m;
    access_t        rights;
    key_state_e     state;
    logic [PdW-1:0] pd;
    logic [7:0]     key_byte;
  } key_fields_t;

  typedef struct packed {
    logic [63:0] pt_addr;
    logic [63:0] length;
    logic [63:0] base_va;
  } key_body_t;

  // Translation cache line: eight page frames under one tag
  typedef struct packed {
    logic [KeyIdxW-1:0] key_idx;
    logic [7:0]         generation;
    logic [PtLineW-1:0] line;
  } xlate_tag_t;

  typedef logic [PtesPerLine-1:0][FrameW-1:0] xlate_frames_t;

  typedef struct packed {
    xlate_tag_t    tag;
    xlate_frames_t frames;
  } xlate_line_t;

  function automatic xlate_frames_t frames_of(logic [DataW-1:0] data);
    xlate_frames_t frames;
    for (int unsigned pte = 0; pte < PtesPerLine; pte++) begin
      frames[pte] = data[pte*64+SmallPageShift+:FrameW];
    end
    return frames;
  endfunction

endpackage
