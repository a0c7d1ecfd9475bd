// Resequencer cell table: two banks of four hashed ways, a stash, an insert port and a lookup port.
module chb_reseq_table
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // insert side: key read in A0, place chosen and written in A2
  input logic ins_rd_en_i,
  input logic [CtxW-1:0] ins_ctx_i,
  input logic [SeqW-1:0] ins_seq_i,
  output logic ins_found_o,
  output logic ins_room_o,
  input logic ins_wr_en_i,
  input logic [HandleW-1:0] ins_handle_i,
  input logic [31:0] ins_credit_i,
  // lookup side: issued in one cycle, answered and removed in the next
  input logic lk_rd_en_i,
  input logic [CtxW-1:0] lk_ctx_i,
  input logic [SeqW-1:0] lk_seq_i,
  output logic lk_hit_o,
  output logic [HandleW-1:0] lk_handle_o,
  output logic [31:0] lk_credit_o
);
  `include "chb_assert.svh"

  localparam int unsigned Banks = 2;
  localparam int unsigned Ways = 4;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Sets = ReseqEntries / (Banks * Ways);
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned StashEntries = 64;
  localparam int unsigned SlotW = $clog2(StashEntries);

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [SeqW-1:0] seq;
  } key_t;

  typedef struct packed {
    logic [HandleW-1:0] handle;
    logic [31:0] credit;
  } payload_t;

  typedef struct packed {
    key_t key;
    payload_t payload;
  } entry_t;

  typedef struct packed {
    logic stash;
    logic [WayW-1:0] way;
    logic bank;
    logic [SetW-1:0] set;
    logic [SlotW-1:0] slot;
  } loc_t;

  localparam int unsigned KeyW = $bits(key_t);
  localparam int unsigned EntryW = $bits(entry_t);

  // Context bit i lands on set bit SetW-1-(i mod SetW), so the classes of one source, and
  // then its low source bits, move its sequence window by the largest steps.
  function automatic logic [SetW-1:0] set_of(key_t key);
    logic [SetW-1:0] spread;
    spread = '0;
    for (int i = 0; i < CtxW; i++) begin
      spread[SetW-1-(i%SetW)] = spread[SetW-1-(i%SetW)] ^ key.ctx[i];
    end
    return SetW'(key.seq >> 1) ^ spread;
  endfunction

  // LAST INSERT
  // The insert written at the end of the previous cycle, which no RAM read of that cycle
  // could see. Both ports compare with it.
  logic wr_valid_q;
  key_t wr_key_q;
  loc_t wr_loc_q;
  payload_t wr_payload_q;

  // STORAGE
  logic [Banks-1:0][Ways-1:0][Sets-1:0] valid_q;
  logic [StashEntries-1:0] stash_valid_q;
  key_t [StashEntries-1:0] stash_key_q;
  payload_t [StashEntries-1:0] stash_payload_q;

  key_t ins_key;
  key_t lk_key;
  logic [SetW-1:0] ins_set;
  logic [SetW-1:0] lk_set;
  logic [Ways-1:0][KeyW-1:0] ins_rd_data;
  logic [Ways-1:0][EntryW-1:0] lk_rd_data;
  entry_t [Ways-1:0] lk_entries;
  logic wr_en;
  loc_t wr_loc;
  entry_t wr_entry;

  assign ins_key = '{ctx: ins_ctx_i, seq: ins_seq_i};
  assign lk_key = '{ctx: lk_ctx_i, seq: lk_seq_i};
  assign ins_set = set_of(ins_key);
  assign lk_set = set_of(lk_key);

  // Both banks of a way share one RAM, addressed by bank and set, because each port
  // reads one bank a cycle and an insert writes one entry.
  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic table_wr;
    assign table_wr = wr_en && !wr_loc.stash && (wr_loc.way == WayW'(w));

    chb_ram_1r1w #(
        .Words(Banks * Sets),
        .Width(KeyW)
    ) u_insert_copy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ins_rd_en_i),
      .rd_addr_i({ins_seq_i[0], ins_set}),
      .rd_data_o(ins_rd_data[w]),
      .wr_en_i  (table_wr),
      .wr_addr_i({wr_loc.bank, wr_loc.set}),
      .wr_data_i(wr_entry.key)
    );

    chb_ram_1r1w #(
        .Words(Banks * Sets),
        .Width(EntryW)
    ) u_lookup_copy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (lk_rd_en_i),
      .rd_addr_i({lk_seq_i[0], lk_set}),
      .rd_data_o(lk_rd_data[w]),
      .wr_en_i  (table_wr),
      .wr_addr_i({wr_loc.bank, wr_loc.set}),
      .wr_data_i(wr_entry)
    );
  end

  // INSERT A1
  // The stash is compared here and not in A0, to keep it off the operation select. An
  // entry written at the end of A0 is then seen both here and in the last insert.
  logic a1_valid_q;
  key_t a1_key_q;
  logic [SetW-1:0] a1_set_q;
  logic [StashEntries-1:0] a1_stash_match;
  logic [Ways-1:0] a1_busy;
  logic [Ways-1:0] a1_way_match;
  logic a1_found;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      a1_busy[w] = valid_q[a1_key_q.seq[0]][w][a1_set_q];
      // a way written last cycle has a stale tag in this read, and is compared below
      a1_way_match[w] = a1_busy[w] &&
          !(wr_valid_q && !wr_loc_q.stash && wr_loc_q.bank == a1_key_q.seq[0] &&
            wr_loc_q.set == a1_set_q && wr_loc_q.way == WayW'(w)) &&
          (key_t'(ins_rd_data[w]) == a1_key_q);
    end
    for (int i = 0; i < StashEntries; i++) begin
      a1_stash_match[i] = stash_valid_q[i] && (stash_key_q[i] == a1_key_q);
    end
    a1_found = wr_valid_q && (wr_key_q == a1_key_q);
    a1_found = a1_found || (a1_stash_match != '0) || (a1_way_match != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) a1_valid_q <= 1'b0;
    else a1_valid_q <= ins_rd_en_i;
  end

  always_ff @(posedge clk_i) begin
    if (ins_rd_en_i) begin
      a1_key_q <= ins_key;
      a1_set_q <= ins_set;
    end
  end

  // INSERT A2
  logic a2_valid_q;
  key_t a2_key_q;
  logic [SetW-1:0] a2_set_q;
  logic a2_found_q;
  logic [Ways-1:0] a2_busy_q;
  logic [Ways-1:0] busy;
  logic way_room;
  logic [WayW-1:0] free_way;
  logic stash_room;
  logic [SlotW-1:0] stash_free_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) a2_valid_q <= 1'b0;
    else a2_valid_q <= a1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (a1_valid_q) begin
      a2_key_q <= a1_key_q;
      a2_set_q <= a1_set_q;
      a2_found_q <= a1_found;
      a2_busy_q <= a1_busy;
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      busy[w] = a2_busy_q[w] || (wr_valid_q && !wr_loc_q.stash &&
                                 wr_loc_q.bank == a2_key_q.seq[0] && wr_loc_q.set == a2_set_q &&
                                 wr_loc_q.way == WayW'(w));
    end
    way_room = 1'b0;
    free_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!busy[w]) begin
        way_room = 1'b1;
        free_way = WayW'(w);
      end
    end
    stash_room = 1'b0;
    stash_free_slot = '0;
    for (int i = StashEntries - 1; i >= 0; i--) begin
      if (!stash_valid_q[i]) begin
        stash_room = 1'b1;
        stash_free_slot = SlotW'(i);
      end
    end
  end

  assign ins_found_o = a2_found_q || (wr_valid_q && (wr_key_q == a2_key_q));
  assign ins_room_o = way_room || stash_room;

  always_comb begin
    wr_loc.stash = !way_room;
    wr_loc.way = free_way;
    wr_loc.bank = a2_key_q.seq[0];
    wr_loc.set = a2_set_q;
    wr_loc.slot = stash_free_slot;
    wr_entry.key = a2_key_q;
    wr_entry.payload = '{handle: ins_handle_i, credit: ins_credit_i};
  end

  assign wr_en = ins_wr_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wr_valid_q <= 1'b0;
    else wr_valid_q <= wr_en;
  end

  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      wr_key_q <= wr_entry.key;
      wr_loc_q <= wr_loc;
      wr_payload_q <= wr_entry.payload;
    end
  end

  // LOOKUP
  // The stash is compared in the issue cycle and the valid bits are read in the compare
  // cycle, to keep their read off the issue of the next lookup. The valid bit set by the
  // insert written at the end of the issue cycle is left out, so the valid bits agree with
  // the RAM read, and that insert is compared from the last-insert register. The removal
  // at the end of the issue cycle is of another key.
  logic l1_valid_q;
  key_t l1_key_q;
  logic [SetW-1:0] l1_set_q;
  logic [Ways-1:0] l1_valid_bits;
  logic [StashEntries-1:0] l1_stash_match_q;
  logic [Ways-1:0] hit_way;
  logic [WayW-1:0] hit_way_index;
  logic hit_last;
  logic hit_stash;
  payload_t way_payload;
  payload_t stash_payload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) l1_valid_q <= 1'b0;
    else l1_valid_q <= lk_rd_en_i;
  end

  always_ff @(posedge clk_i) begin
    if (lk_rd_en_i) begin
      l1_key_q <= lk_key;
      l1_set_q <= lk_set;
      for (int i = 0; i < StashEntries; i++) begin
        l1_stash_match_q[i] <= stash_valid_q[i] && (stash_key_q[i] == lk_key);
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      l1_valid_bits[w] = valid_q[l1_key_q.seq[0]][w][l1_set_q] &&
          !(wr_valid_q && !wr_loc_q.stash && wr_loc_q.bank == l1_key_q.seq[0] &&
            wr_loc_q.set == l1_set_q && wr_loc_q.way == WayW'(w));
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) lk_entries[w] = entry_t'(lk_rd_data[w]);
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      hit_way[w] = l1_valid_bits[w] && (lk_entries[w].key == l1_key_q);
    end
    hit_way_index = '0;
    way_payload = '0;
    for (int w = 0; w < Ways; w++) begin
      if (hit_way[w]) begin
        hit_way_index = hit_way_index | WayW'(w);
        way_payload = way_payload | lk_entries[w].payload;
      end
    end
    hit_last = wr_valid_q && (wr_key_q == l1_key_q);
    hit_stash = (l1_stash_match_q != '0);
    stash_payload = '0;
    for (int i = 0; i < StashEntries; i++) begin
      if (l1_stash_match_q[i]) stash_payload = stash_payload | stash_payload_q[i];
    end
  end

  assign lk_hit_o = l1_valid_q && (hit_way != '0 || hit_last || hit_stash);

  always_comb begin
    if (hit_last) begin
      lk_handle_o = wr_payload_q.handle;
      lk_credit_o = wr_payload_q.credit;
    end else if (hit_way != '0) begin
      lk_handle_o = way_payload.handle;
      lk_credit_o = way_payload.credit;
    end else begin
      lk_handle_o = stash_payload.handle;
      lk_credit_o = stash_payload.credit;
    end
  end

  // VALID BITS AND STASH
  logic remove;
  logic remove_stash;
  logic remove_bank;
  logic [WayW-1:0] remove_way;
  logic [SetW-1:0] remove_set;
  logic [StashEntries-1:0] remove_slots;

  assign remove = lk_hit_o;

  always_comb begin
    remove_stash = 1'b0;
    remove_bank = l1_key_q.seq[0];
    remove_way = hit_way_index;
    remove_set = l1_set_q;
    remove_slots = '0;
    if (hit_last) begin
      remove_stash = wr_loc_q.stash;
      remove_bank = wr_loc_q.bank;
      remove_way = wr_loc_q.way;
      remove_set = wr_loc_q.set;
      if (wr_loc_q.stash) remove_slots[wr_loc_q.slot] = 1'b1;
    end else if (hit_way == '0) begin
      remove_stash = 1'b1;
      remove_slots = l1_stash_match_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      stash_valid_q <= '0;
    end else begin
      if (remove && !remove_stash) valid_q[remove_bank][remove_way][remove_set] <= 1'b0;
      if (remove && remove_stash) stash_valid_q <= stash_valid_q & ~remove_slots;
      if (wr_en && !wr_loc.stash) valid_q[wr_loc.bank][wr_loc.way][wr_loc.set] <= 1'b1;
      if (wr_en && wr_loc.stash) stash_valid_q[wr_loc.slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en && wr_loc.stash) begin
      stash_key_q[wr_loc.slot] <= wr_entry.key;
      stash_payload_q[wr_loc.slot] <= wr_entry.payload;
    end
  end

  // ASSERTIONS
  logic table_slot_taken;
  logic remove_slot_held;
  logic same_bit;

  assign table_slot_taken = wr_loc.stash ? stash_valid_q[wr_loc.slot] :
      valid_q[wr_loc.bank][wr_loc.way][wr_loc.set];
  assign remove_slot_held = remove_stash ? ((stash_valid_q & remove_slots) == remove_slots) :
      valid_q[remove_bank][remove_way][remove_set];
  assign same_bit = (wr_loc.stash == remove_stash) && (wr_loc.stash ? remove_slots[wr_loc.slot] :
      (wr_loc.bank == remove_bank && wr_loc.way == remove_way && wr_loc.set == remove_set));

  `CHB_ASSERT(a_insert_has_room, wr_en |-> a2_valid_q && ins_room_o && !ins_found_o)
  `CHB_ASSERT(a_insert_slot_free, wr_en |-> !table_slot_taken)
  `CHB_ASSERT(a_remove_slot_held, remove |-> remove_slot_held)
  `CHB_ASSERT(a_one_stash_match, l1_valid_q |-> $onehot0(l1_stash_match_q))
  `CHB_ASSERT(a_one_place, l1_valid_q |-> $onehot0({hit_way, hit_last, hit_stash}))
  `CHB_ASSERT(a_one_way_match, a1_valid_q |-> $onehot0(a1_way_match))
  `CHB_ASSERT(a_no_same_bit, !(wr_en && remove && same_bit))

`ifndef SYNTHESIS
  // OCCUPANCY
  int unsigned occupancy_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) occupancy_q <= 0;
    else occupancy_q <= occupancy_q + 32'(wr_en) - 32'(remove);
  end
  `CHB_ASSERT(a_occupancy, occupancy_q == 32'($countones(valid_q)) + 32'($countones(stash_valid_q)))
`endif

endmodule
