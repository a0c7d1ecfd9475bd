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

  // HEADERS OF FILLING DATA CELLS, FROM LINK RECEIVE
  input logic [NumPlanes-1:0] check_valid_i,
  input rx_check_t [NumPlanes-1:0] check_i,  // held until the next data cell starts
  output logic [NumPlanes-1:0] verdict_valid_o,
  output rx_verdict_t verdict_o,

  // HEAD CELLS OF THE LINK RECEIVE BUFFERS
  input logic [NumPlanes-1:0] cell_valid_i,
  input logic [NumPlanes-1:0] cell_beyond_i,  // verdict of the head cell was not ok
  output logic [NumPlanes-1:0] cell_ready_o,

  // CELL WRITER
  output logic [NumPlanes-1:0] cell_valid_o,
  input logic [NumPlanes-1:0] cell_ready_i,

  output logic drop_o
);
  `include "chb_assert.svh"

  function automatic logic within_granted(input logic [31:0] cum, input logic [IssuedW-1:0] issued);
    return $signed({issued, GrantShift'(0)} - cum) >= 0;
  endfunction

  // STAGE 0: PICK AND READ
  // A link has at most one header waiting, and the pick is round robin, so a header is
  // picked within 8 cycles of its arrival and judged 2 cycles later. That is 11 cycles
  // after the first beat, well before the cell completes at its 16th.
  logic [NumPlanes-1:0] pend_q;
  logic [NumPlanes-1:0] wanted;
  logic pick_valid;
  logic [PlaneW-1:0] pick;
  logic [PlaneW-1:0] rr_q;
  rx_check_t picked;
  logic [IssuedW-1:0] issued_rdata;

  assign wanted = pend_q | check_valid_i;
  assign picked = check_i[pick];

  chb_ctrl_pick #(
    .Width(NumPlanes)
  ) u_pick (
    .req_i  (wanted),
    .start_i(rr_q),
    .valid_o(pick_valid),
    .index_o(pick)
  );

  // The copy trails the message lane by a cycle. A grant is issued a whole loop before its
  // cells arrive, so only a forged cell can meet its own catch-up here.
  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width(IssuedW)
  ) u_issued_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (pick_valid),
    .rd_addr_i(picked.ctx),
    .rd_data_o(issued_rdata),
    .wr_en_i  (issued_wr_i),
    .wr_addr_i(issued_ctx_i),
    .wr_data_i(issued_i)
  );

  // STAGES 1 AND 2
  logic a_valid_q;
  logic [PlaneW-1:0] a_link_q;
  logic [CheckTagW-1:0] a_tag_q;
  logic [31:0] a_cum_q;
  logic a_known_q;
  logic b_valid_q;
  logic [PlaneW-1:0] b_link_q;
  logic [CheckTagW-1:0] b_tag_q;
  logic [31:0] b_cum_q;
  logic [IssuedW-1:0] b_issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      rr_q <= '0;
      a_valid_q <= 1'b0;
      a_link_q <= '0;
      a_tag_q <= '0;
      a_cum_q <= '0;
      a_known_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_link_q <= '0;
      b_tag_q <= '0;
      b_cum_q <= '0;
      b_issued_q <= '0;
    end else begin
      pend_q <= wanted;
      if (pick_valid) begin
        pend_q[pick] <= 1'b0;
        rr_q <= pick + 1'b1;
      end
      a_valid_q <= pick_valid;
      a_link_q <= pick;
      a_tag_q <= picked.tag;
      a_cum_q <= picked.credit_cum;
      a_known_q <= issued_known_i[picked.ctx];
      b_valid_q <= a_valid_q;
      b_link_q <= a_link_q;
      b_tag_q <= a_tag_q;
      b_cum_q <= a_cum_q;
      b_issued_q <= a_known_q ? issued_rdata : '0;
    end
  end

  // A verdict whose tag no longer matches the link's filling cell is ignored there.
  always_comb begin
    verdict_valid_o = '0;
    if (b_valid_q) verdict_valid_o[b_link_q] = 1'b1;
  end

  assign verdict_o.tag = b_tag_q;
  assign verdict_o.ok = within_granted(b_cum_q, b_issued_q);

  // HEAD DROP
  // One cell beyond its grants is dropped a cycle, so the drop counter sees one pulse each.
  logic [NumPlanes-1:0] beyond;
  logic drop_valid;
  logic [PlaneW-1:0] drop_link;
  logic [PlaneW-1:0] drop_rr_q;
  logic [NumPlanes-1:0] drop;

  assign beyond = cell_valid_i & cell_beyond_i;

  chb_ctrl_pick #(
    .Width(NumPlanes)
  ) u_drop_pick (
    .req_i  (beyond),
    .start_i(drop_rr_q),
    .valid_o(drop_valid),
    .index_o(drop_link)
  );

  always_comb begin
    drop = '0;
    if (drop_valid) drop[drop_link] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drop_rr_q <= '0;
    else if (drop_valid) drop_rr_q <= drop_link + 1'b1;
  end

  // OUTPUTS
  assign cell_valid_o = cell_valid_i & ~cell_beyond_i;
  assign cell_ready_o = (cell_ready_i & cell_valid_o) | drop;
  assign drop_o = drop_valid;

  // ASSERTIONS
  `CHB_ASSERT(a_pick_wanted, pick_valid |-> wanted[pick])
  `CHB_ASSERT(a_drop_of_waiting, drop_o |-> (drop & beyond) == drop)
  `CHB_ASSERT(a_ready_of_valid, (cell_ready_o & ~cell_valid_i) == '0)
  `CHB_ASSERT_KNOWN(a_valid_known, cell_valid_o)
  `CHB_ASSERT_KNOWN(a_verdict_known, verdict_valid_o)
  `CHB_COVER(c_forged_drop, drop_o)
  `CHB_COVER(c_all_wanted, wanted == '1)
  `CHB_COVER(c_pass_all, cell_valid_o == '1)

endmodule
