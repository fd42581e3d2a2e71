// Key check requests of the responder lock stage. One check is outstanding
// at a time. The lock stage issues it, takes its answer or drops it, and an
// early check that the packet did not use is dropped when it returns. We tell
// the translation unit of every answer with segments that will never reach
// the DMA, so that an invalidation does not wait for it.
module cps_rsp_keychk
  import cps_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    // Lock stage
    input  logic           issue_i,
    input  mtt_req_t       issue_req_i,
    input  logic           take_i,
    input  logic           drop_i,
    input  logic           release_i,
    input  logic           unplaced_i,
    output logic           idle_o,
    output logic           have_o,
    output mtt_req_t       req_o,
    output mtt_rsp_t       rsp_o,
    // Translation unit
    output logic           rsp_mtt_req_valid_o,
    input  logic           rsp_mtt_req_ready_i,
    output mtt_req_t       rsp_mtt_req_o,
    input  logic           mtt_rsp_rsp_valid_i,
    output logic           mtt_rsp_rsp_ready_o,
    input  mtt_rsp_t       mtt_rsp_rsp_i,
    output logic     [1:0] rsp_mtt_drop_o
);

  typedef enum logic [1:0] {
    MtIdle,
    MtReq,
    MtWait,
    MtHave
  } mtt_state_e;

  mtt_state_e state_q;
  mtt_req_t   req_q;
  mtt_rsp_t   rsp_q;
  logic       discard_q;

  assign idle_o = (state_q == MtIdle);
  assign have_o = (state_q == MtHave);
  assign req_o  = req_q;
  assign rsp_o  = rsp_q;

  // Answers that will never reach the DMA
  logic drop_arriving;
  logic drop_held;
  logic arriving_segments;
  logic held_segments;

  assign arriving_segments = (mtt_rsp_rsp_i.status == KeyOk) && (mtt_rsp_rsp_i.seg0_len != '0);
  assign held_segments = (rsp_q.status == KeyOk) && (rsp_q.seg0_len != '0);

  assign drop_arriving = (state_q == MtWait) && mtt_rsp_rsp_valid_i && (discard_q || drop_i) &&
      arriving_segments;
  assign drop_held = (state_q == MtHave) && !take_i && (discard_q || drop_i) && held_segments;
  assign rsp_mtt_drop_o = 2'(drop_arriving || drop_held) + 2'(unplaced_i);

  assign rsp_mtt_req_valid_o = (state_q == MtReq);
  assign rsp_mtt_req_o = req_q;
  assign mtt_rsp_rsp_ready_o = (state_q == MtWait);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= MtIdle;
      req_q     <= '0;
      rsp_q     <= '0;
      discard_q <= 1'b0;
    end else begin
      unique case (state_q)
        MtIdle: begin
          if (issue_i) begin
            req_q   <= issue_req_i;
            state_q <= MtReq;
          end
        end
        MtReq: begin
          if (rsp_mtt_req_ready_i) begin
            state_q <= MtWait;
          end
        end
        MtWait: begin
          if (mtt_rsp_rsp_valid_i) begin
            rsp_q <= mtt_rsp_rsp_i;
            if (discard_q || drop_i) begin
              state_q   <= MtIdle;
              discard_q <= 1'b0;
            end else begin
              state_q <= MtHave;
            end
          end
        end
        MtHave: begin
          if (take_i || discard_q || drop_i) begin
            state_q   <= MtIdle;
            discard_q <= 1'b0;
          end
        end
        default: state_q <= MtIdle;
      endcase

      if (release_i && state_q != MtIdle && !take_i) begin
        discard_q <= 1'b1;
      end
      if (drop_i && (state_q == MtReq)) begin
        discard_q <= 1'b1;
      end
    end
  end

endmodule
