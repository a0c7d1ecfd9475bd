// Link receive slots of one cell kind, filled and emptied in arrival order.
module chb_link_rx_slots
  import chb_pkg::*;
#(
    parameter int unsigned Slots = 2,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // RECEIVER
    input logic start_i,  // first beat of a cell of this kind
    input logic [BeatBits-1:0] header_i,
    output logic stored_o,  // the starting cell has a slot
    input logic beat_i,  // payload beat of the cell in the newest slot
    input logic [3:0] beat_index_i,
    input logic [BeatBits-1:0] beat_data_i,
    input logic keep_i,  // newest cell passed its checks
    input logic free_i,  // newest cell failed or was cut
    input logic mark_i,  // flag the newest cell, which is still busy

    // CONSUMER
    output logic valid_o,
    input logic ready_i,
    output rxcell_t cell_o,
    output logic mark_o
);
  `include "chb_assert.svh"

  localparam int unsigned LastBeat = CellBeats - 1;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned TailBytes = PayloadBytes - (CellBeats - 2) * BeatBytes;
  localparam int unsigned TailBits = TailBytes * 8;

  typedef enum logic [1:0] {
    SlotFree,
    SlotBusy,  // receiving or being checked
    SlotReady
  } slot_e;

  function automatic logic [SlotW-1:0] next_slot(input logic [SlotW-1:0] s);
    return (32'(s) == Slots - 1) ? '0 : s + 1'b1;
  endfunction

  function automatic logic [SlotW-1:0] prev_slot(input logic [SlotW-1:0] s);
    return (s == '0) ? SlotW'(Slots - 1) : s - 1'b1;
  endfunction

  // SLOT STATE
  // Only the newest cell can be busy, so a failed cell always retracts the write pointer.
  slot_e [Slots-1:0] slot_q;
  slot_e [Slots-1:0] slot_d;
  logic [SlotW-1:0] rd_q;
  logic [SlotW-1:0] rd_d;
  logic [SlotW-1:0] wr_q;
  logic [SlotW-1:0] wr_d;
  logic [SlotW-1:0] newest;
  logic take;

  assign newest = prev_slot(wr_q);
  assign valid_o = (slot_q[rd_q] == SlotReady);
  assign take = valid_o && ready_i;

  always_comb begin
    slot_d = slot_q;
    rd_d = rd_q;
    wr_d = wr_q;

    // Releases first, so a slot freed in this cycle can take the next cell
    if (keep_i) slot_d[newest] = SlotReady;
    if (free_i) begin
      slot_d[newest] = SlotFree;
      wr_d = newest;
    end
    if (take) begin
      slot_d[rd_q] = SlotFree;
      rd_d = next_slot(rd_q);
    end

    stored_o = start_i && (slot_d[wr_d] == SlotFree);
    if (stored_o) begin
      slot_d[wr_d] = SlotBusy;
      wr_d = next_slot(wr_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= {Slots{SlotFree}};
      rd_q <= '0;
      wr_q <= '0;
    end else begin
      slot_q <= slot_d;
      rd_q <= rd_d;
      wr_q <= wr_d;
    end
  end

  // CELL STORAGE
  // Slot contents need no reset, since the slot state covers them.
  cell_hdr_t hdr_q[Slots];
  logic [PayloadBits-1:0] pay_q[Slots];
  logic [Slots-1:0] mark_q;
  logic [SlotW-1:0] fill_slot;

  assign fill_slot = prev_slot(wr_d);

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (mark_i && (newest == SlotW'(s))) mark_q[s] <= 1'b1;
      if (stored_o && (fill_slot == SlotW'(s))) begin
        hdr_q[s] <= cell_hdr_t'(header_i);
        mark_q[s] <= 1'b0;
      end
      if (beat_i && (newest == SlotW'(s))) begin
        for (int k = 1; k < LastBeat; k++) begin
          if (beat_index_i == 4'(k)) pay_q[s][BeatBits*(k-1)+:BeatBits] <= beat_data_i;
        end
        if (beat_index_i == 4'(LastBeat)) begin
          pay_q[s][BeatBits*(LastBeat-1)+:TailBits] <= beat_data_i[TailBits-1:0];
        end
      end
    end
  end

  assign cell_o = (32'(rd_q) < Slots) ? rxcell_t'{hdr: hdr_q[rd_q], payload: pay_q[rd_q]} : '0;
  assign mark_o = (32'(rd_q) < Slots) ? mark_q[rd_q] : 1'b0;

  // ASSERTIONS
  `CHB_ASSERT(a_ptr_range, 32'(rd_q) < Slots && 32'(wr_q) < Slots)
  `CHB_ASSERT(a_keep_busy, keep_i |-> slot_q[newest] == SlotBusy)
  `CHB_ASSERT(a_free_busy, free_i |-> slot_q[newest] == SlotBusy)
  `CHB_ASSERT(a_keep_or_free, !(keep_i && free_i))
  `CHB_ASSERT(a_beat_busy, beat_i |-> slot_q[newest] == SlotBusy)
  `CHB_ASSERT(a_mark_busy, mark_i |-> slot_q[newest] == SlotBusy)
  `CHB_ASSERT(a_hold, valid_o && !ready_i |=> valid_o && $stable(cell_o) && $stable(mark_o))
  `CHB_ASSERT_KNOWN(a_valid_known, valid_o)
  `CHB_COVER(c_all_ready, slot_q == {Slots{SlotReady}})

endmodule
