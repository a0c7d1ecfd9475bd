// Cell writer: splits good data cells at their packet boundaries into the egress buffer.
module chb_reasm_writer
  import chb_pkg::*;
  import chb_reasm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  // LINK RECEIVE BUFFERS
  input logic [NumPlanes-1:0] cell_valid_i,
  output logic [NumPlanes-1:0] cell_ready_o,
  input rxcell_t [NumPlanes-1:0] cell_i,

  // EGRESS BUFFER
  input logic [NumBanks-1:0] busy_i,
  input logic [NumBanks-1:0] free_valid_i,
  input logic [NumBanks-1:0][IndexW-1:0] free_index_i,
  input logic [NumBanks-1:0][BankCountW-1:0] bank_count_i,
  output logic [NumBanks-1:0] wr_en_o,
  output logic [NumBanks-1:0][GranuleBits-1:0] wr_data_o,
  input logic [GranuleW:0] credit_i,
  output logic [2:0] reserve_o,

  // DESCRIPTORS
  input logic handle_valid_i,
  input logic [HandleW-1:0] handle_i,
  output logic handle_pop_o,
  output logic desc_we_o,
  output logic [HandleW-1:0] desc_handle_o,
  output cell_desc_t desc_o,

  // ARRIVALS TO THE RESEQUENCER
  output logic arr_valid_o,
  input logic arr_ready_i,
  output rsq_arrival_t arr_o,

  output logic no_buffer_o,
  output logic no_handle_o
);
  `include "chb_assert.svh"

  localparam int unsigned RankW = 4;
  localparam int unsigned Last = MaxStarts - 1;

  // The low bits of ich_t, the rest being reserved
  typedef struct packed {
    logic bad;
    logic [ClassIdW-1:0] cls;
    logic [PortW-1:0] port;
    logic [LenW-1:0] len;
  } ich_used_t;

  typedef struct packed {
    logic present;
    logic more;  // another header follows within fill
    logic [7:0] data_at;
    logic [7:0] next_at;
    logic [7:0] bytes;
    pkt_info_t info;
  } start_t;

  // Parse the in-cell header expected at byte at and find where the next one starts.
  function automatic start_t parse_start(input logic [PayloadBits-1:0] payload, input logic wanted,
                                         input logic [7:0] at, input logic [7:0] fill);
    start_t s;
    ich_used_t ich;
    logic [8:0] data_at;
    logic [8:0] avail;
    logic [LenW:0] end_at;
    ich = ich_used_t'(payload >> {at, 3'b000});
    data_at = 9'(at) + 9'd8;
    avail = 9'(fill) - data_at;
    end_at = (LenW + 1)'(data_at) + (LenW + 1)'(ich.len);
    s.present = wanted && (data_at <= 9'(fill));
    s.info = '{len: ich.len, port: ich.port, cls: ich.cls, bad: ich.bad};
    s.data_at = data_at[7:0];
    s.bytes = ((LenW + 1)'(ich.len) <= (LenW + 1)'(avail)) ? ich.len[7:0] : avail[7:0];
    s.next_at = end_at[7:0];
    s.more = s.present && (end_at + (LenW + 1)'(8) <= (LenW + 1)'(fill));
    return s;
  endfunction

  function automatic logic [GranuleBits-1:0] slot_data(
    input logic [PayloadBits-1:0] payload, input logic [7:0] data_at, input logic second);
    logic [2*GranuleBits-1:0] shifted;
    shifted = (2 * GranuleBits)'(payload) >> {data_at, 3'b000};
    return second ? shifted[GranuleBits+:GranuleBits] : shifted[GranuleBits-1:0];
  endfunction

  function automatic logic [RankW-1:0] count_below(input logic [NumSlots-1:0] mask, input int at);
    logic [RankW-1:0] n = '0;
    for (int i = 0; i < NumSlots; i++) if (i < at) n += RankW'(mask[i]);
    return n;
  endfunction

  function automatic logic [BankW:0] count_banks(input logic [NumBanks-1:0] mask);
    logic [BankW:0] n = '0;
    for (int i = 0; i < NumBanks; i++) n += (BankW + 1)'(mask[i]);
    return n;
  endfunction

  function automatic logic strict_order(input logic [NumBanks-1:0][NumBanks-1:0] ahead_of);
    logic ok = 1'b1;
    for (int i = 0; i < NumBanks; i++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (i != b && (ahead_of[i][b] == ahead_of[b][i])) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Cell in the write stage
  typedef struct packed {
    rsq_arrival_t arr;  // handle filled on admission
    logic [PayloadBits-1:0] payload;
    cell_desc_t desc;  // granules filled as they are written
    logic [MaxStarts-1:0][7:0] data_at;
    logic [NumSlots-1:0] need;
    logic [2:0] count;
  } wcell_t;

  // Cell in the header stages
  typedef struct packed {
    cell_hdr_t hdr;
    logic [PayloadBits-1:0] payload;
    logic [7:0] fill;
    logic [7:0] cont_bytes;
    start_t [MaxStarts-1:0] starts;  // found so far
  } parse_t;

  // HEADER STAGES
  // Stage k finds in-cell header k. One header a stage, because the next one's place depends on
  // the length read from this one.
  parse_t [MaxStarts-1:0] p_q;
  logic [MaxStarts-1:0] p_valid_q;
  logic [MaxStarts-1:0] p_advance;
  logic [MaxStarts-1:0] p_free;
  parse_t [MaxStarts-1:0] p_next;
  logic [PlaneW-1:0] rr_q;
  logic [NumPlanes-1:0] waiting_q;  // valid in the last cycle and not taken
  logic grant_found;
  logic [PlaneW-1:0] grant;
  logic offer;
  logic accept;
  wcell_t b_out;
  logic b_out_more;

  // WRITE STAGE
  logic c_room;
  logic c_valid;
  wcell_t c_cell;
  wcell_t [1:0] c_buf_q;
  logic [1:0] c_buf_valid_q;
  logic c_started_q;
  logic c_admitted_q;
  logic [NumSlots-1:0] c_pending_q;
  granule_t [NumSlots-1:0] c_gid_q;
  logic [HandleW-1:0] c_handle_q;
  logic [NumSlots-1:0] pending;
  logic c_done;
  logic fits;
  logic admit_now;
  logic drop_now;
  logic writing;
  logic [NumBanks-1:0] avail;
  logic [BankW-1:0] rotate_q;
  logic [NumBanks-1:0][NumBanks-1:0] ahead_q;  // [i][b]: bank i is taken before bank b
  logic [NumBanks-1:0][NumSlots-1:0] sel;
  logic [NumSlots-1:0] written;
  granule_t [NumSlots-1:0] gid_now;
  granule_t [NumSlots-1:0] gid_all;
  logic [NumSlots-1:0][GranuleBits-1:0] data;
  logic arr_push_ready;
  logic finish;

  // INPUT ARBITRATION
  // The links are picked from the valids of the last cycle, which a link holds until its
  // cell is taken. The ready of a link thus comes from registers, and the cells of the
  // eight links, whose pins lie all around the unit, meet at a select that is known early.
  // A cell on an idle link waits one cycle more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) waiting_q <= '0;
    else waiting_q <= cell_valid_i & ~cell_ready_o;
  end

  always_comb begin
    grant_found = 1'b0;
    grant = rr_q;
    for (int i = 0; i < NumPlanes; i++) begin
      logic [PlaneW-1:0] link;
      link = rr_q + PlaneW'(i);
      if (!grant_found && waiting_q[link]) begin
        grant_found = 1'b1;
        grant = link;
      end
    end
  end

  assign offer = enable_i && p_free[0] && grant_found;
  assign accept = offer && cell_valid_i[grant];

  for (genvar l = 0; l < NumPlanes; l++) begin : g_ready
    assign cell_ready_o[l] = offer && (grant == PlaneW'(l));
  end

  // HEADERS
  always_comb begin
    for (int k = 0; k < MaxStarts; k++) begin
      logic wanted;
      logic [7:0] at;
      p_next[k] = p_q[k];
      if (k == 0) begin
        logic [7:0] fill;
        logic has_offset;
        fill = (p_q[0].hdr.fill > 8'(PayloadBytes)) ? 8'(PayloadBytes) : p_q[0].hdr.fill;
        has_offset = (p_q[0].hdr.first_offset != OffsetNone);
        p_next[0].fill = fill;
        p_next[0].cont_bytes = (has_offset && p_q[0].hdr.first_offset < fill) ?
                               p_q[0].hdr.first_offset : fill;
        wanted = has_offset;
        at = p_q[0].hdr.first_offset;
      end else begin
        wanted = p_q[k].starts[k-1].more;
        at = p_q[k].starts[k-1].next_at;
      end
      p_next[k].starts[k] = parse_start(p_q[k].payload, wanted, at, p_next[k].fill);
    end
  end

  assign b_out_more = p_next[Last].starts[Last].more;

  always_comb begin
    logic [NumPieces-1:0] present;
    logic [NumPieces-1:0][7:0] bytes;
    present[0] = 1'b1;
    bytes[0] = p_next[Last].cont_bytes;
    for (int k = 0; k < MaxStarts; k++) begin
      present[k+1] = p_next[Last].starts[k].present;
      bytes[k+1] = p_next[Last].starts[k].bytes;
    end
    b_out = '0;
    b_out.arr.ctx = {p_next[Last].hdr.src[AdapterW-1:0], p_next[Last].hdr.cls[ClassW-1:0]};
    b_out.arr.seq = p_next[Last].hdr.seq;
    b_out.arr.plane = p_next[Last].hdr.plane[PlaneW-1:0];
    b_out.arr.no_evidence = p_next[Last].hdr.no_evidence;
    b_out.arr.credit_cum = p_next[Last].hdr.credit_cum;
    b_out.payload = p_next[Last].payload;
    b_out.desc.boundary = (p_next[Last].hdr.first_offset != OffsetNone);
    b_out.desc.cont_bad = p_next[Last].hdr.cont_bad;
    b_out.desc.cont.bytes = p_next[Last].cont_bytes;
    for (int k = 0; k < MaxStarts; k++) begin
      b_out.desc.starts += 3'(present[k+1]);
      b_out.desc.info[k] = present[k+1] ? p_next[Last].starts[k].info : '0;
      b_out.desc.piece[k].bytes = present[k+1] ? bytes[k+1] : 8'd0;
      b_out.data_at[k] = p_next[Last].starts[k].data_at;
    end
    for (int k = 0; k < NumPieces; k++) begin
      b_out.need[2*k] = present[k] && (bytes[k] != 8'd0);
      b_out.need[2*k+1] = present[k] && (bytes[k] > 8'(GranuleBytes));
      if (present[k]) b_out.count += 3'(granules_of(bytes[k]));
    end
  end

  // PIPELINE CONTROL
  // The last header stage moves on when the two-entry write stage has room, which is known
  // from registers. The end of a cell's writes therefore never reaches the wide stage registers.
  for (genvar k = 0; k < MaxStarts; k++) begin : g_stage
    if (k == MaxStarts - 1) begin : g_last
      assign p_advance[k] = p_valid_q[k] && c_room;
    end else begin : g_mid
      assign p_advance[k] = p_valid_q[k] && p_free[k+1];
    end
    assign p_free[k] = !p_valid_q[k] || p_advance[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
      p_valid_q <= '0;
    end else begin
      if (accept) rr_q <= grant + 1'b1;
      for (int k = 0; k < MaxStarts; k++) begin
        if (p_free[k]) p_valid_q[k] <= (k == 0) ? accept : p_advance[k-1];
      end
    end
  end

  // The first stage loads on an offer, taken or not, because a stage without a valid cell
  // holds no meaning and the load enable then depends on registers alone.
  always_ff @(posedge clk_i) begin
    if (offer) begin
      p_q[0].hdr <= cell_i[grant].hdr;
      p_q[0].payload <= cell_i[grant].payload;
      p_q[0].fill <= '0;
      p_q[0].cont_bytes <= '0;
      p_q[0].starts <= '0;
    end
    for (int k = 1; k < MaxStarts; k++) if (p_advance[k-1]) p_q[k] <= p_next[k-1];
  end

  // Two cells in registers, the one being written in entry 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_buf_valid_q <= '0;
    end else begin
      logic [1:0] valid;
      valid = c_done ? {1'b0, c_buf_valid_q[1]} : c_buf_valid_q;
      if (p_advance[Last]) begin
        if (!valid[0]) valid[0] = 1'b1;
        else valid[1] = 1'b1;
      end
      c_buf_valid_q <= valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_done) c_buf_q[0] <= c_buf_q[1];
    if (p_advance[Last]) begin
      if (c_done ? !c_buf_valid_q[1] : !c_buf_valid_q[0]) c_buf_q[0] <= b_out;
      else c_buf_q[1] <= b_out;
    end
  end

  assign c_room = !c_buf_valid_q[1];
  assign c_valid = c_buf_valid_q[0];
  assign c_cell = c_buf_q[0];

  // WRITE STAGE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_started_q <= 1'b0;
      c_admitted_q <= 1'b0;
      c_pending_q <= '0;
    end else begin
      if (c_done) begin
        c_started_q <= 1'b0;
        c_admitted_q <= 1'b0;
      end else if (writing) begin
        c_started_q <= 1'b1;
        c_admitted_q <= 1'b1;
        c_pending_q <= pending & ~written;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit_now) c_handle_q <= handle_i;
    for (int s = 0; s < NumSlots; s++) if (written[s]) c_gid_q[s] <= gid_now[s];
  end

  assign pending = c_started_q ? c_pending_q : c_cell.need;

  // ADMISSION
  // A cell is admitted only when the buffer can take all of its granules, so it never stops half
  // written.
  assign fits = (32'(c_cell.count) <= 32'(credit_i));
  assign admit_now = c_valid && !c_admitted_q && fits && handle_valid_i;
  assign drop_now = c_valid && !c_admitted_q && !(fits && handle_valid_i);
  assign writing = c_valid && (c_admitted_q || admit_now);
  assign reserve_o = admit_now ? c_cell.count : 3'd0;
  assign handle_pop_o = admit_now;
  assign no_buffer_o = drop_now && !fits;
  assign no_handle_o = drop_now && fits;

  // BANK ASSIGNMENT
  // The n-th pending granule goes to the n-th usable bank in order of free granules, fullest
  // first, so that no bank runs out while others have room. The order is registered from the
  // counts of the cycle before, so it misses the writes of the last cycle. Banks with equal
  // counts are taken from a start that turns every cycle, which spreads consecutive small
  // packets over the banks so that they can be read in pairs.
  assign avail = free_valid_i & ~busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
      for (int i = 0; i < NumBanks; i++) begin
        for (int b = 0; b < NumBanks; b++) ahead_q[i][b] <= (i < b);
      end
    end else begin
      logic [BankW-1:0] rotate;
      rotate = rotate_q + 1'b1;
      rotate_q <= rotate;
      for (int i = 0; i < NumBanks; i++) begin
        for (int b = 0; b < NumBanks; b++) begin
          ahead_q[i][b] <= (i != b) && ((bank_count_i[i] > bank_count_i[b]) ||
              ((bank_count_i[i] == bank_count_i[b]) &&
               (BankW'(BankW'(i) - rotate) < BankW'(BankW'(b) - rotate))));
        end
      end
    end
  end

  always_comb begin
    sel = '0;
    for (int b = 0; b < NumBanks; b++) begin
      logic [RankW-1:0] bank_rank;
      bank_rank = '0;
      for (int i = 0; i < NumBanks; i++) bank_rank += RankW'(avail[i] && ahead_q[i][b]);
      for (int s = 0; s < NumSlots; s++) begin
        sel[b][s] = writing && avail[b] && pending[s] && (count_below(pending, s) == bank_rank);
      end
    end
  end

  always_comb begin
    written = '0;
    gid_now = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (sel[b][s]) begin
          written[s] = 1'b1;
          gid_now[s] = {free_index_i[b], BankW'(b)};
        end
      end
    end
  end

  // SLOT DATA
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    if (s < 2) begin : g_cont
      assign data[s] = slot_data(c_cell.payload, 8'd0, (s % 2) == 1);
    end else begin : g_start
      assign data[s] = slot_data(c_cell.payload, c_cell.data_at[s/2-1], (s % 2) == 1);
    end
  end

  always_comb begin
    wr_en_o = '0;
    wr_data_o = '0;
    for (int b = 0; b < NumBanks; b++) begin
      wr_en_o[b] = |sel[b];
      for (int s = 0; s < NumSlots; s++) if (sel[b][s]) wr_data_o[b] |= data[s];
    end
  end

  // DESCRIPTOR AND ARRIVAL
  // The last writes are found by counting, in parallel with the bank assignment itself.
  assign finish = writing && (count_below(pending, NumSlots) <= RankW'(count_banks(avail))) &&
                  arr_push_ready;
  assign c_done = drop_now || finish;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) gid_all[s] = written[s] ? gid_now[s] : c_gid_q[s];
    desc_o = c_cell.desc;
    desc_o.cont.g0 = gid_all[0];
    desc_o.cont.g1 = gid_all[1];
    for (int k = 0; k < MaxStarts; k++) begin
      desc_o.piece[k].g0 = gid_all[2*k+2];
      desc_o.piece[k].g1 = gid_all[2*k+3];
    end
  end

  assign desc_we_o = finish;
  assign desc_handle_o = c_admitted_q ? c_handle_q : handle_i;

  rsq_arrival_t arrival;
  logic [1:0] arr_count;

  always_comb begin
    arrival = c_cell.arr;
    arrival.handle = desc_handle_o;
  end

  chb_fifo #(
    .T    (rsq_arrival_t),
    .Depth(2)
  ) u_arrivals (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (finish),
    .in_ready_o (arr_push_ready),
    .in_data_i  (arrival),
    .out_valid_o(arr_valid_o),
    .out_ready_i(arr_ready_i),
    .out_data_o (arr_o),
    .count_o    (arr_count)
  );

  // Packets are at least MinPktBytes long, so a cell never holds a fifth start.
  `CHB_ASSERT(a_four_starts, p_valid_q[Last] |-> !b_out_more)
  `CHB_ASSERT(a_need_range, c_valid |-> 32'(c_cell.count) <= MaxCellGranules)
  `CHB_ASSERT(a_write_avail, (wr_en_o & ~avail) == '0)
  `CHB_ASSERT(a_finish_all_written, finish |-> (pending & ~written) == '0)
  `CHB_ASSERT(a_arr_count, arr_count <= 2'd2)
  `CHB_ASSERT(a_c_order, c_buf_valid_q[1] |-> c_buf_valid_q[0])
  `CHB_ASSERT(a_arr_hold, arr_valid_o && !arr_ready_i |=> arr_valid_o && $stable(arr_o))
  `CHB_ASSERT(a_single_accept, $onehot0(cell_ready_o))
  `CHB_ASSERT(a_offer_held, offer |-> cell_valid_i[grant])
  `CHB_ASSERT(a_bank_order_total, strict_order(ahead_q))
  `CHB_COVER(c_split_write, writing && (pending & ~written) != '0)
  `CHB_COVER(c_five_granules, admit_now && c_cell.count == 3'd5)
  `CHB_COVER(c_no_buffer, no_buffer_o)
  `CHB_COVER(c_no_handle, no_handle_o)
  `CHB_ASSERT_KNOWN(a_ready_known, cell_ready_o)
  `CHB_ASSERT_KNOWN(a_arr_valid_known, arr_valid_o)

endmodule
