// Pieces of a host beat, worked out as the beat enters the segmenter.
module chb_seg_pieces
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [8:0] adapter_count_i,
  input logic take_i,
  input host_rx_seg_t [HostSegs-1:0] seg_i,
  output seg_piece_t [2:0] pieces_o,
  output logic [1:0] count_o
);
  `include "chb_assert.svh"

  // A packet is open between beats exactly as parse takes them, so the pieces need
  // none of parse's state.
  logic open_q;
  logic open_after;

  // PIECES
  // A beat holds the end of the open packet and up to two starts, in lane order. An end
  // in a segment comes before a start in it, so a start ends in a later segment or runs
  // on past the beat.
  seg_piece_t open_piece;
  seg_piece_t [HostSegs-1:0] starts;
  logic [HostSegs-1:0][7:0] sop_at;
  logic [HostSegs-1:0][7:0] eop_at;

  always_comb begin
    for (int s = 0; s < HostSegs; s++) begin
      sop_at[s] = 8'(16 * (4 * s + int'(seg_i[s].sop_lane)));
      eop_at[s] = 8'(16 * (4 * s + int'(seg_i[s].eop_lane)) + int'(seg_i[s].eop_bytes) + 1);
    end

    // the open packet's bytes
    open_piece = '0;
    open_piece.kind = EndOpen;
    open_piece.bytes = 8'(HostBytes);
    for (int s = HostSegs - 1; s >= 0; s--) begin
      if (seg_i[s].eop) begin
        open_piece.kind = EndEop;
        open_piece.err = seg_i[s].err;
        open_piece.bytes = eop_at[s];
      end else if (seg_i[s].sop) begin
        open_piece.kind = EndMissing;
        open_piece.err = 1'b0;
        open_piece.bytes = sop_at[s];
      end
    end

    // each start, worked out by segment before the pieces are lined up
    for (int s = 0; s < HostSegs; s++) begin
      logic [7:0] stop;
      starts[s] = '0;
      starts[s].sop = 1'b1;
      starts[s].src = sop_at[s][6:0];
      starts[s].meta = seg_i[s].meta;
      starts[s].kind = EndOpen;
      stop = 8'(HostBytes);
      for (int t = HostSegs - 1; t > s; t--) begin
        if (seg_i[t].eop) begin
          starts[s].kind = EndEop;
          starts[s].err = seg_i[t].err;
          stop = eop_at[t];
        end else if (seg_i[t].sop) begin
          starts[s].kind = EndMissing;
          starts[s].err = 1'b0;
          stop = sop_at[t];
        end
      end
      starts[s].bytes = stop - sop_at[s];
      starts[s].runt = (seg_i[s].meta.len < LenW'(MinPktBytes)) ||
                       (seg_i[s].meta.len > LenW'(MaxPktBytes));
      starts[s].bad_dest = 9'(seg_i[s].meta.dest) >= adapter_count_i ||
                           32'(seg_i[s].meta.dest) >= NumAdapters;
      starts[s].count = piece_count(seg_i[s].meta.len, 1'b0, starts[s].bytes);
    end

    // LINE UP
    pieces_o = '0;
    count_o = '0;
    open_after = open_q && open_piece.kind == EndOpen;
    if (open_q) begin
      pieces_o[0] = open_piece;
      count_o = 2'd1;
    end
    for (int s = 0; s < HostSegs; s++) begin
      if (seg_i[s].sop) begin
        pieces_o[count_o] = starts[s];
        count_o = count_o + 2'd1;
        open_after = starts[s].kind == EndOpen;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= 1'b0;
    else if (take_i) open_q <= open_after;
  end

  for (genvar s = 0; s < HostSegs; s++) begin : g_order
    `CHB_ASSERT(a_end_first,
                take_i |-> !(seg_i[s].sop && seg_i[s].eop && seg_i[s].eop_lane >= seg_i[s].sop_lane))
  end
  `CHB_ASSERT(a_later_starts, take_i |-> (count_o < 2'd2 || pieces_o[1].sop) &&
                                         (count_o < 2'd3 || pieces_o[2].sop))

endmodule
