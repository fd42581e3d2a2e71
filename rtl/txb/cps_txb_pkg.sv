// Types and helpers shared by the packet builder's stages
package cps_txb_pkg;

  import cps_pkg::*;

  localparam int unsigned AckDepth = 8;
  localparam int unsigned RetxDepth = 2;
  localparam int unsigned ReadRespDepth = 2;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned ReportDepth = 2;



  // A packet starts on the link once this many of its beats are built, or
  // once its ICRC is known if it is shorter, so the ICRC is always ready
  // before the beat that carries it. The margin over Crc512Latency + 1
  // absorbs a few idle payload cycles.
  localparam int unsigned StartLag = Crc512Latency + 4;
  localparam int unsigned LinkFifoDepth = 12;

  localparam int unsigned HdrMaxBytes = 88;
  localparam int unsigned HdrW = 8 * HdrMaxBytes;
  localparam int unsigned ExtW = 8 * AtomicEthBytes;
  localparam int unsigned HdrLenW = 7;
  localparam int unsigned BeatCountW = 7;

  // ACK queue entry: a job without extension fields other than the AETH
  typedef struct packed {
    logic [QpnW-1:0]     qpn;
    logic [EpochW-1:0]   epoch;
    logic [LidW-1:0]     dlid;
    logic [6:0]          src_path_bits;
    logic [3:0]          sl;
    logic                grh;
    logic [GidIdxW-1:0]  sgid_index;
    logic [GidW-1:0]     dgid;
    logic [19:0]         flow_label;
    logic [7:0]          tclass;
    logic [7:0]          hop_limit;
    ib_opcode_t          opcode;
    logic                se;
    logic [PkeyIdxW-1:0] pkey_index;
    logic [WireQpnW-1:0] dest_qp;
    logic                ack_req;
    logic [PsnW-1:0]     psn;
    aeth_t               aeth;
  } ack_entry_t;

  // A built packet, from the header stage to the beat engine
  typedef struct packed {
    logic [HdrW-1:0]       hdr;
    logic [HdrLenW-1:0]    hdr_len;
    logic [PktLenW-1:0]    pay_len;
    logic [PktLenW-1:0]    total_len;
    logic [BeatCountW-1:0] beats;
    logic                  payload;
    logic [BeatCountW-1:0] dma_beats;
    logic                  dma_prefill;
    logic                  dma_late;
    logic [BeatOffW-1:0]   dma_byte_shift;
    // Reports once the packet is out
    logic                  cpl_valid;
    sch_cpl_req_t          cpl;
    logic                  request;
    txb_host_err_t         note;
  } tx_pkt_t;

  // A beat on its way to the link
  typedef struct packed {
    logic [DataW-1:0]  data;
    logic              last;
    logic [BeatOffW:0] last_bytes;
    logic              icrc_here;
    logic [BeatOffW:0] icrc_pos;
    logic              poison;
  } tx_beat_t;

  function automatic tx_job_t ack_to_job(ack_entry_t entry);
    tx_job_t job;
    job               = '0;
    job.qpn           = entry.qpn;
    job.epoch         = entry.epoch;
    job.dlid          = entry.dlid;
    job.src_path_bits = entry.src_path_bits;
    job.sl            = entry.sl;
    job.grh           = entry.grh;
    job.sgid_index    = entry.sgid_index;
    job.dgid          = entry.dgid;
    job.flow_label    = entry.flow_label;
    job.tclass        = entry.tclass;
    job.hop_limit     = entry.hop_limit;
    job.opcode        = entry.opcode;
    job.se            = entry.se;
    job.pkey_index    = entry.pkey_index;
    job.dest_qp       = entry.dest_qp;
    job.ack_req       = entry.ack_req;
    job.psn           = entry.psn;
    job.aeth          = entry.aeth;
    job.pay_src       = PaySrcNone;
    return job;
  endfunction

  // An ACK job carries no fields beyond these
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ack_entry_t job_to_ack(tx_job_t job);
    /* verilator lint_on UNUSEDSIGNAL */
    ack_entry_t entry;
    entry.qpn           = job.qpn;
    entry.epoch         = job.epoch;
    entry.dlid          = job.dlid;
    entry.src_path_bits = job.src_path_bits;
    entry.sl            = job.sl;
    entry.grh           = job.grh;
    entry.sgid_index    = job.sgid_index;
    entry.dgid          = job.dgid;
    entry.flow_label    = job.flow_label;
    entry.tclass        = job.tclass;
    entry.hop_limit     = job.hop_limit;
    entry.opcode        = job.opcode;
    entry.se            = job.se;
    entry.pkey_index    = job.pkey_index;
    entry.dest_qp       = job.dest_qp;
    entry.ack_req       = job.ack_req;
    entry.psn           = job.psn;
    entry.aeth          = job.aeth;
    return entry;
  endfunction

  // A job reads the landing buffer when it names it and carries bytes
  function automatic logic job_has_payload(pay_src_e pay_src, logic [PktLenW-1:0] pay_len);
    return pay_src == PaySrcLanding && pay_len != '0;
  endfunction

endpackage
