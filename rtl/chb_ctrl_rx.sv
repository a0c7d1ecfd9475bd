// Control-cell receive: message checks and delivery to the two credit units.
module chb_ctrl_rx
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LINKS
  input logic [NumPlanes-1:0] rx_valid_i,
  output logic [NumPlanes-1:0] rx_ready_o,
  input rxcell_t [NumPlanes-1:0] rx_cell_i,

  // CREDIT UNITS
  output logic grant_valid_o,
  output ctrl_msg_t grant_msg_o,
  output logic report_valid_o,
  output ctrl_msg_t report_msg_o,

  // PAIR RESYNC
  input logic [NumAdapters-1:0] pair_synced_i,
  output logic rsy_valid_o,
  output ctrl_msg_t rsy_msg_o,

  // EVENTS
  output logic [3:0] malformed_o,
  output logic ignored_o  // credit message from a pair in resync
);
  `include "chb_assert.svh"

  localparam int unsigned LinkW = (NumPlanes > 1) ? $clog2(NumPlanes) : 1;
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
      body_ok = (request.reserved == '0) && (request.step != StepNone) && (m.cls == '0) &&
          !(request.step != StepHello && request.fresh);
      MsgResyncAck: body_ok = (answer.reserved == '0);
      default: body_ok = 1'b0;
    endcase
    return body_ok && (32'(m.cls) < NumClasses) && (m.sender == src)
        && (32'(m.sender) < NumAdapters);
  endfunction

  state_e state_q;
  logic [LinkW-1:0] link_last_q;
  logic [AdapterIdW-1:0] src_q;
  logic [3:0] count_q;
  ctrl_msg_t [MaxMsgs-1:0] msgs_q;
  logic [MaxMsgs-1:0] good_q;
  logic grant_sent_q;

  // LINK CHOICE
  logic link_found;
  logic [LinkW-1:0] link_pick;
  ctrl_msg_t [MaxMsgs-1:0] pick_msgs;

  chb_ctrl_pick #(
    .Width(NumPlanes)
  ) u_link_pick (
    .req_i  (rx_valid_i),
    .start_i(link_last_q + 1'b1),
    .valid_o(link_found),
    .index_o(link_pick)
  );

  // The next cell is taken in the cycle the last message of the current one leaves.
  logic take_cell;
  logic last_deliver;

  assign take_cell = link_found && ((state_q == Empty) || last_deliver);

  always_comb begin
    rx_ready_o = '0;
    if (take_cell) rx_ready_o[link_pick] = 1'b1;
    for (int i = 0; i < MaxMsgs; i++) begin
      pick_msgs[i] = rx_cell_i[link_pick].payload[MsgBytes*8*i+:MsgBytes*8];
    end
  end

  // CHECKS
  logic count_ok;
  logic [MaxMsgs-1:0] good;
  logic [3:0] bad_count;

  assign count_ok = (count_q != '0) && (count_q <= 4'(MaxMsgs));

  always_comb begin
    bad_count = '0;
    for (int i = 0; i < MaxMsgs; i++) begin
      good[i] = count_ok && (4'(i) < count_q) && message_ok(msgs_q[i], src_q);
      if (count_ok && 4'(i) < count_q && !good[i]) bad_count = bad_count + 4'd1;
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

  always_comb begin
    slot = '0;
    for (int i = MaxMsgs - 1; i >= 0; i--) begin
      if (good_q[i]) slot = SlotW'(i);
    end
    slot_msg = (32'(slot) < MaxMsgs) ? msgs_q[slot] : '0;
    slot_is_grant = (slot_msg.mtype == MsgGrant);
    slot_is_resync = (slot_msg.mtype == MsgResyncReq) || (slot_msg.mtype == MsgResyncAck);
    slot_synced = pair_synced_i[AdapterW'(slot_msg.sender)];
    // Grants are spaced by a cycle to leave the credit lane room for departures.
    deliver = (state_q == Deliver) && !(slot_is_grant && grant_sent_q);
  end

  assign last_deliver = deliver && $onehot(good_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Empty;
      link_last_q <= '0;
      src_q <= '0;
      count_q <= '0;
      good_q <= '0;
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
      if (take_cell) begin
        state_q <= Check;
        link_last_q <= link_pick;
        src_q <= rx_cell_i[link_pick].hdr.src;
        count_q <= rx_cell_i[link_pick].hdr.msg_count;
      end
    end
  end

  // Message storage needs no reset, since good_q covers it.
  always_ff @(posedge clk_i) begin
    if (take_cell) msgs_q <= pick_msgs;
  end

  `CHB_ASSERT(a_one_ready, $onehot0(rx_ready_o))
  `CHB_ASSERT(a_ready_with_valid, (rx_ready_o & ~rx_valid_i) == '0)
  `CHB_ASSERT(a_grant_spacing, grant_valid_o |=> !grant_valid_o)
  `CHB_ASSERT(a_one_message, $onehot0({grant_valid_o, report_valid_o, rsy_valid_o}))
  `CHB_ASSERT_KNOWN(a_rx_valid_known, rx_valid_i)
  `CHB_COVER(c_malformed, malformed_o != '0)
  `CHB_COVER(c_full_cell, state_q == Check && count_q == 4'(MaxMsgs) && good == '1)

endmodule
