// Pair and class resync: handshake per peer adapter and adoption of the peer's counts.
module chb_ctrl_resync
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input glb_cfg_t glb_i,
  input logic [15:0] quiet_i,
  input logic [19:0] silent_time_i,
  input logic [AdapterIdW-1:0] self_id_i,

  // SILENT SOURCES
  input logic heard_valid_i,  // a control message from this source was taken
  input logic [AdapterW-1:0] heard_src_i,
  input logic [NumAdapters-1:0] src_busy_i,  // reservations or open packets of the source

  // REPORTS AHEAD OF THE GRANTS ISSUED PAST A CATCH-UP
  input logic far_valid_i,
  input logic [AdapterW-1:0] far_src_i,
  input logic [ClassW-1:0] far_cls_i,
  output logic class_busy_o,  // data cells of this source and class are dropped
  output logic [AdapterW-1:0] class_src_o,
  output logic [ClassW-1:0] class_cls_o,

  // CONTROL-CELL ENGINE
  input logic rx_valid_i,
  input ctrl_msg_t rx_msg_i,
  output logic pend_valid_o,
  output logic [AdapterW-1:0] pend_dest_o,
  input logic rd_valid_i,
  input logic [AdapterW-1:0] rd_dest_i,
  output logic msg_valid_o,
  output logic msg_last_o,
  output ctrl_msg_t msg_o,
  output logic [NumAdapters-1:0] pair_synced_o,

  // REQUEST AND CREDIT UNIT
  output logic rc_valid_o,
  input logic rc_ready_i,
  output rsy_credit_op_t rc_op_o,
  input logic rc_res_valid_i,
  input rsy_credit_res_t rc_res_i,

  // EGRESS CREDIT SCHEDULER
  output logic ec_valid_o,
  input logic ec_ready_i,
  output rsy_egress_op_t ec_op_o,
  input logic ec_res_valid_i,
  input rsy_egress_res_t ec_res_i,
  output logic rl_valid_o,
  input logic rl_ready_i,
  output rsy_release_op_t rl_op_o,
  input logic rl_res_valid_i,
  input logic [SeqW-1:0] rl_done_next_i,

  // RESEQUENCER
  output logic fl_valid_o,
  input logic fl_ready_i,
  output rsq_flush_t fl_o,

  // EVENTS
  output logic served_o,
  output logic adopted_o,
  output logic ignored_o,
  output logic silent_o,
  output logic far_o  // class resync started by a report
);
  `include "chb_assert.svh"

  // Pair answers are queued only for peers that hold a slot, taken before their commit is
  // sent, so a legal answer always finds room.
  localparam int unsigned AnswerSlots = 2;
  localparam int unsigned AnswerDepth = AnswerSlots * NumClasses;
  localparam int unsigned CountW = $clog2(AnswerDepth) + 1;
  // At most two class answers wait, since a class resync ends without its adoption only
  // at a silent source, whose job starts with no answer queued.
  localparam int unsigned ClassDepth = 2;

  typedef enum logic [1:0] {
    PhSynced,
    PhQuiet,
    PhHello,
    PhCommit
  } phase_e;

  typedef struct packed {
    logic single;  // class resync
    logic [AdapterW-1:0] peer;
    logic [ClassW-1:0] cls;
    resync_answer_t body;
  } adopt_t;

  function automatic logic [EpochW-1:0] next_epoch(logic [EpochW-1:0] e);
    return (e == '1) ? EpochW'(1) : e + 1'b1;
  endfunction

  logic [  AdapterW:0] peer_count;
  logic [AdapterW-1:0] self;

  assign peer_count = (glb_i.adapter_count == '0 || glb_i.adapter_count > 9'(NumAdapters))
                    ? (AdapterW + 1)'(NumAdapters) : (AdapterW + 1)'(glb_i.adapter_count);
  assign self = AdapterW'(self_id_i);

  // PER-PEER STATE
  phase_e [NumAdapters-1:0] phase_q;
  logic [NumAdapters-1:0] fresh_q;  // own contexts for the peer never synchronized
  logic [NumAdapters-1:0] skipped_q;  // own contexts for the peer skipped a number when silent
  logic [NumAdapters-1:0] skip_req_q;  // the peer's last hello asks its serve to skip one
  logic [NumAdapters-1:0][EpochW-1:0] commit_epoch_q;
  logic [NumAdapters-1:0] sent_q;  // hello or commit sent in this retry period
  logic [NumAdapters-1:0][NumClasses-1:0] taken_q;  // answers taken per class
  logic [NumAdapters-1:0][NumClasses-1:0] finished_q;  // adoptions finished per class
  logic [NumAdapters-1:0][EpochW-1:0] offer_epoch_q;
  logic [NumAdapters-1:0] open_q;  // offer epoch not served yet
  logic [NumAdapters-1:0] tx_hello_q;
  logic [NumAdapters-1:0] tx_offer_q;
  logic [NumAdapters-1:0] tx_commit_q;
  logic [NumAdapters-1:0] serve_q;
  logic [NumAdapters-1:0] reanswer_q;
  logic [NumAdapters-1:0] silent_q;
  logic [NumAdapters-1:0][1:0] age_q;  // silent periods since the source was last heard
  logic [NumAdapters-1:0] pend_q;
  logic [NumAdapters-1:0] commit_wait_q;  // offer taken, commit waits for an answer slot

  // CLASS RESYNC SLOTS
  // One class resync runs at a time as requester. A report that finds the slot taken
  // starts nothing, and the next report of its source tries again.
  logic cr_busy_q;
  logic [AdapterW-1:0] cr_peer_q;
  logic [ClassW-1:0] cr_cls_q;
  logic [EpochW-1:0] cr_tag_q;
  logic cr_tx_q;  // class commit owed
  logic cr_sent_q;  // class commit sent in this retry period
  logic cr_taken_q;  // answer taken for adoption
  // One class commit waits at a time as responder. A later one from another peer is
  // ignored, and its requester sends it again after a retry period. A repeat of the
  // last class commit served is answered again without a second serve.
  logic cs_valid_q;
  logic [AdapterW-1:0] cs_peer_q;
  logic [ClassW-1:0] cs_cls_q;
  logic [EpochW-1:0] cs_tag_q;
  logic cs_again_q;
  logic cs_last_valid_q;
  logic [AdapterW-1:0] cs_last_peer_q;
  logic [ClassW-1:0] cs_last_cls_q;
  logic [EpochW-1:0] cs_last_tag_q;

  // The pair with itself counts as synchronized. The strap is decoded into flops, because
  // the drop of data cells by pair, and the counter behind it, otherwise start at the port.
  // Link receive holds data cells until the init walks end, long after the flops take it.
  logic [NumAdapters-1:0] self_hot_q;

  always_ff @(posedge clk_i) self_hot_q <= NumAdapters'(1) << self;

  for (genvar p = 0; p < NumAdapters; p++) begin : g_synced
    assign pair_synced_o[p] = (phase_q[p] == PhSynced) || self_hot_q[p];
  end

  // QUIET AND RETRY TIMER
  // The quiet time runs from reset. The same period then paces retries, and an attempt is
  // retried only after a whole period in which it sent nothing, so none of its messages
  // can still be in flight.
  logic [15:0] timer_q;
  logic tick;

  assign tick = (timer_q >= quiet_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) timer_q <= '0;
    else timer_q <= tick ? '0 : timer_q + 1'b1;
  end

  // SILENT SOURCE TIMER
  // A synchronized source unheard for two whole periods while it holds reservations is
  // silent. Its pair then resyncs as if this adapter had asked for it.
  logic [19:0] silent_cnt_q;
  logic silent_tick;

  assign silent_tick = (silent_time_i != '0) && (silent_cnt_q >= silent_time_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) silent_cnt_q <= '0;
    else silent_cnt_q <= (silent_tick || silent_time_i == '0) ? '0 : silent_cnt_q + 1'b1;
  end

  // SILENT SOURCE QUIET
  // The hello of a silent source waits RESYNC.quiet after the last source was found
  // silent. Nothing is granted to the source in that time, so every grant still in flight
  // lands before its serve. A later silent source restarts the wait of every such peer.
  logic [15:0] hold_q;
  logic hold_done;

  assign hold_done = (hold_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= '0;
    else if (silent_o) hold_q <= quiet_i;
    else if (!hold_done) hold_q <= hold_q - 1'b1;
  end

  // MESSAGE DECODE
  // A received message is registered first, so that its decode starts from flops.
  logic rx_valid_q;
  ctrl_msg_t rx_msg_q;
  logic [AdapterW-1:0] rx_peer;
  logic [ClassW-1:0] rx_cls;
  resync_body_t rx_req;
  resync_answer_t rx_ans;
  logic is_hello;
  logic is_offer;
  logic is_commit;
  logic is_class_req;
  logic is_answer;
  logic peer_in_resync;
  logic hello_ok;
  logic offer_ok;
  logic commit_serve;
  logic commit_again;
  logic answer_room;
  logic class_room;
  logic slot_hit;
  logic answer_ok;
  logic class_req_ok;
  logic class_answer_due;
  logic class_answer_ok;
  logic rx_ignored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_msg_q   <= '0;
    end else begin
      rx_valid_q <= rx_valid_i;
      if (rx_valid_i) rx_msg_q <= rx_msg_i;
    end
  end

  assign rx_peer = AdapterW'(rx_msg_q.sender);
  assign rx_cls = ClassW'(rx_msg_q.cls);
  assign rx_req = resync_body_t'(rx_msg_q.body);
  assign rx_ans = resync_answer_t'(rx_msg_q.body);
  assign is_hello = rx_valid_q && rx_msg_q.mtype == MsgResyncReq && rx_req.step == StepHello;
  assign is_offer = rx_valid_q && rx_msg_q.mtype == MsgResyncReq && rx_req.step == StepOffer;
  assign is_commit = rx_valid_q && rx_msg_q.mtype == MsgResyncReq &&
      rx_req.step == StepCommit && !rx_req.single;
  assign is_class_req = rx_valid_q && rx_msg_q.mtype == MsgResyncReq &&
      rx_req.step == StepCommit && rx_req.single;
  assign is_answer = rx_valid_q && rx_msg_q.mtype == MsgResyncAck;
  assign peer_in_resync = phase_q[rx_peer] != PhSynced;

  // When both ends resync at once, the end that kept its state answers, or the higher
  // adapter number when both are alike.
  assign hello_ok = is_hello && rx_peer != self &&
      (!peer_in_resync || (!fresh_q[rx_peer] && rx_req.fresh) ||
       (fresh_q[rx_peer] == rx_req.fresh && self > rx_peer));
  assign offer_ok = is_offer && phase_q[rx_peer] == PhHello && rx_req.epoch != '0;
  assign commit_serve = is_commit && open_q[rx_peer] && rx_req.epoch == offer_epoch_q[rx_peer];
  assign commit_again = is_commit && !open_q[rx_peer] && rx_req.epoch != '0 &&
      rx_req.epoch == offer_epoch_q[rx_peer];
  assign answer_ok = is_answer && !rx_ans.single && phase_q[rx_peer] == PhCommit &&
      rx_ans.epoch == commit_epoch_q[rx_peer] && !taken_q[rx_peer][rx_cls] && slot_hit &&
      answer_room;

  // Class resync messages are taken only between synchronized pairs.
  assign class_req_ok = is_class_req && rx_peer != self && phase_q[rx_peer] == PhSynced &&
      (!cs_valid_q || cs_peer_q == rx_peer);
  assign class_answer_due = is_answer && rx_ans.single && cr_busy_q && !cr_taken_q &&
      rx_peer == cr_peer_q && rx_cls == cr_cls_q && rx_ans.epoch == cr_tag_q &&
      phase_q[rx_peer] == PhSynced;
  assign class_answer_ok = class_answer_due && class_room;
  assign rx_ignored = rx_valid_q && !hello_ok && !offer_ok && !commit_serve && !commit_again &&
      !answer_ok && !class_req_ok && !class_answer_ok;

  // ANSWERS TO ADOPT
  // Pair answers go first. The two kinds never concern the same pair at once.
  logic adopt_valid;
  logic adopt_pop;
  adopt_t adopt_in;
  adopt_t adopt_head;
  logic pair_valid;
  adopt_t pair_head;
  logic [CountW-1:0] adopt_count;
  logic class_valid;
  adopt_t class_head;
  logic [$clog2(ClassDepth):0] unused_class_count;

  assign adopt_in = '{single: rx_ans.single, peer: rx_peer, cls: rx_cls, body: rx_ans};

  chb_fifo #(
    .T    (adopt_t),
    .Depth(AnswerDepth)
  ) u_adopt_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (answer_ok),
    .in_ready_o (answer_room),
    .in_data_i  (adopt_in),
    .out_valid_o(pair_valid),
    .out_ready_i(adopt_pop),
    .out_data_o (pair_head),
    .count_o    (adopt_count)
  );

  chb_fifo #(
    .T    (adopt_t),
    .Depth(ClassDepth)
  ) u_class_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (class_answer_ok),
    .in_ready_o (class_room),
    .in_data_i  (adopt_in),
    .out_valid_o(class_valid),
    .out_ready_i(adopt_pop && !pair_valid),
    .out_data_o (class_head),
    .count_o    (unused_class_count)
  );

  assign adopt_valid = pair_valid || class_valid;
  assign adopt_head  = pair_valid ? pair_head : class_head;

  // ANSWER SLOTS
  // A slot is held from the grant of a peer's commit until the peer leaves the commit
  // phase. The grant needs room for every answer the held slots and the new one may still
  // bring beside the pair answers already queued. Room is registered, which is safe
  // because only a grant adds to the answers due and no grant follows another in the next
  // cycle.
  logic [AnswerSlots-1:0] slot_valid_q;
  logic [AnswerSlots-1:0][AdapterW-1:0] slot_peer_q;
  logic [AnswerSlots-1:0][ClassW:0] slot_owed;
  logic [CountW:0] answers_due;
  logic slot_free;
  logic [$clog2(AnswerSlots)-1:0] slot_index;
  logic room_q;
  logic [$clog2(AnswerSlots)-1:0] slot_index_q;
  logic wait_any;
  logic [AdapterW-1:0] wait_pick;
  logic wait_cand_valid_q;
  logic [AdapterW-1:0] wait_cand_q;
  logic grant;

  always_comb begin
    slot_hit = 1'b0;
    slot_free = 1'b0;
    slot_index = '0;
    answers_due = (CountW + 1)'(adopt_count);
    for (int k = 0; k < AnswerSlots; k++) begin
      slot_owed[k] = (ClassW + 1)'(NumClasses) -
          (ClassW + 1)'($countones(taken_q[slot_peer_q[k]]));
      if (slot_valid_q[k]) begin
        answers_due = answers_due + (CountW + 1)'(slot_owed[k]);
        if (slot_peer_q[k] == rx_peer) slot_hit = 1'b1;
      end else if (!slot_free) begin
        slot_free  = 1'b1;
        slot_index = $clog2(AnswerSlots)'(k);
      end
    end
  end

  chb_ctrl_pick #(
    .Width(NumAdapters)
  ) u_wait_pick (
    .req_i  (commit_wait_q),
    .start_i('0),
    .valid_o(wait_any),
    .index_o(wait_pick)
  );

  assign grant = wait_cand_valid_q && commit_wait_q[wait_cand_q] && room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cand_valid_q <= 1'b0;
      wait_cand_q <= '0;
      slot_valid_q <= '0;
      slot_peer_q <= '0;
      room_q <= 1'b0;
      slot_index_q <= '0;
    end else begin
      // The pick skips the cycle after a grant, whose wait bit and slot are not yet seen.
      wait_cand_valid_q <= wait_any && !grant;
      wait_cand_q <= wait_pick;
      room_q <= slot_free &&
          answers_due + (CountW + 1)'(NumClasses) <= (CountW + 1)'(AnswerSlots * NumClasses);
      slot_index_q <= slot_index;
      for (int k = 0; k < AnswerSlots; k++) begin
        if (slot_valid_q[k] && phase_q[slot_peer_q[k]] != PhCommit) slot_valid_q[k] <= 1'b0;
      end
      if (grant) begin
        slot_valid_q[slot_index_q] <= 1'b1;
        slot_peer_q[slot_index_q]  <= wait_cand_q;
      end
    end
  end

  // SERVE PICK
  logic serve_any;
  logic [AdapterW-1:0] serve_pick;
  logic serve_cand_valid_q;
  logic [AdapterW-1:0] serve_cand_q;

  chb_ctrl_pick #(
    .Width(NumAdapters)
  ) u_serve_pick (
    .req_i  (serve_q | reanswer_q | silent_q),
    .start_i('0),
    .valid_o(serve_any),
    .index_o(serve_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serve_cand_valid_q <= 1'b0;
      serve_cand_q <= '0;
    end else begin
      serve_cand_valid_q <= serve_any;
      serve_cand_q <= serve_pick;
    end
  end

  // JOB ENGINE
  logic job_start_serve;
  logic job_start_class;
  logic job_single;
  logic adopt_finish;
  logic serve_finish;
  logic stream_answers;
  logic [AdapterW-1:0] job_peer;
  logic job_serve;
  logic served_class;
  logic answers_valid;
  logic [AdapterW-1:0] answers_peer;
  resync_answer_t [NumClasses-1:0] answers;
  logic [NumClasses-1:0] answers_mask;
  logic [ClassW-1:0] job_cls;

  chb_ctrl_resync_job u_job (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .fresh_i         (fresh_q),
    .adopt_valid_i   (adopt_valid),
    .adopt_pop_o     (adopt_pop),
    .adopt_peer_i    (adopt_head.peer),
    .adopt_cls_i     (adopt_head.cls),
    .adopt_single_i  (adopt_head.single),
    .adopt_body_i    (adopt_head.body),
    .serve_valid_i   (serve_cand_valid_q &&
                      (serve_q[serve_cand_q] || reanswer_q[serve_cand_q] || silent_q[serve_cand_q])),
    .serve_peer_i    (serve_cand_q),
    .serve_flag_i    (serve_q[serve_cand_q]),
    .silent_flag_i   (silent_q[serve_cand_q]),
    .serve_skip_i    (skip_req_q[serve_cand_q]),
    .serve_epoch_i   (offer_epoch_q[serve_cand_q]),
    .job_start_serve_o(job_start_serve),
    .class_valid_i   (cs_valid_q),
    .class_peer_i    (cs_peer_q),
    .class_cls_i     (cs_cls_q),
    .class_tag_i     (cs_tag_q),
    .class_again_i   (cs_again_q),
    .job_start_class_o(job_start_class),
    .rc_valid_o      (rc_valid_o),
    .rc_ready_i      (rc_ready_i),
    .rc_op_o         (rc_op_o),
    .rc_res_valid_i  (rc_res_valid_i),
    .rc_res_i        (rc_res_i),
    .ec_valid_o      (ec_valid_o),
    .ec_ready_i      (ec_ready_i),
    .ec_op_o         (ec_op_o),
    .ec_res_valid_i  (ec_res_valid_i),
    .ec_res_i        (ec_res_i),
    .rl_valid_o      (rl_valid_o),
    .rl_ready_i      (rl_ready_i),
    .rl_op_o         (rl_op_o),
    .rl_res_valid_i  (rl_res_valid_i),
    .rl_done_next_i  (rl_done_next_i),
    .fl_valid_o      (fl_valid_o),
    .fl_ready_i      (fl_ready_i),
    .fl_o            (fl_o),
    .job_peer_o      (job_peer),
    .job_cls_o       (job_cls),
    .job_serve_o     (job_serve),
    .job_single_o    (job_single),
    .adopt_finish_o  (adopt_finish),
    .serve_finish_o  (serve_finish),
    .served_o        (served_class),
    .silent_o        (silent_o),
    .answers_valid_o (answers_valid),
    .answers_peer_o  (answers_peer),
    .answers_o       (answers),
    .answers_mask_o  (answers_mask),
    .answers_taken_i (stream_answers)
  );

  // TRANSMIT STREAM
  chb_ctrl_resync_tx u_tx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .self_id_i      (self_id_i),
    .pend_i         (pend_q),
    .pend_valid_o   (pend_valid_o),
    .pend_dest_o    (pend_dest_o),
    .tx_hello_i     (tx_hello_q),
    .tx_offer_i     (tx_offer_q),
    .tx_commit_i    (tx_commit_q),
    .fresh_i        (fresh_q),
    .skip_i         (skipped_q),
    .offer_epoch_i  (offer_epoch_q),
    .commit_epoch_i (commit_epoch_q),
    .class_tx_i     (cr_tx_q),
    .class_peer_i   (cr_peer_q),
    .class_cls_i    (cr_cls_q),
    .class_tag_i    (cr_tag_q),
    .answers_valid_i(answers_valid),
    .answers_peer_i (answers_peer),
    .answers_i      (answers),
    .answers_mask_i (answers_mask),
    .answers_taken_o(stream_answers),
    .rd_valid_i     (rd_valid_i),
    .rd_dest_i      (rd_dest_i),
    .msg_valid_o    (msg_valid_o),
    .msg_last_o     (msg_last_o),
    .msg_o          (msg_o)
  );

  // A synchronized pair whose report is too far ahead resyncs the report's class alone.
  logic far_start;

  assign far_start = far_valid_i && !cr_busy_q && phase_q[far_src_i] == PhSynced &&
      far_src_i != self && (AdapterW + 1)'(far_src_i) < peer_count;

  // CLASS RESYNC UPDATES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cr_busy_q <= 1'b0;
      cr_peer_q <= '0;
      cr_cls_q <= '0;
      cr_tag_q <= '0;
      cr_tx_q <= 1'b0;
      cr_sent_q <= 1'b0;
      cr_taken_q <= 1'b0;
      cs_valid_q <= 1'b0;
      cs_peer_q <= '0;
      cs_cls_q <= '0;
      cs_tag_q <= '0;
      cs_again_q <= 1'b0;
      cs_last_valid_q <= 1'b0;
      cs_last_peer_q <= '0;
      cs_last_cls_q <= '0;
      cs_last_tag_q <= '0;
    end else begin
      // Requester
      if (tick) begin
        if (cr_busy_q && !cr_sent_q && !cr_taken_q) cr_tx_q <= 1'b1;
        cr_sent_q <= 1'b0;
      end
      if (rd_valid_i && rd_dest_i == cr_peer_q && cr_tx_q) begin
        cr_tx_q   <= 1'b0;
        cr_sent_q <= 1'b1;
      end
      if (class_answer_ok) begin
        cr_taken_q <= 1'b1;
        cr_sent_q  <= 1'b1;
      end
      // A pair resync of the peer covers the class.
      if ((adopt_finish && job_single && job_peer == cr_peer_q) ||
          (silent_o && job_peer == cr_peer_q)) begin
        cr_busy_q  <= 1'b0;
        cr_tx_q    <= 1'b0;
        cr_taken_q <= 1'b0;
      end
      if (far_start) begin
        cr_busy_q <= 1'b1;
        cr_peer_q <= far_src_i;
        cr_cls_q <= far_cls_i;
        cr_tag_q <= next_epoch(cr_tag_q);
        cr_tx_q <= 1'b1;
        cr_sent_q <= 1'b1;
        cr_taken_q <= 1'b0;
      end

      // Responder
      if (job_start_class) begin
        cs_valid_q <= 1'b0;
        cs_last_valid_q <= 1'b1;
        cs_last_peer_q <= cs_peer_q;
        cs_last_cls_q <= cs_cls_q;
        cs_last_tag_q <= cs_tag_q;
      end
      if (class_req_ok) begin
        cs_valid_q <= 1'b1;
        cs_peer_q <= rx_peer;
        cs_cls_q <= rx_cls;
        cs_tag_q <= rx_req.epoch;
        cs_again_q <= cs_last_valid_q && cs_last_peer_q == rx_peer && cs_last_cls_q == rx_cls &&
            cs_last_tag_q == rx_req.epoch;
      end
    end
  end

  assign class_busy_o = cr_busy_q;
  assign class_src_o  = cr_peer_q;
  assign class_cls_o  = cr_cls_q;

  // PER-PEER UPDATES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= {NumAdapters{PhQuiet}};
      fresh_q <= '1;
      skipped_q <= '0;
      skip_req_q <= '0;
      commit_epoch_q <= '0;
      sent_q <= '0;
      taken_q <= '0;
      finished_q <= '0;
      offer_epoch_q <= '0;
      open_q <= '0;
      tx_hello_q <= '0;
      tx_offer_q <= '0;
      tx_commit_q <= '0;
      serve_q <= '0;
      reanswer_q <= '0;
      silent_q <= '0;
      age_q <= '0;
      pend_q <= '0;
      commit_wait_q <= '0;
    end else begin
      // Silent sources
      for (int p = 0; p < NumAdapters; p++) begin
        if (silent_tick && age_q[p] != 2'd2) age_q[p] <= age_q[p] + 1'b1;
        if (age_q[p] == 2'd2 && src_busy_i[p] && phase_q[p] == PhSynced &&
            (AdapterW + 1)'(p) < peer_count && AdapterW'(p) != self) begin
          silent_q[p] <= 1'b1;
          age_q[p] <= '0;
        end
      end
      if (heard_valid_i) age_q[heard_src_i] <= '0;

      // Retry timer: quiet peers start, stalled attempts start again.
      if (tick) begin
        for (int p = 0; p < NumAdapters; p++) begin
          if ((AdapterW + 1)'(p) < peer_count && AdapterW'(p) != self &&
              ((phase_q[p] == PhQuiet && !skipped_q[p]) ||
               ((phase_q[p] == PhHello || phase_q[p] == PhCommit) && !sent_q[p] &&
                !commit_wait_q[p] && taken_q[p] == finished_q[p]))) begin
            phase_q[p] <= PhHello;
            tx_hello_q[p] <= 1'b1;
            pend_q[p] <= 1'b1;
            taken_q[p] <= '0;
            finished_q[p] <= '0;
          end
        end
        sent_q <= '0;
        if (cr_busy_q && !cr_sent_q && !cr_taken_q) pend_q[cr_peer_q] <= 1'b1;
      end

      // Silent sources start once their quiet time is over.
      for (int p = 0; p < NumAdapters; p++) begin
        if ((AdapterW + 1)'(p) < peer_count && phase_q[p] == PhQuiet && skipped_q[p] &&
            hold_done) begin
          phase_q[p] <= PhHello;
          tx_hello_q[p] <= 1'b1;
          pend_q[p] <= 1'b1;
          sent_q[p] <= 1'b1;
          taken_q[p] <= '0;
          finished_q[p] <= '0;
        end
      end

      // Messages of the transmit stream leave their flags.
      if (rd_valid_i) begin
        tx_hello_q[rd_dest_i]  <= 1'b0;
        tx_offer_q[rd_dest_i]  <= 1'b0;
        tx_commit_q[rd_dest_i] <= 1'b0;
        if (tx_hello_q[rd_dest_i] || tx_commit_q[rd_dest_i]) sent_q[rd_dest_i] <= 1'b1;
      end
      if (pend_valid_o) pend_q[pend_dest_o] <= 1'b0;

      // Received messages
      if (hello_ok) begin
        skip_req_q[rx_peer] <= rx_req.skip;
        if (!open_q[rx_peer]) begin
          offer_epoch_q[rx_peer] <= next_epoch(offer_epoch_q[rx_peer]);
          open_q[rx_peer] <= 1'b1;
        end
        tx_offer_q[rx_peer] <= 1'b1;
        pend_q[rx_peer] <= 1'b1;
      end
      if (offer_ok) begin
        commit_epoch_q[rx_peer] <= rx_req.epoch;
        phase_q[rx_peer] <= PhCommit;
        commit_wait_q[rx_peer] <= 1'b1;
      end
      if (grant) begin
        commit_wait_q[wait_cand_q] <= 1'b0;
        tx_commit_q[wait_cand_q] <= 1'b1;
        sent_q[wait_cand_q] <= 1'b1;
        pend_q[wait_cand_q] <= 1'b1;
      end
      if (commit_serve) begin
        serve_q[rx_peer] <= 1'b1;
        open_q[rx_peer]  <= 1'b0;
      end
      if (commit_again) reanswer_q[rx_peer] <= 1'b1;
      if (answer_ok) begin
        taken_q[rx_peer][rx_cls] <= 1'b1;
        sent_q[rx_peer] <= 1'b1;
      end

      // Jobs
      if (job_start_serve) begin
        serve_q[serve_cand_q] <= 1'b0;
        reanswer_q[serve_cand_q] <= 1'b0;
        silent_q[serve_cand_q] <= 1'b0;
      end
      // The pair of a silent source leaves synchronization here, and no grant is read for
      // it until the pair has resynced.
      if (silent_o) begin
        skipped_q[job_peer] <= 1'b1;
        phase_q[job_peer] <= PhQuiet;
      end
      if (far_start) pend_q[far_src_i] <= 1'b1;
      if (serve_finish) begin
        pend_q[job_peer] <= 1'b1;
        // A served peer that was in its own resync with this adapter counts as
        // synchronized, since the other end adopts this adapter's counts.
        if (job_serve && phase_q[job_peer] != PhSynced) begin
          phase_q[job_peer] <= PhSynced;
          commit_wait_q[job_peer] <= 1'b0;
          fresh_q[job_peer] <= 1'b0;
          skipped_q[job_peer] <= 1'b0;
          taken_q[job_peer] <= '0;
          finished_q[job_peer] <= '0;
        end
      end
      if (adopt_finish && !job_single) begin
        finished_q[job_peer][job_cls] <= 1'b1;
        if ((finished_q[job_peer] | (NumClasses'(1) << job_cls)) == '1 &&
            phase_q[job_peer] == PhCommit) begin
          phase_q[job_peer] <= PhSynced;
          fresh_q[job_peer] <= 1'b0;
          skipped_q[job_peer] <= 1'b0;
          taken_q[job_peer] <= '0;
          finished_q[job_peer] <= '0;
        end
      end
    end
  end

  // Event outputs are registered, off the result paths of the credit units.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_o  <= 1'b0;
      adopted_o <= 1'b0;
      ignored_o <= 1'b0;
      far_o <= 1'b0;
    end else begin
      served_o <= served_class;
      adopted_o <= adopt_finish;
      ignored_o <= rx_ignored;
      far_o <= far_start;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{
    glb_i.enable,
    rx_req.reserved,
    rx_ans.reserved,
    unused_class_count
  };

  // ASSERTIONS
  `CHB_ASSERT(a_synced_not_taking, phase_q[rx_peer] == PhSynced |-> !answer_ok)
  `CHB_ASSERT(a_one_answer_kind, !(answer_ok && class_answer_ok))
  // An answer owed to a peer that holds a slot always finds room.
  `CHB_ASSERT(a_answer_room,
              is_answer && !rx_ans.single && slot_hit && !taken_q[rx_peer][rx_cls] |-> answer_room)
  `CHB_ASSERT(a_class_room, class_answer_due |-> class_room)
  `CHB_ASSERT(a_commit_waits, commit_wait_q[wait_cand_q] |-> phase_q[wait_cand_q] == PhCommit)
  `CHB_COVER(c_commit_waits, wait_cand_valid_q && commit_wait_q[wait_cand_q] && !grant)
  `CHB_ASSERT(a_class_tag_set, cr_busy_q |-> cr_tag_q != '0)
  `CHB_ASSERT_KNOWN(a_rx_valid_known, rx_valid_i)
  `CHB_ASSERT(a_rx_sender, rx_valid_i |-> 32'(rx_msg_i.sender) < NumAdapters)
  `CHB_COVER(c_collision_answered, hello_ok && peer_in_resync)
  `CHB_COVER(c_answer_again, commit_again)
  `CHB_COVER(c_far_resync, far_start)
  `CHB_COVER(c_far_while_busy, far_valid_i && cr_busy_q)
  `CHB_COVER(c_class_answer, class_answer_ok)

endmodule
