// Types and helpers shared by the packet builder's stages
package cps_txb_pkg;

  import cps_pkg::*;

  localparam int unsigned AckDepth = 8;
  localparam int unsigned RetxDepth = 2;
  localparam int unsigned ReadRespDepth = 2;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned ReportDepth = 2;

  // A packet starts on the link once this many of its beats are built, or
  // once its ICRC is known if it is shorter. Its payload has landed by then,
  // so the beats behind come at one per cycle and the lag covers the ICRC
  // alone. The FIFO holds one beat more, so the engine never waits in the
  // cycle the link starts.
  localparam int unsigned StartLag = Crc512Latency + 1;
  localparam int unsigned LinkFifoDepth = StartLag + 1;

  localparam int unsigned HdrMaxBytes = 88;
  localparam int unsigned HdrW = 8 * HdrMaxBytes;
  localparam int unsigned ExtW = 8 * AtomicEthBytes;
  localparam int unsigned HdrLenW = 7;
  localparam int unsigned BeatCountW = 7;

  // Extension bytes that a read-response job can carry: AETH and the
  // atomic original
  localparam int unsigned ReadRespExtW = 8 * (AethBytes + AtomicAckEthBytes);

  // Queued job. The extension headers of a packet never coexist beyond what
  // the opcode allows, so they are laid out in wire order when the job is
  // queued and the opcode alone gives their length. They come last, so a
  // queue can keep only their first bytes.
  typedef struct packed {
    logic [QpnW-1:0]       qpn;
    logic [EpochW-1:0]     epoch;
    tx_path_t              path;
    ib_opcode_t            opcode;
    logic                  se;
    logic [PkeyIdxW-1:0]   pkey_index;
    logic [WireQpnW-1:0]   dest_qp;
    logic                  ack_req;
    logic [PsnW-1:0]       psn;
    logic                  payload;
    logic [PayTicketW-1:0] pay_ticket;
    logic [BeatOffW-1:0]   pay_offset;
    logic [PktLenW-1:0]    pay_len;
    logic                  cpl_valid;
    sch_cpl_req_t          cpl;
    logic [ExtW-1:0]       ext;
  } txb_job_t;

  // Owner of a packet between the pick and the link, which is what the notes
  // are checked against. Only requests hear them there.
  typedef struct packed {
    logic [QpnW-1:0]   qpn;
    logic [EpochW-1:0] epoch;
    logic [PsnW-1:0]   psn;
    logic              request;
  } txb_owner_t;

  // ACK queue entry. Every job of the queue is an RC Acknowledge with SE and
  // AckReq clear, so only the fields that vary are kept.
  typedef struct packed {
    logic [QpnW-1:0]     qpn;
    logic [EpochW-1:0]   epoch;
    tx_path_t            path;
    logic [PkeyIdxW-1:0] pkey_index;
    logic [WireQpnW-1:0] dest_qp;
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
    logic                  uc;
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

  /* verilator lint_off UNUSEDSIGNAL */  // Each of these reads only its own fields of the job
  function automatic tx_path_t job_path(tx_job_t job);
    tx_path_t path;
    path.dlid          = job.dlid;
    path.src_path_bits = job.src_path_bits;
    path.sl            = job.sl;
    path.grh           = job.grh;
    path.sgid_index    = job.sgid_index;
    path.dgid          = job.dgid;
    path.flow_label    = job.flow_label;
    path.tclass        = job.tclass;
    path.hop_limit     = job.hop_limit;
    return path;
  endfunction

  // Length of the extension headers, in bytes
  function automatic logic [HdrLenW-1:0] ext_bytes(ib_opcode_t opcode);
    logic [HdrLenW-1:0] bytes;
    bytes = '0;
    if (opcode_transport(opcode) == TransUd) begin
      bytes = (opcode[4:0] == OpSendOnlyImm) ? HdrLenW'(DethBytes + ImmDtBytes) : HdrLenW'(DethBytes);
    end else begin
      case (opcode[4:0])
        OpWriteFirst, OpWriteOnly, OpReadRequest: bytes = HdrLenW'(RethBytes);
        OpWriteOnlyImm: bytes = HdrLenW'(RethBytes + ImmDtBytes);
        OpSendLastImm, OpSendOnlyImm, OpWriteLastImm, OpSendLastInv, OpSendOnlyInv:
        bytes = HdrLenW'(ImmDtBytes);
        OpReadRespFirst, OpReadRespLast, OpReadRespOnly, OpAcknowledge: bytes = HdrLenW'(AethBytes);
        OpAtomicAck: bytes = HdrLenW'(AethBytes + AtomicAckEthBytes);
        OpCompareSwap, OpFetchAdd: bytes = HdrLenW'(AtomicEthBytes);
        default: bytes = '0;
      endcase
    end
    return bytes;
  endfunction

  // Extension bytes in wire order, first byte at the top, zero past their
  // length
  function automatic logic [ExtW-1:0] ext_data(tx_job_t job);
    logic [ExtW-1:0] data;
    logic [4:0] code;
    code = job.opcode[4:0];
    data = '0;
    if (opcode_transport(job.opcode) == TransUd) begin
      data[ExtW-1-:8*DethBytes] = job.deth;
      if (code == OpSendOnlyImm) begin
        data[ExtW-1-8*DethBytes-:ImmW] = job.imm_ieth;
      end
    end else begin
      case (code)
        OpWriteFirst, OpWriteOnly, OpReadRequest: data[ExtW-1-:8*RethBytes] = job.reth;
        OpWriteOnlyImm: begin
          data[ExtW-1-:8*RethBytes] = job.reth;
          data[ExtW-1-8*RethBytes-:ImmW] = job.imm_ieth;
        end
        OpSendLastImm, OpSendOnlyImm, OpWriteLastImm, OpSendLastInv, OpSendOnlyInv:
        data[ExtW-1-:ImmW] = job.imm_ieth;
        OpReadRespFirst, OpReadRespLast, OpReadRespOnly, OpAcknowledge:
        data[ExtW-1-:8*AethBytes] = job.aeth;
        OpAtomicAck: begin
          data[ExtW-1-:8*AethBytes] = job.aeth;
          data[ExtW-1-8*AethBytes-:AtomicW] = job.atomic_orig;
        end
        OpCompareSwap, OpFetchAdd: data = job.atomic_eth;
        default: begin
        end
      endcase
    end
    return data;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Read responses and ACKs are the only packets that answer a request
  function automatic logic is_request(ib_opcode_t opcode);
    return !(opcode_transport(opcode) == TransRc && opcode[4:0] >= OpReadRespFirst &&
             opcode[4:0] <= OpAtomicAck);
  endfunction

  // An epoch note or a retire note hits a request. A response is never
  // killed after the pick, because an error NAK moves its own QP to ERR as
  // soon as the builder has taken it and must still be sent.
  function automatic logic owner_hits(logic [1:0] note_valid, epoch_note_t [1:0] notes,
                                      logic retire_valid, sq_retire_note_t retire,
                                      txb_owner_t owner);
    return owner.request & sq_job_hits(
        note_valid, notes, retire_valid, retire, owner.qpn, owner.epoch, owner.psn
    );
  endfunction

  // A job reads the landing buffer when it names it and carries bytes
  function automatic logic job_has_payload(pay_src_e pay_src, logic [PktLenW-1:0] pay_len);
    return pay_src == PaySrcLanding && pay_len != '0;
  endfunction

  function automatic txb_job_t compact_job(tx_job_t job);
    txb_job_t result;
    result.qpn        = job.qpn;
    result.epoch      = job.epoch;
    result.path       = job_path(job);
    result.opcode     = job.opcode;
    result.se         = job.se;
    result.pkey_index = job.pkey_index;
    result.dest_qp    = job.dest_qp;
    result.ack_req    = job.ack_req;
    result.psn        = job.psn;
    result.payload    = job_has_payload(job.pay_src, job.pay_len);
    result.pay_ticket = job.pay_ticket;
    result.pay_offset = job.pay_offset;
    result.pay_len    = job.pay_len;
    result.cpl_valid  = job.cpl_valid;
    result.cpl        = job.cpl;
    result.ext        = ext_data(job);
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // An ACK job carries no fields beyond these
  function automatic ack_entry_t job_to_ack(tx_job_t job);
    /* verilator lint_on UNUSEDSIGNAL */
    ack_entry_t entry;
    entry.qpn        = job.qpn;
    entry.epoch      = job.epoch;
    entry.path       = job_path(job);
    entry.pkey_index = job.pkey_index;
    entry.dest_qp    = job.dest_qp;
    entry.psn        = job.psn;
    entry.aeth       = job.aeth;
    return entry;
  endfunction

  function automatic txb_job_t ack_to_job(ack_entry_t entry);
    txb_job_t job;
    job                          = '0;
    job.qpn                      = entry.qpn;
    job.epoch                    = entry.epoch;
    job.path                     = entry.path;
    job.opcode                   = {TransRc, OpAcknowledge};
    job.pkey_index               = entry.pkey_index;
    job.dest_qp                  = entry.dest_qp;
    job.psn                      = entry.psn;
    job.ext[ExtW-1-:8*AethBytes] = entry.aeth;
    return job;
  endfunction

endpackage
