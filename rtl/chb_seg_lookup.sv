// Multicast group lookups, issued in start order from the beats taken off the host bus.
module chb_seg_lookup
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // HOST BEAT
  input logic host_valid_i,
  input logic host_ready_i,
  input host_rx_seg_t [HostSegs-1:0] host_seg_i,

  // GROUP TABLE
  input logic list_free_i,  // the destination list can take a bitmap
  output logic lk_read_o,
  output logic lk_req_o,
  output logic [McGroupW-1:0] lk_group_o,
  input logic lk_grant_i
);
  `include "chb_assert.svh"

  localparam int unsigned PtrW = $clog2(McLookupDepth);

  logic [HostSegs-1:0] mc_sop;
  logic [HostSegs-1:0] start;
  logic [1:0] starts;
  logic [PtrW:0] count_q;
  logic [PtrW:0] count_d;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [McLookupDepth-1:0][McGroupW-1:0] group_q;
  logic from_host;
  logic issued;
  logic [1:0][McGroupW-1:0] push_group;

  // MULTICAST STARTS OF THE BEAT TAKEN
  // The same runt rule as parse, so that every lookup meets exactly one start there.
  always_comb begin
    for (int s = 0; s < HostSegs; s++) begin
      mc_sop[s] = host_valid_i && host_ready_i && host_seg_i[s].sop && host_seg_i[s].meta.mcast;
      start[s] = mc_sop[s] && host_seg_i[s].meta.len >= LenW'(MinPktBytes) &&
          host_seg_i[s].meta.len <= LenW'(MaxPktBytes);
    end
    starts = 2'(start[0]) + 2'(start[1]);
  end

  // ISSUE
  // Queued groups go first. With the queue empty the first start of the beat being
  // taken reads the table in the same cycle. The table's enable and address leave out
  // the length check, which is slow from the port, so the table may be read for a runt.
  // Only a lookup it grants is answered. A good start behind a multicast runt in the
  // same beat is looked up from the queue.
  assign from_host = (count_q == '0) && (start[0] || (start[1] && !mc_sop[0]));
  assign lk_read_o = Multicast && list_free_i && (count_q != '0 || mc_sop != '0);
  assign lk_req_o = Multicast && list_free_i && (count_q != '0 || from_host);
  assign lk_group_o = (count_q != '0) ? group_q[rd_ptr_q] :
      mc_sop[0] ? host_seg_i[0].meta.group : host_seg_i[1].meta.group;
  assign issued = lk_req_o && lk_grant_i;

  // QUEUE
  // Every start of the beat is written in, and a start looked up at once is popped in
  // the same cycle from the empty queue. Its writes then do not wait for the grant.
  always_comb begin
    push_group[0] = start[0] ? host_seg_i[0].meta.group : host_seg_i[1].meta.group;
    push_group[1] = host_seg_i[1].meta.group;
    count_d = count_q + (PtrW + 1)'(starts) - (PtrW + 1)'(issued);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
    end else if (Multicast) begin
      count_q <= count_d;
      if (issued) rd_ptr_q <= rd_ptr_q + 1'b1;
      wr_ptr_q <= wr_ptr_q + PtrW'(starts);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start != '0) group_q[wr_ptr_q] <= push_group[0];
    if (start == '1) group_q[wr_ptr_q+1'b1] <= push_group[1];
  end

  if (2 ** PtrW != McLookupDepth) begin : g_depth
    $error("the lookup queue's pointers wrap at a power of 2");
  end

  // Every start waiting here is held in the input buffer, which holds two beats.
  `CHB_ASSERT(a_queue_room, 32'(count_q) + 32'(starts) <= McLookupDepth)
  `CHB_ASSERT(a_one_from_host, issued && from_host |-> start != '0)
  `CHB_ASSERT(a_grant_asked, lk_grant_i |-> lk_req_o)
  `CHB_ASSERT(a_read_asked, lk_req_o |-> lk_read_o)
  `CHB_COVER(c_held_by_software, lk_req_o && !lk_grant_i && from_host)
  `CHB_COVER(c_two_queued, start == '1 && !(issued && from_host))
  `CHB_COVER(c_queue_full, count_q == (PtrW + 1)'(McLookupDepth))
  `CHB_COVER(c_behind_runt, count_q == '0 && list_free_i && start == 2'b10 && mc_sop[0])

endmodule
