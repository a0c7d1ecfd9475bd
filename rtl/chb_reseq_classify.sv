// Classify stage of the resequencer: the outcome of one operation on its context state.
module chb_reseq_classify
  import chb_pkg::*;
  import chb_reseq_pkg::*;
(
  input logic [NumPlanes-1:0] rx_live_i,
  input logic valid_i,
  input op_t op_i,
  input ctx_state_t cur_i,
  input ctx_state_t cur_off_lane_i,  // the same without the lookup lane's forward
  input logic on_lane_i,  // the context is held by the lookup lane
  input logic hit_arrival_i,  // the lane takes this arrival as its hit
  input logic issue_on_lane_i,
  input logic ins_found_i,
  input logic ins_room_i,
  output ctx_state_t ns_o,
  output logic need_lane_o,
  output logic release_o,
  output logic store_o,
  output logic full_o,
  output logic duplicate_o,
  output logic late_o,
  output logic outside_o,
  output logic item_valid_o,
  output rsq_out_t item_o
);

  logic arrival;
  logic [SeqW-1:0] distance;
  logic [SeqW-1:0] base;
  logic [SeqW-1:0] high_offset;
  logic is_late;
  logic is_outside;
  logic is_duplicate;
  logic in_window;
  logic do_release;
  logic do_store;
  logic moved;
  logic new_skip;
  logic jump_here;
  ctx_state_t ns;
  ctx_state_t updated;

  // Report, flush, timer or start on a context state. The functions read only a few
  // fields of the state and the operation.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_state_t control_op(ctx_state_t s, op_t op);
    ctx_state_t r;
    logic [SeqW-1:0] seen;
    r = s;
    seen = s.highest - (s.next - 1'b1);
    case (op.kind)
      OpReport: begin
        if (ahead(op.seq, s.next) && SeqW'(op.seq - s.next) > seen) begin
          r.highest = op.seq - 1'b1;
        end
      end
      OpFlush: begin
        if (ahead(op.seq, s.next)) begin
          if (SeqW'(op.seq - s.next) > seen) r.highest = op.seq - 1'b1;
          r = add_skip(r, op.seq);
        end
      end
      OpTimer: begin
        r.timer = 1'b0;
        if (ahead(s.timer_to, s.next)) begin
          r = add_skip(r, s.timer_to);
        end
      end
      OpStart: begin
        r.start = 1'b0;
      end
      default: ;
    endcase
    return r;
  endfunction

  // The operation sets a skip target.
  function automatic logic control_skip(ctx_state_t s, op_t op);
    return (op.kind == OpFlush && ahead(op.seq, s.next)) ||
        (op.kind == OpTimer && ahead(s.timer_to, s.next));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ARRIVAL OUTCOME
  assign arrival = valid_i && (op_i.kind == OpArrival) && !hit_arrival_i;
  assign distance = op_i.seq - cur_i.next;
  assign base = cur_i.next - 1'b1;
  assign high_offset = cur_i.highest - base;
  assign is_late = distance >= LateFrom;
  assign is_outside = !is_late && (distance >= Window);
  assign is_duplicate = !is_late && !is_outside && ins_found_i;
  assign in_window = arrival && !is_late && !is_outside && !is_duplicate;
  assign do_release = in_window && (distance == '0) && !issue_on_lane_i;
  assign do_store = in_window && !do_release && ins_room_i;

  // NEW STATE
  always_comb begin
    updated = control_op(cur_i, op_i);
    new_skip = control_skip(cur_i, op_i);
    moved = 1'b0;
    if (op_i.kind == OpArrival) begin
      if (do_release) begin
        updated = advance(cur_i);
        moved = 1'b1;
      end else if (do_store) begin
        updated.count = cur_i.count + 1'b1;
        if (distance != '0) begin
          if (SeqW'(op_i.seq - base) > high_offset) updated.highest = op_i.seq;
          if (!op_i.no_evidence) updated.evidence = cur_i.evidence | (NumPlanes'(1) << op_i.plane);
          if (rx_live_i != '0 && (updated.evidence & rx_live_i) == rx_live_i) begin
            updated = add_skip(updated, cur_i.next + 1'b1);
            new_skip = 1'b1;
          end
        end
      end
    end
  end

  // ONE-STEP MOVE
  // A flush or timer of a context with nothing stored sets next expected to its target
  // here, unless the lookup lane holds the context, which then does it on its next
  // compare. Outside the lane a context with nothing stored has no pending skip, so the
  // target is the operation's own. The move is worked out from the state without the
  // lane's forward and with its compares side by side, to keep it off the long path to
  // the context RAM.
  logic [SeqW-1:0] target;
  logic [SeqW-1:0] off_base;
  logic beyond;
  logic restart;
  ctx_state_t moved_state;

  assign target = (op_i.kind == OpFlush) ? op_i.seq : cur_off_lane_i.timer_to;
  assign off_base = cur_off_lane_i.next - 1'b1;
  assign beyond = SeqW'(cur_off_lane_i.highest - off_base) >= SeqW'(target - off_base);
  assign restart = beyond && ((op_i.kind == OpTimer) || !cur_off_lane_i.timer);
  assign jump_here = valid_i && (op_i.kind inside {OpFlush, OpTimer}) && !on_lane_i &&
      ahead(target, cur_off_lane_i.next) && (cur_off_lane_i.count == '0);

  always_comb begin
    moved_state = cur_off_lane_i;
    moved_state.next = target;
    moved_state.highest = beyond ? cur_off_lane_i.highest : target - 1'b1;
    moved_state.evidence = '0;
    moved_state.skip = 1'b0;
    if (op_i.kind == OpTimer) moved_state.timer = 1'b0;
    if (restart) begin
      moved_state.timer = 1'b1;
      moved_state.timer_to = cur_off_lane_i.highest + 1'b1;
    end
  end

  always_comb begin
    ns = updated;

    // a gap without a timer starts one
    if (ns.highest != ns.next - 1'b1 && !ns.timer) begin
      ns.timer = 1'b1;
      ns.timer_to = ns.highest + 1'b1;
    end

    if (jump_here) ns = moved_state;
  end

  assign need_lane_o = valid_i && (ns.count != '0 || ns.skip) &&
      ((new_skip && !jump_here) || moved || op_i.kind == OpStart);

  // ITEM
  always_comb begin
    if (jump_here) begin
      item_o = gap_item(op_i.ctx, target - cur_off_lane_i.next - 1'b1);
    end else begin
      item_o = '0;
      item_o.kind = do_release ? RsqRelease : RsqDrop;
      item_o.ctx = op_i.ctx;
      item_o.handle = op_i.handle;
      item_o.credit_cum = op_i.credit;
    end
  end

  assign item_valid_o = (arrival && !do_store) || jump_here;
  assign ns_o = ns;
  assign release_o = do_release;
  assign store_o = do_store;
  assign full_o = in_window && !do_release && !ins_room_i;
  assign duplicate_o = arrival && is_duplicate;
  assign late_o = arrival && is_late;
  assign outside_o = arrival && is_outside;

endmodule
