// Per-class backlog totals and the threshold preference bit of each VOQ.
module chb_spray_thresh
  import chb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] shift_i,
    input logic upd_valid_i,
    input logic [VoqW-1:0] upd_voq_i,
    input logic [23:0] upd_backlog_i,
    output logic [NumClasses-1:0][NumAdapters-1:0] pref_o
);
  `include "chb_assert.svh"

  localparam int unsigned BacklogW = 24;
  localparam int unsigned TotalW = BacklogW + 2;

  // INIT
  logic init_done_q;
  logic [VoqW-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == VoqW'(NumVoqs - 1)) init_done_q <= 1'b1;
    end
  end

  // LAST BACKLOG PER VOQ
  // Copy a serves updates. Copy b serves a sweep that re-evaluates one VOQ every cycle,
  // so a VOQ that does not change cannot keep a stale bit.
  logic s1_valid_q;
  logic [VoqW-1:0] s1_voq_q;
  logic [BacklogW-1:0] s1_backlog_q;
  logic s2_valid_q;
  logic [VoqW-1:0] s2_voq_q;
  logic [BacklogW-1:0] s2_backlog_q;
  logic [BacklogW-1:0] old_rd;
  logic [BacklogW-1:0] old_backlog;
  logic [TotalW-1:0] total_new;
  logic ram_wr;
  logic [VoqW-1:0] ram_wr_addr;
  logic [BacklogW-1:0] ram_wr_data;
  logic [VoqW-1:0] sweep_q;
  logic sweep_valid_q;
  logic [VoqW-1:0] sweep_voq_q;
  logic [BacklogW-1:0] sweep_rd;

  assign ram_wr = !init_done_q || s1_valid_q;
  assign ram_wr_addr = init_done_q ? s1_voq_q : init_addr_q;
  assign ram_wr_data = init_done_q ? s1_backlog_q : '0;

  chb_ram_1r1w #(
      .Words(NumVoqs),
      .Width(BacklogW)
  ) u_backlog_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (upd_valid_i),
      .rd_addr_i(upd_voq_i),
      .rd_data_o(old_rd),
      .wr_en_i  (ram_wr),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  chb_ram_1r1w #(
      .Words(NumVoqs),
      .Width(BacklogW)
  ) u_backlog_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (init_done_q),
      .rd_addr_i(sweep_q),
      .rd_data_o(sweep_rd),
      .wr_en_i  (ram_wr),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  // CLASS TOTALS
  // Stage 1 forms the change of the VOQ's backlog, stage 2 adds it to its class total and
  // stage 3 compares the new backlog with the class threshold. The write of the previous
  // update lands in the cycle this read was issued, so its backlog is forwarded.
  localparam int unsigned DeltaW = BacklogW + 1;

  logic [NumClasses-1:0][TotalW-1:0] total_q;
  logic [NumClasses-1:0][TotalW-1:0] thresh_q;  // total shifted by the configured amount
  logic [DeltaW-1:0] delta;
  logic [DeltaW-1:0] s2_delta_q;
  logic [ClassW-1:0] s2_cls;
  logic s3_valid_q;
  logic [VoqW-1:0] s3_voq_q;
  logic [BacklogW-1:0] s3_backlog_q;

  assign s2_cls = s2_voq_q[ClassW-1:0];
  assign old_backlog = (s2_valid_q && s2_voq_q == s1_voq_q) ? s2_backlog_q : old_rd;
  assign delta = DeltaW'(s1_backlog_q) - DeltaW'(old_backlog);
  assign total_new = total_q[s2_cls] + {{(TotalW - DeltaW) {s2_delta_q[DeltaW-1]}}, s2_delta_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_voq_q <= '0;
      s1_backlog_q <= '0;
      s2_valid_q <= 1'b0;
      s2_voq_q <= '0;
      s2_backlog_q <= '0;
      s2_delta_q <= '0;
      s3_valid_q <= 1'b0;
      s3_voq_q <= '0;
      s3_backlog_q <= '0;
      total_q <= '0;
      thresh_q <= '0;
      sweep_q <= '0;
      sweep_valid_q <= 1'b0;
      sweep_voq_q <= '0;
    end else begin
      s1_valid_q <= upd_valid_i;
      if (upd_valid_i) begin
        s1_voq_q <= upd_voq_i;
        s1_backlog_q <= upd_backlog_i;
      end
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_voq_q <= s1_voq_q;
        s2_backlog_q <= s1_backlog_q;
        s2_delta_q <= delta;
      end
      if (s2_valid_q) total_q[s2_cls] <= total_new;
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_voq_q <= s2_voq_q;
        s3_backlog_q <= s2_backlog_q;
      end
      for (int c = 0; c < NumClasses; c++) thresh_q[c] <= total_q[c] >> shift_i;
      sweep_valid_q <= init_done_q;
      if (init_done_q) begin
        sweep_voq_q <= sweep_q;
        sweep_q <= sweep_q + 1'b1;
      end
    end
  end

  // PREFERENCE
  // A sweep read may miss an update in flight, so it yields to that update's own result.
  logic sweep_write;
  logic [ClassW-1:0] sweep_cls;
  logic [ClassW-1:0] s3_cls;

  assign sweep_cls = sweep_voq_q[ClassW-1:0];
  assign s3_cls = s3_voq_q[ClassW-1:0];
  assign sweep_write = sweep_valid_q && !(s1_valid_q && s1_voq_q == sweep_voq_q) &&
      !(s2_valid_q && s2_voq_q == sweep_voq_q) && !(s3_valid_q && s3_voq_q == sweep_voq_q);

  logic [NumClasses-1:0][NumAdapters-1:0] pref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pref_q <= '0;
    end else begin
      if (sweep_write) begin
        pref_q[sweep_cls][sweep_voq_q[VoqW-1:ClassW]] <= (sweep_rd != '0) &&
            (TotalW'(sweep_rd) >= thresh_q[sweep_cls]);
      end
      if (s3_valid_q) begin
        pref_q[s3_cls][s3_voq_q[VoqW-1:ClassW]] <= (s3_backlog_q != '0) &&
            (TotalW'(s3_backlog_q) >= thresh_q[s3_cls]);
      end
    end
  end

  assign pref_o = pref_q;

  `CHB_ASSERT(a_no_update_in_init, upd_valid_i |-> init_done_q)
  `CHB_ASSERT(a_total_covers, s2_valid_q |-> !total_new[TotalW-1])

endmodule
