// Plane health: spray mask, reachability and destination flush from link status.
module chb_plane_health
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input glb_cfg_t glb_i,
  input ph_cfg_t cfg_i,
  input logic [NumPlanes-1:0] link_up_i,
  input logic [NumPlanes-1:0] rx_error_i,
  input logic [NumPlanes-1:0] rx_keepalive_i,
  input logic [NumPlanes-1:0] reach_valid_i,
  input reach_upd_t [NumPlanes-1:0] reach_i,
  output logic [NumPlanes-1:0] spray_mask_o,
  output logic [NumAdapters-1:0][NumPlanes-1:0] reach_o,
  output logic [NumPlanes-1:0] rx_live_o,
  output logic flush_valid_o,
  output logic [AdapterW-1:0] flush_dest_o,
  output ph_ev_t ev_o
);
  `include "chb_assert.svh"

  localparam int unsigned MaxShift = 3;  // clean interval grows to 8 times its setting
  localparam int unsigned ErrW = 9;
  localparam int unsigned CleanW = 20 + MaxShift;
  localparam int unsigned HoldW = 20;
  localparam int unsigned AgeW = 20;
  localparam int unsigned KaW = 16;
  localparam int unsigned RoundW = 17 - AdapterW;  // scan rounds of one flush time, plus one

  // ERROR WINDOW
  logic [15:0] window_q;
  logic window_start;

  assign window_start = (window_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) window_q <= '0;
    else if (({1'b0, window_q} + 17'd1) >= {1'b0, cfg_i.err_window}) window_q <= '0;
    else window_q <= window_q + 16'd1;
  end

  // PLANE STATE
  logic [NumPlanes-1:0][KaW-1:0] ka_age_q;
  logic [NumPlanes-1:0][KaW-1:0] ka_age_d;
  logic [NumPlanes-1:0][ErrW-1:0] err_count_q;
  logic [NumPlanes-1:0][ErrW-1:0] err_count_d;
  logic [NumPlanes-1:0][CleanW-1:0] clean_q;
  logic [NumPlanes-1:0][CleanW-1:0] clean_d;
  logic [NumPlanes-1:0][HoldW-1:0] hold_q;  // cycles since the plane last rejoined
  logic [NumPlanes-1:0][HoldW-1:0] hold_d;
  logic [NumPlanes-1:0][1:0] shift_q;
  logic [NumPlanes-1:0][1:0] shift_d;
  logic [NumPlanes-1:0] failed_q;
  logic [NumPlanes-1:0] failed_d;
  logic [NumPlanes-1:0] present;
  logic [NumPlanes-1:0] over_errors;
  logic [NumPlanes-1:0] fail_cond;
  logic [NumPlanes-1:0] dirty;
  logic [NumPlanes-1:0][CleanW-1:0] clean_target;
  logic [ErrW-1:0] err_base;

  always_comb begin
    for (int p = 0; p < NumPlanes; p++) begin
      ka_age_d[p] = rx_keepalive_i[p] ? '0 : (ka_age_q[p] == '1) ? ka_age_q[p] : ka_age_q[p] + 1'b1;

      err_base = window_start ? '0 : err_count_q[p];
      err_count_d[p] = (rx_error_i[p] && (err_base != '1)) ? err_base + 1'b1 : err_base;

      present[p] = ka_age_q[p] < cfg_i.keepalive_timeout;
      over_errors[p] = err_count_d[p] > {1'b0, cfg_i.err_threshold};
      fail_cond[p] = !link_up_i[p] || !present[p] || over_errors[p];
      dirty[p] = fail_cond[p] || rx_error_i[p];
      clean_target[p] = CleanW'(cfg_i.clean_interval) << shift_q[p];

      failed_d[p] = failed_q[p];
      clean_d[p] = clean_q[p];
      shift_d[p] = shift_q[p];
      hold_d[p] = (hold_q[p] == '1) ? hold_q[p] : hold_q[p] + 1'b1;

      if (!failed_q[p]) begin
        if (fail_cond[p]) begin
          failed_d[p] = 1'b1;
          clean_d[p]  = '0;
          if (hold_q[p] < cfg_i.flap_hold) begin
            if (shift_q[p] != 2'(MaxShift)) shift_d[p] = shift_q[p] + 2'd1;
          end else begin
            shift_d[p] = '0;
          end
        end
      end else if (dirty[p]) begin
        clean_d[p] = '0;
      end else begin
        if (clean_q[p] != '1) clean_d[p] = clean_q[p] + 1'b1;
        if (clean_d[p] >= clean_target[p]) begin
          failed_d[p] = 1'b0;
          hold_d[p]   = '0;
        end
      end
    end
  end

  ph_ev_t ev_q;

  // A plane starts failed and joins only after keepalives have been clean for the interval.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ka_age_q <= '1;
      err_count_q <= '0;
      clean_q <= '0;
      hold_q <= '1;
      shift_q <= '0;
      failed_q <= '1;
      spray_mask_o <= '0;
      rx_live_o <= '0;
      ev_q <= '0;
    end else begin
      ka_age_q <= ka_age_d;
      err_count_q <= err_count_d;
      clean_q <= clean_d;
      hold_q <= hold_d;
      shift_q <= shift_d;
      failed_q <= failed_d;
      for (int p = 0; p < NumPlanes; p++) begin
        spray_mask_o[p] <= cfg_i.plane_enable[p] && link_up_i[p] && !failed_d[p];
        rx_live_o[p] <= link_up_i[p] && (ka_age_d[p] < cfg_i.keepalive_timeout);
        ev_q.plane_down[p] <= !failed_q[p] && failed_d[p];
        ev_q.plane_up[p] <= failed_q[p] && !failed_d[p];
        ev_q.down_errors[p] <= !failed_q[p] && over_errors[p];
        ev_q.down_keepalive[p] <= !failed_q[p] && !present[p];
        ev_q.down_link[p] <= !failed_q[p] && !link_up_i[p];
      end
    end
  end

  // REACHABILITY
  logic [NumPlanes-1:0][AgeW-1:0] reach_age_q;
  logic [NumPlanes-1:0][AgeW-1:0] reach_age_d;
  logic [NumPlanes-1:0] expired;

  always_comb begin
    for (int p = 0; p < NumPlanes; p++) begin
      if (reach_valid_i[p]) reach_age_d[p] = '0;
      else if (reach_age_q[p] == '1) reach_age_d[p] = reach_age_q[p];
      else reach_age_d[p] = reach_age_q[p] + 1'b1;
      expired[p] = !reach_valid_i[p] && (reach_age_d[p] >= cfg_i.reach_age);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_age_q <= '1;
      reach_o <= '0;
    end else begin
      reach_age_q <= reach_age_d;
      for (int p = 0; p < NumPlanes; p++) begin
        for (int d = 0; d < NumAdapters; d++) begin
          if (reach_valid_i[p]) reach_o[d][p] <= reach_i[p].reach[d];
          else if (expired[p]) reach_o[d][p] <= 1'b0;
        end
      end
    end
  end

  // FLUSH SCAN
  // Each destination is visited once every NumAdapters cycles, and its count of visits found
  // unreachable is kept in a small RAM. The first pass after reset writes every entry.
  logic [AdapterW-1:0] scan_q;
  logic init_q;
  logic scan_valid_q;
  logic [AdapterW-1:0] scan_dest_q;
  logic scan_unreach_q;
  logic scan_init_q;
  logic [RoundW-1:0] visits_rd;
  logic [RoundW-1:0] visits_old;
  logic [RoundW-1:0] visits_new;
  logic [RoundW-1:0] visits_wr;
  logic [16:0] rounds;
  logic flush;

  assign rounds = ({1'b0, cfg_i.unreach_flush_time} + 17'(NumAdapters - 1)) >> AdapterW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      init_q <= 1'b1;
      scan_valid_q <= 1'b0;
      scan_init_q <= 1'b0;
      scan_dest_q <= '0;
      scan_unreach_q <= 1'b0;
      flush_valid_o <= 1'b0;
      flush_dest_o <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
      if (scan_q == AdapterW'(NumAdapters - 1)) init_q <= 1'b0;
      scan_valid_q <= 1'b1;
      scan_init_q <= init_q;
      scan_dest_q <= scan_q;
      scan_unreach_q <= (reach_o[scan_q] & spray_mask_o) == '0;
      flush_valid_o <= flush;
      flush_dest_o <= scan_dest_q;
    end
  end

  assign visits_old = scan_init_q ? '0 : visits_rd;
  assign visits_new = !scan_unreach_q ? '0 : (visits_old == '1) ? visits_old : visits_old + 1'b1;
  assign flush = scan_valid_q && scan_unreach_q && (17'(visits_new) > rounds)
      && (9'(scan_dest_q) < glb_i.adapter_count);
  assign visits_wr = flush ? RoundW'(1) : visits_new;

  chb_ram_1r1w #(
    .Words(NumAdapters),
    .Width(RoundW)
  ) u_visits (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (1'b1),
    .rd_addr_i(scan_q),
    .rd_data_o(visits_rd),
    .wr_en_i  (scan_valid_q),
    .wr_addr_i(scan_dest_q),
    .wr_data_i(visits_wr)
  );

  always_comb begin
    ev_o = ev_q;
    ev_o.unreach_flush = flush_valid_o;
  end

  // Only the adapter count of the global settings is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_enable;
  assign unused_enable = glb_i.enable;
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  for (genvar p = 0; p < NumPlanes; p++) begin : g_assert
    `CHB_ASSERT(a_reach_plane, reach_valid_i[p] |-> 32'(reach_i[p].plane) == p)
    `CHB_ASSERT(a_mask_health, spray_mask_o[p] |-> !failed_q[p])
    `CHB_ASSERT(a_shift_range, 32'(shift_q[p]) <= MaxShift)
  end
  `CHB_ASSERT_KNOWN(a_mask_known, spray_mask_o)
  `CHB_ASSERT_KNOWN(a_flush_known, flush_valid_o)
  `CHB_ASSERT(a_flush_dest, flush_valid_o |-> 9'(flush_dest_o) < glb_i.adapter_count)
  `CHB_ASSERT(a_flush_spacing, flush_valid_o |=> !flush_valid_o || flush_dest_o != $past
                               (flush_dest_o))

endmodule
