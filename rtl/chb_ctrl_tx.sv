// Control-cell transmit: pending destinations, message collection and cells per link.
module chb_ctrl_tx
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [7:0] hold_i,
  input logic [7:0] spacing_i,  // least time between cells to one destination, 16 cycles
  input logic [AdapterIdW-1:0] self_id_i,
  input logic [NumPlanes-1:0] spray_mask_i,
  input logic [NumAdapters-1:0][NumPlanes-1:0] reach_i,

  // LINKS
  output logic [NumPlanes-1:0] tx_valid_o,
  input logic [NumPlanes-1:0] tx_ready_i,
  output ctrl_cell_t [NumPlanes-1:0] tx_cell_o,
  input logic [NumPlanes-1:0] tx_owed_i,  // the link gives control its next slot

  // REQUEST AND CREDIT UNIT
  input logic rpt_pend_valid_i,
  input logic [AdapterW-1:0] rpt_pend_dest_i,
  input logic rpt_pend_urgent_i,
  output logic rpt_rd_valid_o,
  output logic [AdapterW-1:0] rpt_rd_dest_o,
  input logic rpt_msg_valid_i,
  input logic rpt_msg_last_i,
  input ctrl_msg_t rpt_msg_i,

  // EGRESS CREDIT SCHEDULER
  input logic gnt_pend_valid_i,
  input logic [AdapterW-1:0] gnt_pend_src_i,
  input logic gnt_pend_urgent_i,
  output logic gnt_rd_valid_o,
  output logic [AdapterW-1:0] gnt_rd_src_o,
  input logic gnt_msg_valid_i,
  input logic gnt_msg_last_i,
  input ctrl_msg_t gnt_msg_i,

  // PAIR RESYNC
  input logic [NumAdapters-1:0] pair_synced_i,
  input logic rsy_pend_valid_i,
  input logic [AdapterW-1:0] rsy_pend_dest_i,
  output logic rsy_rd_valid_o,
  output logic [AdapterW-1:0] rsy_rd_dest_o,
  input logic rsy_msg_valid_i,
  input logic rsy_msg_last_i,
  input ctrl_msg_t rsy_msg_i
);
  `include "chb_assert.svh"

  localparam int unsigned TimeW = 16;
  // Reports and grants of every class, and up to three resync requests and an answer per
  // class, which still fit in two cells.
  localparam int unsigned BufSlots = 3 * NumClasses + 3;
  localparam int unsigned CountW = $clog2(BufSlots + 1);
  localparam int unsigned LinkW = (NumPlanes > 1) ? $clog2(NumPlanes) : 1;
  localparam int unsigned RecentDepth = 16;

  typedef struct packed {
    logic [AdapterW-1:0] dest;
    logic [TimeW-1:0] due;
  } recent_t;

  typedef enum logic [1:0] {
    Idle,
    Collect,
    Place
  } state_e;

  logic [TimeW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // LIVE PLANES
  // The choice of a destination reads the plane masks a cycle late, because the
  // 256-way pick behind them does not fit after a port. A cell is still placed only on
  // a plane live at that time.
  logic [NumPlanes-1:0] mask_q;
  logic [NumAdapters-1:0][NumPlanes-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
      live_q <= '0;
    end else begin
      mask_q <= spray_mask_i;
      for (int d = 0; d < NumAdapters; d++) live_q[d] <= spray_mask_i & reach_i[d];
    end
  end

  // LINK BUFFERS
  logic [NumPlanes-1:0] link_valid_q;
  ctrl_cell_t [NumPlanes-1:0] link_cell_q;
  logic [LinkW-1:0] link_last_q;
  logic [NumPlanes-1:0] link_free;
  logic [$clog2(NumPlanes+1)-1:0] free_count;

  assign link_free = ~link_valid_q;

  always_comb begin
    free_count = '0;
    for (int l = 0; l < NumPlanes; l++) begin
      free_count = free_count + $bits(free_count)'(link_free[l] && mask_q[l]);
    end
  end

  // URGENT QUEUE, OLDEST FIRST
  logic [NumAdapters-1:0][AdapterW-1:0] urg_dest_q;
  logic [NumAdapters-1:0][TimeW-1:0] urg_time_q;
  logic [AdapterW-1:0] urg_wr_q;
  logic [AdapterW-1:0] urg_rd_q;
  logic [AdapterW:0] urg_count_q;
  logic [NumAdapters-1:0] in_urg_q;
  logic [NumAdapters-1:0] norm_q;
  logic [AdapterW-1:0] norm_last_q;
  logic [NumAdapters-1:0] recent_q;  // spacing not yet over

  logic push_rpt;
  logic push_gnt;
  logic urg_pop;
  logic [AdapterW-1:0] head;
  logic [TimeW-1:0] head_age;
  logic head_ripe;
  logic [NumPlanes-1:0] head_live;

  assign push_rpt = rpt_pend_valid_i && rpt_pend_urgent_i && !in_urg_q[rpt_pend_dest_i];
  assign push_gnt = gnt_pend_valid_i && gnt_pend_urgent_i && !in_urg_q[gnt_pend_src_i]
                  && !(push_rpt && rpt_pend_dest_i == gnt_pend_src_i);
  assign head = urg_dest_q[urg_rd_q];
  assign head_age = now_q - urg_time_q[urg_rd_q];
  assign head_ripe = (urg_count_q != '0) && (head_age >= TimeW'(hold_i)) && !recent_q[head];
  assign head_live = live_q[head];

  // RECENT DESTINATIONS
  // A destination that was sent a cell waits out the spacing before its next one, so that
  // the messages pended meanwhile share a cell. With the queue full a destination goes
  // without spacing, which only costs control slots.
  logic recent_push;
  logic recent_in_ready;
  recent_t recent_in;
  logic recent_out_valid;
  recent_t recent_out;
  logic recent_pop;
  logic [TimeW-1:0] recent_wait;
  logic [$clog2(RecentDepth):0] unused_recent_count;

  assign recent_wait = now_q - recent_out.due;
  assign recent_pop = recent_out_valid && !recent_wait[TimeW-1];

  chb_fifo #(
    .T    (recent_t),
    .Depth(RecentDepth)
  ) u_recent_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (recent_push && recent_in_ready),
    .in_ready_o (recent_in_ready),
    .in_data_i  (recent_in),
    .out_valid_o(recent_out_valid),
    .out_ready_i(recent_pop),
    .out_data_o (recent_out),
    .count_o    (unused_recent_count)
  );

  // NORMAL CHOICE
  logic [NumAdapters-1:0] dest_ready;
  logic norm_found;
  logic [AdapterW-1:0] norm_pick;

  always_comb begin
    for (int d = 0; d < NumAdapters; d++) begin
      dest_ready[d] = norm_q[d] && !recent_q[d] && ((live_q[d] & link_free) != '0);
    end
  end

  chb_ctrl_pick #(
    .Width(NumAdapters)
  ) u_norm_pick (
    .req_i  (dest_ready),
    .start_i(norm_last_q + 1'b1),
    .valid_o(norm_found),
    .index_o(norm_pick)
  );

  // BUILDER
  state_e state_q;
  logic [AdapterW-1:0] build_dest_q;
  ctrl_msg_t [BufSlots-1:0] buf_q;
  logic [CountW-1:0] count_q;
  logic rpt_done_q;
  logic gnt_done_q;
  logic rsy_done_q;
  logic second_q;
  logic [NumAdapters-1:0] synced_q;
  logic start_synced;

  logic start_urgent;
  logic start_normal;
  logic demote;
  logic rpt_take;
  logic gnt_take;
  logic rsy_take;
  logic [CountW-1:0] count_next;
  logic rpt_done_next;
  logic gnt_done_next;
  logic rsy_done_next;

  // An urgent head that is ripe blocks normal service until a link is free for it.
  // A normal build may need two cells, so it starts only with three live buffers free and
  // one is always left for an urgent cell.
  assign demote = (state_q == Idle) && head_ripe && (head_live == '0);
  assign start_urgent = (state_q == Idle) && head_ripe && ((head_live & link_free) != '0);
  assign start_normal = (state_q == Idle) && !head_ripe && norm_found && (free_count >= 3);
  assign urg_pop = demote || start_urgent;

  assign rpt_take = rpt_msg_valid_i && rpt_msg_i.mtype != MsgNone;
  assign gnt_take = gnt_msg_valid_i && gnt_msg_i.mtype != MsgNone;
  assign rsy_take = rsy_msg_valid_i && rsy_msg_i.mtype != MsgNone;
  assign count_next = count_q + CountW'(rpt_take) + CountW'(gnt_take) + CountW'(rsy_take);
  assign rpt_done_next = rpt_done_q || (rpt_msg_valid_i && rpt_msg_last_i);
  assign gnt_done_next = gnt_done_q || (gnt_msg_valid_i && gnt_msg_last_i);
  assign rsy_done_next = rsy_done_q || (rsy_msg_valid_i && rsy_msg_last_i);
  // Credit messages of a pair in resync are not read, so they wait for the pair.
  assign start_synced = pair_synced_i[start_urgent?head : norm_pick];

  // PLACEMENT
  logic [NumPlanes-1:0] build_live;
  logic [NumPlanes-1:0] build_avail;
  logic [NumPlanes-1:0] build_owed;
  logic link_found;
  logic [LinkW-1:0] link_pick;
  logic [3:0] cell_msgs;
  ctrl_cell_t new_cell;

  // The plane rotation is offset by the adapter number. Adapters reset together would
  // otherwise pick the same plane in step, and their cells to one destination would queue
  // on one of its links.
  logic [LinkW-1:0] link_offset;
  logic [NumPlanes-1:0] build_avail_rot;
  logic [LinkW-1:0] link_pick_rel;

  assign link_offset = LinkW'(self_id_i);
  assign build_live  = spray_mask_i & reach_i[build_dest_q];
  assign build_owed  = build_live & link_free & tx_owed_i;
  assign build_avail = (build_owed != '0) ? build_owed : (build_live & link_free);

  always_comb begin
    for (int l = 0; l < NumPlanes; l++) begin
      build_avail_rot[l] = build_avail[LinkW'(LinkW'(l) + link_offset)];
    end
  end

  chb_ctrl_pick #(
    .Width(NumPlanes)
  ) u_link_pick (
    .req_i  (build_avail_rot),
    .start_i(link_last_q + 1'b1),
    .valid_o(link_found),
    .index_o(link_pick_rel)
  );

  assign link_pick = link_pick_rel + link_offset;

  always_comb begin
    if (second_q) cell_msgs = 4'(count_q - CountW'(MaxMsgs));
    else cell_msgs = (count_q > CountW'(MaxMsgs)) ? 4'(MaxMsgs) : 4'(count_q);
    new_cell = '0;
    new_cell.dest = AdapterIdW'(build_dest_q);
    new_cell.msg_count = cell_msgs;
    for (int i = 0; i < MaxMsgs; i++) begin
      if (4'(i) < cell_msgs) begin
        if (!second_q) new_cell.payload[MsgBytes*8*i+:MsgBytes*8] = buf_q[i];
        else if (i + MaxMsgs < BufSlots)
          new_cell.payload[MsgBytes*8*i+:MsgBytes*8] = buf_q[i+MaxMsgs];
      end
    end
  end

  // The first cell of a build starts the destination's spacing.
  assign recent_push = (state_q == Place) && (build_live != '0) && link_found && !second_q
                     && (spacing_i != '0);
  assign recent_in.dest = build_dest_q;
  assign recent_in.due = now_q + {4'd0, spacing_i, 4'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) recent_q <= '0;
    else begin
      if (recent_pop) recent_q[recent_out.dest] <= 1'b0;
      if (recent_push && recent_in_ready) recent_q[build_dest_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urg_dest_q <= '0;
      urg_time_q <= '0;
      urg_wr_q <= '0;
      urg_rd_q <= '0;
      urg_count_q <= '0;
      in_urg_q <= '0;
      norm_q <= '0;
      norm_last_q <= '0;
      state_q <= Idle;
      build_dest_q <= '0;
      count_q <= '0;
      rpt_done_q <= 1'b0;
      gnt_done_q <= 1'b0;
      rsy_done_q <= 1'b0;
      second_q <= 1'b0;
      synced_q <= '0;
      link_valid_q <= '0;
      link_last_q <= '0;
      rpt_rd_valid_o <= 1'b0;
      rpt_rd_dest_o <= '0;
      gnt_rd_valid_o <= 1'b0;
      gnt_rd_src_o <= '0;
      rsy_rd_valid_o <= 1'b0;
      rsy_rd_dest_o <= '0;
    end else begin
      rpt_rd_valid_o <= 1'b0;
      gnt_rd_valid_o <= 1'b0;
      rsy_rd_valid_o <= 1'b0;
      synced_q <= pair_synced_i;

      // Pending flags
      if (push_rpt) begin
        urg_dest_q[urg_wr_q] <= rpt_pend_dest_i;
        urg_time_q[urg_wr_q] <= now_q;
        in_urg_q[rpt_pend_dest_i] <= 1'b1;
      end
      if (push_gnt) begin
        urg_dest_q[urg_wr_q+AdapterW'(push_rpt)] <= gnt_pend_src_i;
        urg_time_q[urg_wr_q+AdapterW'(push_rpt)] <= now_q;
        in_urg_q[gnt_pend_src_i] <= 1'b1;
      end
      urg_wr_q <= urg_wr_q + AdapterW'(push_rpt) + AdapterW'(push_gnt);
      urg_count_q <= urg_count_q + (AdapterW + 1)'(push_rpt) + (AdapterW + 1)'(push_gnt)
                   - (AdapterW + 1)'(urg_pop);
      // A pend for the head in the cycle it leaves is covered by the read that follows.
      if (urg_pop) begin
        urg_rd_q <= urg_rd_q + 1'b1;
        in_urg_q[head] <= 1'b0;
      end
      if (rpt_pend_valid_i && !rpt_pend_urgent_i) norm_q[rpt_pend_dest_i] <= 1'b1;
      if (gnt_pend_valid_i && !gnt_pend_urgent_i) norm_q[gnt_pend_src_i] <= 1'b1;
      if (demote) norm_q[head] <= 1'b1;
      if (rsy_pend_valid_i) norm_q[rsy_pend_dest_i] <= 1'b1;
      // A pair that finishes its resync is visited for the credit messages it held back.
      for (int d = 0; d < NumAdapters; d++) begin
        if (pair_synced_i[d] && !synced_q[d]) norm_q[d] <= 1'b1;
      end

      // Build
      unique case (state_q)
        Idle: begin
          if (start_urgent || start_normal) begin
            state_q <= Collect;
            build_dest_q <= start_urgent ? head : norm_pick;
            rpt_rd_valid_o <= start_synced;
            rpt_rd_dest_o <= start_urgent ? head : norm_pick;
            gnt_rd_valid_o <= start_synced;
            gnt_rd_src_o <= start_urgent ? head : norm_pick;
            rsy_rd_valid_o <= 1'b1;
            rsy_rd_dest_o <= start_urgent ? head : norm_pick;
            count_q <= '0;
            rpt_done_q <= !start_synced;
            gnt_done_q <= !start_synced;
            rsy_done_q <= 1'b0;
            second_q <= 1'b0;
            // The reads take the messages of both levels, so the normal flag goes too.
            norm_q[start_urgent ? head : norm_pick] <= 1'b0;
            if (start_normal) norm_last_q <= norm_pick;
          end
        end
        Collect: begin
          count_q <= count_next;
          rpt_done_q <= rpt_done_next;
          gnt_done_q <= gnt_done_next;
          rsy_done_q <= rsy_done_next;
          if (rpt_done_next && gnt_done_next && rsy_done_next)
            state_q <= (count_next == '0) ? Idle : Place;
        end
        Place: begin
          if (build_live == '0) begin
            // Every plane to the destination went down, so the messages are left to the
            // refresh and credit sync.
            state_q <= Idle;
          end else if (link_found) begin
            link_valid_q[link_pick] <= 1'b1;
            link_last_q <= link_pick_rel;
            if (!second_q && count_q > CountW'(MaxMsgs)) second_q <= 1'b1;
            else state_q <= Idle;
          end
        end
        default: state_q <= Idle;
      endcase

      for (int l = 0; l < NumPlanes; l++) begin
        if (link_valid_q[l] && tx_ready_i[l]) link_valid_q[l] <= 1'b0;
      end
    end
  end

  // Message and cell storage needs no reset, since the counts and valid flags cover it.
  always_ff @(posedge clk_i) begin
    if (state_q == Collect && rpt_take) buf_q[count_q] <= rpt_msg_i;
    if (state_q == Collect && gnt_take) buf_q[count_q+CountW'(rpt_take)] <= gnt_msg_i;
    if (state_q == Collect && rsy_take) begin
      buf_q[count_q+CountW'(rpt_take)+CountW'(gnt_take)] <= rsy_msg_i;
    end
    if (state_q == Place && build_live != '0 && link_found) link_cell_q[link_pick] <= new_cell;
  end

  assign tx_valid_o = link_valid_q;

  // Only the low bits of the adapter number offset the plane rotation.
  logic unused_id;
  assign unused_id = ^self_id_i;
  assign tx_cell_o  = link_cell_q;

  // ASSERTIONS
  for (genvar l = 0; l < NumPlanes; l++) begin : g_link_assert
    `CHB_ASSERT(a_tx_stable,
                link_valid_q[l] && !tx_ready_i[l] |=> link_valid_q[l] && $stable(link_cell_q[l]))
  end
  `CHB_ASSERT(a_urgent_bounded, urg_count_q <= (AdapterW + 1)'(NumAdapters))
  `CHB_ASSERT(a_streams_in_build,
              rpt_msg_valid_i || gnt_msg_valid_i || rsy_msg_valid_i |-> state_q == Collect)
  `CHB_ASSERT(a_buffer_room, state_q == Collect |-> count_next <= CountW'(BufSlots))
  `CHB_ASSERT(a_place_in_live, state_q == Place && link_found |-> build_live[link_pick])
  `CHB_ASSERT(a_start_not_recent,
              start_urgent || start_normal |-> !recent_q[start_urgent ? head : norm_pick])
  `CHB_ASSERT(a_place_owed_first,
              state_q == Place && link_found && build_owed != '0 |-> tx_owed_i[link_pick])
  `CHB_ASSERT_KNOWN(a_rpt_pend_known, rpt_pend_valid_i)
  `CHB_ASSERT_KNOWN(a_gnt_pend_known, gnt_pend_valid_i)
  `CHB_ASSERT_KNOWN(a_tx_valid_known, tx_valid_o)
  `CHB_COVER(c_two_cells, state_q == Place && second_q && link_found)
  `CHB_COVER(c_demote, demote)
  `CHB_COVER(c_two_pushes, push_rpt && push_gnt)
  `CHB_COVER(c_recent_blocks_head,
             (urg_count_q != '0) && (head_age >= TimeW'(hold_i)) && recent_q[head])
  `CHB_COVER(c_recent_full, recent_push && !recent_in_ready)

endmodule
