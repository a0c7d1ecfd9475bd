// Reclaim: walks discarded chains of pieces and returns their granules, one a cycle.
module chb_reasm_reclaim
  import chb_pkg::*;
  import chb_reasm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // DISCARDS FROM REBUILD
  output logic [1:0] can_o,
  input logic [1:0] push_i,
  input result_t [1:0] job_i,

  // PIECE LINKS
  output logic link_rd_en_o,
  output granule_t link_rd_addr_o,
  input piece_t link_rdata_i,

  // GRANULES TO FREE
  output logic free_valid_o,
  output granule_t free_granule_o,
  input logic free_ready_i,

  output logic bad_o,
  output logic gap_o,
  output logic idle_o
);
  `include "chb_assert.svh"

  typedef enum logic [1:0] {
    Idle   = 2'd0,
    First  = 2'd1,  // free g0
    Second = 2'd2,  // free g1
    Load   = 2'd3   // take the next piece from its link
  } step_e;

  logic [1:0] job_valid;
  result_t [1:0] job;
  logic [1:0] job_pop;
  logic [1:0][2:0] job_count;
  logic rr_q;

  for (genvar l = 0; l < 2; l++) begin : g_jobs
    chb_fifo #(
      .T    (result_t),
      .Depth(4)
    ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_i[l]),
      .in_ready_o (can_o[l]),
      .in_data_i  (job_i[l]),
      .out_valid_o(job_valid[l]),
      .out_ready_i(job_pop[l]),
      .out_data_o (job[l]),
      .count_o    (job_count[l])
    );
  end

  step_e step_q;
  piece_t cur_q;
  logic [LenW-1:0] remain_q;  // chain bytes from the current piece on
  logic pend_q;
  piece_t next_q;
  logic [LenW-1:0] after;
  piece_t next_piece;
  result_t pick;

  assign job_pop[0] = (step_q == Idle) && job_valid[0] && (!rr_q || !job_valid[1]);
  assign job_pop[1] = (step_q == Idle) && job_valid[1] && !job_pop[0];
  assign pick = job_pop[0] ? job[0] : job[1];
  assign after = remain_q - LenW'(cur_q.bytes);
  assign next_piece = pend_q ? link_rdata_i : next_q;

  // The link of a piece is read in the same cycle its first granule is freed, before anyone can
  // reuse it.
  assign free_valid_o = (step_q == First) || (step_q == Second);
  assign free_granule_o = (step_q == Second) ? cur_q.g1 : cur_q.g0;
  assign link_rd_en_o = (step_q == First) && free_ready_i && (after != '0);
  assign link_rd_addr_o = cur_q.g0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= Idle;
      rr_q <= 1'b0;
      remain_q <= '0;
      pend_q <= 1'b0;
    end else begin
      pend_q <= link_rd_en_o;
      unique case (step_q)
        Idle: begin
          if (|job_pop) begin
            rr_q <= !rr_q;
            remain_q <= pick.desc.meta.len;
            step_q <= (pick.desc.meta.len != '0) ? First : Idle;
          end
        end
        First: begin
          if (free_ready_i) begin
            remain_q <= after;
            if (cur_q.bytes > 8'(GranuleBytes)) step_q <= Second;
            else step_q <= (after != '0) ? Load : Idle;
          end
        end
        Second: begin
          if (free_ready_i) step_q <= (remain_q != '0) ? First : Idle;
        end
        default: step_q <= First;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == Idle && |job_pop) cur_q <= pick.desc.first;
    else if ((step_q == Load) || (step_q == Second && free_ready_i)) cur_q <= next_piece;
    if (pend_q) next_q <= link_rdata_i;
  end

  assign bad_o = |job_pop && pick.cause == CauseBad;
  assign gap_o = |job_pop && pick.cause == CauseGap;
  assign idle_o = (step_q == Idle) && !(|job_valid);

  `CHB_COVER(c_chain_walk, step_q == Load)
  `CHB_COVER(c_free_blocked, free_valid_o && !free_ready_i)
  `CHB_ASSERT(a_piece_bytes,
              step_q == First |-> cur_q.bytes != '0 && LenW'(cur_q.bytes) <= remain_q)
  `CHB_ASSERT(a_only_discards, |job_pop |-> pick.discard)
  `CHB_ASSERT(a_jobs_count, job_count[0] <= 3'd4 && job_count[1] <= 3'd4)
  `CHB_ASSERT(a_free_hold, free_valid_o && !free_ready_i |=> free_valid_o && $stable(free_granule_o
                                                                                      ))

endmodule
