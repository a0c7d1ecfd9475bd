// Control receive queue: control cells of every link, taken one a cycle.
module chb_ctrl_intake
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LINKS
  input logic [NumPlanes-1:0] rx_valid_i,
  output logic [NumPlanes-1:0] rx_ready_o,
  input rxcell_t [NumPlanes-1:0] rx_cell_i,

  // ENGINE
  output logic head_valid_o,
  input logic pop_i,  // the head shows on head_o in the next cycle
  output ctrl_rx_entry_t head_o,

  // EVENTS
  output logic overrun_o
);
  `include "chb_assert.svh"

  localparam int unsigned LinkW = (NumPlanes > 1) ? $clog2(NumPlanes) : 1;
  localparam int unsigned PtrW = (CtrlRxDepth > 1) ? $clog2(CtrlRxDepth) : 1;
  localparam int unsigned EntryBits = $bits(ctrl_rx_entry_t);

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] p);
    return (32'(p) == CtrlRxDepth - 1) ? '0 : p + 1'b1;
  endfunction

  // LINK CHOICE
  // A cell is taken from a link every time it is picked, so no link slot waits on the queue.
  logic [LinkW-1:0] link_last_q;
  logic link_found;
  logic [LinkW-1:0] link_pick;
  ctrl_rx_entry_t entry;

  chb_ctrl_pick #(
    .Width(NumPlanes)
  ) u_link_pick (
    .req_i  (rx_valid_i),
    .start_i(link_last_q + 1'b1),
    .valid_o(link_found),
    .index_o(link_pick)
  );

  always_comb begin
    rx_ready_o = '0;
    if (link_found) rx_ready_o[link_pick] = 1'b1;
    entry.src = rx_cell_i[link_pick].hdr.src;
    entry.msg_count = rx_cell_i[link_pick].hdr.msg_count;
    entry.msgs = rx_cell_i[link_pick].payload[MaxMsgs*MsgBytes*8-1:0];
  end

  // QUEUE
  logic [PtrW-1:0] wr_q;
  logic [PtrW-1:0] rd_q;
  logic [PtrW:0] count_q;
  logic full;
  logic write;

  assign full = (32'(count_q) == CtrlRxDepth);
  assign write = link_found && !full;
  assign head_valid_o = (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_last_q <= '0;
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
      overrun_o <= 1'b0;
    end else begin
      if (link_found) link_last_q <= link_pick;
      if (write) wr_q <= next_ptr(wr_q);
      if (pop_i) rd_q <= next_ptr(rd_q);
      count_q <= count_q + (PtrW + 1)'(write) - (PtrW + 1)'(pop_i);
      overrun_o <= link_found && full;
    end
  end

  logic [EntryBits-1:0] head_bits;

  chb_ram_1r1w #(
    .Words(CtrlRxDepth),
    .Width(EntryBits)
  ) u_cells (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (pop_i),
    .rd_addr_i(rd_q),
    .rd_data_o(head_bits),
    .wr_en_i  (write),
    .wr_addr_i(wr_q),
    .wr_data_i(entry)
  );

  assign head_o = ctrl_rx_entry_t'(head_bits);

  // Only the source and message count of each header are queued.
  logic unused_bits;
  assign unused_bits = ^rx_cell_i;

  // ASSERTIONS
  `CHB_ASSERT(a_pop_queued, pop_i |-> head_valid_o)
  `CHB_ASSERT(a_count_range, 32'(count_q) <= CtrlRxDepth)
  `CHB_ASSERT(a_one_ready, $onehot0(rx_ready_o))
  `CHB_ASSERT(a_ready_with_valid, (rx_ready_o & ~rx_valid_i) == '0)
  `CHB_ASSERT(a_ptr_order, 32'(count_q) == ((32'(wr_q) + CtrlRxDepth - 32'(rd_q)) % CtrlRxDepth)
              || (32'(count_q) == CtrlRxDepth && wr_q == rd_q))
  `CHB_ASSERT_KNOWN(a_rx_valid_known, rx_valid_i)
  `CHB_COVER(c_full, full && pop_i)
  `CHB_COVER(c_overrun, overrun_o)

endmodule
