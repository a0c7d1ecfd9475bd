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
  output logic tx_valid_o,
  output logic tx_start_o,
  output logic [BeatBits-1:0] tx_data_o,
  input logic tx_ready_i,
  output logic tx_drop_o
);
  `include "chb_assert.svh"

  localparam int unsigned FifoDepth = 2;
  localparam int unsigned LastBeat = CellBeats - 1;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned TailBytes = PayloadBytes - (CellBeats - 2) * BeatBytes;
  localparam int unsigned TailBits = TailBytes * 8;

  typedef enum logic [1:0] {
    SendIdle,
    SendKeepalive,
    SendControl,
    SendData
  } send_e;

  logic run_q;  // first cycle after reset has passed

  // DATA FIFO
  logic fifo_in_ready;
  logic head_valid;
  logic head_pop;
  txcell_t head;
  logic [$clog2(FifoDepth):0] fifo_count;

  chb_fifo #(
    .T    (txcell_t),
    .Depth(FifoDepth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (data_valid_i && run_q),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (data_cell_i),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    .count_o    (fifo_count)
  );

  assign data_ready_o = fifo_in_ready && run_q;

  // KEEPALIVE TIMER
  logic [15:0] ka_count_q;
  logic ka_due;
  logic ka_pend_q;

  assign ka_due = (cfg_i.keepalive_interval != '0)
      && (ka_count_q >= cfg_i.keepalive_interval - 16'd1);

  // CELL SELECTION
  logic valid_q;
  logic start_q;
  logic [3:0] beat_q;
  logic [NumClasses-1:0] xoff_q;
  logic [4:0] since_ctrl_q;  // data and idle slots since control last took a data slot
  logic advance;
  logic new_cell;
  logic ctrl_owed;
  logic data_ok;
  logic drop;
  logic withdraw;
  send_e send;

  assign advance   = !valid_q || tx_ready_i;
  assign new_cell  = run_q && advance && (!valid_q || (beat_q == 4'(LastBeat)));
  assign ctrl_owed = ({1'b0, since_ctrl_q} + 6'd1) >= {1'b0, cfg_i.ctrl_share};
  assign data_ok   = head_valid && plane_live_i && !xoff_q[head.hdr.cls[ClassW-1:0]];

  always_comb begin
    if (!init_done_i) send = SendIdle;
    else if (ka_pend_q) send = SendKeepalive;
    else if (ctrl_valid_i && ctrl_owed) send = SendControl;
    else if (data_ok) send = SendData;
    else if (ctrl_valid_i) send = SendControl;
    else send = SendIdle;
  end

  // Cells already queued for a plane that left the spray mask are lost with the plane.
  assign drop = run_q && head_valid && !plane_live_i && !withdraw;
  assign head_pop = drop || (new_cell && (send == SendData));
  assign ctrl_ready_o = new_cell && (send == SendControl);
  assign ctrl_owed_o = ctrl_owed;

  // HEADER
  // Each kind of header takes its CRC before the choice of cell, which would otherwise
  // lead from the ports through the CRC into the first beat.
  cell_hdr_t data_hdr;
  cell_hdr_t ctrl_hdr;
  cell_hdr_t keepalive_hdr;
  cell_hdr_t idle_hdr;
  cell_hdr_t hdr;

  always_comb begin
    data_hdr = head.hdr;
    data_hdr.hcrc = crc16_header(data_hdr[BeatBits-1:16]);

    ctrl_hdr = '0;
    ctrl_hdr.src = self_id_i;
    ctrl_hdr.plane = PlaneIdW'(LinkId);
    ctrl_hdr.ctype = CellControl;
    ctrl_hdr.dest = ctrl_cell_i.dest;
    ctrl_hdr.msg_count = ctrl_cell_i.msg_count;
    ctrl_hdr.hcrc = crc16_header(ctrl_hdr[BeatBits-1:16]);

    keepalive_hdr = '0;
    keepalive_hdr.src = self_id_i;
    keepalive_hdr.plane = PlaneIdW'(LinkId);
    keepalive_hdr.ctype = CellKeepalive;
    keepalive_hdr.hcrc = crc16_header(keepalive_hdr[BeatBits-1:16]);

    idle_hdr = '0;
    idle_hdr.src = self_id_i;
    idle_hdr.plane = PlaneIdW'(LinkId);
    idle_hdr.ctype = CellIdle;
    idle_hdr.hcrc = crc16_header(idle_hdr[BeatBits-1:16]);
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

  // A data cell whose first beat the plane has not taken is withdrawn once the plane is
  // down, because it would otherwise leave when the plane returns, long after its flow
  // has skipped its sequence number. It is counted like a queued cell, ahead of them.
  assign withdraw = valid_q && start_q && !built_q && !tx_ready_i && !plane_live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      valid_q <= 1'b0;
      start_q <= 1'b0;
      beat_q <= '0;
      xoff_q <= '0;
      since_ctrl_q <= '1;
      ka_count_q <= '0;
      ka_pend_q <= 1'b0;
      tx_drop_o <= 1'b0;
    end else begin
      run_q <= 1'b1;
      xoff_q <= xoff_i;
      tx_drop_o <= drop || withdraw;

      ka_count_q <= (ka_due || (cfg_i.keepalive_interval == '0)) ? '0 : ka_count_q + 16'd1;
      ka_pend_q <= ka_due || (ka_pend_q && !(new_cell && (send == SendKeepalive)));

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
  `CHB_ASSERT_KNOWN(a_drop_known, tx_drop_o)
  `CHB_ASSERT(a_tx_hold,
              tx_stall && !withdraw |=> tx_valid_o && $stable(tx_data_o) && $stable(tx_start_o))
  `CHB_ASSERT(a_withdraw_start, withdraw |-> tx_start_o && !plane_live_i)
  `CHB_ASSERT(a_tx_continuous, tx_valid_o && !withdraw |=> tx_valid_o)
  `CHB_ASSERT(a_data_in_hold, data_wait |=> data_valid_i && $stable(data_cell_i))
  `CHB_ASSERT(a_ctrl_in_hold, ctrl_wait |=> ctrl_valid_i && $stable(ctrl_cell_i))
  `CHB_ASSERT(a_data_in_ok, data_valid_i |-> data_in_ok)
  `CHB_ASSERT(a_ctrl_in_ok, ctrl_valid_i |-> ctrl_in_ok)
  `CHB_ASSERT(a_data_start_ok, head_pop && !drop |-> data_ok)
  `CHB_ASSERT(a_fifo_count, 32'(fifo_count) <= FifoDepth)
  `CHB_ASSERT(a_ctrl_ready_valid, ctrl_ready_o |-> ctrl_valid_i)
  `CHB_ASSERT(a_ctrl_owed_taken,
              new_cell && ctrl_valid_i && ctrl_owed && init_done_i && !ka_pend_q |-> ctrl_ready_o)
  // Beyond the owed slots and keepalives, a sendable data cell always has the slot.
  `CHB_ASSERT(a_data_not_displaced,
              new_cell && init_done_i && data_ok |-> (send == SendData) || (send == SendKeepalive)
                                                      || ((send == SendControl) && ctrl_owed))

endmodule
