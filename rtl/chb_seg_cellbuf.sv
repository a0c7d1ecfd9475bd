// Segmenter cell storage: cell buffers written at any byte offset, and the close queue.
module chb_seg_cellbuf
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // WRITES AND CLOSES FROM PLACEMENT
  input logic [HostBits-1:0] data_i,
  input seg_wr_t [2:0] wr_i,
  input seg_patch_t [2:0] patch_i,
  input logic [1:0] close_valid_i,
  input seg_close_t [1:0] close_i,
  output logic done_valid_o,
  output logic [BufW-1:0] done_buf_o,

  // CELLS OUT
  output logic rd_valid_o,
  input logic rd_room_i,
  output icell_t rd_cell_o,
  output logic [2:0] ev_pkts_o
);
  `include "chb_assert.svh"

  localparam int unsigned CellEnd = PayloadBytes;
  localparam int unsigned CqW = $clog2(CloseDepth);
  localparam int unsigned BadBit = LenW + PortW + ClassIdW;

  // ROTATED WRITES
  logic [2:0][PayloadBits-1:0] rot_q;
  seg_wr_t [2:0] w_q;
  seg_patch_t [2:0] p_q;
  logic [1:0] c_valid_q;
  seg_close_t [1:0] c_q;

  // STORAGE AND CLOSE QUEUE
  // Packed, so synthesis keeps the buffers in flops rather than looking for a RAM.
  logic [NumBufs-1:0][PayloadBits-1:0] buf_q;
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
      w_q <= '0;
      p_q <= '0;
      c_valid_q <= '0;
      c_q <= '0;
    end else begin
      for (int j = 0; j < 3; j++) begin
        logic [PayloadBits-1:0] value;
        logic [9:0] amount;
        value = wr_i[j].zero ? '0 : PayloadBits'(data_i);
        amount = 10'(wr_i[j].pos) + (wr_i[j].ich_en ? 10'(IchBytes) : 10'd0) +
                 10'(CellEnd) - 10'(wr_i[j].src);
        if (amount >= 10'(CellEnd)) amount = amount - 10'(CellEnd);
        if (amount >= 10'(CellEnd)) amount = amount - 10'(CellEnd);
        value = (value << (8 * int'(amount))) | (value >> (PayloadBits - 8 * int'(amount)));
        if (wr_i[j].ich_en) begin
          value = (value & ~byte_mask(9'(wr_i[j].pos), 9'(wr_i[j].pos) + 9'(IchBytes))) |
              (PayloadBits'(wr_i[j].ich) << (8 * int'(wr_i[j].pos)));
        end
        rot_q[j] <= value;
      end
      w_q <= wr_i;
      p_q <= patch_i;
      c_valid_q <= close_valid_i;
      c_q <= close_i;
    end
  end

  // WRITE
  // A cycle has up to nine targets: each op's head, its spill into the entry's next
  // cell, and a header mark. Targets in one buffer hold disjoint bytes, so each writes
  // the merge of all of them and the order of the writes does not matter.
  localparam int unsigned Targets = 9;
  logic [Targets-1:0] t_valid;
  logic [Targets-1:0][BufW-1:0] t_buf;
  logic [Targets-1:0][PayloadBits-1:0] t_mask;
  logic [Targets-1:0][PayloadBits-1:0] t_value;
  logic [Targets-1:0][PayloadBits-1:0] merged_mask;
  logic [Targets-1:0][PayloadBits-1:0] merged_value;

  always_comb begin
    logic [8:0] end_pos;
    end_pos = '0;
    for (int j = 0; j < 3; j++) begin
      end_pos = 9'(w_q[j].pos) + 9'(w_q[j].total);
      t_valid[2*j] = w_q[j].valid;
      t_buf[2*j] = w_q[j].buffer;
      t_mask[2*j] = byte_mask(9'(w_q[j].pos), (end_pos > 9'(CellEnd)) ? 9'(CellEnd) : end_pos);
      t_valid[2*j+1] = w_q[j].valid && end_pos > 9'(CellEnd);
      t_buf[2*j+1] = w_q[j].spill;
      t_mask[2*j+1] = byte_mask('0, (end_pos > 9'(CellEnd)) ? end_pos - 9'(CellEnd) : 9'd0);
      t_value[2*j] = rot_q[j] & t_mask[2*j];
      t_value[2*j+1] = rot_q[j] & t_mask[2*j+1];
      t_valid[6+j] = p_q[j].valid;
      t_buf[6+j] = p_q[j].buffer;
      t_mask[6+j] = PayloadBits'(1) << (8 * int'(p_q[j].pos) + BadBit);
      t_value[6+j] = t_mask[6+j];
    end
    for (int t = 0; t < Targets; t++) begin
      merged_mask[t]  = '0;
      merged_value[t] = '0;
      for (int u = 0; u < Targets; u++) begin
        if (t_valid[u] && t_buf[u] == t_buf[t]) begin
          merged_mask[t]  = merged_mask[t] | t_mask[u];
          merged_value[t] = merged_value[t] | t_value[u];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Targets; t++) begin
      logic [BufW-1:0] b;
      b = (32'(t_buf[t]) < NumBufs) ? t_buf[t] : '0;
      if (t_valid[t] && 32'(t_buf[t]) < NumBufs)
        buf_q[b] <= (buf_q[b] & ~merged_mask[t]) | merged_value[t];
    end
  end

  // CLOSE QUEUE
  logic pop;
  seg_close_t head;

  assign head = queue_q[q_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_wr_q <= '0;
      q_rd_q <= '0;
      q_cnt_q <= '0;
    end else begin
      logic [CqW-1:0] wr;
      logic [  CqW:0] cnt;
      wr  = q_wr_q;
      cnt = q_cnt_q - (CqW + 1)'(pop);
      for (int c = 0; c < 2; c++) begin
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

  // READ OUT
  always_comb begin
    rd_valid_o = (q_cnt_q != '0) && rd_room_i;
    pop = rd_valid_o;
    rd_cell_o = '0;
    rd_cell_o.voq = head.voq;
    rd_cell_o.meta = head.meta;
    rd_cell_o.payload = buf_q[(32'(head.buffer)<NumBufs)?head.buffer : '0] &
        byte_mask('0, 9'(head.meta.fill));
    done_valid_o = pop;
    done_buf_o = head.buffer;
    ev_pkts_o = rd_valid_o ? head.ends : 3'd0;
  end

  `CHB_ASSERT(a_queue_room, q_cnt_q <= (CqW + 1)'(CloseDepth))
  `CHB_ASSERT(a_send_fill, q_cnt_q != '0 |-> head.meta.fill != '0)

endmodule
