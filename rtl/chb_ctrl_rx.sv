// Control-cell receive: message checks and delivery to the two credit units.
module chb_ctrl_rx
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // CONTROL RECEIVE QUEUE
  input logic cell_valid_i,
  output logic cell_pop_o,
  input ctrl_rx_entry_t cell_i,  // head popped in the previous cycle

  // CREDIT UNITS
  output logic grant_valid_o,
  output ctrl_msg_t grant_msg_o,
  output logic report_valid_o,
  output ctrl_msg_t report_msg_o,
  input logic report_room_i,  // the resequencer has room for every report in flight

  // PAIR RESYNC
  input logic [NumAdapters-1:0] pair_synced_i,
  output logic rsy_valid_o,
  output ctrl_msg_t rsy_msg_o,

  // EVENTS
  output logic [3:0] malformed_o,
  output logic ignored_o  // credit message from a pair in resync
);
  `include "chb_assert.svh"

  localparam int unsigned SlotW = $clog2(MaxMsgs);
  localparam logic [23:0] MaxBacklog = 24'(IngressCells * PayloadBytes);

  typedef enum logic [1:0] {
    Empty,
    Check,
    Deliver
  } state_e;

  function automatic logic message_ok(input ctrl_msg_t m, input logic [AdapterIdW-1:0] src);
    // Only the checked fields of each body are read.
    /* verilator lint_off UNUSEDSIGNAL */
    report_body_t report;
    grant_body_t grant;
    resync_body_t request;
    resync_answer_t answer;
    /* verilator lint_on UNUSEDSIGNAL */
    logic body_ok;
    report  = report_body_t'(m.body);
    grant   = grant_body_t'(m.body);
    request = resync_body_t'(m.body);
    answer  = resync_answer_t'(m.body);
    unique case (m.mtype)
      MsgReport: body_ok = (report.reserved == '0) && (report.backlog <= MaxBacklog);
      MsgGrant: body_ok = (grant.reserved == '0);
      MsgResyncReq:
      body_ok = (request.reserved == '0) && (request.step != StepNone) &&
          (m.cls == '0 || request.single) && !(request.step != StepHello && request.fresh) &&
          !(request.single && (request.step != StepCommit || request.epoch == '0));
      MsgResyncAck: body_ok = (answer.reserved == '0);
      default: body_ok = 1'b0;
    endcase
    return body_ok && (32'(m.cls) < NumClasses) && (m.sender == src)
        && (32'(m.sender) < NumAdapters);
  endfunction

  state_e state_q;
  ctrl_msg_t [MaxMsgs-1:0] msgs_q;
  logic [MaxMsgs-1:0] good_q;
  logic [MaxMsgs-1:0] grant_q;
  logic [MaxMsgs-1:0] report_q;
  logic grant_sent_q;

  // The next cell is popped in the cycle the last message of the current one leaves, and
  // the queue shows it in the checking cycle.
  logic last_deliver;

  assign cell_pop_o = cell_valid_i && ((state_q == Empty) || last_deliver);

  // CHECKS
  ctrl_msg_t [MaxMsgs-1:0] cell_msgs;
  logic count_ok;
  logic [MaxMsgs-1:0] good;
  logic [MaxMsgs-1:0] is_grant;
  logic [MaxMsgs-1:0] is_report;
  logic [3:0] bad_count;

  assign cell_msgs = cell_i.msgs;
  assign count_ok = (cell_i.msg_count != '0) && (cell_i.msg_count <= 4'(MaxMsgs));

  always_comb begin
    bad_count = '0;
    for (int i = 0; i < MaxMsgs; i++) begin
      good[i] = count_ok && (4'(i) < cell_i.msg_count) && message_ok(cell_msgs[i], cell_i.src);
      is_grant[i] = (cell_msgs[i].mtype == MsgGrant);
      is_report[i] = (cell_msgs[i].mtype == MsgReport);
      if (count_ok && 4'(i) < cell_i.msg_count && !good[i]) bad_count = bad_count + 4'd1;
    end
    // A cell with no message or more than fit is dropped as one malformed message.
    if (!count_ok) bad_count = 4'd1;
  end

  // DELIVERY
  logic [SlotW-1:0] slot;
  ctrl_msg_t slot_msg;
  logic slot_is_grant;
  logic slot_is_resync;
  logic slot_synced;
  logic deliver;

  // Grants are spaced by a cycle to leave the credit lane room for departures, and reports
  // fill the cycles between them while the resequencer has room for them. Grants and reports go to different units and may pass each
  // other, but nothing passes a resync message, which can change whether the pair's credit
  // messages are taken.
  logic [MaxMsgs-1:0] before_resync;
  logic [SlotW-1:0] first_slot;
  logic [SlotW-1:0] grant_slot;
  logic [SlotW-1:0] report_slot;
  logic grant_found;
  logic report_found;
  logic report_go;
  logic first_resync;

  always_comb begin
    logic resync_seen;
    resync_seen = 1'b0;
    for (int i = 0; i < MaxMsgs; i++) begin
      before_resync[i] = !resync_seen;
      if (good_q[i] && !grant_q[i] && !report_q[i]) resync_seen = 1'b1;
    end
    first_slot = '0;
    first_resync = 1'b0;
    grant_slot = '0;
    report_slot = '0;
    grant_found = 1'b0;
    report_found = 1'b0;
    for (int i = MaxMsgs - 1; i >= 0; i--) begin
      if (good_q[i]) begin
        first_slot   = SlotW'(i);
        first_resync = !grant_q[i] && !report_q[i];
      end
      if (good_q[i] && grant_q[i] && before_resync[i]) begin
        grant_slot  = SlotW'(i);
        grant_found = 1'b1;
      end
      if (good_q[i] && report_q[i] && before_resync[i]) begin
        report_slot  = SlotW'(i);
        report_found = 1'b1;
      end
    end
    if (first_resync) slot = first_slot;
    else if (grant_found && !grant_sent_q) slot = grant_slot;
    else slot = report_slot;
    report_go = report_found && report_room_i;
    slot_msg = (32'(slot) < MaxMsgs) ? msgs_q[slot] : '0;
    slot_is_grant = (slot_msg.mtype == MsgGrant);
    slot_is_resync = (slot_msg.mtype == MsgResyncReq) || (slot_msg.mtype == MsgResyncAck);
    slot_synced = pair_synced_i[AdapterW'(slot_msg.sender)];
    deliver = (state_q == Deliver) && (first_resync || (grant_found && !grant_sent_q)
        || report_go);
  end

  assign last_deliver = deliver && $onehot(good_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Empty;
      good_q <= '0;
      grant_q <= '0;
      report_q <= '0;
      grant_sent_q <= 1'b0;
      grant_valid_o <= 1'b0;
      grant_msg_o <= '0;
      report_valid_o <= 1'b0;
      report_msg_o <= '0;
      rsy_valid_o <= 1'b0;
      rsy_msg_o <= '0;
      malformed_o <= '0;
      ignored_o <= 1'b0;
    end else begin
      grant_valid_o <= 1'b0;
      report_valid_o <= 1'b0;
      rsy_valid_o <= 1'b0;
      malformed_o <= '0;
      ignored_o <= 1'b0;
      grant_sent_q <= 1'b0;
      unique case (state_q)
        Empty: ;
        Check: begin
          malformed_o <= bad_count;
          good_q <= good;
          grant_q <= is_grant;
          report_q <= is_report;
          state_q <= (good != '0) ? Deliver : Empty;
        end
        Deliver: begin
          if (deliver) begin
            good_q[slot] <= 1'b0;
            if (slot_is_resync) begin
              rsy_valid_o <= 1'b1;
              rsy_msg_o   <= slot_msg;
            end else if (!slot_synced) begin
              ignored_o <= 1'b1;
            end else if (slot_is_grant) begin
              grant_valid_o <= 1'b1;
              grant_msg_o   <= slot_msg;
              grant_sent_q  <= 1'b1;
            end else begin
              report_valid_o <= 1'b1;
              report_msg_o   <= slot_msg;
            end
            if (last_deliver) state_q <= Empty;
          end
        end
        default: state_q <= Empty;
      endcase
      if (cell_pop_o) state_q <= Check;
    end
  end

  // Message storage needs no reset, since good_q covers it.
  always_ff @(posedge clk_i) begin
    if (state_q == Check) msgs_q <= cell_msgs;
  end

  `CHB_ASSERT(a_pop_queued, cell_pop_o |-> cell_valid_i)
  `CHB_ASSERT(a_grant_spaced, deliver && slot_is_grant |-> !grant_sent_q)
  `CHB_ASSERT(a_grant_spacing, grant_valid_o |=> !grant_valid_o)
  `CHB_ASSERT(a_one_message, $onehot0({grant_valid_o, report_valid_o, rsy_valid_o}))
  `CHB_ASSERT_KNOWN(a_cell_valid_known, cell_valid_i)
  `CHB_COVER(c_malformed, malformed_o != '0)
  `CHB_COVER(c_full_cell, state_q == Check && cell_i.msg_count == 4'(MaxMsgs) && good == '1)
  `CHB_COVER(c_report_passes, deliver && !slot_is_grant && grant_found && slot > grant_slot)
  `CHB_COVER(c_report_held, state_q == Deliver && report_found && !report_room_i)

endmodule
