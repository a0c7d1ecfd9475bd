// Reservations of the egress credit scheduler in whole grants, per source and in total.
module chb_egress_reserve
  import chb_pkg::*;
#(
  localparam int unsigned SrcOutW = 9,
  localparam int unsigned TotalW  = AdapterW + SrcOutW
) (
  input logic clk_i,
  input logic rst_ni,
  input logic [7:0] source_cap_i,
  input logic [15:0] low_water_i,
  input logic [AdapterW:0] src_count_i,
  input logic [GranuleW:0] free_granules_i,
  input logic [NumAdapters-1:0] src_open_i,  // sources with an open packet

  // GRANTS AND RELEASES
  input logic [AdapterW-1:0] reserve_src_i,
  input logic [SrcOutW-1:0] reserve_grants_i,
  input logic release_valid_i,
  input logic [AdapterW-1:0] release_src_i,
  input logic [SrcOutW-1:0] release_grants_i,

  // FLAGS
  output logic [NumAdapters-1:0] src_ok_o,  // under source_cap and below adapter_count
  output logic buffer_ok_o,  // free buffer covers every reservation and one grant more
  output logic normal_ok_o,  // the same above the low-buffer watermark, or nothing open or reserved
  output logic [NumAdapters-1:0] src_busy_o,

  // CHECK OF A GRANT DECIDED ONE CYCLE BEFORE ITS RESERVATION
  input logic grant_check_i,
  input logic [AdapterW-1:0] grant_src_i
);
  `include "chb_assert.svh"

  logic [NumAdapters-1:0][SrcOutW-1:0] src_out_q;
  logic [TotalW-1:0] total_out_q;
  logic [TotalW+7:0] need_granules;
  logic signed [TotalW+8:0] free_low_q;

  assign need_granules = (TotalW + 8)'(total_out_q + 1'b1) * (TotalW + 8)'(GrantGranules);

  // The free count is taken a cycle late here, which only counts cells written in that
  // cycle twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_out_q <= '0;
      total_out_q <= '0;
      src_ok_o <= '0;
      buffer_ok_o <= 1'b0;
      free_low_q <= '0;
      normal_ok_o <= 1'b0;
    end else begin
      for (int s = 0; s < NumAdapters; s++) begin
        src_out_q[s] <= src_out_q[s]
                      + ((reserve_src_i == AdapterW'(s)) ? reserve_grants_i : '0)
                      - ((release_src_i == AdapterW'(s)) ? release_grants_i : '0);
        src_ok_o[s] <= (src_out_q[s] < SrcOutW'(source_cap_i))
                     && ((AdapterW + 1)'(s) < src_count_i);
      end
      total_out_q <= total_out_q + TotalW'(reserve_grants_i) - TotalW'(release_grants_i);
      buffer_ok_o <= (TotalW + 8)'(free_granules_i) >= need_granules;
      free_low_q <= (TotalW + 9)'(free_granules_i) - (TotalW + 9)'(low_water_i);
      // With no packet open and no grant reserved there is no focus to grant, so the
      // watermark is left aside for one grant. Otherwise a watermark above the idle
      // buffer would stop every grant for good.
      normal_ok_o <= ((free_low_q >= 0) && ((TotalW + 8)'(free_low_q) >= need_granules)) ||
                     (total_out_q == '0 && src_open_i == '0);
    end
  end

  for (genvar s = 0; s < NumAdapters; s++) begin : g_src_busy
    assign src_busy_o[s] = src_out_q[s] != '0;
  end

  // ASSERTIONS
  logic src_under_cap;
  logic [TotalW+7:0] free_all;
  logic [TotalW-1:0] total_after;
  logic [TotalW:0] total_avail;
  logic same_src;
  logic [SrcOutW:0] src_avail;

  assign src_under_cap = src_out_q[grant_src_i] < SrcOutW'(source_cap_i);
  assign free_all = (TotalW + 8)'(free_granules_i);
  assign total_after = total_out_q + TotalW'(reserve_grants_i) - TotalW'(release_grants_i);
  assign total_avail = (TotalW + 1)'(total_out_q) + (TotalW + 1)'(reserve_grants_i);
  assign same_src = reserve_src_i == release_src_i;
  assign src_avail = (SrcOutW + 1)'(src_out_q[release_src_i]) +
      (same_src ? (SrcOutW + 1)'(reserve_grants_i) : '0);

  // A grant leaves stage 1 only if the buffer seen one cycle earlier covers every
  // reservation plus this one, and its source is under the cap.
  `CHB_ASSERT(a_grant_has_reservation, grant_check_i |-> $past(free_all)
                                       >= need_granules && src_under_cap)
  `CHB_ASSERT(a_grant_reserves, reserve_grants_i != '0 |=> total_out_q == $past(total_after))
  `CHB_ASSERT(a_release_only_valid, !release_valid_i |-> release_grants_i == '0)
  `CHB_ASSERT(a_total_never_negative, release_valid_i |-> total_avail
                                      >= (TotalW + 1)'(release_grants_i))
  `CHB_ASSERT(a_source_never_negative, release_valid_i |-> src_avail
                                       >= (SrcOutW + 1)'(release_grants_i))
  `CHB_ASSERT_KNOWN(a_reserve_known, reserve_grants_i)

endmodule
