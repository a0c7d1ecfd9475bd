// Resync jobs: one adoption of a class, or one serve of a peer or a class, through the credit units.
module chb_ctrl_resync_job
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [NumAdapters-1:0] fresh_i,

  // ANSWERS TO ADOPT AND PEERS TO SERVE
  input logic adopt_valid_i,
  output logic adopt_pop_o,
  input logic [AdapterW-1:0] adopt_peer_i,
  input logic [ClassW-1:0] adopt_cls_i,
  input logic adopt_single_i,  // class resync: the egress side of the class alone
  input resync_answer_t adopt_body_i,
  input logic serve_valid_i,
  input logic [AdapterW-1:0] serve_peer_i,
  input logic serve_flag_i,  // commit served, else silent source or answer again
  input logic silent_flag_i,
  input logic serve_skip_i,  // the peer's hello asked the serve to take a sequence number
  input logic [EpochW-1:0] serve_epoch_i,
  output logic job_start_serve_o,
  input logic class_valid_i,  // class commit to serve
  input logic [AdapterW-1:0] class_peer_i,
  input logic [ClassW-1:0] class_cls_i,
  input logic [EpochW-1:0] class_tag_i,
  input logic class_again_i,  // answer again without a serve
  output logic job_start_class_o,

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

  // RESULTS
  output logic [AdapterW-1:0] job_peer_o,
  output logic [ClassW-1:0] job_cls_o,
  output logic job_serve_o,  // the job serves a commit
  output logic job_single_o,  // the job adopts the answer of a class resync
  output logic adopt_finish_o,
  output logic serve_finish_o,
  output logic served_o,  // a class served, before its register
  output logic silent_o,
  output logic answers_valid_o,
  output logic [AdapterW-1:0] answers_peer_o,
  output resync_answer_t [NumClasses-1:0] answers_o,
  output logic [NumClasses-1:0] answers_mask_o,  // classes to send
  input logic answers_taken_i
);
  `include "chb_assert.svh"

  localparam int unsigned GrantShift = $clog2(GrantBytes);
  localparam int unsigned WaitW = 4;  // cycles between probes of a running cascade
  localparam logic [SeqW-1:0] Window = SeqW'(SeqWindow);

  typedef enum logic [3:0] {
    JobIdle,
    JobAdoptCredit,
    JobAdoptRelease,
    JobAdoptEgress,
    JobAdoptProbe,
    JobAdoptFlush,
    JobServeEgress,
    JobServeFlush,
    JobServeProbe,
    JobServeCredit,
    JobServeSend,
    JobSilentProbe,
    JobSilentDone,
    JobWait
  } job_e;

  typedef enum logic [1:0] {
    KindRead,   // answer a repeated commit again
    KindServe,
    KindSilent,  // discard the open packets and reservations of a silent source
    KindClass    // serve the credit of one class
  } kind_e;

  // Sequence a is ahead of b by 1 to W.
  function automatic logic ahead(logic [SeqW-1:0] a, logic [SeqW-1:0] b);
    logic [SeqW-1:0] offset;
    offset = a - b;
    return (offset != '0) && (offset <= Window);
  endfunction

  // JOB ENGINE
  // One adoption of a class, or one serve of a peer over all its classes, at a time.
  job_e job_q;
  logic [AdapterW-1:0] job_peer_q;
  logic [ClassW-1:0] job_cls_q;
  kind_e job_kind_q;
  logic job_single_q;
  logic job_again_q;
  logic job_skip_q;
  logic [EpochW-1:0] job_epoch_q;
  resync_answer_t job_ans_q;  // adoption: the answer taken
  logic [SeqW-1:0] job_target_q;
  logic [WaitW-1:0] wait_q;
  job_e resume_q;
  logic issued_q;  // the current operation was taken
  resync_answer_t [NumClasses-1:0] answers_q;
  logic answers_valid_q;
  logic [NumClasses-1:0] answers_mask_q;
  logic [AdapterW-1:0] answers_peer_q;
  logic job_start_serve;
  logic job_start_adopt;
  logic job_start_class;
  logic adopt_finish;
  logic serve_finish;
  logic [SeqW-1:0] flush_target;

  assign job_start_adopt = (job_q == JobIdle) && adopt_valid_i;
  assign job_start_serve = (job_q == JobIdle) && !adopt_valid_i && !answers_valid_q &&
      serve_valid_i;
  assign job_start_class = (job_q == JobIdle) && !adopt_valid_i && !answers_valid_q &&
      !serve_valid_i && class_valid_i;
  assign adopt_pop_o = job_start_adopt;
  // The context moves forward to tx_next. A pair serve takes one sequence number, so a
  // context that skipped one for a silent source is never past tx_next. A context past it
  // all the same, which takes a fault, stays there, because a flush only moves forward. A
  // fresh context may be anywhere.
  assign adopt_finish = (job_q == JobAdoptProbe) && rl_res_valid_i &&
      ((rl_done_next_i == job_ans_q.tx_next) ||
       (!fresh_i[job_peer_q] && ahead(rl_done_next_i, job_ans_q.tx_next)));
  assign serve_finish = (job_q == JobServeSend);
  assign silent_o = (job_q == JobSilentDone);
  assign flush_target = ahead(
      job_ans_q.tx_next, rl_done_next_i
  ) ? job_ans_q.tx_next : rl_done_next_i + Window;

  always_comb begin
    rc_valid_o = !issued_q && (job_q == JobAdoptCredit || job_q == JobServeCredit);
    rc_op_o = '0;
    rc_op_o.voq = {job_peer_q, job_cls_q};
    if (job_q == JobAdoptCredit) begin
      rc_op_o.op = RsyAdopt;
      rc_op_o.grant_cum = job_ans_q.grant_cum;
      rc_op_o.seq = job_ans_q.rx_next;
      rc_op_o.report_seq = job_ans_q.report_seq_kept;
    end else begin
      // A pair serve asked for it takes a sequence number beyond the one that a silent
      // source's context has skipped at the requester.
      if (job_kind_q == KindServe && job_skip_q) rc_op_o.op = RsyServeSkip;
      else if (job_kind_q == KindServe) rc_op_o.op = RsyServe;
      else if (job_kind_q == KindClass && !job_again_q) rc_op_o.op = RsyServe;
      else rc_op_o.op = RsyRead;
    end

    ec_valid_o = !issued_q && (job_q == JobAdoptEgress || job_q == JobServeEgress);
    ec_op_o = '0;
    ec_op_o.ctx = {job_peer_q, job_cls_q};
    if (job_q == JobAdoptEgress) begin
      ec_op_o.op = RsyAdopt;
      ec_op_o.issued = job_ans_q.applied_cum;
      ec_op_o.next = job_ans_q.tx_next;
      ec_op_o.report_seq = job_ans_q.report_seq;
    end else begin
      ec_op_o.op = (job_kind_q == KindRead) ? RsyRead : RsyServe;
    end

    rl_valid_o = !issued_q && (job_q == JobAdoptRelease || job_q == JobAdoptProbe ||
                               job_q == JobServeProbe || job_q == JobSilentProbe);
    rl_op_o.set = (job_q == JobAdoptRelease);
    rl_op_o.ctx = {job_peer_q, job_cls_q};
    rl_op_o.released = {job_ans_q.applied_cum, GrantShift'(0)};

    fl_valid_o = (job_q == JobAdoptFlush || job_q == JobServeFlush);
    fl_o.ctx = {job_peer_q, job_cls_q};
    fl_o.seq = job_target_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= JobIdle;
      job_peer_q <= '0;
      job_cls_q <= '0;
      job_kind_q <= KindRead;
      job_single_q <= 1'b0;
      job_again_q <= 1'b0;
      job_skip_q <= 1'b0;
      job_epoch_q <= '0;
      job_ans_q <= '0;
      job_target_q <= '0;
      wait_q <= '0;
      resume_q <= JobIdle;
      issued_q <= 1'b0;
      answers_q <= '0;
      answers_valid_q <= 1'b0;
      answers_mask_q <= '0;
      answers_peer_q <= '0;
    end else begin
      if ((rc_valid_o && rc_ready_i) || (ec_valid_o && ec_ready_i) || (rl_valid_o && rl_ready_i))
        issued_q <= 1'b1;

      unique case (job_q)
        JobIdle: begin
          issued_q <= 1'b0;
          if (job_start_adopt) begin
            // A class resync leaves the credit of the own VOQ toward the peer alone.
            job_q <= adopt_single_i ? JobAdoptRelease : JobAdoptCredit;
            job_single_q <= adopt_single_i;
            job_peer_q <= adopt_peer_i;
            job_cls_q <= adopt_cls_i;
            job_ans_q <= adopt_body_i;
          end else if (job_start_class) begin
            job_q <= JobServeCredit;
            job_peer_q <= class_peer_i;
            job_cls_q <= class_cls_i;
            job_kind_q <= KindClass;
            job_again_q <= class_again_i;
            job_epoch_q <= class_tag_i;
          end else if (job_start_serve) begin
            job_q <= JobServeEgress;
            job_peer_q <= serve_peer_i;
            job_cls_q <= '0;
            job_kind_q <= serve_flag_i ? KindServe : silent_flag_i ? KindSilent : KindRead;
            job_skip_q <= serve_skip_i;
            job_epoch_q <= serve_epoch_i;
          end
        end

        // Adoption of one class
        JobAdoptCredit: begin
          if (rc_res_valid_i) begin
            issued_q <= 1'b0;
            // Tokens still out: try again once they have departed.
            job_q <= rc_res_i.busy ? JobWait : JobAdoptRelease;
            resume_q <= JobAdoptCredit;
          end
        end
        JobAdoptRelease: begin
          if (rl_res_valid_i) begin
            issued_q <= 1'b0;
            job_q <= JobAdoptEgress;
          end
        end
        JobAdoptEgress: begin
          if (ec_res_valid_i) begin
            issued_q <= 1'b0;
            job_q <= JobAdoptProbe;
          end
        end
        JobAdoptProbe: begin
          if (rl_res_valid_i) begin
            issued_q <= 1'b0;
            if (adopt_finish) begin
              job_q <= JobIdle;
            end else begin
              job_q <= JobAdoptFlush;
              job_target_q <= flush_target;
            end
          end
        end
        JobAdoptFlush: begin
          if (fl_ready_i) begin
            job_q <= JobWait;
            resume_q <= JobAdoptProbe;
          end
        end

        // Serve or answer again, class by class
        JobServeEgress: begin
          if (ec_res_valid_i) begin
            issued_q <= 1'b0;
            job_target_q <= ec_res_i.next;
            answers_q[job_cls_q].epoch <= job_epoch_q;
            answers_q[job_cls_q].grant_cum <= ec_res_i.issued;
            answers_q[job_cls_q].report_seq_kept <= ec_res_i.report_seq;
            answers_q[job_cls_q].single <= 1'b0;
            answers_q[job_cls_q].reserved <= '0;
            unique case (job_kind_q)
              KindServe: job_q <= JobServeFlush;
              KindSilent: job_q <= JobSilentProbe;
              default: job_q <= JobServeProbe;
            endcase
          end
        end
        JobServeFlush: begin
          if (fl_ready_i) begin
            job_q <= JobWait;
            resume_q <= JobServeProbe;
          end
        end
        JobServeProbe: begin
          if (rl_res_valid_i) begin
            issued_q <= 1'b0;
            // The flush moves the context up to the last report's next_seq. Cells of the
            // requester above that are released or skipped by their own gap timers within
            // the quiet time.
            if (job_kind_q != KindRead && ahead(job_target_q, rl_done_next_i)) begin
              job_q <= JobWait;
              resume_q <= JobServeProbe;
            end else if (job_kind_q == KindSilent) begin
              job_cls_q <= job_cls_q + 1'b1;
              job_q <= (32'(job_cls_q) == NumClasses - 1) ? JobSilentDone : JobServeEgress;
            end else begin
              answers_q[job_cls_q].rx_next <= rl_done_next_i;
              job_q <= JobServeCredit;
            end
          end
        end
        JobServeCredit: begin
          if (rc_res_valid_i) begin
            issued_q <= 1'b0;
            if (rc_res_i.busy) begin
              job_q <= JobWait;
              resume_q <= JobServeCredit;
            end else begin
              answers_q[job_cls_q].tx_next <= rc_res_i.seq;
              answers_q[job_cls_q].applied_cum <= rc_res_i.credit_cum[31:GrantShift];
              answers_q[job_cls_q].report_seq <= rc_res_i.report_seq;
              if (job_kind_q == KindClass) begin
                answers_q[job_cls_q].epoch <= job_epoch_q;
                answers_q[job_cls_q].rx_next <= '0;
                answers_q[job_cls_q].grant_cum <= '0;
                answers_q[job_cls_q].report_seq_kept <= '0;
                answers_q[job_cls_q].single <= 1'b1;
                answers_q[job_cls_q].reserved <= '0;
                job_q <= JobServeSend;
              end else if (32'(job_cls_q) == NumClasses - 1) begin
                job_q <= JobServeSend;
              end else begin
                job_cls_q <= job_cls_q + 1'b1;
                job_q <= JobServeEgress;
              end
            end
          end
        end
        JobServeSend: begin
          answers_valid_q <= 1'b1;
          answers_mask_q <= (job_kind_q == KindClass) ? NumClasses'(1) << job_cls_q : '1;
          answers_peer_q <= job_peer_q;
          job_q <= JobIdle;
        end

        // Silent source: the context skips at least one sequence number past the last
        // report, which closes the open packet with a gap.
        JobSilentProbe: begin
          if (rl_res_valid_i) begin
            issued_q <= 1'b0;
            if (!ahead(job_target_q, rl_done_next_i)) job_target_q <= rl_done_next_i + 1'b1;
            job_q <= JobServeFlush;
          end
        end
        JobSilentDone: job_q <= JobIdle;

        JobWait: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == '1) job_q <= resume_q;
        end
        default: job_q <= JobIdle;
      endcase

      if (answers_taken_i) answers_valid_q <= 1'b0;
    end
  end

  // OUTPUTS
  assign job_start_serve_o = job_start_serve;
  assign job_peer_o = job_peer_q;
  assign job_cls_o = job_cls_q;
  assign job_serve_o = job_kind_q == KindServe;
  assign job_single_o = job_single_q;
  assign job_start_class_o = job_start_class;
  assign adopt_finish_o = adopt_finish;
  assign serve_finish_o = serve_finish;
  assign served_o = (job_q == JobServeCredit) && rc_res_valid_i && !rc_res_i.busy &&
      (job_kind_q == KindServe || (job_kind_q == KindClass && !job_again_q));
  assign answers_valid_o = answers_valid_q;
  assign answers_peer_o = answers_peer_q;
  assign answers_o = answers_q;
  assign answers_mask_o = answers_mask_q;

  logic unused_bits;
  assign unused_bits = ^{job_ans_q.epoch, job_ans_q.single, job_ans_q.reserved};

  // ASSERTIONS
  `CHB_ASSERT(a_one_job_op, $onehot0({rc_valid_o, ec_valid_o, rl_valid_o, fl_valid_o}))
  `CHB_ASSERT(a_flush_hold, fl_valid_o && !fl_ready_i |=> fl_valid_o && $stable(fl_o))
  `CHB_COVER(c_adopt_flush, job_q == JobAdoptFlush && fl_ready_i)
  `CHB_ASSERT(a_class_answer_single, answers_valid_q |-> answers_mask_q != '0)
  `CHB_COVER(c_class_serve, job_start_class)
  `CHB_COVER(c_serve_busy, job_q == JobServeCredit && rc_res_valid_i && rc_res_i.busy)

endmodule
