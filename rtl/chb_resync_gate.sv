// Pair resync status, the drop of data cells of pairs out of sync, and glue between units.
module chb_resync_gate
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [8:0] adapter_count_i,

  // PAIR RESYNC
  input logic [NumAdapters-1:0] pair_synced_i,
  input logic class_busy_i,  // data cells of this source and class are dropped
  input logic [AdapterW-1:0] class_src_i,
  input logic [ClassW-1:0] class_cls_i,
  input logic rsy_ignored_i,
  input logic msg_ignored_i,
  output logic pairs_synced_o,
  output logic resync_ignored_o,

  // MESSAGES HEARD FROM PEERS
  input logic report_valid_i,
  input logic [AdapterW-1:0] report_src_i,
  input logic grant_valid_i,
  input logic [AdapterW-1:0] grant_src_i,
  input logic rsy_valid_i,
  input logic [AdapterW-1:0] rsy_src_i,
  output logic heard_valid_o,
  output logic [AdapterW-1:0] heard_src_o,

  // DATA CELLS FROM LINK RECEIVE
  input logic [NumPlanes-1:0] cell_valid_i,
  input logic [NumPlanes-1:0][AdapterW-1:0] cell_src_i,
  input logic [NumPlanes-1:0][ClassW-1:0] cell_cls_i,
  output logic [NumPlanes-1:0] cell_ready_o,
  output logic [3:0] unsynced_o,  // cells dropped in the cycle before, up to one per link

  // DATA CELLS TO THE GRANT CHECK
  output logic [NumPlanes-1:0] check_cell_valid_o,
  input logic [NumPlanes-1:0] check_cell_ready_i,

  // INIT WALKS
  input logic voq_init_done_i,
  input logic rsq_init_done_i,
  input logic reasm_init_done_i,
  output logic init_done_o,

  // KEPT REPORTS TO THE RESEQUENCER
  input logic rpt_kept_valid_i,
  input logic rsq_rpt_ready_i,
  output logic rsq_rpt_valid_o
);

  `include "chb_assert.svh"

  // STATUS
  // Every pair below the adapter count synchronized, every pair when the count is 0
  logic pairs_synced_d;
  logic pairs_synced_q;

  always_comb begin
    pairs_synced_d = 1'b1;
    for (int p = 0; p < NumAdapters; p++) begin
      if ((p < 32'(adapter_count_i) || adapter_count_i == '0) && !pair_synced_i[p])
        pairs_synced_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pairs_synced_q <= 1'b0;
    else pairs_synced_q <= pairs_synced_d;
  end

  assign pairs_synced_o   = pairs_synced_q;
  assign resync_ignored_o = rsy_ignored_i | msg_ignored_i;

  // SOURCE HEARD
  // The engine delivers one message a cycle, so at most one of these is valid.
  assign heard_valid_o = report_valid_i || grant_valid_i || rsy_valid_i;
  assign heard_src_o = report_valid_i ? report_src_i : grant_valid_i ? grant_src_i : rsy_src_i;

  // DROP OF UNSYNCED CELLS
  // Data cells of a pair in resync, or of the class in class resync, are dropped before
  // they take buffer or a handle.
  // The count of drops goes out a cycle later, so that it does not follow the select of
  // the pair's state from input to output.
  logic [NumPlanes-1:0] unsynced_drop;
  logic [3:0] unsynced_count;
  logic [3:0] unsynced_q;

  always_comb begin
    unsynced_count = '0;
    for (int l = 0; l < NumPlanes; l++) begin
      unsynced_drop[l] = cell_valid_i[l] &&
          (!pair_synced_i[cell_src_i[l]] ||
           (class_busy_i && cell_src_i[l] == class_src_i && cell_cls_i[l] == class_cls_i));
      unsynced_count = unsynced_count + 4'(unsynced_drop[l]);
    end
    check_cell_valid_o = cell_valid_i & ~unsynced_drop;
    cell_ready_o = check_cell_ready_i | unsynced_drop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unsynced_q <= '0;
    else unsynced_q <= unsynced_count;
  end

  assign unsynced_o = unsynced_q;

  // READINESS
  assign init_done_o = voq_init_done_i & rsq_init_done_i & reasm_init_done_i;
  assign rsq_rpt_valid_o = rpt_kept_valid_i && rsq_rpt_ready_i;

  // ASSERTIONS
  // The engine sends a report only while the resequencer's report queue has room for every
  // report in flight, and the link receivers hold cells back until every init walk has ended.
  `CHB_ASSERT(a_kept_report_taken, rpt_kept_valid_i |-> rsq_rpt_ready_i)
  `CHB_ASSERT(a_heard_one, $onehot0({report_valid_i, grant_valid_i, rsy_valid_i}))

endmodule
