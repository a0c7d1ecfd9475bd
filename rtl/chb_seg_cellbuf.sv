// Segmenter cell storage: cells in lane RAMs written whole, header marks, and the close queue.
module chb_seg_cellbuf
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // WRITES AND CLOSES FROM PLACEMENT
  input logic [HostBits-1:0] data_i,
  input seg_wr_t [2:0] rot_i,  // offsets of every op of the group, placed or not
  input seg_wr_t [2:0] wr_i,
  input seg_patch_t [2:0] patch_i,
  input logic [CloseSlots-1:0] close_valid_i,
  input seg_close_t [CloseSlots-1:0] close_i,
  output logic done_valid_o,
  output logic [BufW-1:0] done_buf_o,

  // CELLS OUT
  output logic rd_valid_o,
  input logic rd_room_i,
  output logic rd_busy_o,
  output icell_t rd_cell_o,
  output logic [2:0] ev_pkts_o
);
  `include "chb_assert.svh"

  localparam int unsigned CellEnd = PayloadBytes;
  localparam int unsigned CqW = $clog2(CloseDepth);
  localparam int unsigned BadBit = LenW + PortW + ClassIdW;
  localparam int unsigned LaneBits = 8 * LaneBytes;
  localparam int unsigned FrameBits = CellLanes * LaneBits;
  localparam int unsigned Slots = 3;
  localparam int unsigned MarkW = $clog2(CellHeaders + 1);

  typedef logic [LaneBits-1:0] lane_t;

  // ROTATED WRITES
  logic [Slots-1:0][FrameBits-1:0] rot_q;
  seg_wr_t [Slots-1:0] w_q;
  seg_patch_t [Slots-1:0] p_q;
  logic [CloseSlots-1:0] c_valid_q;
  seg_close_t [CloseSlots-1:0] c_q;

  // LANE STATE
  // The partly written lane of each entry's open cell, and for every lane of every
  // buffer the write slot whose RAM holds it.
  lane_t [NumEntries-1:0] carry_q, carry_d;
  logic [NumBufs-1:0][CellLanes-1:0][1:0] slot_q, slot_d;
  logic [NumBufs-1:0][CellHeaders-1:0][7:0] mark_pos_q, mark_pos_d;
  logic [NumBufs-1:0][MarkW-1:0] mark_cnt_q, mark_cnt_d;
  logic mark_over;

  // CLOSE QUEUE
  seg_close_t [CloseDepth-1:0] queue_q;
  logic [CqW-1:0] q_wr_q, q_rd_q;
  logic [CqW:0] q_cnt_q;

  // Bytes from..to-1 of a cell set, as a bit mask.
  function automatic logic [PayloadBits-1:0] byte_mask(input logic [8:0] from,
                                                       input logic [8:0] to);
    logic [PayloadBits-1:0] ones;
    ones = '1;
    if (to <= from) return '0;
    return (ones >> (PayloadBits - 8 * (int'(to) - int'(from)))) << (8 * int'(from));
  endfunction

  // ROTATE
  // The beat is turned so that its first data byte lands at the op's offset in the cell.
  // The offsets and turns come from planning and do not wait for placement to pick the
  // ops that go on, which only the registered writes carry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
      w_q <= '0;
      p_q <= '0;
      c_valid_q <= '0;
      c_q <= '0;
    end else begin
      for (int j = 0; j < Slots; j++) begin
        logic [PayloadBits-1:0] value;
        value = rot_i[j].zero ? '0 : PayloadBits'(data_i);
        value = (value << (8 * int'(rot_i[j].turn))) |
            (value >> (PayloadBits - 8 * int'(rot_i[j].turn)));
        if (rot_i[j].ich_en) begin
          value = (value & ~byte_mask(9'(rot_i[j].pos), 9'(rot_i[j].pos) + 9'(IchBytes))) |
              (PayloadBits'(rot_i[j].ich) << (8 * int'(rot_i[j].pos)));
        end
        rot_q[j] <= FrameBits'(value);
      end
      w_q <= wr_i;
      p_q <= patch_i;
      c_valid_q <= close_valid_i;
      c_q <= close_i;
    end
  end

  // LANE WRITES
  // An op writes every lane it touches whole. Its first lane, when the op starts inside
  // it, takes the bytes below the start from the entry's carry, or from an earlier op of
  // the same entry in this cycle. Head and spill never share a lane index, because an op
  // holds at most 136 bytes.
  logic [Slots-1:0][CellLanes-1:0] lane_we;
  logic [Slots-1:0][CellLanes-1:0][BufW-1:0] lane_addr;
  logic [Slots-1:0][CellLanes-1:0][LaneBits-1:0] lane_wdata;

  always_comb begin
    lane_t [Slots-1:0] last;
    lane_t prev;
    logic [8:0] end_pos;
    logic [8:0] head_end;
    logic [8:0] spill_end;
    logic [3:0] first_lane;
    logic [3:0] last_lane;
    logic [LaneBits-1:0] low;
    logic [Slots-1:0] fresh_head;  // the write starts a new cell in its buffer
    logic [Slots-1:0] fresh_spill;
    logic [Slots-1:0][MarkW-1:0] count;
    logic [Slots-1:0] counted;

    carry_d = carry_q;
    slot_d = slot_q;
    mark_pos_d = mark_pos_q;
    mark_cnt_d = mark_cnt_q;
    mark_over = 1'b0;
    lane_we = '0;
    lane_addr = '0;
    lane_wdata = '0;
    last = '0;
    fresh_head = '0;
    fresh_spill = '0;
    count = '0;
    counted = '0;

    for (int j = 0; j < Slots; j++) begin
      end_pos = 9'(w_q[j].pos) + 9'(w_q[j].total);
      head_end = (end_pos > 9'(CellEnd)) ? 9'(CellEnd) : end_pos;
      spill_end = (end_pos > 9'(CellEnd)) ? end_pos - 9'(CellEnd) : 9'd0;
      first_lane = 4'(w_q[j].pos >> 4);
      last_lane = (spill_end != '0) ? 4'((spill_end - 9'd1) >> 4) : 4'((end_pos - 9'd1) >> 4);

      // bytes already in the first lane
      prev = carry_q[w_q[j].entry];
      for (int i = 0; i < j; i++) begin
        if (w_q[i].valid && w_q[i].entry == w_q[j].entry) prev = last[i];
      end
      low = (LaneBits'(1) << (8 * int'(w_q[j].pos[3:0]))) - LaneBits'(1);

      for (int k = 0; k < CellLanes; k++) begin
        lane_t value;
        value = rot_q[j][LaneBits*k+:LaneBits];
        if (k == int'(first_lane)) value = (prev & low) | (value & ~low);
        lane_wdata[j][k] = value;
        if (w_q[j].valid && w_q[j].total != '0) begin
          if (9'(w_q[j].pos) < head_end && 9'(LaneBytes * k) < head_end &&
              9'(LaneBytes * (k + 1)) > 9'(w_q[j].pos)) begin
            lane_we[j][k]   = 1'b1;
            lane_addr[j][k] = w_q[j].buffer;
          end else if (9'(LaneBytes * k) < spill_end) begin
            lane_we[j][k]   = 1'b1;
            lane_addr[j][k] = w_q[j].spill;
          end
        end
      end

      // The last lane is always below CellLanes (a_op_start, a_op_size). The guard only
      // keeps the read inside the array.
      if (w_q[j].total == '0) begin
        last[j] = prev;
      end else begin
        last[j] = (last_lane < 4'(CellLanes)) ? lane_wdata[j][last_lane] : '0;
      end
      if (w_q[j].valid) carry_d[w_q[j].entry] = last[j];

      // a new cell starts its marks afresh
      fresh_head[j] = w_q[j].valid && w_q[j].total != '0 && w_q[j].pos == '0;
      fresh_spill[j] = w_q[j].valid && spill_end != '0;
      if (fresh_head[j]) mark_cnt_d[w_q[j].buffer] = '0;
      if (fresh_spill[j]) mark_cnt_d[w_q[j].spill] = '0;

      for (int k = 0; k < CellLanes; k++) begin
        if (lane_we[j][k]) slot_d[lane_addr[j][k]][k] = 2'(j);
      end
    end

    // BAD MARKS
    // A header marked bad after it was written is kept as a byte position and set on
    // read-out, because the lane RAMs take no byte mask. A mark's count is read from the
    // registers and from the buffers that the writes of the cycle start, side by side,
    // so that the writes' byte sums do not run into the select of the count.
    for (int j = 0; j < Slots; j++) begin
      logic fresh;
      fresh = 1'b0;
      for (int i = 0; i < Slots; i++) begin
        if ((fresh_head[i] && w_q[i].buffer == p_q[j].buffer) ||
            (fresh_spill[i] && w_q[i].spill == p_q[j].buffer)) begin
          fresh = 1'b1;
        end
      end
      count[j] = (32'(p_q[j].buffer) < NumBufs) ? mark_cnt_q[p_q[j].buffer] : '0;
      if (fresh) count[j] = '0;
      for (int i = 0; i < j; i++) begin
        if (p_q[i].valid && p_q[i].buffer == p_q[j].buffer) begin
          count[j] = count[i] + MarkW'(counted[i]);
        end
      end
      if (p_q[j].valid) begin
        if (32'(count[j]) >= CellHeaders) begin
          mark_over = 1'b1;
        end else begin
          counted[j] = 1'b1;
          mark_pos_d[p_q[j].buffer][count[j]] = p_q[j].pos;
          mark_cnt_d[p_q[j].buffer] = count[j] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
      slot_q <= '0;
      mark_pos_q <= '0;
      mark_cnt_q <= '0;
    end else begin
      carry_q <= carry_d;
      slot_q <= slot_d;
      mark_pos_q <= mark_pos_d;
      mark_cnt_q <= mark_cnt_d;
    end
  end

  // CLOSE QUEUE
  logic pop;
  seg_close_t head;

  assign head = queue_q[q_rd_q];
  assign pop  = (q_cnt_q != '0) && rd_room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      q_wr_q  <= '0;
      q_rd_q  <= '0;
      q_cnt_q <= '0;
    end else begin
      logic [CqW-1:0] wr;
      logic [  CqW:0] cnt;
      wr  = q_wr_q;
      cnt = q_cnt_q - (CqW + 1)'(pop);
      for (int c = 0; c < CloseSlots; c++) begin
        if (c_valid_q[c]) begin
          queue_q[wr] <= c_q[c];
          wr  = wr + 1'b1;
          cnt = cnt + 1'b1;
        end
      end
      q_wr_q  <= wr;
      q_cnt_q <= cnt;
      if (pop) q_rd_q <= q_rd_q + 1'b1;
    end
  end

  // LANE RAMS
  // One RAM per write slot and lane index, addressed by buffer. A read-out reads every
  // one of them at the head buffer, and each lane is taken from the slot that wrote it
  // last.
  logic [Slots-1:0][CellLanes-1:0][LaneBits-1:0] lane_rdata;

  for (genvar j = 0; j < Slots; j++) begin : g_slot
    for (genvar k = 0; k < CellLanes; k++) begin : g_lane
      chb_ram_1r1w #(
        .Words(NumBufs),
        .Width(LaneBits)
      ) u_lane (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (pop),
        .rd_addr_i(head.buffer),
        .rd_data_o(lane_rdata[j][k]),
        .wr_en_i  (lane_we[j][k]),
        .wr_addr_i(lane_addr[j][k]),
        .wr_data_i(lane_wdata[j][k])
      );
    end
  end

  // READ OUT
  logic rd_q;
  logic [VoqW-1:0] rd_voq_q;
  icell_meta_t rd_meta_q;
  logic [2:0] rd_ends_q;
  logic [CellLanes-1:0][1:0] rd_slot_q;
  logic [PayloadBytes-1:0] rd_keep_q;  // bytes below the fill
  logic [IchLastPos:0] rd_mark_q;  // headers marked bad
  logic [MarkW-1:0] head_mark_cnt;
  logic [CellHeaders-1:0][7:0] head_mark_pos;
  logic [CellLanes-1:0][1:0] head_slot;

  // The buffer count need not be a power of two, so reads by buffer number are guarded.
  // A queued buffer is always in range (a_head_range).
  assign head_mark_cnt = (32'(head.buffer) < NumBufs) ? mark_cnt_q[head.buffer] : '0;
  assign head_mark_pos = (32'(head.buffer) < NumBufs) ? mark_pos_q[head.buffer] : '0;
  assign head_slot = (32'(head.buffer) < NumBufs) ? slot_q[head.buffer] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q <= 1'b0;
      rd_voq_q <= '0;
      rd_meta_q <= '0;
      rd_ends_q <= '0;
      rd_slot_q <= '0;
      rd_keep_q <= '0;
      rd_mark_q <= '0;
    end else begin
      rd_q <= pop;
      if (pop) begin
        for (int b = 0; b < PayloadBytes; b++) rd_keep_q[b] <= 8'(b) < head.meta.fill;
        for (int b = 0; b <= IchLastPos; b++) begin
          rd_mark_q[b] <= 1'b0;
          for (int h = 0; h < CellHeaders; h++) begin
            if (MarkW'(h) < head_mark_cnt && head_mark_pos[h] == 8'(b)) begin
              rd_mark_q[b] <= 1'b1;
            end
          end
        end
        rd_voq_q  <= head.voq;
        rd_meta_q <= head.meta;
        rd_ends_q <= head.ends;
        rd_slot_q <= head_slot;
      end
    end
  end

  // The last lane is wider than the bytes left in the payload.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FrameBits-1:0] frame;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [PayloadBits-1:0] payload;
    for (int k = 0; k < CellLanes; k++) begin
      frame[LaneBits*k+:LaneBits] = (rd_slot_q[k] < 2'(Slots)) ? lane_rdata[rd_slot_q[k]][k] : '0;
    end
    payload = PayloadBits'(frame);
    for (int b = 0; b < PayloadBytes; b++) payload[8*b+:8] = rd_keep_q[b] ? payload[8*b+:8] : 8'd0;
    for (int b = 0; b <= IchLastPos; b++) begin
      if (rd_mark_q[b]) payload[8*b+BadBit] = 1'b1;
    end
    rd_valid_o = rd_q;
    rd_cell_o = '0;
    rd_cell_o.voq = rd_voq_q;
    rd_cell_o.meta = rd_meta_q;
    rd_cell_o.payload = payload;
    ev_pkts_o = rd_q ? rd_ends_q : 3'd0;
  end

  assign rd_busy_o = rd_q;
  assign done_valid_o = pop;
  assign done_buf_o = head.buffer;

  `CHB_ASSERT(a_queue_room, q_cnt_q <= (CqW + 1)'(CloseDepth))
  `CHB_ASSERT(a_send_fill, q_cnt_q != '0 |-> head.meta.fill != '0)
  `CHB_ASSERT(a_mark_room, !mark_over)
  `CHB_ASSERT(a_head_range, q_cnt_q != '0 |-> 32'(head.buffer) < NumBufs)
  for (genvar k = 0; k < CellLanes; k++) begin : g_slot_check
    `CHB_ASSERT(a_slot_range, rd_slot_q[k] < 2'(Slots))
  end
  for (genvar j = 0; j < Slots; j++) begin : g_write_check
    `CHB_ASSERT(a_buffer_range, w_q[j].valid |-> 32'(w_q[j].buffer) < NumBufs)
    `CHB_ASSERT(a_turn, rot_i[j].turn == beat_turn(rot_i[j].pos, rot_i[j].ich_en, rot_i[j].src))
    `CHB_ASSERT(a_op_size, w_q[j].valid |-> 32'(w_q[j].total) <= HostBytes + IchBytes)
    `CHB_ASSERT(a_op_start, w_q[j].valid |-> 32'(w_q[j].pos) <= CellEnd)
    `CHB_ASSERT(a_patch_range, p_q[j].valid |-> 32'(p_q[j].buffer) < NumBufs)
  end

endmodule
