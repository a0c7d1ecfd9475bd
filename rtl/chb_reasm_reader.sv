// Packet reader: granule reads and the chunk stream, in request order.
module chb_reasm_reader
  import chb_pkg::*;
  import chb_reasm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // PIECES IN STREAM ORDER
  output logic piece_room_o,
  input logic [1:0] piece_push_i,
  input piece_op_t [1:0] piece_i,

  // EGRESS BUFFER
  output logic [1:0] rd_valid_o,
  output granule_t [1:0] rd_granule_o,
  input logic [1:0][GranuleBits-1:0] rd_data_i,

  // CHUNKS
  output logic [1:0] chunk_valid_o,
  output chunk_t [1:0] chunk_o,
  input logic chunk_ready_i
);
  `include "chb_assert.svh"

  localparam int unsigned PieceDepth = 8;
  localparam int unsigned OutDepth = 8;

  typedef struct packed {
    logic sop;
    logic eop;
    logic [7:0] bytes;
    host_tx_meta_t meta;
  } chunk_info_t;

  // PIECE BUFFER
  logic [1:0] piece_valid;
  piece_op_t [1:0] piece;
  logic [1:0] piece_pop;
  logic [$clog2(PieceDepth):0] piece_count;

  assign piece_room_o = (32'(piece_count) + 2 <= PieceDepth);

  chb_reasm_fifo2 #(
    .T    (piece_op_t),
    .Depth(PieceDepth)
  ) u_pieces (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (piece_push_i),
    .push_data_i(piece_i),
    .out_valid_o(piece_valid),
    .out_data_o (piece),
    .pop_i      (piece_pop),
    .count_o    (piece_count)
  );

  // GRANULE SELECTION
  // The head piece may be half read. Its second granule and the next piece's first can go together.
  logic half_q;
  logic [1:0] issue;
  granule_t [1:0] granule;
  chunk_info_t [1:0] info;
  logic half_d;
  logic [$clog2(OutDepth):0] out_count;
  logic [1:0] cmd_valid_q;
  granule_t [1:0] cmd_granule_q;
  chunk_info_t [1:0] cmd_info_q;
  logic [1:0] data_valid_q;
  chunk_info_t [1:0] data_info_q;
  logic [3:0] spoken;
  logic [3:0] credit;

  function automatic chunk_info_t granule_info(input piece_op_t op, input logic second);
    chunk_info_t ci;
    logic two;
    two = (op.piece.bytes > 8'(GranuleBytes));
    ci.sop = op.sop && !second;
    ci.eop = op.eop && (second || !two);
    ci.bytes = second ? op.piece.bytes - 8'(GranuleBytes) :
               (two ? 8'(GranuleBytes) : op.piece.bytes);
    ci.meta = ci.sop ? op.meta : '0;
    return ci;
  endfunction

  // Output entries spoken for, counting the reads still in flight
  assign spoken = 4'(out_count) + 4'(cmd_valid_q[0]) + 4'(cmd_valid_q[1]) + 4'(data_valid_q[0])
                  + 4'(data_valid_q[1]);
  assign credit = 4'(OutDepth) - spoken;

  always_comb begin
    logic head_two;
    logic head_left_two;
    logic next_two;
    issue = '0;
    granule = '0;
    info = '0;
    piece_pop = '0;
    half_d = half_q;
    head_two = (piece[0].piece.bytes > 8'(GranuleBytes));
    head_left_two = head_two && !half_q;
    next_two = (piece[1].piece.bytes > 8'(GranuleBytes));

    if (piece_valid[0] && credit != '0) begin
      issue[0] = 1'b1;
      granule[0] = half_q ? piece[0].piece.g1 : piece[0].piece.g0;
      info[0] = granule_info(piece[0], half_q);
      if (head_left_two) begin
        // Second granule of the same piece
        if (credit > 4'd1 && piece[0].piece.g1[BankW-1:0] != piece[0].piece.g0[BankW-1:0]) begin
          issue[1] = 1'b1;
          granule[1] = piece[0].piece.g1;
          info[1] = granule_info(piece[0], 1'b1);
          piece_pop[0] = 1'b1;
          half_d = 1'b0;
        end else begin
          half_d = 1'b1;
        end
      end else begin
        piece_pop[0] = 1'b1;
        half_d = 1'b0;
        // First granule of the next piece
        if (piece_valid[1] && credit > 4'd1 &&
            piece[1].piece.g0[BankW-1:0] != granule[0][BankW-1:0]) begin
          issue[1] = 1'b1;
          granule[1] = piece[1].piece.g0;
          info[1] = granule_info(piece[1], 1'b0);
          if (next_two) half_d = 1'b1;
          else piece_pop[1] = 1'b1;
        end
      end
    end
  end

  // READ COMMANDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
      cmd_valid_q <= '0;
      data_valid_q <= '0;
    end else begin
      half_q <= half_d;
      cmd_valid_q <= issue;
      data_valid_q <= cmd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_granule_q <= granule;
    cmd_info_q <= info;
    data_info_q <= cmd_info_q;
  end

  assign rd_valid_o = cmd_valid_q;
  assign rd_granule_o = cmd_granule_q;

  // CHUNK BUFFER
  chunk_t [1:0] chunk_in;
  logic [1:0] out_valid;
  logic [1:0] out_pop;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      chunk_in[l].sop = data_info_q[l].sop;
      chunk_in[l].eop = data_info_q[l].eop;
      chunk_in[l].bytes = data_info_q[l].bytes;
      chunk_in[l].meta = data_info_q[l].meta;
      chunk_in[l].data = rd_data_i[l];
    end
  end

  chb_reasm_fifo2 #(
    .T    (chunk_t),
    .Depth(OutDepth)
  ) u_chunks (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (data_valid_q),
    .push_data_i(chunk_in),
    .out_valid_o(out_valid),
    .out_data_o (chunk_o),
    .pop_i      (out_pop),
    .count_o    (out_count)
  );

  assign chunk_valid_o = out_valid;
  assign out_pop = out_valid & {2{chunk_ready_i}};

  `CHB_COVER(c_bank_clash, piece_valid[1] && issue[0] && !issue[1] && credit > 4'd1)
  `CHB_ASSERT(a_issue_order, issue[1] |-> issue[0])
  `CHB_ASSERT(a_cmd_order, cmd_valid_q[1] |-> cmd_valid_q[0])
  `CHB_ASSERT(a_credit_range, 32'(spoken) <= OutDepth)
  `CHB_ASSERT(a_piece_room, 32'(piece_count) <= PieceDepth)
  `CHB_ASSERT(a_chunk_hold0, chunk_valid_o[0] && !chunk_ready_i |=> chunk_valid_o[0] && $stable
                             (chunk_o[0]))
  `CHB_ASSERT(a_chunk_hold1, chunk_valid_o[1] && !chunk_ready_i |=> chunk_valid_o[1] && $stable
                             (chunk_o[1]))
  `CHB_ASSERT(a_chunk_lane_order, chunk_valid_o[1] |-> chunk_valid_o[0])
  `CHB_ASSERT(a_chunk_bytes,
              chunk_valid_o[0] |-> chunk_o[0].bytes != '0 && chunk_o[0].bytes <= 8'(GranuleBytes))
  `CHB_ASSERT_KNOWN(a_chunk_valid_known, chunk_valid_o)

endmodule
