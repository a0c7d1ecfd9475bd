// Types and helpers shared by the segmenter's modules.
package chb_seg_pkg;
  import chb_pkg::*;

  // SIZES
  localparam int unsigned NumEntries = Packing ? PoolEntries : 4;
  localparam int unsigned EntryW = $clog2(NumEntries);
  localparam int unsigned IchLastPos = PayloadBytes - IchBytes;  // last offset a header fits at
  localparam int unsigned TableSize = 32;  // packets requested and not yet complete
  localparam int unsigned TableW = $clog2(TableSize);
  localparam int unsigned GroupDepth = 8;  // groups in RAM between request and placement
  localparam int unsigned RspDepth = 32;  // at least 2 * (GroupDepth + 4), a power of 2
  // Closes wait here for read-out. With packing, many cells can fill in the same few
  // cycles, and the queue has to ride that out while the VOQ manager takes a cell every
  // other cycle.
  localparam int unsigned CloseDepth = Packing ? 16 : 8;
  // Cell buffers: an open cell per entry, plus closed cells not yet read out, which the
  // close credit bounds.
  localparam int unsigned NumBufs = NumEntries + CloseDepth;
  localparam int unsigned BufW = $clog2(NumBufs);
  localparam int unsigned CellLanes = (PayloadBytes + LaneBytes - 1) / LaneBytes;
  // In-cell headers one cell can hold, so the bad marks one cell can take
  localparam int unsigned CellHeaders = (PayloadBytes + MinPktBytes + IchBytes - 1) /
                                        (MinPktBytes + IchBytes);
  // Two cells keep the output queue under the size that must be a RAM, and they cover
  // the read-out loop at the VOQ manager's rate of a cell every other cycle.
  localparam int unsigned OutDepth = 2;
  localparam int unsigned CloseSlots = 4;  // closes per cycle, two from allocation and two from placement
  localparam int unsigned ReplBeats = MaxPktBytes / HostBytes + 1;
  localparam int unsigned ReplW = $clog2(ReplBeats + 1);
  localparam int unsigned McBanks = (NumAdapters + 31) / 32;
  localparam int unsigned McLookupDepth = 4;  // two starts in each beat of the input buffer
  localparam int unsigned CrcChunks = (PayloadBytes + 15) / 16;

  typedef enum logic [1:0] {
    CauseNone = 2'd0,
    CauseLength = 2'd1,
    CauseHostErr = 2'd2,
    CauseMissingEop = 2'd3
  } cause_e;

  typedef enum logic [1:0] {
    EndOpen = 2'd0,
    EndEop = 2'd1,
    EndMissing = 2'd2
  } seg_end_e;

  // Bytes of a piece of a beat against its packet's declared length
  typedef struct packed {
    logic [7:0] take;  // data bytes within the declared length
    logic last;  // holds the packet's last declared byte
    logic [LenW-1:0] left;  // declared bytes still missing after the piece
    logic over;  // bytes beyond the declared length received
  } seg_count_t;

  // Part of a beat that belongs to one packet: the end of the open packet or a new one.
  // A new packet's count is taken as the beat enters the input buffer.
  typedef struct packed {
    logic sop;
    logic [6:0] src;  // first byte in the beat
    logic [7:0] bytes;
    seg_end_e kind;
    logic err;
    logic runt;  // declared length outside 64 to 9,216 bytes
    logic bad_dest;  // unicast destination not below the adapter count
    seg_count_t count;
    host_rx_meta_t meta;
  } seg_piece_t;

  // One step of work for a packet: its header and data bytes, pad, or its end.
  typedef struct packed {
    logic sop;  // in-cell header goes first
    logic zero;  // pad bytes
    logic [6:0] src;  // first data byte in the beat
    logic [7:0] bytes;  // data bytes, 0 to 128
    logic last;  // holds the packet's last declared byte
    logic endev;  // the packet's end was seen on the host bus
    cause_e cause;
    logic [VoqW-1:0] voq;
    logic [LenW-1:0] len;
    logic [PortW-1:0] port;
    logic [ClassIdW-1:0] cls;
    logic [6:0] quot;  // (len + 8) / 236
    logic [7:0] rem;  // (len + 8) % 236
    logic [6:0] cells;  // cells requested at admission
    logic [TableW-1:0] tbl;
  } seg_op_t;

  typedef struct packed {
    logic [2:0] valid;
    seg_op_t [2:0] op;
    logic [HostBits-1:0] data;
  } seg_group_t;

  // Ops that passed allocation, each start with its pool entry and admission answer
  typedef struct packed {
    logic [2:0] valid;
    seg_op_t [2:0] op;
    logic [2:0] ok;
    logic [2:0][EntryW-1:0] entry;
    logic [HostBits-1:0] data;
  } seg_alloc_t;

  // An op's cell as planning finds and leaves it
  typedef struct packed {
    logic place;  // its bytes go into the cell
    logic empty;  // no cell is open at the op
    logic spill;
    logic full;
    logic end_fill;  // the cell closes when the packet completes in this op
    logic [7:0] fill;
    logic [7:0] after;  // fill once the op is placed, before any close at the end
    logic [7:0] turn;  // bytes the beat is turned by in its cell, see beat_turn
  } seg_plan_t;

  typedef struct packed {
    seg_alloc_t grp;
    seg_plan_t [2:0] plan;
  } seg_planned_t;

  typedef struct packed {
    logic valid;
    logic [EntryW-1:0] entry;
    logic [BufW-1:0] buffer;
    logic [BufW-1:0] spill;  // buffer of the next cell, for bytes past the cell end
    logic [7:0] pos;
    logic [7:0] total;  // bytes written, header included
    logic ich_en;
    logic [63:0] ich;
    logic [6:0] src;
    logic zero;
    logic [7:0] turn;
  } seg_wr_t;

  typedef struct packed {
    logic valid;
    logic [BufW-1:0] buffer;
    logic [7:0] pos;
  } seg_patch_t;

  typedef struct packed {
    logic [BufW-1:0] buffer;
    logic [VoqW-1:0] voq;
    icell_meta_t meta;
    logic [2:0] ends;  // packets completed in the cell
  } seg_close_t;

  // Running totals of an open cell
  typedef struct packed {
    logic [7:0] first_offset;
    logic [7:0] charge;
    logic cont_bad;
    logic [2:0] ends;
  } cell_acc_t;

  function automatic cell_acc_t acc_empty();
    cell_acc_t acc;
    acc = '0;
    acc.first_offset = OffsetNone;
    return acc;
  endfunction

  function automatic seg_close_t send_close(logic [BufW-1:0] buffer, logic [VoqW-1:0] voq,
                                            logic [7:0] fill, cell_acc_t acc);
    seg_close_t c;
    c = '0;
    c.buffer = buffer;
    c.voq = voq;
    c.meta.fill = fill;
    c.meta.first_offset = acc.first_offset;
    c.meta.cont_bad = acc.cont_bad;
    c.meta.charge = acc.charge;
    c.ends = acc.ends;
    return c;
  endfunction

  // ARITHMETIC
  // Quotient and remainder of a stream length by the payload size, from a compare with
  // every multiple of it up to that of the largest packet. Lengths beyond it are never
  // divided.
  localparam int unsigned MaxQuot = (MaxPktBytes + IchBytes) / PayloadBytes;

  function automatic logic [14:0] div_payload(input logic [LenW:0] bytes);
    logic [MaxQuot+1:0] reached;
    logic [6:0] quot;
    logic [LenW:0] base;
    reached = '0;
    for (int k = 0; k <= MaxQuot; k++) reached[k] = bytes >= (LenW + 1)'(k * PayloadBytes);
    quot = '0;
    base = '0;
    for (int k = 1; k <= MaxQuot; k++) begin
      if (reached[k] && !reached[k+1]) begin
        quot = quot | 7'(k);
        base = base | (LenW + 1)'(k * PayloadBytes);
      end
    end
    return {quot, 8'(bytes - base)};
  endfunction

  // Counts of a piece of the given bytes, with left declared bytes still missing before it.
  function automatic seg_count_t piece_count(input logic [LenW-1:0] left, input logic over,
                                             input logic [7:0] bytes);
    seg_count_t count;
    logic more;
    more = left > LenW'(bytes);
    count.take = more ? bytes : 8'(left);
    count.last = (left != '0) && !more;
    count.left = more ? left - LenW'(bytes) : '0;
    count.over = over || (LenW'(bytes) > left);
    return count;
  endfunction

  // New cells a packet opens at fill fill_at, and the fill it leaves behind.
  function automatic logic [14:0] cell_count(input logic [7:0] fill_at, input logic [6:0] quot,
                                             input logic [7:0] rem);
    return cells_from_sum(9'(fill_at) + 9'(rem), fill_at != 8'd0, quot);
  endfunction

  // The same from the fill plus the remainder, and whether the packet lands in an open cell.
  function automatic logic [14:0] cells_from_sum(input logic [8:0] sum, input logic opened,
                                                 input logic [6:0] quot);
    logic [6:0] full;
    logic [7:0] tail;
    logic [6:0] cells;
    logic [7:0] left;
    full = quot;
    tail = sum[7:0];
    if (sum >= 9'(PayloadBytes)) begin
      full = quot + 7'd1;
      tail = 8'(sum - 9'(PayloadBytes));
    end
    cells = full + 7'(tail != 8'd0) - 7'(opened);
    left  = (tail > 8'(IchLastPos) || !Packing) ? 8'd0 : tail;
    return {cells, left};
  endfunction

  // Bytes by which a beat is turned within a cell, so that its byte src lands at offset
  // pos, behind the in-cell header where there is one.
  function automatic logic [7:0] beat_turn(input logic [7:0] pos, input logic ich_en,
                                           input logic [6:0] src);
    logic [9:0] amount;
    amount = 10'(pos) + (ich_en ? 10'(IchBytes) : 10'd0) + 10'(PayloadBytes) - 10'(src);
    if (amount >= 10'(PayloadBytes)) amount = amount - 10'(PayloadBytes);
    if (amount >= 10'(PayloadBytes)) amount = amount - 10'(PayloadBytes);
    return 8'(amount);
  endfunction

  // The same from the turn at offset 0, for an offset that comes late: one sum, then the
  // multiple of the cell size taken off.
  function automatic logic [7:0] turn_at(input logic [7:0] pos, input logic [7:0] turn_zero);
    logic [8:0] sum;
    sum = 9'(pos) + 9'(turn_zero);
    if (sum >= 9'(2 * PayloadBytes)) return 8'(sum - 9'(2 * PayloadBytes));
    if (sum >= 9'(PayloadBytes)) return 8'(sum - 9'(PayloadBytes));
    return 8'(sum);
  endfunction

  // CRC-32C
  // Payload chunk k adds crc_matrices()[k] times its bits to the final CRC, so a
  // cell's CRC is a fixed XOR of its payload bits with the constant crc_offset().
  function automatic logic [CrcChunks-1:0][31:0][127:0] crc_matrices();
    logic [31:0][127:0] state;
    logic [31:0][127:0] first;
    logic [CrcChunks-1:0][31:0][127:0] result;
    int unsigned tail_bytes;

    // last chunk: 12 bytes, nothing after it
    state = '0;
    for (int bit_idx = 0; bit_idx < 8 * (PayloadBytes - 16 * (CrcChunks - 1)); bit_idx++) begin
      logic [127:0] fb;
      fb = state[0];
      fb[bit_idx] = fb[bit_idx] ^ 1'b1;
      for (int i = 0; i < 31; i++) state[i] = state[i+1] ^ (Crc32cPolyReflected[i] ? fb : '0);
      state[31] = Crc32cPolyReflected[31] ? fb : '0;
    end
    result[CrcChunks-1] = state;

    // a full chunk, then the zero bytes after it
    state = '0;
    for (int bit_idx = 0; bit_idx < 128; bit_idx++) begin
      logic [127:0] fb;
      fb = state[0];
      fb[bit_idx] = fb[bit_idx] ^ 1'b1;
      for (int i = 0; i < 31; i++) state[i] = state[i+1] ^ (Crc32cPolyReflected[i] ? fb : '0);
      state[31] = Crc32cPolyReflected[31] ? fb : '0;
    end
    first = state;
    for (int k = CrcChunks - 2; k >= 0; k--) begin
      tail_bytes = (k == CrcChunks - 2) ? PayloadBytes - 16 * (CrcChunks - 1) : 16;
      state = (k == CrcChunks - 2) ? first : result[k+1];
      for (int step = 0; step < 8 * int'(tail_bytes); step++) begin
        logic [127:0] fb;
        fb = state[0];
        for (int i = 0; i < 31; i++) state[i] = state[i+1] ^ (Crc32cPolyReflected[i] ? fb : '0);
        state[31] = Crc32cPolyReflected[31] ? fb : '0;
      end
      result[k] = state;
    end
    return result;
  endfunction

  function automatic logic [31:0] crc_offset();
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int step = 0; step < 8 * PayloadBytes; step++) begin
      crc = crc[0] ? ((crc >> 1) ^ Crc32cPolyReflected) : (crc >> 1);
    end
    return crc;
  endfunction

endpackage
