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
  // Every waiting job holds at least one granule that is not yet free, so the chain queue never
  // fills and rebuild never waits on a discard.
  localparam int unsigned ChainDepth = EgressGranules;
  localparam int unsigned ChainW = $clog2(ChainDepth);

  // Discards carry no source, port or class, so a chain entry keeps only these fields
  typedef struct packed {
    cause_e cause;
    logic [LenW-1:0] len;
    piece_t first;
  } chain_entry_t;

  // A discard of one piece needs no link walk, so it goes to the piece engine, which frees
  // both granules of a piece in one cycle. Longer chains go to the chain engine, so a long
  // packet discard never holds back the pieces drained behind it. A piece whose queue is full
  // goes to the chain queue too, where the chain engine frees it like a chain of one piece.
  logic [1:0] is_chain;
  logic [1:0] to_piece;
  logic [1:0] piece_can;
  logic [1:0] chain_can;

  for (genvar l = 0; l < 2; l++) begin : g_route
    assign is_chain[l] = (job_i[l].desc.meta.len != LenW'(job_i[l].desc.first.bytes)) ||
        (job_i[l].desc.meta.len == '0);
    assign to_piece[l] = !is_chain[l] && piece_can[l];
    assign can_o[l] = to_piece[l] || chain_can[l];
  end

  // JOB QUEUES
  logic [1:0] piece_valid;
  result_t [1:0] piece_job;
  logic [1:0] piece_pop;
  logic chain_valid;
  chain_entry_t chain_job;
  logic chain_pop;

  for (genvar l = 0; l < 2; l++) begin : g_jobs
    /* verilator lint_off PINCONNECTEMPTY */
    chb_fifo #(
        .T    (result_t),
        .Depth(PieceDepth)
    ) u_pieces (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push_i[l] && to_piece[l]),
        .in_ready_o (piece_can[l]),
        .in_data_i  (job_i[l]),
        .out_valid_o(piece_valid[l]),
        .out_ready_i(piece_pop[l]),
        .out_data_o (piece_job[l]),
        .count_o    ()
    );

    /* verilator lint_on PINCONNECTEMPTY */
  end

  // CHAIN QUEUE
  // Two RAMs hold alternate entries, so both lanes can push in one cycle. An entry is read one
  // cycle after the cycle it was written at the earliest, into a head register.
  localparam int unsigned HalfWords = ChainDepth / 2;
  localparam int unsigned HalfW = ChainW - 1;

  logic [ChainW:0] chain_fill_q;  // entries in the RAMs, not counting the head
  logic [ChainW-1:0] chain_wr_q;
  logic [ChainW-1:0] chain_rd_q;
  logic chain_read_q;
  logic chain_bank_q;
  logic chain_head_valid_q;
  logic [1:0] chain_push;
  logic [1:0][ChainW-1:0] chain_addr;
  logic [1:0] ram_we;
  logic [1:0][HalfW-1:0] ram_waddr;
  chain_entry_t [1:0] ram_wdata;
  chain_entry_t [1:0] ram_rdata;
  chain_entry_t head_entry_q;
  logic chain_read;
  logic [1:0] chain_count;

  assign chain_push = push_i & ~to_piece;
  assign chain_count = 2'(chain_push[0]) + 2'(chain_push[1]);
  assign chain_can = {2{32'(chain_fill_q) + 4 <= ChainDepth}};
  assign chain_addr[0] = chain_wr_q;
  assign chain_addr[1] = chain_push[0] ? chain_wr_q + 1'b1 : chain_wr_q;

  always_comb begin
    ram_we = '0;
    ram_waddr = '0;
    ram_wdata = '0;
    for (int l = 0; l < 2; l++) begin
      if (chain_push[l]) begin
        ram_we[chain_addr[l][0]] = 1'b1;
        ram_waddr[chain_addr[l][0]] = chain_addr[l][ChainW-1:1];
        ram_wdata[chain_addr[l][0]] = '{
            cause: job_i[l].cause,
            len: job_i[l].desc.meta.len,
            first: job_i[l].desc.first
        };
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_chain_ram
    chb_ram_1r1w #(
        .Words(HalfWords),
        .Width($bits(chain_entry_t))
    ) u_chain_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (chain_read && chain_rd_q[0] == 1'(k)),
        .rd_addr_i(chain_rd_q[ChainW-1:1]),
        .rd_data_o(ram_rdata[k]),
        .wr_en_i  (ram_we[k]),
        .wr_addr_i(ram_waddr[k]),
        .wr_data_i(ram_wdata[k])
    );
  end

  assign chain_read = !chain_read_q && (!chain_head_valid_q || chain_pop) && (chain_fill_q != '0);
  assign chain_valid = chain_head_valid_q;
  assign chain_job = head_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_fill_q <= '0;
      chain_wr_q <= '0;
      chain_rd_q <= '0;
      chain_read_q <= 1'b0;
      chain_bank_q <= 1'b0;
      chain_head_valid_q <= 1'b0;
    end else begin
      chain_fill_q <= chain_fill_q + (ChainW + 1)'(chain_count) - (ChainW + 1)'(chain_read);
      chain_wr_q <= chain_wr_q + ChainW'(chain_count);
      if (chain_read) chain_rd_q <= chain_rd_q + 1'b1;
      chain_read_q <= chain_read;
      chain_bank_q <= chain_rd_q[0];
      if (chain_read_q) chain_head_valid_q <= 1'b1;
      else if (chain_pop) chain_head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chain_read_q) head_entry_q <= ram_rdata[chain_bank_q];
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
  piece_t cur_q;
  logic [LenW-1:0] remain_q;  // chain bytes from the current piece on
  logic pend_q;
  piece_t next_q;
  logic [LenW-1:0] after;
  piece_t next_piece;
  chain_entry_t pick;
  logic chain_free;
  logic chain_ready;

  // A chain starts only while the piece engine is idle, so the two never count in one cycle.
  assign chain_pop = (step_q == Idle) && !head_valid && chain_valid;
  assign pick = chain_job;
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
      remain_q <= '0;
      pend_q <= 1'b0;
    end else begin
      pend_q <= link_rd_en_o;
      unique case (step_q)
        Idle: begin
          if (chain_pop) begin
            remain_q <= pick.len;
            step_q <= (pick.len != '0) ? First : Idle;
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
    if (step_q == Idle && chain_pop) cur_q <= pick.first;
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
  assign bad_o = piece_bad || (chain_pop && pick.cause == CauseBad);
  assign gap_o = piece_gap || (chain_pop && pick.cause == CauseGap);
  assign idle_o = (step_q == Idle) && !chain_valid && !chain_read_q && (chain_fill_q == '0) &&
      !head_valid;

  `CHB_COVER(c_chain_walk, step_q == Load)
  `CHB_COVER(c_free_blocked, |(free_valid_o & ~free_ready_i))
  `CHB_COVER(c_piece_split, head_valid && (done_q != '0))
  `CHB_ASSERT(a_piece_bytes,
              step_q == First |-> cur_q.bytes != '0 && LenW'(cur_q.bytes) <= remain_q)
  `CHB_ASSERT(a_chain_discards, |chain_push |-> (job_i[0].discard || !chain_push[0]) &&
                                 (job_i[1].discard || !chain_push[1]))
  `CHB_ASSERT(a_chain_room, 32'(chain_fill_q) <= ChainDepth)
  `CHB_ASSERT(a_chain_read_filled, chain_read_q |-> !chain_head_valid_q)
  `CHB_COVER(c_chains_waiting, 32'(chain_fill_q) > 16)
  `CHB_COVER(c_piece_to_chain, |(push_i & ~is_chain & ~to_piece))
  `CHB_ASSERT(a_only_discard_pieces, head_valid |-> head.discard)
  `CHB_ASSERT(
      a_single_piece,
      head_valid |-> head.desc.meta.len == LenW'(head.desc.first.bytes) && head.desc.first.bytes != '0)
  `CHB_ASSERT(a_pop_one, $onehot0(piece_pop))
  `CHB_ASSERT(a_split_hold, head_valid && (done_q != '0) |-> $stable(head))

endmodule
