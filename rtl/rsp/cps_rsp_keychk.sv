// Responder key checks, kept in a table of eight entries. The intake walker
// asks for early checks of waiting packets, and the lock stage for its own
// when its head has none that fits; a queue of entry numbers matches the
// translation unit's in-order answers to their entries. A translation counts
// as kept only when the lock stage takes it, and until then an invalidation
// waits on the entries that held a check of its key when it was accepted.
// Key checks of READs and atomics may overlap in the translation unit, while
// a translation is sent only when no other lookup is out, and blocks the
// lookups behind it until its answer.
module cps_rsp_keychk
  import cps_pkg::*;
#(
    parameter  int unsigned Entries = 8,
    parameter  int unsigned SlotW   = 5,
    localparam int unsigned EntryW  = $clog2(Entries)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Early checks of the intake walker
    input  logic                   early_valid_i,
    output logic                   early_ready_o,
    input  mtt_req_t               early_req_i,
    input  logic     [  SlotW-1:0] early_slot_i,
    input  logic     [   QpnW-1:0] early_qpn_i,
    // Lock stage: its head's early check, or its own
    input  logic     [  SlotW-1:0] head_slot_i,
    input  logic     [   QpnW-1:0] head_qpn_i,
    output logic                   early_have_o,
    output logic                   early_answered_o,
    input  logic                   early_drop_i,
    input  logic                   own_valid_i,
    output logic                   own_ready_o,
    input  mtt_req_t               own_req_i,
    input  logic                   select_own_i,
    output logic                   select_answered_o,
    output logic                   select_stale_o,
    output mtt_req_t               select_req_o,
    output logic     [   QpnW-1:0] select_qpn_o,
    output mtt_rsp_t               select_rsp_o,
    input  logic                   take_i,
    input  logic                   unplaced_i,
    // Invalidations of this responder accepted by the translation unit
    input  logic                   inv_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // key byte unused, the index names the region
    input  logic     [   KeyW-1:0] inv_key_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [   QpnW-1:0] inv_qpn_i,
    // Translation unit
    output logic                   rsp_mtt_req_valid_o,
    input  logic                   rsp_mtt_req_ready_i,
    output mtt_req_t               rsp_mtt_req_o,
    input  logic                   mtt_rsp_rsp_valid_i,
    output logic                   mtt_rsp_rsp_ready_o,
    input  mtt_rsp_t               mtt_rsp_rsp_i,
    output logic     [        1:0] rsp_mtt_drop_o,
    output logic                   rsp_mtt_keep_o,
    output logic                   rsp_mtt_active_o,
    output logic                   rsp_mtt_settle_o,
    input  logic                   mtt_rsp_inv_accept_i,
    input  logic     [KeyIdxW-1:0] mtt_rsp_inv_idx_i
);

  localparam int unsigned CountW = $clog2(Entries + 1);

  // Entry table
  logic     [Entries-1:0]            busy_q;
  logic     [Entries-1:0]            answered_q;
  logic     [Entries-1:0]            own_q;
  logic     [Entries-1:0]            discard_q;
  logic     [Entries-1:0]            stale_q;
  logic     [Entries-1:0][SlotW-1:0] slot_q;
  logic     [Entries-1:0][ QpnW-1:0] qpn_q;
  mtt_req_t [Entries-1:0]            req_q;
  mtt_rsp_t [Entries-1:0]            rsp_q;

  // Issue register
  logic                              issue_valid_q;
  mtt_req_t                          issue_req_q;
  logic     [ EntryW-1:0]            issue_entry_q;
  logic                              issue_free;
  logic                              issue_open;
  logic                              issue_send;
  logic                              xlate_out;
  logic                              load_own;
  logic                              load_early;
  logic                              load;
  logic     [ EntryW-1:0]            free_entry;
  logic     [ CountW-1:0]            free_count;

  // Answers
  logic                              order_valid;
  logic     [ EntryW-1:0]            order_entry;
  logic                              answer;

  // Lock stage matches
  logic     [Entries-1:0]            early_match;
  logic     [Entries-1:0]            own_match;
  logic     [Entries-1:0]            select_match;
  logic     [ EntryW-1:0]            early_index;
  logic     [ EntryW-1:0]            select_index;
  logic                              select_have;

  always_comb begin
    free_entry = '0;
    free_count = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        free_entry = EntryW'(i);
      end
    end
    for (int i = 0; i < Entries; i++) begin
      free_count = free_count + CountW'(!busy_q[i]);
    end
  end

  // One entry stays free for the lock stage, so early checks never take the
  // last one while the head waits for its own
  assign issue_open = issue_req_q.check ? !xlate_out : !order_valid;
  assign issue_send = issue_valid_q && issue_open && rsp_mtt_req_ready_i;
  assign issue_free = !issue_valid_q || issue_send;
  assign own_ready_o = issue_free && (free_count != '0);
  assign load_own = own_valid_i && own_ready_o;
  assign early_ready_o = issue_free && !own_valid_i && (free_count > CountW'(1));
  assign load_early = early_valid_i && early_ready_o;
  assign load = load_own || load_early;

  assign rsp_mtt_req_valid_o = issue_valid_q && issue_open;
  assign rsp_mtt_req_o = issue_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (issue_free) begin
      issue_valid_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      issue_req_q   <= load_own ? own_req_i : early_req_i;
      issue_entry_q <= free_entry;
    end
  end

  // Entry numbers in request order
  /* verilator lint_off PINCONNECTEMPTY */
  cps_fifo #(
      .Width(EntryW),
      .Depth(Entries)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(issue_send),
      .push_ready_o(),
      .push_data_i (issue_entry_q),
      .pop_valid_o (order_valid),
      .pop_ready_i (answer),
      .pop_data_o  (order_entry),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign mtt_rsp_rsp_ready_o = order_valid;
  assign answer = mtt_rsp_rsp_valid_i && order_valid;

  // A translation out is alone, so it is the oldest
  assign xlate_out = order_valid && !req_q[order_entry].check;

  // Lock stage matches
  always_comb begin
    early_index  = '0;
    select_index = '0;
    for (int i = 0; i < Entries; i++) begin
      early_match[i] = busy_q[i] && !own_q[i] && !discard_q[i] && (slot_q[i] == head_slot_i);
      own_match[i]   = busy_q[i] && own_q[i] && !discard_q[i];
    end
    select_match = select_own_i ? own_match : early_match;
    for (int i = 0; i < Entries; i++) begin
      if (early_match[i]) begin
        early_index = EntryW'(i);
      end
      if (select_match[i]) begin
        select_index = EntryW'(i);
      end
    end
  end

  assign early_have_o = (early_match != '0);
  assign early_answered_o = answered_q[early_index];
  assign select_have = (select_match != '0);
  assign select_answered_o = select_have && answered_q[select_index];
  assign select_stale_o = stale_q[select_index];
  assign select_req_o = req_q[select_index];
  assign select_qpn_o = qpn_q[select_index];
  assign select_rsp_o = rsp_q[select_index];

  // Translations kept, and those of the lock stage that will never reach the DMA
  assign rsp_mtt_keep_o = take_i && select_answered_o && (select_rsp_o.status == KeyOk) &&
      (select_rsp_o.seg0_len != '0);
  assign rsp_mtt_drop_o = 2'(unplaced_i);

  // Entries that leave this cycle, or are given up and will never be used
  logic [Entries-1:0] leaving;
  logic [Entries-1:0] inv_match;
  logic [Entries-1:0] armed_q;
  logic [Entries-1:0] armed_now;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      leaving[i] = (take_i && select_have && select_index == EntryW'(i)) ||
          (early_drop_i && early_have_o && early_index == EntryW'(i));
      inv_match[i] = busy_q[i] && !discard_q[i] &&
          (req_q[i].key[KeyW-1:KeyW-KeyIdxW] == mtt_rsp_inv_idx_i);
    end
  end

  assign armed_now = mtt_rsp_inv_accept_i ? inv_match : armed_q;
  assign rsp_mtt_active_o = (inv_match != '0);
  assign rsp_mtt_settle_o = (armed_now != '0) && ((armed_now & ~leaving) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else begin
      armed_q <= armed_now & ~leaving;
    end
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      answered_q <= '0;
      own_q      <= '0;
      discard_q  <= '0;
      stale_q    <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (load && free_entry == EntryW'(i)) begin
          busy_q[i]     <= 1'b1;
          answered_q[i] <= 1'b0;
          own_q[i]      <= load_own;
          discard_q[i]  <= 1'b0;
          stale_q[i]    <= 1'b0;
        end else begin
          if (answer && order_entry == EntryW'(i)) begin
            answered_q[i] <= 1'b1;
            if (discard_q[i]) begin
              busy_q[i] <= 1'b0;
            end
          end
          if (take_i && select_have && select_index == EntryW'(i)) begin
            busy_q[i] <= 1'b0;
          end
          if (early_drop_i && early_have_o && early_index == EntryW'(i)) begin
            if (answered_q[i]) begin
              busy_q[i] <= 1'b0;
            end else begin
              discard_q[i] <= 1'b1;
            end
          end
          // An invalidation of the QP accepted after the check was asked for
          // fails the packet, as the lookup may have passed it
          if (inv_valid_i && busy_q[i] && qpn_q[i] == inv_qpn_i &&
              req_q[i].key[KeyW-1:8] == inv_key_i[KeyW-1:8]) begin
            stale_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (load && free_entry == EntryW'(i)) begin
        slot_q[i] <= load_own ? head_slot_i : early_slot_i;
        qpn_q[i]  <= load_own ? head_qpn_i : early_qpn_i;
        req_q[i]  <= load_own ? own_req_i : early_req_i;
      end
      if (answer && order_entry == EntryW'(i)) begin
        rsp_q[i] <= mtt_rsp_rsp_i;
      end
    end
  end

endmodule
