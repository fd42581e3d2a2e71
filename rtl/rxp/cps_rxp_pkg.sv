// Types and helpers shared by the receive parser's stages
package cps_rxp_pkg;

  import cps_pkg::*;

  // Longest legal packet: LRH, GRH, BTH, RETH, ImmDt, 4,096 B and the ICRC
  localparam int unsigned MaxPktBeats = 66;
  localparam int unsigned BeatIdxW = 7;
  localparam int unsigned RealLenW = 14;

  // Packets between the link and the dispatch decision
  localparam int unsigned InflightMax = 8;
  localparam int unsigned InflightW = $clog2(InflightMax + 1);

  // Raw header: the first 88 bytes, byte i at bits [8i+7:8i]
  localparam int unsigned RawHdrBytes = 88;
  localparam int unsigned RawHdrW = 8 * RawHdrBytes;
  localparam int unsigned ExtBytes = 28;
  localparam int unsigned ExtW = 8 * ExtBytes;
  localparam int unsigned HdrBytesW = 7;

  // End of a packet, from the link front end to the header parser
  typedef struct packed {
    logic [RxPktIdxW-1:0]  pkt;
    logic [RxBufAddrW-1:0] start_word;
    logic [RealLenW-1:0]   real_len;
    logic                  malformed;
    logic                  too_long;
    logic                  link_bad;
    logic [RawHdrW-1:0]    raw;
  } rxp_end_t;

  // Parsed header. ext holds the 28 bytes after the BTH, first byte at the top.
  typedef struct packed {
    logic [RxPktIdxW-1:0]  pkt;
    logic [RxBufAddrW-1:0] start_word;
    logic [HdrBytesW-1:0]  hdr_bytes;
    logic [PktLenW-1:0]    pay_len;
    logic [3:0]            sl;
    logic [LidW-1:0]       slid;
    logic                  grh;
    logic [GidW-1:0]       sgid;
    bth_t                  bth;
    logic [ExtW-1:0]       ext;
    logic                  response;
    logic                  link_bad;
    logic                  drop;
    counter_e              reason;
  } rxp_hdr_t;

  // After the QP lookup
  typedef struct packed {
    rxp_hdr_t            hdr;
    logic [PkeyIdxW-1:0] pkey_index;
  } rxp_checked_t;

  // Byte count of a contiguous keep (1 to 64), from the index of its top bit
  function automatic logic [BeatOffW:0] keep_bytes(logic [KeepW-1:0] keep);
    logic [BeatOffW-1:0] top;
    top = '0;
    for (int level = BeatOffW - 1; level >= 0; level--) begin
      top[level] = keep[top|(BeatOffW'(1)<<level)];
    end
    return {1'b0, top} + 1'b1;
  endfunction

endpackage
