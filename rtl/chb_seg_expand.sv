// Multicast destination list: a group bitmap turned into destinations in ascending order.
module chb_seg_expand
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [8:0] adapter_count_i,

  // BITMAP
  input logic load_i,
  input logic [NumAdapters-1:0] bitmap_i,

  // DESTINATIONS
  output logic free_o,  // no bitmap loaded and no destination left
  output logic dest_valid_o,
  input logic dest_pop_i,
  output logic [AdapterW-1:0] dest_o,
  output logic dest_last_o,
  output logic dest_empty_o
);
  `include "chb_assert.svh"

  localparam int unsigned ChunkW = (NumAdapters < 32) ? NumAdapters : 32;
  localparam int unsigned Chunks = NumAdapters / ChunkW;
  localparam int unsigned BitW = (ChunkW > 1) ? $clog2(ChunkW) : 1;
  localparam int unsigned ChunkIdxW = (Chunks > 1) ? $clog2(Chunks) : 1;

  typedef struct packed {
    logic empty;
    logic last;
    logic [AdapterW-1:0] dest;
  } dest_entry_t;

  // CAPTURED BITMAP
  logic loaded_q;
  logic [Chunks-1:0][ChunkW-1:0] bitmap_q;
  logic [NumAdapters-1:0] dest_mask;
  logic [8:0] count_q;

  // WALK STATE
  logic walk_q, walk_d;
  logic [ChunkIdxW-1:0] chunk_q, chunk_d;
  logic [ChunkW-1:0] bits_q, bits_d;
  logic [Chunks-1:0] ahead_q, ahead_d;  // chunks above the current one with destinations

  logic idle;
  logic push;
  logic push_ready;
  dest_entry_t push_entry;
  logic walk_push;
  dest_entry_t walk_entry;
  dest_entry_t first_entry;
  logic [NumAdapters-1:0] others;  // destinations after the first
  dest_entry_t head;
  logic [1:0] unused_count;

  // DESTINATIONS IN USE
  // The mask comes from a registered copy of the adapter count, because the port fans out
  // to every bit. A new count reaches the mask one cycle later.
  always_comb begin
    for (int d = 0; d < NumAdapters; d++) dest_mask[d] = (9'(d) < count_q);
  end

  // LOWEST DESTINATION
  // A tree of pairs, so the depth grows with the log of the bitmap width. It also tells
  // whether a second destination is set.
  function automatic logic [AdapterW+1:0] lowest_set(input logic [NumAdapters-1:0] bits);
    logic [NumAdapters-1:0] any;
    logic [NumAdapters-1:0] many;
    logic [NumAdapters-1:0][AdapterW-1:0] index;
    any   = bits;
    many  = '0;
    index = '0;
    for (int level = 0; level < AdapterW; level++) begin
      for (int n = 0; n < (NumAdapters >> (level + 1)); n++) begin
        index[n] = any[2*n] ? index[2*n] : (index[2*n+1] | AdapterW'(1 << level));
        many[n]  = many[2*n] | many[2*n+1] | (any[2*n] & any[2*n+1]);
        any[n]   = any[2*n] | any[2*n+1];
      end
    end
    return {any[0], many[0], index[0]};
  endfunction

  // FIRST DESTINATION
  // It is worked out from the table's answer in the cycle the answer arrives and goes
  // straight into the queue, so a start that parse took ahead of its destination finds
  // it in the next cycle. The walk covers the rest of the bitmap.
  always_comb begin
    logic [NumAdapters-1:0] masked;
    logic any;
    logic many;
    logic [AdapterW-1:0] index;
    masked = bitmap_i & dest_mask;
    {any, many, index} = lowest_set(masked);
    first_entry = '0;
    first_entry.empty = !any;
    first_entry.last = !many;
    first_entry.dest = index;
    others = masked & ~(NumAdapters'(any) << index);
  end

  // WALK
  // A cycle looks at one chunk of ChunkW bits only. The next chunk is chosen from flags
  // kept since the start, so a chunk change costs no cycle.
  always_comb begin
    logic [Chunks-1:0] any;
    logic [ChunkIdxW-1:0] first;
    logic [ChunkIdxW-1:0] next;
    logic [ChunkW-1:0] low;
    logic [ChunkW-1:0] rest;
    logic [BitW-1:0] bit_index;

    walk_d = walk_q;
    chunk_d = chunk_q;
    bits_d = bits_q;
    ahead_d = ahead_q;
    walk_push = 1'b0;
    walk_entry = '0;

    for (int c = 0; c < Chunks; c++) any[c] = (bitmap_q[c] != '0);
    first = '0;
    for (int c = Chunks - 1; c >= 0; c--) begin
      if (any[c]) first = ChunkIdxW'(c);
    end
    next = '0;
    for (int c = Chunks - 1; c >= 0; c--) begin
      if (ahead_q[c]) next = ChunkIdxW'(c);
    end

    low = bits_q & (~bits_q + 1'b1);
    rest = bits_q & ~low;
    bit_index = '0;
    for (int b = 0; b < ChunkW; b++) begin
      if (low[b]) bit_index = bit_index | BitW'(b);
    end

    if (loaded_q) begin
      // start, after the first destination
      if (any != '0) begin
        walk_d  = 1'b1;
        chunk_d = first;
        bits_d  = bitmap_q[first];
        for (int c = 0; c < Chunks; c++) ahead_d[c] = any[c] && (ChunkIdxW'(c) > first);
      end
    end else if (walk_q && push_ready) begin
      // one destination
      walk_push = 1'b1;
      walk_entry.dest = (Chunks > 1) ? AdapterW'({chunk_q, bit_index}) : AdapterW'(bit_index);
      walk_entry.last = (rest == '0) && (ahead_q == '0);
      if (rest != '0) begin
        bits_d = rest;
      end else if (ahead_q != '0) begin
        chunk_d = next;
        bits_d  = bitmap_q[next];
        ahead_d = ahead_q & (ahead_q - 1'b1);
      end else begin
        walk_d = 1'b0;
      end
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      loaded_q <= 1'b0;
      bitmap_q <= '0;
      walk_q   <= 1'b0;
      chunk_q  <= '0;
      bits_q   <= '0;
      ahead_q  <= '0;
    end else begin
      count_q  <= adapter_count_i;
      loaded_q <= load_i;
      if (load_i) bitmap_q <= others;
      walk_q  <= walk_d;
      chunk_q <= chunk_d;
      bits_q  <= bits_d;
      ahead_q <= ahead_d;
    end
  end

  // OUTPUT QUEUE
  assign push = load_i || walk_push;
  assign push_entry = load_i ? first_entry : walk_entry;

  chb_fifo #(
    .T    (dest_entry_t),
    .Depth(2)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (push),
    .in_ready_o (push_ready),
    .in_data_i  (push_entry),
    .out_valid_o(dest_valid_o),
    .out_ready_i(dest_pop_i),
    .out_data_o (head),
    .count_o    (unused_count)
  );

  assign dest_o = head.dest;
  assign dest_last_o = head.last;
  assign dest_empty_o = head.empty;
  assign idle = !loaded_q && !walk_q && !dest_valid_o;
  assign free_o = idle && !load_i;

  `CHB_ASSERT(a_load_idle, load_i |-> idle)
  `CHB_ASSERT(a_load_room, load_i |-> push_ready && !walk_push)
  `CHB_ASSERT(a_pop_valid, dest_pop_i |-> dest_valid_o)

endmodule
