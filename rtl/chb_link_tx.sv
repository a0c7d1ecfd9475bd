// Link transmit: sends one cell every 16 beats on one fabric link.
module chb_link_tx
  import chb_pkg::*;
#(
  parameter int unsigned LinkId = 0
) (
  input logic clk_i,
  input logic rst_ni,
  input link_cfg_t cfg_i,
  input logic [AdapterIdW-1:0] self_id_i,
  input logic init_done_i,
  input logic data_valid_i,
  output logic data_ready_o,
  input txcell_t data_cell_i,
  input logic ctrl_valid_i,
  output logic ctrl_ready_o,
  input ctrl_cell_t ctrl_cell_i,
  output logic ctrl_owed_o,  // the next slot is owed to control
  input logic [NumClasses-1:0] xoff_i,
  input logic plane_live_i,
  input logic [15:0] gap_timeout_i,  // the resequencer's, the same on every adapter
  output logic data_open_o,  // no long PCS stall, data cells can start
  output logic ret_valid_o,
  input logic ret_ready_i,
  output txcell_t ret_cell_o,
  output logic tx_valid_o,
  output logic tx_start_o,
  output logic [BeatBits-1:0] tx_data_o,
  input logic tx_ready_i
);
  `include "chb_assert.svh"

  localparam int unsigned LastBeat = CellBeats - 1;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned TailBytes = PayloadBytes - (CellBeats - 2) * BeatBytes;
  localparam int unsigned TailBits = TailBytes * 8;
  // A data cell whose class stays in xoff this long, or any data cell queued behind a
  // PCS stall this long, is handed back to the spray for another link.
  localparam int unsigned XoffHold = 64;
  localparam int unsigned StallHold = 32;
  localparam int unsigned HoldW = 7;
  localparam int unsigned OfferTurn = 16;  // cycles an untaken offer stands before the other
  // The first cell is delayed so that the cell boundary follows the spray's turn for this
  // link: its push (slot start + 2 + DeqLatency + StampLatency) lands one cycle before the
  // cycle in which the next cell is chosen.
  localparam int unsigned Lead = (2 * LinkId + 2 + DeqLatency + StampLatency) % CellBeats;

  typedef enum logic [1:0] {
    SendIdle,
    SendKeepalive,
    SendControl,
    SendData
  } send_e;

  logic run_q;  // first cycle after reset has passed
  logic [3:0] lead_q;  // cycles left before the first cell

  // DATA QUEUE
  // Two entries, either of which can start. The older one goes first unless its class is
  // in xoff, so a class held by xoff never holds back another class.
  txcell_t [1:0] entry_q;
  logic [1:0] used_q;
  logic older_q;  // the older entry while both are used
  logic [1:0][HoldW-1:0] xoff_wait_q;
  logic [1:0] ok;
  logic [1:0] blocked;
  logic [1:0] start_pop;
  logic [1:0] ret_pop;
  logic [1:0] keep;
  logic [1:0] push_at;
  logic [1:0] back_at;
  logic older;
  logic sel;
  logic push;
  logic put_back;
  logic put_room;
  logic ret_any;
  logic ret_idx;
  logic ret_idx_q;
  logic [4:0] offer_age_q;
  logic offer_keep;
  logic offer_swap;
  logic ret_valid_q;
  txcell_t head;

  assign older = (used_q == 2'b11) ? older_q : used_q[1];
  assign data_ready_o = (used_q != 2'b11) && run_q;
  assign push = data_valid_i && data_ready_o;
  assign push_at = !used_q[0] ? 2'b01 : 2'b10;
  assign put_room = (used_q == 2'b00);
  assign back_at = (used_q == 2'b00) ? 2'b10 : ~used_q;

  // KEEPALIVE TIMER
  logic [15:0] ka_count_q;
  logic ka_due;
  logic ka_pend_q;
  logic ka_yield_q;  // the pending keepalive gave one slot to data
  logic ka_send;
  logic prev_busy_q;  // the last slot but keepalives carried data or control
  logic ctrl_yield;

  assign ka_due = (cfg_i.keepalive_interval != '0)
      && (ka_count_q >= cfg_i.keepalive_interval - 16'd1);

  // CELL SELECTION
  logic valid_q;
  logic start_q;
  logic [3:0] beat_q;
  logic [NumClasses-1:0] xoff_q;
  logic [4:0] since_ctrl_q;  // data and idle slots since control last took a data slot
  logic [HoldW-1:0] stall_q;  // cycles with a beat waiting since a beat last moved
  logic stalled;
  logic advance;
  logic new_cell;
  logic ctrl_owed;
  logic data_ok;
  logic withdraw;
  send_e send;

  assign advance   = !valid_q || tx_ready_i;
  assign new_cell  = run_q && (lead_q == '0) && advance && (!valid_q || (beat_q == 4'(LastBeat)));
  assign ctrl_owed = ({1'b0, since_ctrl_q} + 6'd1) >= {1'b0, cfg_i.ctrl_share};
  assign stalled   = (stall_q == HoldW'(StallHold));
  assign data_open_o = !stalled;

  // Entries offered back to the spray cannot start.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      ok[k] = used_q[k] && plane_live_i && !stalled && !xoff_q[entry_q[k].hdr.cls[ClassW-1:0]]
          && !(ret_valid_q && (ret_idx_q == 1'(k)));
      blocked[k] = used_q[k] && (!plane_live_i || stalled || (xoff_wait_q[k] == HoldW'(XoffHold)));
    end
  end

  assign sel = ok[older] ? older : !older;
  assign head = entry_q[sel];
  assign data_ok = ok[0] || ok[1];

  // A keepalive lets one data cell go first, so that the first cell of a packet on an
  // idle link does not wait a whole slot behind it.
  assign ka_send = ka_pend_q && (ka_yield_q || !data_ok);

  // Owed control lets the first data cell on an idle link go ahead. Slots under load
  // follow a data or control cell, so the control share is kept there.
  assign ctrl_yield = data_ok && !prev_busy_q;

  always_comb begin
    if (!init_done_i) send = SendIdle;
    else if (ka_send) send = SendKeepalive;
    else if (ctrl_valid_i && ctrl_owed && !ctrl_yield) send = SendControl;
    else if (data_ok) send = SendData;
    else if (ctrl_valid_i) send = SendControl;
    else send = SendIdle;
  end

  assign ctrl_ready_o = new_cell && (send == SendControl);
  assign ctrl_owed_o = ctrl_owed;

  // HAND-BACK
  // A blocked entry is offered from a register, so the spray's take never depends on this
  // cycle's choice of cell. The older blocked entry is offered first. An offer the spray
  // leaves standing for OfferTurn cycles gives way to the other blocked entry, because the
  // spray takes no cell whose class no link can carry, and the cell behind it may be one
  // it would take.
  always_comb begin
    start_pop = '0;
    if (new_cell && (send == SendData)) start_pop[sel] = 1'b1;
    ret_pop = '0;
    if (ret_valid_q && ret_ready_i) ret_pop[ret_idx_q] = 1'b1;
    keep = used_q & ~start_pop & ~ret_pop;
    offer_keep = ret_valid_q && blocked[ret_idx_q] && keep[ret_idx_q];
    offer_swap = offer_keep && (offer_age_q == 5'(OfferTurn - 1))
        && blocked[!ret_idx_q] && keep[!ret_idx_q];
    if (offer_swap) ret_idx = !ret_idx_q;
    else if (offer_keep) ret_idx = ret_idx_q;
    else ret_idx = (blocked[older] && keep[older]) ? older : !older;
    ret_any = (blocked & keep) != '0;
  end

  assign ret_valid_o = ret_valid_q;
  assign ret_cell_o  = entry_q[ret_idx_q];

  // NO-EVIDENCE WINDOW
  // A handed-back cell reaches its destination on another plane, behind later cells of its
  // flow, so this plane must show no later cell of the flow until it has arrived. Data cells
  // that start while a cell is on offer, or within one gap timeout after, are flagged so that
  // the destination takes no evidence of loss from them.
  logic [15:0] flag_count_q;
  logic flag_now;

  assign flag_now = ret_valid_q || (flag_count_q != '0);

  // HEADER
  // Each kind of header takes its CRC before the choice of cell, which would otherwise
  // lead from the ports through the CRC into the first beat. The CRC is taken as one XOR
  // tree per bit, because the bit loop of crc16_header was built as a chain of about 30
  // gates behind the entry select and missed the clock in the whole block.
  localparam int unsigned HdrBits = BeatBits - 16;

  function automatic logic [15:0][HdrBits-1:0] header_matrix();
    logic [15:0][HdrBits-1:0] matrix;
    for (int j = 0; j < HdrBits; j++) begin
      logic [15:0] column;
      column = crc16_header(HdrBits'(1) << j) ^ crc16_header('0);
      for (int i = 0; i < 16; i++) matrix[i][j] = column[i];
    end
    return matrix;
  endfunction

  localparam logic [15:0][HdrBits-1:0] HeaderMatrix = header_matrix();
  localparam logic [15:0] HeaderBase = crc16_header('0);

  function automatic logic [15:0] header_crc(input logic [HdrBits-1:0] bits);
    logic [15:0] crc;
    for (int i = 0; i < 16; i++) crc[i] = HeaderBase[i] ^ (^(bits & HeaderMatrix[i]));
    return crc;
  endfunction

  cell_hdr_t data_hdr;
  cell_hdr_t ctrl_hdr;
  cell_hdr_t keepalive_hdr;
  cell_hdr_t idle_hdr;
  cell_hdr_t hdr;

  always_comb begin
    data_hdr = head.hdr;
    data_hdr.no_evidence = flag_now;
    data_hdr.hcrc = header_crc(data_hdr[BeatBits-1:16]);

    ctrl_hdr = '0;
    ctrl_hdr.src = self_id_i;
    ctrl_hdr.plane = PlaneIdW'(LinkId);
    ctrl_hdr.ctype = CellControl;
    ctrl_hdr.dest = ctrl_cell_i.dest;
    ctrl_hdr.msg_count = ctrl_cell_i.msg_count;
    ctrl_hdr.hcrc = header_crc(ctrl_hdr[BeatBits-1:16]);

    keepalive_hdr = '0;
    keepalive_hdr.src = self_id_i;
    keepalive_hdr.plane = PlaneIdW'(LinkId);
    keepalive_hdr.ctype = CellKeepalive;
    keepalive_hdr.hcrc = header_crc(keepalive_hdr[BeatBits-1:16]);

    idle_hdr = '0;
    idle_hdr.src = self_id_i;
    idle_hdr.plane = PlaneIdW'(LinkId);
    idle_hdr.ctype = CellIdle;
    idle_hdr.hcrc = header_crc(idle_hdr[BeatBits-1:16]);
  end

  always_comb begin
    unique case (send)
      SendData: hdr = data_hdr;
      SendControl: hdr = ctrl_hdr;
      SendKeepalive: hdr = keepalive_hdr;
      default: hdr = idle_hdr;
    endcase
  end

  // BEAT PIPELINE
  logic [PayloadBits-1:0] rest_q;  // payload not yet sent, next beat in the low bits
  logic [31:0] trailer_q;
  logic built_q;  // payload CRC computed here rather than carried
  logic [31:0] crc_q;
  logic [BeatBits-1:0] data_q;
  logic [31:0] tail_crc;

  logic [31:0] beat_crc;
  logic [31:0] tail_step;

  chb_link_crc u_crc (
    .crc_i (crc_q),
    .data_i(rest_q[BeatBits-1:0]),
    .full_o(beat_crc),
    .tail_o(tail_step)
  );

  assign tail_crc = ~tail_step;

  // A data cell whose first beat has not been taken is withdrawn once the plane is down or
  // the PCS has stalled for StallHold cycles, and put back as the older entry to be handed
  // back like a queued cell. It waits for both entries to be free, because the spray may
  // have a push on the way into the one that data_ready_o last showed free. Until then the
  // beat stays on offer and may still be taken.
  assign withdraw = valid_q && start_q && !built_q && !tx_ready_i && (!plane_live_i || stalled)
      && put_room;
  assign put_back = withdraw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      lead_q <= 4'(Lead);
      used_q <= '0;
      older_q <= 1'b0;
      xoff_wait_q <= '0;
      ret_valid_q <= 1'b0;
      offer_age_q <= '0;
      ret_idx_q <= 1'b0;
      flag_count_q <= '0;
      stall_q <= '0;
      valid_q <= 1'b0;
      start_q <= 1'b0;
      beat_q <= '0;
      xoff_q <= '0;
      since_ctrl_q <= '1;
      ka_count_q <= '0;
      ka_pend_q <= 1'b0;
      ka_yield_q <= 1'b0;
      prev_busy_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (run_q && (lead_q != '0)) lead_q <= lead_q - 4'd1;
      xoff_q <= xoff_i;

      // queue state
      used_q <= keep | (push ? push_at : '0) | (put_back ? back_at : '0);
      if (put_back) older_q <= back_at[1];
      else if (keep == 2'b01) older_q <= 1'b0;
      else if (keep == 2'b10) older_q <= 1'b1;
      else if (keep == 2'b00) older_q <= push_at[1];
      ret_valid_q <= ret_any;
      ret_idx_q <= ret_idx;
      if (!offer_keep || offer_swap) offer_age_q <= '0;
      else if (offer_age_q != 5'(OfferTurn - 1)) offer_age_q <= offer_age_q + 5'd1;
      if (ret_valid_q) flag_count_q <= gap_timeout_i;
      else if (flag_count_q != '0) flag_count_q <= flag_count_q - 16'd1;
      for (int k = 0; k < 2; k++) begin
        if (!keep[k] || !xoff_q[entry_q[k].hdr.cls[ClassW-1:0]]) xoff_wait_q[k] <= '0;
        else if (xoff_wait_q[k] != HoldW'(XoffHold)) xoff_wait_q[k] <= xoff_wait_q[k] + 1'b1;
      end
      if (valid_q && tx_ready_i) stall_q <= '0;
      else if (valid_q && !stalled) stall_q <= stall_q + 1'b1;

      ka_count_q <= (ka_due || (cfg_i.keepalive_interval == '0)) ? '0 : ka_count_q + 16'd1;
      ka_pend_q <= ka_due || (ka_pend_q && !(new_cell && (send == SendKeepalive)));
      if (new_cell && (send == SendKeepalive)) ka_yield_q <= 1'b0;
      else if (new_cell && init_done_i && ka_pend_q) ka_yield_q <= 1'b1;
      if (new_cell && (send != SendKeepalive))
        prev_busy_q <= (send == SendData) || (send == SendControl);

      if (withdraw) begin
        valid_q <= 1'b0;
        start_q <= 1'b0;
      end else if (new_cell) begin
        valid_q <= 1'b1;
        start_q <= 1'b1;
        beat_q  <= '0;
        // Keepalive slots are outside the control share. A control cell in a slot that
        // no data cell could use leaves the owed slot in place, so control that comes soon
        // after does not wait a whole share period.
        if ((send == SendControl) && data_ok) since_ctrl_q <= '0;
        else if (((send == SendData) || (send == SendIdle)) && (since_ctrl_q != '1))
          since_ctrl_q <= since_ctrl_q + 5'd1;
      end else if (advance && valid_q) begin
        start_q <= 1'b0;
        beat_q  <= beat_q + 4'd1;
      end
    end
  end

  // QUEUE STORAGE
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (push && push_at[k]) entry_q[k] <= data_cell_i;
      else if (put_back && back_at[k]) begin
        entry_q[k].hdr <= cell_hdr_t'(data_q);
        entry_q[k].hdr.no_evidence <= 1'b0;  // set again at each start
        entry_q[k].payload <= rest_q;
        entry_q[k].pcrc <= trailer_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_cell) begin
      data_q <= hdr;
      crc_q <= '1;
      built_q <= (send != SendData);
      trailer_q <= head.pcrc;
      unique case (send)
        SendData: rest_q <= head.payload;
        SendControl: rest_q <= ctrl_cell_i.payload;
        default: rest_q <= '0;
      endcase
    end else if (advance && valid_q) begin
      if (beat_q == 4'(LastBeat - 1)) begin
        data_q <= {built_q ? tail_crc : trailer_q, rest_q[TailBits-1:0]};
      end else begin
        data_q <= rest_q[BeatBits-1:0];
      end
      crc_q  <= beat_crc;
      rest_q <= rest_q >> BeatBits;
    end
  end

  assign tx_valid_o = valid_q;
  assign tx_start_o = start_q;
  assign tx_data_o  = data_q;

  // ASSERTIONS
  logic tx_stall;
  logic data_wait;
  logic ctrl_wait;
  logic data_in_ok;
  logic ctrl_in_ok;

  assign tx_stall = tx_valid_o && !tx_ready_i;
  assign data_wait = data_valid_i && !data_ready_o;
  assign ctrl_wait = ctrl_valid_i && !ctrl_ready_o;
  assign data_in_ok = (data_cell_i.hdr.ctype == CellData)
      && (data_cell_i.hdr.plane == PlaneIdW'(LinkId)) && (32'(data_cell_i.hdr.cls) < NumClasses);
  assign ctrl_in_ok = (ctrl_cell_i.msg_count != '0) && (32'(ctrl_cell_i.msg_count) <= MaxMsgs);

  `CHB_ASSERT_KNOWN(a_tx_valid_known, tx_valid_o)
  `CHB_ASSERT_KNOWN(a_data_ready_known, data_ready_o)
  `CHB_ASSERT_KNOWN(a_ctrl_ready_known, ctrl_ready_o)
  `CHB_ASSERT_KNOWN(a_ret_valid_known, ret_valid_o)
  `CHB_ASSERT(a_tx_hold,
              tx_stall && !withdraw |=> tx_valid_o && $stable(tx_data_o) && $stable(tx_start_o))
  `CHB_ASSERT(a_withdraw_start, withdraw |-> tx_start_o && (!plane_live_i || stalled))
  `CHB_ASSERT(a_tx_continuous, tx_valid_o && !withdraw |=> tx_valid_o)
  `CHB_ASSERT(a_data_in_hold, data_wait |=> data_valid_i && $stable(data_cell_i))
  `CHB_ASSERT(a_ctrl_in_hold, ctrl_wait |=> ctrl_valid_i && $stable(ctrl_cell_i))
  `CHB_ASSERT(a_data_in_ok, data_valid_i |-> data_in_ok)
  `CHB_ASSERT(a_ctrl_in_ok, ctrl_valid_i |-> ctrl_in_ok)
  `CHB_ASSERT(a_data_start_ok, start_pop != '0 |-> data_ok)
  `CHB_ASSERT(a_ret_used, ret_valid_o |-> used_q[ret_idx_q])
  `CHB_ASSERT(a_pop_once, (start_pop & ret_pop) == '0)
  `CHB_ASSERT(a_put_back_room, put_back |-> push_at != back_at || !push)
  `CHB_ASSERT(a_ctrl_ready_valid, ctrl_ready_o |-> ctrl_valid_i)
  `CHB_ASSERT(a_ctrl_owed_taken,
              new_cell && ctrl_valid_i && ctrl_owed && init_done_i && !ka_send && !ctrl_yield
              |-> ctrl_ready_o)
  // Beyond the owed slots and keepalives, a sendable data cell always has the slot.
  `CHB_ASSERT(a_data_not_displaced,
              new_cell && init_done_i && data_ok |-> (send == SendData) || (send == SendKeepalive)
                                                      || ((send == SendControl) && ctrl_owed))

endmodule
