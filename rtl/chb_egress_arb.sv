// Egress packet scheduler: strict and DWRR classes per port, shaped round robin over ports.
module chb_egress_arb
  import chb_pkg::*;
#(
  localparam int unsigned LaneCountW = $clog2(HostLanes) + 1
) (
  input logic clk_i,
  input logic rst_ni,
  input egr_cfg_t cfg_i,
  input logic [NumPorts-1:0] pause_i,

  // PACKETS ANNOUNCED AND REQUESTED
  input logic [1:0] pkt_enq_valid_i,
  input logic [1:0][QueueW-1:0] pkt_enq_queue_i,
  output logic [1:0] pkt_req_valid_o,
  output logic [1:0][QueueW-1:0] pkt_req_queue_o,
  input logic pkt_req_ready_i,
  input logic [NumQueues-1:0][PktLanesW-1:0] pkt_lanes_max_i,

  // FROM THE OUTPUT ENGINE
  input logic [1:0] sop_valid_i,
  input host_tx_meta_t [1:0] sop_meta_i,
  input logic [LaneCountW-1:0] sent_lanes_i
);
  `include "chb_assert.svh"

  localparam int unsigned CountW = GranuleW + 1;
  localparam int unsigned DeficitW = 20;
  localparam int unsigned QuantumShift = 8;  // class_weight counts 256-byte units
  localparam int unsigned BucketW = 26;
  localparam int unsigned RateShift = 6;  // port_rate counts 1/64 byte per cycle
  localparam int unsigned BucketCap = GrantBytes << RateShift;
  localparam int unsigned ReqLatency = 8;  // request to first chunk, at most
  localparam int unsigned UnknownMax = 2 * (ReqLatency + 2);
  localparam int unsigned UnknownW = $clog2(UnknownMax + 1);
  localparam int unsigned AheadW = 17;
  localparam int unsigned BudgetLanes = (PauseBound - ReqLatency - 16) * HostLanes;
  localparam int unsigned PendDepth = 32;
  localparam int unsigned PendW = $clog2(PendDepth);

  typedef logic signed [DeficitW-1:0] deficit_t;
  typedef logic signed [BucketW-1:0] bucket_t;

  // QUEUE STATE
  logic [NumQueues-1:0][CountW-1:0] count_q;
  deficit_t [NumQueues-1:0] deficit_q;
  logic [NumPorts-1:0][ClassW-1:0] dwrr_ptr_q;
  bucket_t [NumPorts-1:0] bucket_q;
  logic [PortW-1:0] rr_ptr_q;
  logic [NumPorts-1:0] pause_q;
  logic [1:0] req_valid_q;
  logic [1:0][QueueW-1:0] req_queue_q;

  // CLASS SETTINGS
  // Registered so that no path from the configuration registers enters the decision.
  logic [NumClasses-1:0][DeficitW-1:0] quantum;
  deficit_t [NumClasses-1:0] neg_quantum;
  logic [NumClasses-1:0] strict;
  logic [NumPorts-1:0][13:0] port_rate;
  logic [NumClasses-1:0][DeficitW-1:0] quantum_d;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [7:0] weight;
      weight = (cfg_i.class_weight[c] == '0) ? 8'd1 : cfg_i.class_weight[c];
      quantum_d[c] = DeficitW'(weight) << QuantumShift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum <= '0;
      neg_quantum <= '0;
      strict <= '0;
      port_rate <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        quantum[c] <= quantum_d[c];
        neg_quantum[c] <= -deficit_t'(quantum_d[c]);
      end
      strict <= cfg_i.class_strict;
      port_rate <= cfg_i.port_rate;
    end
  end

  // PER-QUEUE FLAGS
  logic [NumQueues-1:0] nonempty;
  logic [NumQueues-1:0] multi;
  logic [NumQueues-1:0] positive;
  logic [NumQueues-1:0] ready_after_add;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      nonempty[q] = (count_q[q] != '0);
      multi[q] = (count_q[q] > CountW'(1));
      positive[q] = (deficit_q[q] > 0);
      ready_after_add[q] = (deficit_q[q] > neg_quantum[q%NumClasses]);
    end
  end

  // CLASS CHOICE PER PORT
  // Strict classes go first, lowest number first. Otherwise the DWRR pointer stays on its
  // class while the deficit is positive, and on leaving it credits one quantum to every
  // waiting class it passes, up to the first that the quantum makes positive. When none
  // becomes positive the whole round is credited at once and the port sits out a cycle.
  logic [NumPorts-1:0] has_pick;
  logic [NumPorts-1:0] moved;
  logic [NumPorts-1:0][ClassW-1:0] pick_cls;
  logic [NumPorts-1:0][NumClasses-1:0] pick_hot;
  logic [NumPorts-1:0][NumClasses-1:0] serve_add;
  logic [NumPorts-1:0][NumClasses-1:0] idle_add;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [NumClasses-1:0] waiting;
      logic [NumClasses-1:0] strict_waiting;
      logic [NumClasses-1:0] dwrr_waiting;
      logic [ClassW-1:0] ptr;
      logic [ClassW-1:0] c;
      logic found;

      waiting = nonempty[p*NumClasses+:NumClasses];
      strict_waiting = waiting & strict;
      dwrr_waiting = waiting & ~strict;
      ptr = dwrr_ptr_q[p];
      has_pick[p] = 1'b0;
      moved[p] = 1'b0;
      pick_cls[p] = '0;
      serve_add[p] = '0;
      idle_add[p] = '0;
      found = 1'b0;
      c = '0;

      if (strict_waiting != '0) begin
        for (int i = NumClasses - 1; i >= 0; i--) begin
          if (strict_waiting[i]) pick_cls[p] = ClassW'(i);
        end
        has_pick[p] = 1'b1;
      end else if (dwrr_waiting[ptr] && positive[p*NumClasses+int'(ptr)]) begin
        pick_cls[p] = ptr;
        has_pick[p] = 1'b1;
      end else begin
        for (int i = 1; i <= NumClasses; i++) begin
          c = ClassW'(ptr + ClassW'(i));
          if (!found && dwrr_waiting[c]) begin
            serve_add[p][c] = 1'b1;
            if (ready_after_add[p*NumClasses+int'(c)]) begin
              found = 1'b1;
              pick_cls[p] = c;
            end
          end
        end
        has_pick[p] = found;
        moved[p] = found;
        if (!found) begin
          serve_add[p] = '0;
          idle_add[p]  = dwrr_waiting;
        end
      end
      pick_hot[p] = NumClasses'(1) << pick_cls[p];
    end
  end

  // PORT ROUND ROBIN
  // Two different ports are served in a cycle. A port alone takes both requests when its
  // queue holds two packets. The winners are also kept one-hot, so the state updates
  // behind the pick need no decode.
  logic [NumPorts-1:0] port_ok;
  logic first_found;
  logic second_found;
  logic [PortW-1:0] port_a;
  logic [PortW-1:0] port_b;
  logic [NumPorts-1:0] hot_a;
  logic [NumPorts-1:0] hot_b;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_ok[p] = has_pick[p] && !pause_q[p] && (bucket_q[p] > 0);
    end
    first_found = 1'b0;
    second_found = 1'b0;
    port_a = '0;
    port_b = '0;
    hot_a = '0;
    hot_b = '0;
    for (int i = 0; i < NumPorts; i++) begin
      logic [PortW-1:0] p;
      p = PortW'(rr_ptr_q + PortW'(i));
      if (port_ok[p]) begin
        if (!first_found) begin
          first_found = 1'b1;
          port_a = p;
          hot_a[p] = 1'b1;
        end else if (!second_found) begin
          second_found = 1'b1;
          port_b = p;
          hot_b[p] = 1'b1;
        end
      end
    end
  end

  // PAUSE BUDGET
  // Lanes still to leave ahead of a new request: exact for packets whose start has been
  // seen, and the reassembler's bound on its queue for the rest. Keeping this under the
  // budget lets every request start on the host within the pause bound. A second request
  // waits behind the first, so it needs room for the first one's bound as well. The
  // bounds of the last cycle's requests are kept apart from the running sum, which keeps
  // the adder behind the bound select out of the next decision.
  logic [AheadW-1:0] known_q;
  logic [UnknownW-1:0] unknown_q;
  logic [AheadW-1:0] unknown_lanes_q;
  logic [AheadW-1:0] base_q;  // known_q + unknown_lanes_q
  logic [1:0] fresh_q;
  logic [1:0][PktLanesW-1:0] fresh_lanes_q;
  logic [AheadW-1:0] ahead;
  logic [AheadW-1:0] room;
  logic [NumQueues-1:0] second_fits;
  logic allow_one;
  logic allow_two;
  logic [NumQueues-1:0][PktLanesW-1:0] lanes_max_q;

  // A copy a cycle old is still in time, because an announced packet is counted a cycle
  // after its bound was raised.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lanes_max_q <= '0;
    else lanes_max_q <= pkt_lanes_max_i;
  end

  assign ahead = base_q + AheadW'(fresh_lanes_q[0]) + AheadW'(fresh_lanes_q[1]);
  assign allow_one = (ahead <= AheadW'(BudgetLanes)) && (unknown_q < UnknownW'(UnknownMax));
  assign room = AheadW'(BudgetLanes) - ahead;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      second_fits[q] = (AheadW'(lanes_max_q[q]) <= room);
    end
  end

  // REQUESTS
  logic issue_en;
  logic issue0;
  logic issue1;
  logic [QueueW-1:0] queue0;
  logic [QueueW-1:0] queue1;

  logic [NumPorts-1:0] port_multi;
  logic [NumPorts-1:0] port_fits;
  logic [NumPorts-1:0][PktLanesW-1:0] port_lanes;
  logic [NumPorts-1:0] hot1;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_multi[p] = |(pick_hot[p] & multi[p*NumClasses+:NumClasses]);
      port_fits[p]  = |(pick_hot[p] & second_fits[p*NumClasses+:NumClasses]);
      port_lanes[p] = '0;
      for (int c = 0; c < NumClasses; c++) begin
        if (pick_hot[p][c]) port_lanes[p] = port_lanes[p] | lanes_max_q[p*NumClasses+c];
      end
    end
  end

  logic [1:0][PktLanesW-1:0] issue_lanes;

  always_comb begin
    issue_lanes = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (hot_a[p]) issue_lanes[0] = issue_lanes[0] | port_lanes[p];
      if (hot1[p]) issue_lanes[1] = issue_lanes[1] | port_lanes[p];
    end
  end

  assign issue_en = !req_valid_q[0] || pkt_req_ready_i;
  assign queue0 = {port_a, pick_cls[port_a]};
  assign queue1 = second_found ? {port_b, pick_cls[port_b]} : queue0;
  assign hot1 = second_found ? hot_b : hot_a;
  assign issue0 = issue_en && allow_one && first_found;
  assign allow_two = |(hot_a & port_fits) && ((unknown_q + 1'b1) < UnknownW'(UnknownMax));
  assign issue1 = issue0 && allow_two && (second_found || |(hot_a & port_multi));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= '0;
      req_queue_q <= '0;
    end else if (issue_en) begin
      req_valid_q <= {issue1, issue0};
      req_queue_q <= {queue1, queue0};
    end
  end

  assign pkt_req_valid_o = req_valid_q;
  assign pkt_req_queue_o = req_queue_q;

  // SERVED PORTS
  logic [NumPorts-1:0] served;

  assign served = ({NumPorts{issue0}} & hot_a) | ({NumPorts{issue1 && second_found}} & hot_b);

  // QUEUE COUNTS
  // The sums for no, one and two requests are formed ahead of the pick, which selects one.
  logic [NumQueues-1:0][CountW-1:0] count_d;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      logic [CountW-1:0] added;
      logic take0;
      logic take1;
      added = count_q[q] + CountW'(pkt_enq_valid_i[0] && pkt_enq_queue_i[0] == QueueW'(q))
          + CountW'(pkt_enq_valid_i[1] && pkt_enq_queue_i[1] == QueueW'(q));
      take0 = issue0 && hot_a[q/NumClasses] && pick_hot[q/NumClasses][q%NumClasses];
      take1 = issue1 && hot1[q/NumClasses] && pick_hot[q/NumClasses][q%NumClasses];
      unique case ({
        take1, take0
      })
        2'b11: count_d[q] = added - CountW'(2);
        2'b01, 2'b10: count_d[q] = added - CountW'(1);
        default: count_d[q] = added;
      endcase
    end
  end

  // DEFICITS
  // Lengths are known only when a packet starts, so each is charged then and a deficit
  // can fall below zero by the packets still in flight. Both outcomes of the quantum add
  // are formed ahead of the pick, which then only selects one.
  logic [1:0][QueueW-1:0] sop_queue;
  deficit_t [NumQueues-1:0] deficit_d;
  logic [NumQueues-1:0] deficit_fits;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      sop_queue[k] = {sop_meta_i[k].port, sop_meta_i[k].cls[ClassW-1:0]};
    end
    for (int q = 0; q < NumQueues; q++) begin
      logic signed [DeficitW+1:0] kept;
      logic signed [DeficitW+1:0] added;
      logic signed [DeficitW+1:0] next;
      logic [ClassW-1:0] c;
      logic add;
      c = ClassW'(q % NumClasses);
      kept = (DeficitW + 2)'(deficit_q[q]);
      for (int k = 0; k < 2; k++) begin
        if (sop_valid_i[k] && sop_queue[k] == QueueW'(q)) begin
          kept = kept - (DeficitW + 2)'(sop_meta_i[k].len);
        end
      end
      added = kept + (DeficitW + 2)'(quantum[c]);
      if (strict[c] || (!nonempty[q] && kept > 0)) kept = '0;
      if (strict[c] || (!nonempty[q] && added > 0)) added = '0;
      add = served[q/NumClasses] ? serve_add[q/NumClasses][c] : idle_add[q/NumClasses][c];
      next = add ? added : kept;
      deficit_fits[q] = (next == (DeficitW + 2)'(deficit_t'(next)));
      deficit_d[q] = deficit_t'(next);
    end
  end

  // RATE SHAPERS
  bucket_t [NumPorts-1:0] bucket_d;
  logic [NumPorts-1:0] bucket_fits;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic signed [BucketW+1:0] next;
      next = (BucketW + 2)'(bucket_q[p]);
      if (bucket_q[p] < bucket_t'(BucketCap)) next = next + (BucketW + 2)'(port_rate[p]);
      for (int k = 0; k < 2; k++) begin
        if (sop_valid_i[k] && sop_meta_i[k].port == PortW'(p)) begin
          next = next - ((BucketW + 2)'(sop_meta_i[k].len) << RateShift);
        end
      end
      bucket_fits[p] = (next == (BucketW + 2)'(bucket_t'(next)));
      bucket_d[p] = bucket_t'(next);
    end
  end

  // BUDGET UPDATE
  // The bound charged for each request waits in request order until its start is seen.
  logic [PendDepth-1:0][PktLanesW-1:0] pend_lanes_q;
  logic [PendW-1:0] pend_wr_q;
  logic [PendW-1:0] pend_rd_q;
  logic [1:0][PktLanesW-1:0] sop_lanes;
  logic [1:0][PktLanesW-1:0] sop_bound;
  logic [AheadW-1:0] known_d;
  logic [UnknownW-1:0] unknown_d;
  logic [AheadW-1:0] unknown_lanes_d;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      sop_lanes[k] = PktLanesW'(((LenW + 1)'(sop_meta_i[k].len) + (LenW + 1)'(LaneBytes - 1))
          >> $clog2(LaneBytes));
      sop_bound[k] = pend_lanes_q[PendW'(pend_rd_q+PendW'(k==1&&sop_valid_i[0]))];
    end
    known_d = known_q - AheadW'(sent_lanes_i);
    unknown_lanes_d = unknown_lanes_q + AheadW'(fresh_lanes_q[0]) + AheadW'(fresh_lanes_q[1]);
    for (int k = 0; k < 2; k++) begin
      if (sop_valid_i[k]) begin
        known_d = known_d + AheadW'(sop_lanes[k]);
        unknown_lanes_d = unknown_lanes_d - AheadW'(sop_bound[k]);
      end
    end
    unknown_d = unknown_q + UnknownW'(issue0) + UnknownW'(issue1)
        - UnknownW'(sop_valid_i[0]) - UnknownW'(sop_valid_i[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      fresh_lanes_q <= '0;
      base_q <= '0;
      pend_wr_q <= '0;
      pend_rd_q <= '0;
    end else begin
      fresh_q <= {issue1, issue0};
      fresh_lanes_q[0] <= issue0 ? issue_lanes[0] : '0;
      fresh_lanes_q[1] <= issue1 ? issue_lanes[1] : '0;
      base_q <= known_d + unknown_lanes_d;
      pend_wr_q <= pend_wr_q + PendW'(fresh_q[0]) + PendW'(fresh_q[1]);
      pend_rd_q <= pend_rd_q + PendW'(sop_valid_i[0]) + PendW'(sop_valid_i[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q[0]) pend_lanes_q[pend_wr_q] <= fresh_lanes_q[0];
    if (fresh_q[1]) pend_lanes_q[PendW'(pend_wr_q+1'b1)] <= fresh_lanes_q[1];
  end

  // STATE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      deficit_q <= '0;
      dwrr_ptr_q <= '0;
      bucket_q <= '0;
      rr_ptr_q <= '0;
      pause_q <= '0;
      known_q <= '0;
      unknown_q <= '0;
      unknown_lanes_q <= '0;
    end else begin
      count_q <= count_d;
      deficit_q <= deficit_d;
      bucket_q <= bucket_d;
      pause_q <= pause_i;
      known_q <= known_d;
      unknown_q <= unknown_d;
      unknown_lanes_q <= unknown_lanes_d;
      for (int p = 0; p < NumPorts; p++) begin
        if (served[p] && moved[p]) dwrr_ptr_q[p] <= pick_cls[p];
      end
      if (issue1 && second_found) rr_ptr_q <= port_b + 1'b1;
      else if (issue0) rr_ptr_q <= port_a + 1'b1;
    end
  end

  // ASSERTIONS
  logic [1:0] sop_count;
  assign sop_count = 2'(sop_valid_i[0]) + 2'(sop_valid_i[1]);

  `CHB_ASSERT(a_req_order, pkt_req_valid_o[1] |-> pkt_req_valid_o[0])
  `CHB_ASSERT(a_req_hold, pkt_req_valid_o[0] && !pkt_req_ready_i |=> $stable(pkt_req_valid_o)
                          && $stable(pkt_req_queue_o))
  `CHB_ASSERT(a_req_announced,
              issue0 |-> count_q[queue0] >= (CountW'(1) + CountW'(issue1 && queue1 == queue0)))
  `CHB_ASSERT(a_req_announced1, issue1 |-> count_q[queue1] != '0)
  `CHB_ASSERT(a_count_no_wrap0, pkt_enq_valid_i[0] |-> count_q[pkt_enq_queue_i[0]] < '1 - 1'b1)
  `CHB_ASSERT(a_count_no_wrap1, pkt_enq_valid_i[1] |-> count_q[pkt_enq_queue_i[1]] < '1 - 1'b1)
  `CHB_ASSERT(a_sop_was_requested, UnknownW'(sop_count) <= unknown_q)
  `CHB_ASSERT(a_sent_was_known, AheadW'(sent_lanes_i) <= known_q)
  `CHB_ASSERT(a_pend_depth, 32'(unknown_q) <= PendDepth - 2)
  `CHB_ASSERT(a_sop_within_bound0, sop_valid_i[0] |-> sop_lanes[0] <= sop_bound[0])
  `CHB_ASSERT(a_sop_within_bound1, sop_valid_i[1] |-> sop_lanes[1] <= sop_bound[1])
  `CHB_ASSERT(a_fresh_bound0, fresh_q[0] |-> fresh_lanes_q[0] != '0)
  `CHB_ASSERT(a_fresh_bound1, fresh_q[1] |-> fresh_lanes_q[1] != '0)
  `CHB_ASSERT(a_sop_bound_known, PendW'(sop_count) <= PendW'(pend_wr_q - pend_rd_q))
  `CHB_ASSERT(a_deficit_range, &deficit_fits)
  `CHB_ASSERT(a_bucket_range, &bucket_fits)
  `CHB_ASSERT_KNOWN(a_req_valid_known, pkt_req_valid_o)
  `CHB_ASSERT_KNOWN(a_enq_valid_known, pkt_enq_valid_i)
  `CHB_ASSERT_KNOWN(a_pause_known, pause_i)

endmodule
