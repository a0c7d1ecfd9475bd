// Reclaim: returns the granules of discarded pieces and walks discarded chains.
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

  // GRANULES TO FREE, TWO PORTS
  output logic [1:0] free_valid_o,
  output granule_t [1:0] free_granule_o,
  input logic [1:0] free_ready_i,

  output logic bad_o,
  output logic gap_o,
  output logic idle_o
);
  `include "chb_assert.svh"

  localparam int unsigned PieceDepth = 8;
  localparam int unsigned ChainDepth = 8;

  // A discard of one piece needs no link walk, so it goes to the piece engine, which frees
  // both granules of a piece in one cycle. Longer chains go to the chain engine, so a long
  // packet discard never holds back the pieces drained behind it.
  logic [1:0] is_chain;
  logic [1:0] piece_can;
  logic [1:0] chain_can;

  for (genvar l = 0; l < 2; l++) begin : g_route
    assign is_chain[l] = (job_i[l].desc.meta.len != LenW'(job_i[l].desc.first.bytes)) ||
        (job_i[l].desc.meta.len == '0);
    assign can_o[l] = is_chain[l] ? chain_can[l] : piece_can[l];
  end

  // JOB QUEUES
  logic [1:0] piece_valid;
  result_t [1:0] piece_job;
  logic [1:0] piece_pop;
  logic [1:0] chain_valid;
  result_t [1:0] chain_job;
  logic [1:0] chain_pop;

  for (genvar l = 0; l < 2; l++) begin : g_jobs
    /* verilator lint_off PINCONNECTEMPTY */
    chb_fifo #(
        .T    (result_t),
        .Depth(PieceDepth)
    ) u_pieces (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push_i[l] && !is_chain[l]),
        .in_ready_o (piece_can[l]),
        .in_data_i  (job_i[l]),
        .out_valid_o(piece_valid[l]),
        .out_ready_i(piece_pop[l]),
        .out_data_o (piece_job[l]),
        .count_o    ()
    );

    chb_fifo #(
        .T    (result_t),
        .Depth(ChainDepth)
    ) u_chains (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push_i[l] && is_chain[l]),
        .in_ready_o (chain_can[l]),
        .in_data_i  (job_i[l]),
        .out_valid_o(chain_valid[l]),
        .out_ready_i(chain_pop[l]),
        .out_data_o (chain_job[l]),
        .count_o    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // PIECE ENGINE
  // The head piece is freed straight from its queue, g0 on port 0 and g1 on port 1, and a
  // granule that found its bank busy is offered again alone. The lane stays chosen once one
  // of its granules is freed.
  logic piece_rr_q;
  logic sel_q;
  logic piece_sel;
  result_t head;
  logic head_valid;
  logic head_two;
  logic [1:0] done_q;
  logic [1:0] offer;
  logic [1:0] taken;
  logic head_done;

  assign piece_sel = (done_q != '0) ? sel_q : piece_valid[1] && (piece_rr_q || !piece_valid[0]);
  assign head = piece_job[piece_sel];
  assign head_valid = |piece_valid;
  assign head_two = head.desc.first.bytes > 8'(GranuleBytes);
  assign offer[0] = head_valid && !done_q[0];
  assign offer[1] = head_valid && head_two && !done_q[1];
  assign taken = offer & free_ready_i;
  assign head_done = head_valid && (done_q[0] || taken[0]) && (!head_two || done_q[1] || taken[1]);
  assign piece_pop[0] = head_done && !piece_sel;
  assign piece_pop[1] = head_done && piece_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_rr_q <= 1'b0;
      sel_q <= 1'b0;
      done_q <= '0;
    end else begin
      sel_q <= piece_sel;
      if (head_done) begin
        piece_rr_q <= !piece_sel;
        done_q <= '0;
      end else begin
        done_q <= done_q | taken;
      end
    end
  end

  // CHAIN ENGINE
  // It frees one granule a cycle on port 0, in cycles the piece engine leaves free.
  typedef enum logic [1:0] {
    Idle   = 2'd0,
    First  = 2'd1,  // free g0
    Second = 2'd2,  // free g1
    Load   = 2'd3   // take the next piece from its link
  } step_e;

  step_e step_q;
  logic chain_rr_q;
  piece_t cur_q;
  logic [LenW-1:0] remain_q;  // chain bytes from the current piece on
  logic pend_q;
  piece_t next_q;
  logic [LenW-1:0] after;
  piece_t next_piece;
  result_t pick;
  logic chain_free;
  logic chain_ready;

  // A chain starts only while the piece engine is idle, so the two never count in one cycle.
  assign chain_pop[0] = (step_q == Idle) && !head_valid && chain_valid[0] &&
      (!chain_rr_q || !chain_valid[1]);
  assign chain_pop[1] = (step_q == Idle) && !head_valid && chain_valid[1] && !chain_pop[0];
  assign pick = chain_pop[0] ? chain_job[0] : chain_job[1];
  assign after = remain_q - LenW'(cur_q.bytes);
  assign next_piece = pend_q ? link_rdata_i : next_q;
  assign chain_free = (step_q == First) || (step_q == Second);
  assign chain_ready = !head_valid && free_ready_i[0];

  // The link of a piece is read in the same cycle its first granule is freed, before anyone can
  // reuse it.
  assign link_rd_en_o = (step_q == First) && chain_ready && (after != '0);
  assign link_rd_addr_o = cur_q.g0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= Idle;
      chain_rr_q <= 1'b0;
      remain_q <= '0;
      pend_q <= 1'b0;
    end else begin
      pend_q <= link_rd_en_o;
      unique case (step_q)
        Idle: begin
          if (|chain_pop) begin
            chain_rr_q <= !chain_rr_q;
            remain_q <= pick.desc.meta.len;
            step_q <= (pick.desc.meta.len != '0) ? First : Idle;
          end
        end
        First: begin
          if (chain_ready) begin
            remain_q <= after;
            if (cur_q.bytes > 8'(GranuleBytes)) step_q <= Second;
            else step_q <= (after != '0) ? Load : Idle;
          end
        end
        Second: begin
          if (chain_ready) step_q <= (remain_q != '0) ? First : Idle;
        end
        default: step_q <= First;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == Idle && |chain_pop) cur_q <= pick.desc.first;
    else if ((step_q == Load) || (step_q == Second && chain_ready)) cur_q <= next_piece;
    if (pend_q) next_q <= link_rdata_i;
  end

  // FREE PORTS
  assign free_valid_o[0] = offer[0] || (!head_valid && chain_free);
  assign free_valid_o[1] = offer[1];
  assign free_granule_o[0] = head_valid ? head.desc.first.g0 :
                             (step_q == Second) ? cur_q.g1 : cur_q.g0;
  assign free_granule_o[1] = head.desc.first.g1;

  // COUNTS AND STATUS
  logic piece_bad;
  logic piece_gap;

  assign piece_bad = head_done && head.cause == CauseBad;
  assign piece_gap = head_done && head.cause == CauseGap;
  assign bad_o = piece_bad || (|chain_pop && pick.cause == CauseBad);
  assign gap_o = piece_gap || (|chain_pop && pick.cause == CauseGap);
  assign idle_o = (step_q == Idle) && !(|chain_valid) && !head_valid;

  `CHB_COVER(c_chain_walk, step_q == Load)
  `CHB_COVER(c_free_blocked, |(free_valid_o & ~free_ready_i))
  `CHB_COVER(c_piece_split, head_valid && (done_q != '0))
  `CHB_ASSERT(a_piece_bytes,
              step_q == First |-> cur_q.bytes != '0 && LenW'(cur_q.bytes) <= remain_q)
  `CHB_ASSERT(a_only_discards, |chain_pop |-> pick.discard)
  `CHB_ASSERT(a_only_discard_pieces, head_valid |-> head.discard)
  `CHB_ASSERT(
      a_single_piece,
      head_valid |-> head.desc.meta.len == LenW'(head.desc.first.bytes) && head.desc.first.bytes != '0)
  `CHB_ASSERT(a_pop_one, $onehot0(piece_pop))
  `CHB_ASSERT(a_split_hold, head_valid && (done_q != '0) |-> $stable(head))

endmodule
