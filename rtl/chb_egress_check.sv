// Grant check of arriving data cells against the grant bytes issued to their context.
module chb_egress_check
  import chb_pkg::*;
#(
  localparam int unsigned GrantShift = $clog2(GrantBytes),
  localparam int unsigned IssuedW = 32 - GrantShift
) (
  input logic clk_i,
  input logic rst_ni,

  // GRANTS ISSUED, FROM THE MESSAGE LANE
  input logic issued_wr_i,
  input logic [CtxW-1:0] issued_ctx_i,
  input logic [IssuedW-1:0] issued_i,
  input logic [NumVoqs-1:0] issued_known_i,  // contexts the message lane has written

  // LINK RECEIVE BUFFERS
  input logic [NumPlanes-1:0] cell_valid_i,
  output logic [NumPlanes-1:0] cell_ready_o,
  input rxcell_t [NumPlanes-1:0] cell_i,
  input logic [NumPlanes-1:0] cell_cut_i,  // head cell taken by another consumer

  // CELL WRITER
  output logic [NumPlanes-1:0] cell_valid_o,
  input logic [NumPlanes-1:0] cell_ready_i,

  output logic drop_o
);
  `include "chb_assert.svh"

  function automatic logic within_granted(input logic [31:0] cum, input logic [IssuedW-1:0] issued);
    return $signed({issued, GrantShift'(0)} - cum) >= 0;
  endfunction

  // PER-LINK STATE
  logic [NumPlanes-1:0] passed_q;  // head cell checked and within its grants
  logic [NumPlanes-1:0] busy;  // head cell in the check pipeline

  // STAGE 0: PICK AND READ
  logic a_valid_q;
  logic [PlaneW-1:0] a_link_q;
  logic [31:0] a_cum_q;
  logic a_known_q;
  logic b_valid_q;
  logic [PlaneW-1:0] b_link_q;
  logic [31:0] b_cum_q;
  logic [IssuedW-1:0] b_issued_q;
  logic [NumPlanes-1:0] wanted;
  logic pick_valid;
  logic [PlaneW-1:0] pick;
  logic [PlaneW-1:0] rr_q;
  logic [CtxW-1:0] pick_ctx;
  logic [IssuedW-1:0] issued_rdata;

  always_comb begin
    busy = '0;
    if (a_valid_q) busy[a_link_q] = 1'b1;
    if (b_valid_q) busy[b_link_q] = 1'b1;
  end

  assign wanted = cell_valid_i & ~passed_q & ~busy;

  chb_ctrl_pick #(
    .Width(NumPlanes)
  ) u_pick (
    .req_i  (wanted),
    .start_i(rr_q),
    .valid_o(pick_valid),
    .index_o(pick)
  );

  assign pick_ctx = {AdapterW'(cell_i[pick].hdr.src), ClassW'(cell_i[pick].hdr.cls)};

  // The copy trails the message lane by a cycle. A grant is issued a whole loop before its
  // cells arrive, so only a forged cell can meet its own catch-up here.
  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width(IssuedW)
  ) u_issued_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (pick_valid),
    .rd_addr_i(pick_ctx),
    .rd_data_o(issued_rdata),
    .wr_en_i  (issued_wr_i),
    .wr_addr_i(issued_ctx_i),
    .wr_data_i(issued_i)
  );

  // STAGES 1 AND 2
  // A cell taken by another consumer while in the pipeline (a pair that left sync) ends its
  // check.
  logic c_ok;
  logic [NumPlanes-1:0] c_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
      a_valid_q <= 1'b0;
      a_link_q <= '0;
      a_cum_q <= '0;
      a_known_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_link_q <= '0;
      b_cum_q <= '0;
      b_issued_q <= '0;
    end else begin
      if (pick_valid) rr_q <= pick + 1'b1;
      a_valid_q <= pick_valid;
      a_link_q <= pick;
      a_cum_q <= cell_i[pick].hdr.credit_cum;
      a_known_q <= issued_known_i[pick_ctx];
      b_valid_q <= a_valid_q && !cell_cut_i[a_link_q];
      b_link_q <= a_link_q;
      b_cum_q <= a_cum_q;
      b_issued_q <= a_known_q ? issued_rdata : '0;
    end
  end

  assign c_ok = within_granted(b_cum_q, b_issued_q);

  always_comb begin
    c_drop = '0;
    if (b_valid_q && !cell_cut_i[b_link_q] && !c_ok) c_drop[b_link_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      passed_q <= passed_q & ~(cell_valid_o & cell_ready_i) & ~cell_cut_i;
      if (b_valid_q && !cell_cut_i[b_link_q] && c_ok) passed_q[b_link_q] <= 1'b1;
    end
  end

  // OUTPUTS
  assign cell_valid_o = cell_valid_i & passed_q;
  assign cell_ready_o = (cell_ready_i & passed_q) | c_drop;
  assign drop_o = |c_drop;

  logic unused_bits;
  assign unused_bits = ^{cell_i};

  // ASSERTIONS
  `CHB_ASSERT(a_passed_held, (passed_q & ~cell_valid_i & ~cell_cut_i) == '0)
  `CHB_ASSERT(a_drop_of_waiting, drop_o |-> (c_drop & cell_valid_i) == c_drop)
  `CHB_ASSERT(a_pick_not_busy, pick_valid |-> !busy[pick] && !passed_q[pick])
  `CHB_ASSERT_KNOWN(a_valid_known, cell_valid_o)
  `CHB_COVER(c_forged_drop, drop_o)
  `CHB_COVER(c_pass_all, cell_valid_o == '1)

endmodule
