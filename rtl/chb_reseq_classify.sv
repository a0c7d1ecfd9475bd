// Classify stage of the resequencer: the outcome of one operation on its context state.
module chb_reseq_classify
  import chb_pkg::*;
  import chb_reseq_pkg::*;
(
  input logic [NumPlanes-1:0] rx_live_i,
  input logic valid_i,
  input op_t op_i,
  input ctx_state_t cur_i,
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
  ctx_state_t skipped;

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
    skipped = cur_i;
    new_skip = 1'b0;
    moved = 1'b0;
    case (op_i.kind)
      OpArrival: begin
        if (do_release) begin
          skipped = advance(cur_i);
          moved = 1'b1;
        end else if (do_store) begin
          skipped.count = cur_i.count + 1'b1;
          if (distance != '0) begin
            if (SeqW'(op_i.seq - base) > high_offset) skipped.highest = op_i.seq;
            skipped.evidence = cur_i.evidence | (NumPlanes'(1) << op_i.plane);
            if (rx_live_i != '0 && (skipped.evidence & rx_live_i) == rx_live_i) begin
              skipped = add_skip(skipped, cur_i.next + 1'b1);
              new_skip = 1'b1;
            end
          end
        end
      end
      OpReport: begin
        if (ahead(op_i.seq, cur_i.next) && SeqW'(op_i.seq - cur_i.next) > high_offset) begin
          skipped.highest = op_i.seq - 1'b1;
        end
      end
      OpFlush: begin
        if (ahead(op_i.seq, cur_i.next)) begin
          if (SeqW'(op_i.seq - cur_i.next) > high_offset) skipped.highest = op_i.seq - 1'b1;
          skipped = add_skip(skipped, op_i.seq);
          new_skip = 1'b1;
        end
      end
      OpTimer: begin
        skipped.timer = 1'b0;
        if (ahead(cur_i.timer_to, cur_i.next)) begin
          skipped = add_skip(skipped, cur_i.timer_to);
          new_skip = 1'b1;
        end
      end
      OpStart: begin
        skipped.start = 1'b0;
      end
      default: ;
    endcase
  end

  // A skip of a context with nothing stored sets next expected here in one step, unless
  // the lookup lane holds the context, which then does it on its next compare.
  assign jump_here = valid_i && (op_i.kind != OpArrival) && !on_lane_i && skipped.skip &&
      (skipped.count == '0);

  always_comb begin
    ns = jump_here ? jump(skipped) : skipped;

    // a gap without a timer starts one
    if (ns.highest != ns.next - 1'b1 && !ns.timer) begin
      ns.timer = 1'b1;
      ns.timer_to = ns.highest + 1'b1;
    end
  end

  assign need_lane_o = valid_i && (ns.count != '0 || ns.skip) &&
      ((new_skip && !jump_here) || moved || op_i.kind == OpStart);

  // ITEM
  always_comb begin
    if (jump_here) begin
      item_o = gap_item(op_i.ctx, skipped.skip_to - cur_i.next - 1'b1);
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
