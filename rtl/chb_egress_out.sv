// Egress output engine: packs granule chunks into lane-aligned segmented host beats.
module chb_egress_out
  import chb_pkg::*;
#(
  localparam int unsigned LaneCountW = $clog2(HostLanes) + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // CHUNKS
  input logic [1:0] chunk_valid_i,
  input chunk_t [1:0] chunk_i,
  output logic chunk_ready_o,

  // HOST TRANSMIT
  output logic host_valid_o,
  input logic host_ready_i,
  output logic [HostBits-1:0] host_data_o,
  output host_tx_seg_t [HostSegs-1:0] host_seg_o,

  // TO THE SCHEDULER
  output logic [1:0] sop_valid_o,
  output host_tx_meta_t [1:0] sop_meta_o,
  output logic [LaneCountW-1:0] sent_lanes_o
);
  `include "chb_assert.svh"

  localparam int unsigned Rows = 8;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned ByteW = $clog2(HostBytes);
  localparam int unsigned PosW = RowW + ByteW + 1;
  localparam int unsigned LaneShift = $clog2(LaneBytes);
  localparam int unsigned SegShift = $clog2(SegLanes * LaneBytes);
  localparam int unsigned LaneIdxW = $clog2(SegLanes);
  localparam int unsigned SegBytes = SegLanes * LaneBytes;
  localparam int unsigned SegLanesW = $clog2(SegLanes + 1);

  typedef logic [PosW-1:0] pos_t;  // byte position in the row ring, with a wrap bit
  typedef logic [RowW:0] row_t;  // row number with a wrap bit

  function automatic pos_t round_up(input pos_t pos, input int unsigned shift);
    pos_t low;
    low = (pos_t'(1) << shift) - 1'b1;
    return (pos + low) & ~low;
  endfunction

  // PLACEMENT
  // Every byte gets a ring position as its chunk is taken, and a packet starts on the
  // lane after the end of the one before. A packet must leave the segment it starts in,
  // so one that would fit in the rest of its segment is moved up to end on the first
  // lane of the next. No segment then holds two starts or two ends, and an end always
  // comes ahead of a start.
  logic run_q;
  pos_t place_pos_q;
  pos_t place_pos_d;
  logic in_pkt_q;
  logic in_pkt_d;
  row_t read_row_q;
  row_t used_rows;
  logic [1:0] take;
  pos_t [1:0] start_pos;
  pos_t [1:0] last_pos;
  logic flush_row;

  assign used_rows = place_pos_q[PosW-1:ByteW] - read_row_q;
  assign chunk_ready_o = run_q && (used_rows <= row_t'(Rows - 3));
  assign take[0] = chunk_ready_o && chunk_valid_i[0];
  assign take[1] = take[0] && chunk_valid_i[1];

  always_comb begin
    pos_t pos;
    pos = place_pos_q;
    in_pkt_d = in_pkt_q;
    for (int k = 0; k < 2; k++) begin
      logic [LaneIdxW-1:0] lane;
      logic [SegLanesW-1:0] pkt_lanes;
      logic fits;
      pos_t after;
      lane = pos[LaneShift+:LaneIdxW];
      pkt_lanes = SegLanesW'((chunk_i[k].meta.len + LenW'(LaneBytes - 1)) >> LaneShift);
      fits = (chunk_i[k].meta.len <= LenW'(SegBytes))
          && ((SegLanesW + 1)'(lane) + (SegLanesW + 1)'(pkt_lanes) <= (SegLanesW + 1)'(SegLanes));
      start_pos[k] = pos;
      if (chunk_i[k].sop && fits) begin
        start_pos[k][LaneShift+:LaneIdxW] = LaneIdxW'(SegLanes + 1 - int'(pkt_lanes));
      end
      last_pos[k] = start_pos[k] + pos_t'(chunk_i[k].bytes) - 1'b1;
      after = last_pos[k] + 1'b1;
      if (chunk_i[k].eop) after = round_up(after, LaneShift);
      if (take[k]) begin
        pos = after;
        in_pkt_d = !chunk_i[k].eop;
      end
    end

    // An open row is closed early only when the input is idle between packets and the
    // reader has nothing else, because closing it wastes the rest of its lanes.
    flush_row = !take[0] && !in_pkt_q && (place_pos_q[ByteW-1:0] != '0)
        && (place_pos_q[PosW-1:ByteW] == read_row_q);
    if (flush_row) pos = {place_pos_q[PosW-1:ByteW] + 1'b1, ByteW'(0)};
    place_pos_d = pos;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      place_pos_q <= '0;
      in_pkt_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      place_pos_q <= place_pos_d;
      in_pkt_q <= in_pkt_d;
    end
  end

  // STARTS TO THE SCHEDULER
  logic [1:0] sop_valid_q;
  host_tx_meta_t [1:0] sop_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sop_valid_q <= '0;
    else sop_valid_q <= {take[1] && chunk_i[1].sop, take[0] && chunk_i[0].sop};
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (take[k] && chunk_i[k].sop) sop_meta_q[k] <= chunk_i[k].meta;
    end
  end

  assign sop_valid_o = sop_valid_q;
  assign sop_meta_o  = sop_meta_q;

  // WRITE STAGE REGISTERS
  logic   [1:0] write_valid_q;
  chunk_t [1:0] write_chunk_q;
  pos_t   [1:0] write_start_q;
  pos_t   [1:0] write_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_valid_q <= '0;
    else write_valid_q <= take;
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (take[k]) begin
        write_chunk_q[k] <= chunk_i[k];
        write_start_q[k] <= start_pos[k];
        write_last_q[k]  <= last_pos[k];
      end
    end
  end

  // ROTATE INTO TWO-ROW WINDOWS
  logic [1:0][2*HostBits-1:0] window_data;
  logic [1:0][2*HostBytes-1:0] window_bytes;
  logic [1:0][2*HostLanes-1:0] window_lanes;
  logic [1:0][RowW-1:0] window_row;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [HostBytes-1:0] byte_mask;
      logic [ByteW-1:0] offset;
      byte_mask = ~({HostBytes{1'b1}} << write_chunk_q[k].bytes);
      offset = write_start_q[k][ByteW-1:0];
      window_data[k] = {{HostBits{1'b0}}, write_chunk_q[k].data} << {offset, 3'b000};
      window_bytes[k] = {{HostBytes{1'b0}}, byte_mask} << offset;
      for (int l = 0; l < 2 * HostLanes; l++) begin
        window_lanes[k][l] = |window_bytes[k][LaneBytes*l+:LaneBytes];
      end
      window_row[k] = write_start_q[k][PosW-2:ByteW];
    end
  end

  // ROW FLAGS
  logic [Rows-1:0][HostLanes-1:0] row_lane_set;

  always_comb begin
    row_lane_set = '0;
    for (int r = 0; r < Rows; r++) begin
      for (int k = 0; k < 2; k++) begin
        for (int h = 0; h < 2; h++) begin
          if (write_valid_q[k] && (RowW'(window_row[k] + RowW'(h)) == RowW'(r))) begin
            row_lane_set[r] = row_lane_set[r] | window_lanes[k][HostLanes*h+:HostLanes];
          end
        end
      end
    end
  end

  // ROW ASSEMBLY
  // The RAM has no byte mask, so the open row is built up in flops and a row is written
  // whole once placement has left it. The chunks of one cycle touch the open row and the
  // two after it, and with padding all three can be finished in one cycle.
  localparam int unsigned Frame = 3;

  row_t done_row_q;
  logic [HostBits-1:0] open_data_q;
  logic [Frame-1:0][HostBits-1:0] frame_data;
  row_t finished_rows;
  logic [1:0] finished;
  logic [Frame-1:0][RowW-1:0] frame_row;

  assign finished_rows = place_pos_q[PosW-1:ByteW] - done_row_q;
  assign finished = finished_rows[1:0];

  always_comb begin
    logic [1:0] frame_start;
    for (int j = 0; j < Frame; j++) begin
      frame_data[j] = (j == 0) ? open_data_q : '0;
      frame_row[j]  = RowW'(done_row_q[RowW-1:0] + RowW'(j));
    end
    for (int k = 0; k < 2; k++) begin
      frame_start = 2'(window_row[k] - done_row_q[RowW-1:0]);
      for (int j = 0; j < Frame; j++) begin
        for (int h = 0; h < 2; h++) begin
          if (write_valid_q[k] && (32'(frame_start) + 32'(h) == 32'(j))) begin
            for (int b = 0; b < HostBytes; b++) begin
              if (window_bytes[k][HostBytes*h+b]) begin
                frame_data[j][8*b+:8] = window_data[k][HostBits*h+8*b+:8];
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    open_data_q <= (finished < 2'(Frame)) ? frame_data[finished] : '0;
  end

  // ROW STORE
  // Rows sit in four RAMs by the low bits of their number, so the three rows finished in
  // one cycle never share a write port.
  localparam int unsigned Banks = 4;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned BankRows = Rows / Banks;

  host_tx_seg_t [Rows-1:0][HostSegs-1:0] row_seg_q;
  logic [Rows-1:0][HostLanes-1:0] row_lanes_q;
  logic load;
  logic [RowW-1:0] read_idx;
  logic [Banks-1:0] bank_we;
  logic [Banks-1:0][RowW-BankW-1:0] bank_waddr;
  logic [Banks-1:0][HostBits-1:0] bank_wdata;
  logic [Banks-1:0][HostBits-1:0] bank_rdata;
  logic [BankW-1:0] out_bank_q;

  assign read_idx = read_row_q[RowW-1:0];

  always_comb begin
    bank_we = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int j = 0; j < Frame; j++) begin
      if (finished > 2'(j)) begin
        bank_we[frame_row[j][BankW-1:0]] = 1'b1;
        bank_waddr[frame_row[j][BankW-1:0]] = frame_row[j][RowW-1:BankW];
        bank_wdata[frame_row[j][BankW-1:0]] = frame_data[j];
      end
    end
  end

  for (genvar g = 0; g < Banks; g++) begin : g_bank
    chb_ram_1r1w #(
      .Words(BankRows),
      .Width(HostBits)
    ) u_rows (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (load && (read_idx[BankW-1:0] == BankW'(g))),
      .rd_addr_i(read_idx[RowW-1:BankW]),
      .rd_data_o(bank_rdata[g]),
      .wr_en_i  (bank_we[g]),
      .wr_addr_i(bank_waddr[g]),
      .wr_data_i(bank_wdata[g])
    );
  end

  // Flags are cleared as a row is read. The writer never reaches an unread row, so a
  // clear and a set of the same row cannot meet in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_seg_q   <= '0;
      row_lanes_q <= '0;
    end else begin
      for (int r = 0; r < Rows; r++) begin
        if (load && read_idx == RowW'(r)) begin
          row_seg_q[r]   <= '0;
          row_lanes_q[r] <= '0;
        end else begin
          row_lanes_q[r] <= row_lanes_q[r] | row_lane_set[r];
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (write_valid_q[k] && write_chunk_q[k].sop) begin
          row_seg_q[window_row[k]][write_start_q[k][SegShift]].sop <= 1'b1;
          row_seg_q[window_row[k]][write_start_q[k][SegShift]].sop_lane <=
              write_start_q[k][LaneShift+:LaneIdxW];
          row_seg_q[window_row[k]][write_start_q[k][SegShift]].meta <= write_chunk_q[k].meta;
        end
        if (write_valid_q[k] && write_chunk_q[k].eop) begin
          row_seg_q[write_last_q[k][PosW-2:ByteW]][write_last_q[k][SegShift]].eop <= 1'b1;
          row_seg_q[write_last_q[k][PosW-2:ByteW]][write_last_q[k][SegShift]].eop_lane <=
              write_last_q[k][LaneShift+:LaneIdxW];
          row_seg_q[write_last_q[k][PosW-2:ByteW]][write_last_q[k][SegShift]].eop_bytes <=
              write_last_q[k][LaneShift-1:0];
        end
      end
    end
  end

  // READ
  // A row is complete once the committed position, which trails placement by the write
  // stage, has left it.
  logic row_done;
  logic out_valid_q;
  host_tx_seg_t [HostSegs-1:0] out_seg_q;
  logic [HostLanes-1:0] out_lanes_q;

  assign row_done = (read_row_q != done_row_q);
  assign load = row_done && (!out_valid_q || host_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_row_q  <= '0;
      read_row_q  <= '0;
      out_valid_q <= 1'b0;
      out_seg_q   <= '0;
      out_lanes_q <= '0;
    end else begin
      done_row_q <= place_pos_q[PosW-1:ByteW];
      if (load) begin
        read_row_q  <= read_row_q + 1'b1;
        out_valid_q <= 1'b1;
        out_seg_q   <= row_seg_q[read_idx];
        out_lanes_q <= row_lanes_q[read_idx];
      end else if (host_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // The RAM read data holds until the next read, so a stalled beat keeps its bytes even
  // when placement has moved on to rewrite that row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_bank_q <= '0;
    else if (load) out_bank_q <= read_idx[BankW-1:0];
  end

  assign host_valid_o = out_valid_q;
  assign host_data_o  = bank_rdata[out_bank_q];
  assign host_seg_o   = out_seg_q;
  assign sent_lanes_o = (out_valid_q && host_ready_i) ? LaneCountW'($countones(out_lanes_q)) : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lanes a beat must fill, walked from the packet state at its first lane
  logic out_in_pkt_q;
  logic beat_ok;
  logic beat_in_pkt;
  logic [HostLanes-1:0] beat_lanes;
  logic [LenW:0] pkt_bytes_q;
  logic [LenW-1:0] pkt_len_q;
  logic [1:0][LenW:0] pkt_bytes_run;

  always_comb begin
    logic in_packet;
    in_packet = out_in_pkt_q;
    beat_ok = 1'b1;
    beat_lanes = '0;
    for (int s = 0; s < HostSegs; s++) begin
      for (int l = 0; l < SegLanes; l++) begin
        if (out_seg_q[s].sop && out_seg_q[s].sop_lane == LaneIdxW'(l)) begin
          if (in_packet) beat_ok = 1'b0;
          in_packet = 1'b1;
        end
        beat_lanes[s*SegLanes+l] = in_packet;
        if (out_seg_q[s].eop && out_seg_q[s].eop_lane == LaneIdxW'(l)) begin
          if (!in_packet) beat_ok = 1'b0;
          in_packet = 1'b0;
        end
      end
    end
    beat_in_pkt = in_packet;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_in_pkt_q <= 1'b0;
    else if (host_valid_o && host_ready_i) out_in_pkt_q <= beat_in_pkt;
  end

  always_comb begin
    logic [LenW:0] count;
    count = pkt_bytes_q;
    for (int k = 0; k < 2; k++) begin
      if (chunk_i[k].sop) count = '0;
      count = count + (LenW + 1)'(chunk_i[k].bytes);
      pkt_bytes_run[k] = count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_bytes_q <= '0;
      pkt_len_q   <= '0;
    end else begin
      if (take[1]) pkt_bytes_q <= pkt_bytes_run[1];
      else if (take[0]) pkt_bytes_q <= pkt_bytes_run[0];
      if (take[1] && chunk_i[1].sop) pkt_len_q <= chunk_i[1].meta.len;
      else if (take[0] && chunk_i[0].sop) pkt_len_q <= chunk_i[0].meta.len;
    end
  end

  logic [LenW-1:0] chunk1_len;
  assign chunk1_len = chunk_i[1].sop ? chunk_i[1].meta.len
                    : (chunk_i[0].sop ? chunk_i[0].meta.len : pkt_len_q);

  `CHB_ASSERT(a_chunk_lane_order, chunk_valid_i[1] |-> chunk_valid_i[0])
  `CHB_ASSERT(a_chunk0_hold, chunk_valid_i[0] && !chunk_ready_o |=> chunk_valid_i[0] && $stable
                             (chunk_i[0]))
  `CHB_ASSERT(a_chunk1_hold, chunk_valid_i[1] && !chunk_ready_o |=> chunk_valid_i[1] && $stable
                             (chunk_i[1]))
  `CHB_ASSERT(a_chunk0_bytes,
              take[0] |-> chunk_i[0].bytes != '0 && chunk_i[0].bytes <= 8'(HostBytes))
  `CHB_ASSERT(a_chunk1_bytes,
              take[1] |-> chunk_i[1].bytes != '0 && chunk_i[1].bytes <= 8'(HostBytes))
  `CHB_ASSERT(a_chunk0_framing, take[0] |-> chunk_i[0].sop == !in_pkt_q)
  `CHB_ASSERT(a_chunk1_framing, take[1] |-> chunk_i[1].sop == chunk_i[0].eop)
  `CHB_ASSERT(
      a_chunk0_length,
      take[0] && chunk_i[0].eop |-> pkt_bytes_run[0] == (LenW + 1)'(chunk_i[0].sop ? chunk_i[0].meta.len : pkt_len_q))
  `CHB_ASSERT(a_chunk1_length,
              take[1] && chunk_i[1].eop |-> pkt_bytes_run[1] == (LenW + 1)'(chunk1_len))
  `CHB_ASSERT(
      a_write_free_rows0,
      write_valid_q[0] |-> row_t'(write_last_q[0][PosW-1:ByteW] - read_row_q) < row_t'(Rows))
  `CHB_ASSERT(
      a_write_free_rows1,
      write_valid_q[1] |-> row_t'(write_last_q[1][PosW-1:ByteW] - read_row_q) < row_t'(Rows))
  `CHB_ASSERT(a_finished_rows, finished_rows <= row_t'(Frame))
  `CHB_ASSERT(a_host_hold, host_valid_o && !host_ready_i |=> host_valid_o && $stable(host_data_o)
                           && $stable(host_seg_o))
  `CHB_ASSERT(a_beat_not_empty, host_valid_o |-> out_lanes_q != '0)
  `CHB_ASSERT(a_beat_rules, host_valid_o |-> beat_ok && beat_lanes == out_lanes_q)
  `CHB_ASSERT(
      a_seg0_end_first,
      host_valid_o && host_seg_o[0].sop && host_seg_o[0].eop |-> host_seg_o[0].eop_lane < host_seg_o[0].sop_lane)
  `CHB_ASSERT(
      a_seg1_end_first,
      host_valid_o && host_seg_o[1].sop && host_seg_o[1].eop |-> host_seg_o[1].eop_lane < host_seg_o[1].sop_lane)
  `CHB_ASSERT(a_chunk0_min_len,
              take[0] && chunk_i[0].sop |-> chunk_i[0].meta.len > LenW'(LaneBytes))
  `CHB_ASSERT(a_chunk1_min_len,
              take[1] && chunk_i[1].sop |-> chunk_i[1].meta.len > LenW'(LaneBytes))
  `CHB_ASSERT_KNOWN(a_host_valid_known, host_valid_o)
  `CHB_ASSERT_KNOWN(a_host_seg_known, host_seg_o)
  `CHB_ASSERT_KNOWN(a_chunk_ready_known, chunk_ready_o)
`endif

endmodule
