// Link receive: frames and checks the cells of one fabric link.
module chb_link_rx
  import chb_pkg::*;
#(
    parameter int unsigned LinkId = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input glb_cfg_t glb_i,
    input logic [AdapterIdW-1:0] self_id_i,
    input logic init_done_i,
    input logic rx_valid_i,
    input logic rx_start_i,
    input logic [BeatBits-1:0] rx_data_i,
    output logic data_valid_o,
    input logic data_ready_i,
    output rxcell_t data_cell_o,
    output logic ctrl_valid_o,
    input logic ctrl_ready_i,
    output rxcell_t ctrl_cell_o,
    output logic reach_valid_o,
    output reach_upd_t reach_o,
    output logic keepalive_o,
    output logic error_o,
    output logic framing_o,
    output logic hdr_crc_o,
    output logic pay_crc_o,
    output logic bad_type_o,
    output logic not_self_o,
    output logic bad_src_o,
    output logic bad_plane_o,
    output logic overrun_o
);
  `include "chb_assert.svh"

  localparam int unsigned Slots = 3;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned LastBeat = CellBeats - 1;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned TailBytes = PayloadBytes - (CellBeats - 2) * BeatBytes;
  localparam int unsigned TailBits = TailBytes * 8;

  typedef enum logic [1:0] {
    SlotFree,
    SlotBusy,  // receiving or being checked
    SlotData,
    SlotCtrl
  } slot_e;

  // FRAMING
  logic in_cell_q;  // a start has been seen and fewer than 16 beats followed
  logic hunt_q;  // beats outside a cell, already counted once
  logic [3:0] count_q;  // index of the next beat of the cell
  logic live_q;  // cell started after init was done
  logic beat;
  logic start_beat;
  logic cont_beat;
  logic junk_beat;
  logic cut;
  logic last_beat;
  logic framing_err;

  assign beat = rx_valid_i;
  assign start_beat = beat && rx_start_i;
  assign cont_beat = beat && !rx_start_i && in_cell_q;
  assign junk_beat = beat && !rx_start_i && !in_cell_q;
  assign cut = start_beat && in_cell_q;
  assign last_beat = cont_beat && (count_q == 4'(LastBeat));
  assign framing_err = (cut && live_q) || (junk_beat && !hunt_q && init_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_cell_q <= 1'b0;
      hunt_q <= 1'b1;
      count_q <= '0;
      live_q <= 1'b0;
    end else begin
      if (start_beat) begin
        in_cell_q <= 1'b1;
        hunt_q <= 1'b0;
        count_q <= 4'd1;
        live_q <= init_done_i;
      end else if (cont_beat) begin
        count_q <= count_q + 4'd1;
        if (last_beat) in_cell_q <= 1'b0;
      end else if (junk_beat) begin
        hunt_q <= 1'b1;
      end
    end
  end

  // HEADER CHECKS
  // Only the checked fields of the arriving header are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cell_hdr_t in_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic routed;
  cell_type_e ctype_q;
  logic hcrc_bad_q;
  logic type_bad_q;
  logic dest_bad_q;
  logic src_bad_q;
  logic plane_bad_q;

  assign in_hdr = cell_hdr_t'(rx_data_i);
  assign routed = (in_hdr.ctype == CellData) || (in_hdr.ctype == CellControl);

  always_ff @(posedge clk_i) begin
    if (start_beat) begin
      ctype_q <= in_hdr.ctype;
      hcrc_bad_q <= crc16_header(rx_data_i[BeatBits-1:16]) != in_hdr.hcrc;
      type_bad_q <= in_hdr.ctype > CellKeepalive;
      dest_bad_q <= routed && (in_hdr.dest != self_id_i);
      src_bad_q <= routed && ({1'b0, in_hdr.src} >= glb_i.adapter_count);
      plane_bad_q <= in_hdr.plane != PlaneIdW'(LinkId);
    end
  end

  // PAYLOAD CRC
  logic [31:0] crc_q;
  logic [31:0] tail_crc;
  logic pay_bad_q;
  logic done_q;  // last beat arrived in the previous cycle

  logic [31:0] beat_crc;
  logic [31:0] tail_step;

  chb_link_crc u_crc (
      .crc_i (crc_q),
      .data_i(rx_data_i),
      .full_o(beat_crc),
      .tail_o(tail_step)
  );

  assign tail_crc = ~tail_step;

  always_ff @(posedge clk_i) begin
    if (start_beat) crc_q <= '1;
    else if (cont_beat) crc_q <= beat_crc;
    if (last_beat) pay_bad_q <= tail_crc != rx_data_i[BeatBits-1:TailBits];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_q <= 1'b0;
    else done_q <= last_beat;
  end

  // VERDICT
  logic verdict;
  logic bad;
  logic good;
  logic needs_slot;
  logic overrun;
  logic [1:0] err_count;

  assign verdict = done_q && live_q;
  assign bad = hcrc_bad_q || pay_bad_q || type_bad_q || dest_bad_q || src_bad_q || plane_bad_q;
  assign good = verdict && !bad;
  assign needs_slot = (ctype_q == CellData) || (ctype_q == CellControl) || (ctype_q == CellFabric);

  // RECEIVE BUFFER
  // Three slots, so a waiting cell has two cell times to leave before a third arrival needs
  // its slot. Two were not enough when the control-cell engine met control cells on every
  // link at once.
  slot_e [Slots-1:0] slot_q;
  slot_e [Slots-1:0] slot_d;
  logic [Slots-1:0][Slots-1:0] before_q;  // [i][j]: slot i was taken before slot j
  logic [Slots-1:0][Slots-1:0] before_d;
  logic [SlotW-1:0] cur_slot_q;
  logic stored_q;  // current cell has a slot
  logic [SlotW-1:0] new_slot;
  logic store;
  logic [SlotW-1:0] data_sel;
  logic [SlotW-1:0] ctrl_sel;
  logic [Slots-1:0] is_data;
  logic [Slots-1:0] is_ctrl;
  cell_hdr_t slot_hdr_q[Slots];
  logic [PayloadBits-1:0] slot_pay_q[Slots];

  assign overrun = good && needs_slot && !stored_q;

  // Oldest waiting cell of each kind
  always_comb begin
    data_sel = '0;
    ctrl_sel = '0;
    for (int s = 0; s < Slots; s++) begin
      logic data_first;
      logic ctrl_first;
      is_data[s] = (slot_q[s] == SlotData);
      is_ctrl[s] = (slot_q[s] == SlotCtrl);
      data_first = 1'b1;
      ctrl_first = 1'b1;
      for (int o = 0; o < Slots; o++) begin
        if (o != s && before_q[o][s] && slot_q[o] == SlotData) data_first = 1'b0;
        if (o != s && before_q[o][s] && slot_q[o] == SlotCtrl) ctrl_first = 1'b0;
      end
      if (is_data[s] && data_first) data_sel = SlotW'(s);
      if (is_ctrl[s] && ctrl_first) ctrl_sel = SlotW'(s);
    end
  end

  assign data_valid_o = (is_data != '0);
  assign ctrl_valid_o = (is_ctrl != '0);
  // Three slots leave one select value unused, so the reads are guarded.
  assign data_cell_o = (32'(data_sel) < Slots) ? rxcell_t
'{hdr: slot_hdr_q[data_sel], payload: slot_pay_q[data_sel]}
      : '0;
  assign ctrl_cell_o = (32'(ctrl_sel) < Slots) ? rxcell_t
'{hdr: slot_hdr_q[ctrl_sel], payload: slot_pay_q[ctrl_sel]}
      : '0;

  always_comb begin
    slot_d = slot_q;
    before_d = before_q;
    new_slot = '0;
    store = 1'b0;

    // Release first, so a slot freed in this cycle can take the next cell.
    if (done_q && stored_q) begin
      if (good && (ctype_q == CellData)) slot_d[cur_slot_q] = SlotData;
      else if (good && (ctype_q == CellControl)) slot_d[cur_slot_q] = SlotCtrl;
      else slot_d[cur_slot_q] = SlotFree;
    end
    if (cut && stored_q) slot_d[cur_slot_q] = SlotFree;
    if (data_valid_o && data_ready_i) slot_d[data_sel] = SlotFree;
    if (ctrl_valid_o && ctrl_ready_i) slot_d[ctrl_sel] = SlotFree;

    // Allocate the lowest free slot, younger than every slot held
    if (start_beat && init_done_i) begin
      for (int s = Slots - 1; s >= 0; s--) begin
        if (slot_d[s] == SlotFree) begin
          store = 1'b1;
          new_slot = SlotW'(s);
        end
      end
      if (store) begin
        slot_d[new_slot] = SlotBusy;
        for (int o = 0; o < Slots; o++) begin
          before_d[new_slot][o] = 1'b0;
          before_d[o][new_slot] = (SlotW'(o) != new_slot);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= {Slots{SlotFree}};
      before_q <= '0;
      cur_slot_q <= '0;
      stored_q <= 1'b0;
    end else begin
      slot_q   <= slot_d;
      before_q <= before_d;
      if (start_beat) begin
        cur_slot_q <= new_slot;
        stored_q   <= store;
      end
    end
  end

  logic [Slots-1:0] pay_write;

  always_comb begin
    for (int s = 0; s < Slots; s++)
    pay_write[s] = cont_beat && stored_q && (cur_slot_q == SlotW'(s));
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (store && (new_slot == SlotW'(s))) slot_hdr_q[s] <= cell_hdr_t'(rx_data_i);
      if (pay_write[s]) begin
        for (int k = 1; k < LastBeat; k++) begin
          if (count_q == 4'(k)) slot_pay_q[s][BeatBits*(k-1)+:BeatBits] <= rx_data_i;
        end
        if (count_q == 4'(LastBeat)) begin
          slot_pay_q[s][BeatBits*(LastBeat-1)+:TailBits] <= rx_data_i[TailBits-1:0];
        end
      end
    end
  end

  // EVENTS
  logic err_pend_q;

  assign err_count = 2'(framing_err) + 2'(verdict && bad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framing_o <= 1'b0;
      hdr_crc_o <= 1'b0;
      pay_crc_o <= 1'b0;
      bad_type_o <= 1'b0;
      not_self_o <= 1'b0;
      bad_src_o <= 1'b0;
      bad_plane_o <= 1'b0;
      overrun_o <= 1'b0;
      keepalive_o <= 1'b0;
      reach_valid_o <= 1'b0;
      error_o <= 1'b0;
      err_pend_q <= 1'b0;
    end else begin
      framing_o <= framing_err;
      hdr_crc_o <= verdict && hcrc_bad_q;
      bad_type_o <= verdict && !hcrc_bad_q && type_bad_q;
      bad_plane_o <= verdict && !hcrc_bad_q && !type_bad_q && plane_bad_q;
      not_self_o <= verdict && !hcrc_bad_q && !type_bad_q && !plane_bad_q && dest_bad_q;
      bad_src_o <= verdict && !hcrc_bad_q && !type_bad_q && !plane_bad_q && !dest_bad_q
          && src_bad_q;
      pay_crc_o <= verdict && !hcrc_bad_q && !type_bad_q && !plane_bad_q && !dest_bad_q
          && !src_bad_q && pay_bad_q;
      overrun_o <= overrun;
      keepalive_o <= good && (ctype_q == CellKeepalive);
      reach_valid_o <= good && (ctype_q == CellFabric) && stored_q;
      // A framing error and a bad cell can meet in one cycle, so the second report waits a cycle.
      error_o <= (err_count != '0) || err_pend_q;
      err_pend_q <= (err_count == 2'd2);
    end
  end

  always_ff @(posedge clk_i) begin
    reach_o.plane <= PlaneW'(LinkId);
    if (32'(cur_slot_q) < Slots) reach_o.reach <= slot_pay_q[cur_slot_q][NumAdapters-1:0];
  end

  // Only the adapter count of the global settings is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_enable;
  assign unused_enable = glb_i.enable;
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  logic [5:0] causes;

  assign causes = {hdr_crc_o, pay_crc_o, bad_type_o, not_self_o, bad_src_o, bad_plane_o};

  `CHB_ASSERT(a_sel_range,
              32'(data_sel) < Slots && 32'(ctrl_sel) < Slots && 32'(cur_slot_q) < Slots)
  `CHB_ASSERT_KNOWN(a_data_valid_known, data_valid_o)
  `CHB_ASSERT_KNOWN(a_ctrl_valid_known, ctrl_valid_o)
  `CHB_ASSERT_KNOWN(a_reach_valid_known, reach_valid_o)
  `CHB_ASSERT_KNOWN(a_rx_valid_known, rx_valid_i)
  `CHB_ASSERT(a_data_hold, data_valid_o && !data_ready_i |=> data_valid_o && $stable(data_cell_o))
  `CHB_ASSERT(a_ctrl_hold, ctrl_valid_o && !ctrl_ready_i |=> ctrl_valid_o && $stable(ctrl_cell_o))
  `CHB_ASSERT(a_data_type, data_valid_o |-> data_cell_o.hdr.ctype == CellData)
  `CHB_ASSERT(a_ctrl_type, ctrl_valid_o |-> ctrl_cell_o.hdr.ctype == CellControl)
  `CHB_ASSERT(a_one_verdict, $onehot0({causes, overrun_o, keepalive_o, reach_valid_o}))
  `CHB_ASSERT(a_err_pend_clear, err_pend_q |-> err_count == '0)
  for (genvar s = 0; s < Slots; s++) begin : g_slot_assert
    `CHB_ASSERT(a_write_busy, pay_write[s] |-> slot_q[s] == SlotBusy)
  end

endmodule
