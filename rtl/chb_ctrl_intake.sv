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
  // The pick stays one-hot into the cell select, because it follows the valids straight
  // from the ports.
  logic [LinkW-1:0] link_last_q;
  logic [NumPlanes-1:0] link_after;
  logic [NumPlanes-1:0] link_chosen;
  logic [NumPlanes-1:0] link_hot;
  logic [LinkW-1:0] link_pick;
  logic link_found;
  ctrl_rx_entry_t entry;

  always_comb begin
    for (int l = 0; l < NumPlanes; l++) link_after[l] = (LinkW'(l) > link_last_q);
  end

  assign link_chosen = ((rx_valid_i & link_after) != '0) ? (rx_valid_i & link_after) : rx_valid_i;
  assign link_hot = link_chosen & (~link_chosen + NumPlanes'(1));
  assign link_found = (rx_valid_i != '0);

  always_comb begin
    rx_ready_o = link_hot;
    link_pick = '0;
    entry = '0;
    for (int l = 0; l < NumPlanes; l++) begin
      if (link_hot[l]) begin
        link_pick = link_pick | LinkW'(l);
        entry.src = entry.src | rx_cell_i[l].hdr.src;
        entry.msg_count = entry.msg_count | rx_cell_i[l].hdr.msg_count;
        entry.msgs = entry.msgs | rx_cell_i[l].payload[MaxMsgs*MsgBytes*8-1:0];
      end
    end
  end

  // QUEUE
  logic [PtrW-1:0] wr_q;
  logic [PtrW-1:0] rd_q;
  logic [PtrW:0] count_q;
  logic full;
  logic write;
  logic write_q;
  logic [PtrW-1:0] write_addr_q;
  ctrl_rx_entry_t write_entry_q;

  // The count includes a cell still in the write stage, which is the youngest and is not
  // yet readable.
  assign full = (32'(count_q) == CtrlRxDepth);
  assign write = link_found && !full;
  assign head_valid_o = (count_q > (PtrW + 1)'(write_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_last_q <= '0;
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
      write_q <= 1'b0;
      write_addr_q <= '0;
      overrun_o <= 1'b0;
    end else begin
      if (link_found) link_last_q <= link_pick;
      write_q <= write;
      if (write) begin
        write_addr_q <= wr_q;
        wr_q <= next_ptr(wr_q);
      end
      if (pop_i) rd_q <= next_ptr(rd_q);
      count_q <= count_q + (PtrW + 1)'(write) - (PtrW + 1)'(pop_i);
      overrun_o <= link_found && full;
    end
  end

  // WRITE STAGE
  // The picked cell is registered before the RAM, so the tile pins are driven from flops.
  always_ff @(posedge clk_i) begin
    write_entry_q <= entry;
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
    .wr_en_i  (write_q),
    .wr_addr_i(write_addr_q),
    .wr_data_i(write_entry_q)
  );

  assign head_o = ctrl_rx_entry_t'(head_bits);

  // Only the source and message count of each header are queued.
  logic unused_bits;
  assign unused_bits = ^rx_cell_i;

  // ASSERTIONS
  `CHB_ASSERT(a_pop_queued, pop_i |-> head_valid_o)
  `CHB_ASSERT(a_count_range, 32'(count_q) <= CtrlRxDepth)
  `CHB_ASSERT(a_pop_not_pending, pop_i && write_q |-> rd_q != write_addr_q)
  `CHB_ASSERT(a_pending_is_newest, write_q |-> next_ptr(write_addr_q) == wr_q)
  `CHB_ASSERT(a_one_ready, $onehot0(rx_ready_o))
  `CHB_ASSERT(a_ready_with_valid, (rx_ready_o & ~rx_valid_i) == '0)
  `CHB_ASSERT(a_ptr_order, 32'(count_q) == ((32'(wr_q) + CtrlRxDepth - 32'(rd_q)) % CtrlRxDepth)
              || (32'(count_q) == CtrlRxDepth && wr_q == rd_q))
  `CHB_ASSERT_KNOWN(a_rx_valid_known, rx_valid_i)
  `CHB_COVER(c_full, full && pop_i)
  `CHB_COVER(c_overrun, overrun_o)

endmodule
