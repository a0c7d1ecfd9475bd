// Segmenter front end: host beats to per-packet work, checks, pad and multicast copies.
module chb_seg_parse
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [8:0] adapter_count_i,

  // BEATS
  input logic in_valid_i,
  input logic [HostBits-1:0] in_data_i,
  input seg_piece_t [2:0] in_pieces_i,
  input logic [1:0] in_count_i,
  output logic in_pop_o,

  // GROUPS
  output logic out_valid_o,
  input logic out_ready_i,
  output seg_group_t out_group_o,

  // GROUP TABLE ANSWER
  input logic lk_valid_i,
  input logic [NumAdapters-1:0] lk_bitmap_i,
  output logic list_free_o,

  // EVENTS
  output logic [1:0] ev_runt_o,
  output logic [1:0] ev_bad_dest_o,
  output logic [1:0] ev_mc_empty_o
);
  `include "chb_assert.svh"

  localparam int unsigned ReplWidth = HostBits + 15;

  // HOST PACKET STATE
  logic hp_drop_q, hp_drop_d;
  logic hp_mcast_q, hp_mcast_d;
  logic [VoqW-1:0] hp_voq_q, hp_voq_d;
  logic [LenW-1:0] hp_len_q, hp_len_d;
  logic [PortW-1:0] hp_port_q, hp_port_d;
  logic [ClassIdW-1:0] hp_cls_q, hp_cls_d;
  logic [LenW-1:0] hp_left_q, hp_left_d;  // declared bytes not yet received
  logic hp_over_q, hp_over_d;

  // BEAT PROGRESS
  logic [1:0] cur_q, cur_d;
  logic [LenW-1:0] pad_left_q, pad_left_d;

  // MULTICAST
  logic ahead_q, ahead_d;  // a start taken ahead of its destination in the cycle before
  logic [1:0] ahead_idx_q, ahead_idx_d;  // its op in the output group
  logic [2:0] ahead_op;
  logic [VoqW-1:0] hp_voq_now;
  logic hp_drop_now;
  logic hp_mcast_now;
  logic mc_more_now;
  logic mc_more_q, mc_more_d;
  logic [ReplW-1:0] mc_beats_q, mc_beats_d;
  cause_e mc_cause_q, mc_cause_d;
  logic [LenW-1:0] mc_pad_q, mc_pad_d;
  logic mc_full_q, mc_full_d;
  logic rp_active_q, rp_active_d;
  logic [ReplW-1:0] rp_ridx_q, rp_ridx_d;
  logic [ReplW-1:0] rp_eidx_q, rp_eidx_d;
  logic rp_dv_q, rp_dv_d;
  logic rp_take;  // the read word goes out as an op
  logic rp_wrap;  // the copy ends, the next one reads from the start
  logic rp_stop;  // the last copy ends

  logic rb_wr;
  logic [ReplW-1:0] rb_waddr;
  logic [14:0] rb_wspan;  // first byte and byte count of the stored word
  logic rb_wr_q;
  logic [ReplW-1:0] rb_waddr_q;
  logic [ReplWidth-1:0] rb_wdata_q;
  logic rb_rd;
  logic [ReplW-1:0] rb_raddr;
  logic [ReplWidth-1:0] rb_rdata;

  logic dq_valid;
  logic dq_pop;
  logic [AdapterW-1:0] dq_dest;
  logic dq_last;
  logic dq_empty;

  // OUTPUT
  logic out_valid_q;
  seg_group_t out_group_q;
  seg_group_t group;
  logic advance;

  seg_piece_t [3:0] pieces;  // the fourth stays empty
  logic [1:0] npieces;
  seg_count_t open_count;

  assign advance = !out_valid_q || out_ready_i;
  assign pieces = {seg_piece_t'('0), in_pieces_i};
  assign npieces = in_count_i;

  // Only the first piece of a beat can continue a packet, so only its count is taken
  // from the packet state. The counts of starts come with the beat.
  assign open_count = piece_count(hp_left_q, hp_over_q, in_pieces_i[0].bytes);

  // WORK FOR THIS CYCLE
  always_comb begin
    logic stop;
    logic [1:0] k;
    logic [1:0] nops;
    logic [1:0] runt_n, dest_n, empty_n;
    seg_op_t op;
    // The byte count of a piece is read before the loop, and only for the first piece.
    /* verilator lint_off UNUSEDSIGNAL */
    seg_piece_t pc;
    /* verilator lint_on UNUSEDSIGNAL */
    seg_count_t count;
    logic go;
    logic runt;
    logic ahead;
    logic [AdapterW-1:0] dest;
    logic have;

    op = '0;
    have = dq_valid && !ahead_q;
    pc = '0;
    go = 1'b0;
    runt = 1'b0;
    ahead = 1'b0;
    dest = '0;
    count = '0;

    hp_drop_d = hp_drop_now;
    hp_mcast_d = hp_mcast_now;
    hp_voq_d = hp_voq_now;
    hp_len_d = hp_len_q;
    hp_port_d = hp_port_q;
    hp_cls_d = hp_cls_q;
    hp_left_d = hp_left_q;
    hp_over_d = hp_over_q;
    cur_d = cur_q;
    pad_left_d = pad_left_q;
    mc_more_d = mc_more_now;
    mc_beats_d = mc_beats_q;
    mc_cause_d = mc_cause_q;
    mc_pad_d = mc_pad_q;
    mc_full_d = mc_full_q;
    rp_active_d = rp_active_q;
    rp_eidx_d = rp_eidx_q;
    rp_take = 1'b0;
    rp_wrap = 1'b0;
    rp_stop = 1'b0;
    in_pop_o = 1'b0;
    ahead_d = 1'b0;
    ahead_idx_d = ahead_idx_q;
    dq_pop = ahead_q;
    rb_wr = 1'b0;
    rb_waddr = '0;
    rb_wspan = '0;
    group = '0;
    group.data = in_data_i;
    nops = '0;
    runt_n = '0;
    dest_n = '0;
    empty_n = {1'b0, ahead_q && dq_empty};
    stop = 1'b0;
    k = cur_q;

    if (advance) begin
      if (pad_left_q != '0) begin
        // PAD
        op = '0;
        op.zero = 1'b1;
        op.bytes = (pad_left_q > LenW'(HostBytes)) ? 8'(HostBytes) : 8'(pad_left_q);
        op.last = (pad_left_q <= LenW'(HostBytes));
        pad_left_d = pad_left_q - LenW'(op.bytes);
        group.op[0] = op;
        group.valid[0] = 1'b1;
      end else if (rp_active_q) begin
        // REPLAY
        if (rp_dv_q && dq_valid) begin
          op = '0;
          op.sop = (rp_eidx_q == '0);
          op.src = rb_rdata[14:8];
          op.bytes = rb_rdata[7:0];
          op.endev = (rp_eidx_q == mc_beats_q - 1'b1);
          op.last = op.endev && mc_full_q;
          op.cause = op.endev ? mc_cause_q : CauseNone;
          op.voq = {dq_dest, hp_cls_q[ClassW-1:0]};
          op.len = hp_len_q;
          op.port = hp_port_q;
          op.cls = hp_cls_q;
          group.data = rb_rdata[ReplWidth-1:15];
          group.op[0] = op;
          group.valid[0] = 1'b1;
          rp_take = 1'b1;
          rp_eidx_d = rp_eidx_q + 1'b1;
          if (op.endev) begin
            pad_left_d = mc_pad_q;
            rp_eidx_d = '0;
            rp_wrap = 1'b1;
            dq_pop = 1'b1;
            if (dq_last) begin
              rp_active_d = 1'b0;
              rp_stop = 1'b1;
            end
          end
        end
      end else if (in_valid_i) begin
        // HOST PIECES
        for (int it = 0; it < 3; it++) begin
          if (!stop && k < npieces) begin
            pc = pieces[k];
            go = 1'b1;
            ahead = 1'b0;

            // a new packet, checked before any of its bytes
            if (pc.sop) begin
              runt = pc.runt;
              if (Multicast && pc.meta.mcast && !runt && !have) begin
                // Without its destination a start goes on only when the table answers in
                // this cycle and its packet goes on past this beat.
                ahead = lk_valid_i && pc.kind == EndOpen;
                go = ahead;
                stop = !ahead;
              end
              if (go) begin
                hp_drop_d = 1'b0;
                hp_mcast_d = 1'b0;
                hp_len_d = pc.meta.len;
                hp_port_d = pc.meta.port;
                hp_cls_d = pc.meta.cls;
                dest = pc.meta.dest[AdapterW-1:0];
                if (runt) begin
                  hp_drop_d = 1'b1;
                  runt_n = runt_n + 1'b1;
                end else if (ahead) begin
                  dest = '0;
                  hp_mcast_d = 1'b1;
                  mc_beats_d = '0;
                  ahead_d = 1'b1;
                  ahead_idx_d = nops;
                end else if (pc.meta.mcast) begin
                  have   = 1'b0;
                  dq_pop = Multicast;
                  if (!Multicast || dq_empty) begin
                    hp_drop_d = 1'b1;
                    empty_n   = empty_n + 1'b1;
                  end else begin
                    dest = dq_dest;
                    hp_mcast_d = 1'b1;
                    mc_more_d = !dq_last;
                    mc_beats_d = '0;
                  end
                end else if (pc.bad_dest) begin
                  hp_drop_d = 1'b1;
                  dest_n = dest_n + 1'b1;
                end
                hp_voq_d = {dest, pc.meta.cls[ClassW-1:0]};
              end
            end

            // bytes and end
            if (go) begin
              count = pc.sop ? pc.count : open_count;

              op = '0;
              op.sop = pc.sop;
              op.src = pc.src;
              op.bytes = count.take;
              op.last = count.last;
              op.voq = hp_voq_d;
              op.len = hp_len_d;
              op.port = hp_port_d;
              op.cls = hp_cls_d;
              if (pc.kind != EndOpen) begin
                op.endev = 1'b1;
                if (pc.kind == EndMissing) op.cause = CauseMissingEop;
                else if (pc.err) op.cause = CauseHostErr;
                else if (count.left != '0 || count.over) op.cause = CauseLength;
              end

              if (Multicast && hp_mcast_d && count.take != '0) begin
                rb_wr = 1'b1;
                rb_waddr = pc.sop ? '0 : mc_beats_q;
                rb_wspan = {pc.src, count.take};
                mc_beats_d = rb_waddr + 1'b1;
              end

              if (!hp_drop_d && (op.sop || op.bytes != '0 || op.endev)) begin
                group.op[nops] = op;
                group.valid[nops] = 1'b1;
                nops = nops + 1'b1;
              end
              hp_left_d = count.left;
              hp_over_d = count.over;

              if (pc.kind != EndOpen) begin
                if (!hp_drop_d) begin
                  pad_left_d = count.left;
                  if (pad_left_d != '0) stop = 1'b1;
                  if (hp_mcast_d) begin
                    mc_cause_d = op.cause;
                    mc_pad_d   = pad_left_d;
                    mc_full_d  = (count.left == '0);
                    if (mc_more_d) begin
                      rp_active_d = 1'b1;
                      rp_eidx_d = '0;
                      stop = 1'b1;
                    end
                  end
                end
              end

              // A piece that runs past the beat is its last, so the beat's work ends here.
              if (pc.kind == EndOpen) stop = 1'b1;
              k = k + 1'b1;
            end
          end
        end

        if (k >= npieces && !(stop && k < npieces)) begin
          in_pop_o = 1'b1;
          cur_d = '0;
        end else begin
          cur_d = k;
        end
      end
    end


    ev_runt_o = runt_n;
    ev_bad_dest_o = dest_n;
    ev_mc_empty_o = empty_n;
  end

  // REPLAY READS
  // A read runs a cycle ahead of its op. It is decided from the replay state alone and
  // not from the pieces of the head beat, so a replay starts reading in the cycle after
  // the packet's last beat. Beats are stored a cycle after parse takes them, and a read
  // of the word being stored would return the old word, so such a read waits a cycle.
  always_comb begin
    logic [ReplW-1:0] ridx;
    logic dv;
    ridx = rp_wrap ? '0 : rp_ridx_q;
    dv = rp_dv_q && !rp_take;
    rb_rd = 1'b0;
    if (rp_active_q && !rp_stop && !dv && ridx < mc_beats_q &&
        !(rb_wr_q && rb_waddr_q == ridx)) begin
      rb_rd = 1'b1;
    end
    rb_raddr = ridx;
    rp_ridx_d = rb_rd ? ridx + 1'b1 : ridx;
    rp_dv_d = dv || rb_rd;
  end

  // DESTINATION OF A START TAKEN AHEAD
  // The first destination reached the list in the cycle the start went on. It is put
  // into the packet state here, and into the start's op at the output below.
  always_comb begin
    hp_voq_now = hp_voq_q;
    hp_drop_now = hp_drop_q;
    hp_mcast_now = hp_mcast_q;
    mc_more_now = mc_more_q;
    if (ahead_q) begin
      hp_voq_now = {dq_dest, hp_cls_q[ClassW-1:0]};
      hp_drop_now = dq_empty;
      hp_mcast_now = !dq_empty;
      mc_more_now = !dq_last;
    end
  end

  // DESTINATION LIST
  if (Multicast) begin : g_dests
    chb_seg_expand u_expand (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adapter_count_i(adapter_count_i),
      .load_i         (lk_valid_i),
      .bitmap_i       (lk_bitmap_i),
      .free_o         (list_free_o),
      .dest_valid_o   (dq_valid),
      .dest_pop_i     (dq_pop),
      .dest_o         (dq_dest),
      .dest_last_o    (dq_last),
      .dest_empty_o   (dq_empty)
    );
  end else begin : g_no_dests
    // Every multicast packet is dropped as an empty group without the table.
    logic unused_lookup;
    assign unused_lookup = ^{lk_bitmap_i, dq_pop, adapter_count_i};
    assign list_free_o = 1'b0;
    assign dq_valid = 1'b0;
    assign dq_dest = '0;
    assign dq_last = 1'b1;
    assign dq_empty = 1'b1;
  end

  // REPLICATION BUFFER
  if (Multicast) begin : g_repl
    chb_ram_1r1w #(
      .Words(ReplBeats),
      .Width(ReplWidth)
    ) u_repl (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rb_rd),
      .rd_addr_i(rb_raddr),
      .rd_data_o(rb_rdata),
      .wr_en_i  (rb_wr_q),
      .wr_addr_i(rb_waddr_q),
      .wr_data_i(rb_wdata_q)
    );
  end else begin : g_no_repl
    // Nothing is stored without multicast.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_repl;
    assign unused_repl = ^{rb_rd, rb_raddr, rb_wdata_q};
    /* verilator lint_on UNUSEDSIGNAL */
    assign rb_rdata = '0;
  end

  // The store into the replication buffer is registered, because its enable and the
  // byte count of its word come out of the loop over the pieces of a beat. The beat is
  // taken whenever one is in, so that its wide register waits for no decision of the loop.
  always_ff @(posedge clk_i) begin
    if (in_valid_i) rb_wdata_q[ReplWidth-1:15] <= in_data_i;
    if (rb_wr) rb_wdata_q[14:0] <= rb_wspan;
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hp_drop_q <= 1'b0;
      hp_mcast_q <= 1'b0;
      hp_voq_q <= '0;
      hp_len_q <= '0;
      hp_port_q <= '0;
      hp_cls_q <= '0;
      hp_left_q <= '0;
      hp_over_q <= 1'b0;
      cur_q <= '0;
      pad_left_q <= '0;
      ahead_q <= 1'b0;
      ahead_idx_q <= '0;
      mc_more_q <= 1'b0;
      mc_beats_q <= '0;
      mc_cause_q <= CauseNone;
      mc_pad_q <= '0;
      mc_full_q <= 1'b0;
      rp_active_q <= 1'b0;
      rp_ridx_q <= '0;
      rp_eidx_q <= '0;
      rp_dv_q <= 1'b0;
      rb_wr_q <= 1'b0;
      rb_waddr_q <= '0;
      out_valid_q <= 1'b0;
      out_group_q <= '0;
    end else begin
      hp_drop_q <= hp_drop_d;
      hp_mcast_q <= hp_mcast_d;
      hp_voq_q <= hp_voq_d;
      hp_len_q <= hp_len_d;
      hp_port_q <= hp_port_d;
      hp_cls_q <= hp_cls_d;
      hp_left_q <= hp_left_d;
      hp_over_q <= hp_over_d;
      cur_q <= cur_d;
      pad_left_q <= pad_left_d;
      ahead_q <= ahead_d;
      ahead_idx_q <= ahead_idx_d;
      mc_more_q <= mc_more_d;
      mc_beats_q <= mc_beats_d;
      mc_cause_q <= mc_cause_d;
      mc_pad_q <= mc_pad_d;
      mc_full_q <= mc_full_d;
      rp_active_q <= rp_active_d;
      rp_ridx_q <= rp_ridx_d;
      rp_eidx_q <= rp_eidx_d;
      rp_dv_q <= rp_dv_d;
      rb_wr_q <= rb_wr;
      if (rb_wr) rb_waddr_q <= rb_waddr;
      if (advance) begin
        out_valid_q <= (group.valid != '0);
        out_group_q <= group;
      end else if (ahead_q) begin
        out_valid_q <= out_valid_o;
        out_group_q.valid <= out_group_o.valid;
        for (int k = 0; k < 3; k++) begin
          if (ahead_op[k]) out_group_q.op[k].voq <= out_group_o.op[k].voq;
        end
      end
    end
  end

  assign out_valid_o = out_valid_q && (out_group_o.valid != '0);

  // A start's length is divided by the payload size behind the output register, where the
  // divide has the cycle to itself. Only a start's quotient is read later. The op of a
  // start taken ahead gets its destination here in the cycle after, and is removed if its
  // group has none. A group held at the output keeps the change.
  always_comb begin
    out_group_o = out_group_q;
    for (int k = 0; k < 3; k++) begin
      ahead_op[k] = ahead_q && ahead_idx_q == 2'(k);
      out_group_o.op[k].quot = '0;
      out_group_o.op[k].rem  = '0;
      if (out_group_q.op[k].sop) begin
        {out_group_o.op[k].quot, out_group_o.op[k].rem} =
            div_payload((LenW + 1)'(out_group_q.op[k].len) + (LenW + 1)'(IchBytes));
      end
      if (ahead_op[k]) begin
        out_group_o.op[k].voq[VoqW-1:ClassW] = dq_dest;
        if (dq_empty) out_group_o.valid[k] = 1'b0;
      end
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_len_check
    `CHB_ASSERT(a_start_len, out_valid_o && out_group_q.op[k].sop |->
                32'(out_group_q.op[k].len) <= MaxPktBytes)
  end
  `CHB_ASSERT(a_out_stable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_group_o))
  `CHB_ASSERT(a_repl_room, rb_wr |-> 32'(rb_waddr) < ReplBeats)
  `CHB_ASSERT(a_repl_apart, rb_rd |-> !(rb_wr_q && rb_waddr_q == rb_raddr))
  `CHB_ASSERT(a_ahead_dest, ahead_q |-> dq_valid && !rp_active_q && pad_left_q == '0)
  `CHB_ASSERT(a_ahead_op, ahead_q |-> ahead_idx_q != 2'd3 && out_valid_q &&
              out_group_q.valid[ahead_idx_q] && out_group_q.op[ahead_idx_q].sop)
  `CHB_ASSERT(a_ahead_alone, ahead_d |-> !dq_pop)
  `CHB_COVER(c_ahead_empty, ahead_q && dq_empty)
  `CHB_COVER(c_ahead_held, ahead_q && !advance)
  `CHB_COVER(c_ahead_more, ahead_q && !dq_last)

endmodule
