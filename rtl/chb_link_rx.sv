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
    output logic data_beyond_o,
    output logic check_valid_o,
    output rx_check_t check_o,
    input logic verdict_valid_i,
    input rx_verdict_t verdict_i,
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

  localparam int unsigned DataSlots = 2;
  localparam int unsigned CtrlSlots = 2;
  localparam int unsigned LastBeat = CellBeats - 1;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned TailBytes = PayloadBytes - (CellBeats - 2) * BeatBytes;
  localparam int unsigned TailBits = TailBytes * 8;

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

  // The header CRC is taken from the registered first beat, a cycle later, to keep the
  // receive pins off the CRC tree. The verdict reads it 15 cycles after that.
  logic [BeatBits-1:0] hdr_beat_q;

  always_ff @(posedge clk_i) begin
    hcrc_bad_q <= crc16_header(hdr_beat_q[BeatBits-1:16]) != hdr_beat_q[15:0];
    if (start_beat) begin
      hdr_beat_q <= rx_data_i;
      ctype_q <= in_hdr.ctype;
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
  assign needs_slot = (ctype_q == CellData) || (ctype_q == CellControl);

  // RECEIVE SLOTS
  // Data and control cells have slots of their own, so a control cell never takes the slot
  // a data cell needs. Two slots of a kind let one cell wait a cell time while the next fills.
  logic in_data_q;  // current cell holds a data slot
  logic in_ctrl_q;  // current cell holds a control slot
  logic start_live;
  logic data_start;
  logic ctrl_start;
  logic data_stored;
  logic ctrl_stored;
  logic stored;
  logic slot_keep_data;
  logic slot_keep_ctrl;
  logic slot_free_data;
  logic slot_free_ctrl;
  logic data_taken;
  logic verdict_hit;
  logic ctrl_mark;  // never set, control cells are not checked

  assign start_live = start_beat && init_done_i;
  assign data_start = start_live && (in_hdr.ctype == CellData);
  assign ctrl_start = start_live && (in_hdr.ctype == CellControl);
  assign stored = in_data_q || in_ctrl_q;
  assign overrun = good && needs_slot && !stored;

  always_comb begin
    slot_keep_data = 1'b0;
    slot_keep_ctrl = 1'b0;
    if (in_data_q && good && (ctype_q == CellData)) slot_keep_data = done_q;
    if (in_ctrl_q && good && (ctype_q == CellControl)) slot_keep_ctrl = done_q;
    slot_free_data = in_data_q && ((done_q && !slot_keep_data) || cut);
    slot_free_ctrl = in_ctrl_q && ((done_q && !slot_keep_ctrl) || cut);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_data_q <= 1'b0;
      in_ctrl_q <= 1'b0;
    end else if (start_beat) begin
      in_data_q <= data_stored;
      in_ctrl_q <= ctrl_stored;
    end else if (done_q) begin
      in_data_q <= 1'b0;
      in_ctrl_q <= 1'b0;
    end
  end

  chb_link_rx_slots #(
      .Slots(DataSlots)
  ) u_data_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (data_start),
      .header_i    (rx_data_i),
      .stored_o    (data_stored),
      .beat_i      (cont_beat && in_data_q),
      .beat_index_i(count_q),
      .beat_data_i (rx_data_i),
      .keep_i      (slot_keep_data),
      .free_i      (slot_free_data),
      .mark_i      (verdict_hit && !verdict_i.ok),
      .valid_o     (data_valid_o),
      .ready_i     (data_ready_i),
      .cell_o      (data_cell_o),
      .mark_o      (data_beyond_o)
  );

  chb_link_rx_slots #(
      .Slots(CtrlSlots)
  ) u_ctrl_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (ctrl_start),
      .header_i    (rx_data_i),
      .stored_o    (ctrl_stored),
      .beat_i      (cont_beat && in_ctrl_q),
      .beat_index_i(count_q),
      .beat_data_i (rx_data_i),
      .keep_i      (slot_keep_ctrl),
      .free_i      (slot_free_ctrl),
      .mark_i      (1'b0),
      .valid_o     (ctrl_valid_o),
      .ready_i     (ctrl_ready_i),
      .cell_o      (ctrl_cell_o),
      .mark_o      (ctrl_mark)
  );

  // GRANT CHECK
  // The header of a data cell that took a slot goes to the egress credit scheduler's grant
  // check a cycle after its first beat, and the verdict comes back while the cell still
  // fills, so the check adds no wait in the slot. The tag tells a verdict of a cut cell
  // from one of the cell that replaced it.
  logic check_wait_q;  // verdict of the filling data cell not yet back
  logic [CheckTagW-1:0] check_tag_q;

  assign data_taken = data_start && data_stored;
  assign verdict_hit = verdict_valid_i && check_wait_q && (verdict_i.tag == check_tag_q)
      && !data_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_o <= 1'b0;
      check_wait_q <= 1'b0;
      check_tag_q <= '0;
    end else begin
      check_valid_o <= data_taken;
      if (verdict_hit || (in_data_q && cut)) check_wait_q <= 1'b0;
      if (data_taken) begin
        check_wait_q <= 1'b1;
        check_tag_q <= check_tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_taken) begin
      check_o.tag <= check_tag_q + 1'b1;
      check_o.ctx <= {AdapterW'(in_hdr.src), ClassW'(in_hdr.cls)};
      check_o.credit_cum <= in_hdr.credit_cum;
    end
  end

  // REACHABILITY CAPTURE
  // The bitmap of a fabric cell is kept from its first payload beats, so fabric cells need no slot.
  logic [NumAdapters-1:0] reach_cap_q;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumAdapters; b++) begin
      if (cont_beat && (count_q == 4'(1 + b / BeatBits))) reach_cap_q[b] <= rx_data_i[b%BeatBits];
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
      reach_valid_o <= good && (ctype_q == CellFabric);
      // A framing error and a bad cell can meet in one cycle, so the second report waits a cycle.
      error_o <= (err_count != '0) || err_pend_q;
      err_pend_q <= (err_count == 2'd2);
    end
  end

  always_ff @(posedge clk_i) begin
    reach_o.plane <= PlaneW'(LinkId);
    if (done_q) reach_o.reach <= reach_cap_q;
  end

  // Only the adapter count of the global settings is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_enable;
  assign unused_enable = glb_i.enable;
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  logic [5:0] causes;

  assign causes = {hdr_crc_o, pay_crc_o, bad_type_o, not_self_o, bad_src_o, bad_plane_o};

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
  `CHB_ASSERT(a_one_slot, !(in_data_q && in_ctrl_q))
  `CHB_ASSERT(a_kind_slot, in_data_q |-> ctype_q == CellData)
  `CHB_ASSERT(a_ctrl_kind_slot, in_ctrl_q |-> ctype_q == CellControl)
  `CHB_ASSERT(a_verdict_in_time, slot_keep_data |-> !check_wait_q)
  `CHB_ASSERT(a_no_ctrl_mark, ctrl_valid_o |-> !ctrl_mark)
  `CHB_COVER(c_verdict_stale, verdict_valid_i && !verdict_hit)
  `CHB_COVER(c_beyond, data_valid_o && data_beyond_o)

endmodule
