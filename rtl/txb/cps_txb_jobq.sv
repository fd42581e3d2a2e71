// Job queue in flops with a stale flag per entry. An epoch note marks every
// queued job of its QP whose epoch differs, and a retire note every one
// before its PSN, including a job pushed in the same cycle and a job offered
// at the input while the queue is full. Only the top ExtKeepW bits of the
// extension headers are kept.
module cps_txb_jobq
  import cps_pkg::*;
  import cps_txb_pkg::*;
#(
    parameter int unsigned Depth = 2,
    parameter int unsigned ExtKeepW = ExtW
) (
    input logic clk,
    input logic rst_n,

    input  logic     push_valid_i,
    output logic     push_ready_o,
    input  txb_job_t push_job_i,

    input logic            [1:0] note_valid_i,
    input epoch_note_t     [1:0] note_i,
    input logic                  retire_valid_i,
    input sq_retire_note_t       retire_note_i,

    output logic     head_valid_o,
    output txb_job_t head_job_o,
    output logic     head_stale_o,
    input  logic     pop_i
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  localparam int unsigned JobW = $bits(txb_job_t);
  localparam int unsigned EntryW = JobW - ExtW + ExtKeepW;

  /* verilator lint_off UNUSEDSIGNAL */  // The producer leaves the bits past ExtKeepW at zero
  function automatic logic [EntryW-1:0] to_entry(txb_job_t job);
    /* verilator lint_on UNUSEDSIGNAL */
    return {job[JobW-1:ExtW], job.ext[ExtW-1-:ExtKeepW]};
  endfunction

  function automatic txb_job_t to_job(logic [EntryW-1:0] entry);
    logic [ExtW-1:0] ext;
    ext = ExtW'(entry[ExtKeepW-1:0]) << (ExtW - ExtKeepW);
    return txb_job_t'({entry[EntryW-1:ExtKeepW], ext});
  endfunction

  logic [Depth-1:0][EntryW-1:0] job_q;
  logic [Depth-1:0] stale_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic alive_q;

  logic push_fire;
  logic pop_fire;
  logic push_hit;
  logic offer_stale_q;

  assign push_ready_o = alive_q & (count_q != CountW'(Depth));
  assign push_fire = push_valid_i & push_ready_o;
  assign head_valid_o = (count_q != '0);
  assign pop_fire = pop_i & head_valid_o;
  assign head_job_o = to_job(job_q[rd_ptr_q]);
  assign head_stale_o = stale_q[rd_ptr_q];


  assign push_hit = sq_job_hits(
      note_valid_i,
      note_i,
      retire_valid_i,
      retire_note_i,
      push_job_i.qpn,
      push_job_i.epoch,
      push_job_i.psn
  );

  // An offered job stays offered until it is taken, so a note that hits it
  // while it waits is kept for its push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_stale_q <= 1'b0;
    end else if (push_fire) begin
      offer_stale_q <= 1'b0;
    end else if (push_valid_i && push_hit) begin
      offer_stale_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q  <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      alive_q <= 1'b1;
      if (push_fire) begin
        wr_ptr_q <= (wr_ptr_q == LastSlot) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_q <= (rd_ptr_q == LastSlot) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    logic write_here;
    logic note_here;
    /* verilator lint_off UNUSEDSIGNAL */  // Only the owner fields are read here
    txb_job_t slot_job;
    /* verilator lint_on UNUSEDSIGNAL */

    assign write_here = push_fire && wr_ptr_q == PtrW'(slot);
    assign slot_job = to_job(job_q[slot]);
    assign note_here = sq_job_hits(
        note_valid_i,
        note_i,
        retire_valid_i,
        retire_note_i,
        slot_job.qpn,
        slot_job.epoch,
        slot_job.psn
    );

    always_ff @(posedge clk) begin
      if (write_here) begin
        job_q[slot] <= to_entry(push_job_i);
      end
    end

    // Flags of empty slots are don't-care, so notes may mark them freely
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stale_q[slot] <= 1'b0;
      end else if (write_here) begin
        stale_q[slot] <= push_hit | offer_stale_q;
      end else if (note_here) begin
        stale_q[slot] <= 1'b1;
      end
    end
  end

endmodule
