// Egress buffer: eight one-port granule banks, each with its own free list.
module chb_reasm_buffer
  import chb_pkg::*;
  import chb_reasm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // READS, FREED AS THEY ARE READ
  input logic [1:0] rd_valid_i,
  input granule_t [1:0] rd_granule_i,
  output logic [1:0][GranuleBits-1:0] rd_data_o,
  output logic [NumBanks-1:0] busy_o,

  // WRITES TO THE HEAD OF EACH FREE LIST
  output logic [NumBanks-1:0] free_valid_o,
  output logic [NumBanks-1:0][IndexW-1:0] free_index_o,
  input logic [NumBanks-1:0] wr_en_i,
  input logic [NumBanks-1:0][GranuleBits-1:0] wr_data_i,
  input logic [2:0] reserve_i,

  // DISCARDED GRANULES, TWO PORTS
  input logic [1:0] reclaim_valid_i,
  input granule_t [1:0] reclaim_granule_i,
  output logic [1:0] reclaim_ready_o,

  output logic [NumBanks-1:0][BankCountW-1:0] bank_count_o,

  output logic [GranuleW:0] free_granules_o,
  output logic [GranuleW:0] bank_free_o
);
  `include "chb_assert.svh"

  localparam int unsigned CountW = BankCountW;

  logic [NumBanks-1:0][GranuleBits-1:0] bank_rdata;
  logic [NumBanks-1:0][1:0] read_hit;
  logic [NumBanks-1:0] push;
  logic [NumBanks-1:0][IndexW-1:0] push_index;
  logic [1:0][BankW-1:0] rd_bank_q;
  logic [GranuleW:0] credit_q;
  logic [1:0] reader_frees;
  logic [NumBanks-1:0][CountW-1:0] bank_count;
  logic [1:0] reclaim_take;

  logic [1:0][BankW-1:0] rd_bank;
  logic [1:0][IndexW-1:0] rd_index;
  logic [1:0][BankW-1:0] reclaim_bank;
  logic [1:0][IndexW-1:0] reclaim_index;

  assign rd_bank = {rd_granule_i[1][BankW-1:0], rd_granule_i[0][BankW-1:0]};
  assign rd_index = {rd_granule_i[1][GranuleW-1:BankW], rd_granule_i[0][GranuleW-1:BankW]};
  assign reclaim_bank = {reclaim_granule_i[1][BankW-1:0], reclaim_granule_i[0][BankW-1:0]};
  assign reclaim_index = {
    reclaim_granule_i[1][GranuleW-1:BankW], reclaim_granule_i[0][GranuleW-1:BankW]
  };

  // BANKS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic req;
    logic [IndexW-1:0] addr;

    assign read_hit[b][0] = rd_valid_i[0] && (rd_bank[0] == BankW'(b));
    assign read_hit[b][1] = rd_valid_i[1] && (rd_bank[1] == BankW'(b));
    assign busy_o[b] = |read_hit[b];
    assign req = busy_o[b] || wr_en_i[b];
    assign addr = read_hit[b][0] ? rd_index[0] : read_hit[b][1] ? rd_index[1] : free_index_o[b];

    chb_ram_1p #(
        .Words(BankWords),
        .Width(GranuleBits)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (!busy_o[b]),
        .addr_i (addr),
        .wdata_i(wr_data_i[b]),
        .rdata_o(bank_rdata[b])
    );

    // A granule read this cycle goes back to its own bank's list, ahead of any discard.
    assign push[b] = busy_o[b] || (reclaim_take[0] && reclaim_bank[0] == BankW'(b)) ||
        (reclaim_take[1] && reclaim_bank[1] == BankW'(b));
    assign push_index[b] = busy_o[b] ? addr :
        (reclaim_take[0] && reclaim_bank[0] == BankW'(b)) ? reclaim_index[0] : reclaim_index[1];

    chb_reasm_free_list #(
        .Entries(BankWords)
    ) u_free (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .head_valid_o(free_valid_o[b]),
        .head_id_o   (free_index_o[b]),
        .pop_i       (wr_en_i[b]),
        .push_i      (push[b]),
        .push_id_i   (push_index[b]),
        .count_o     (bank_count[b])
    );

    `CHB_ASSERT(a_one_read, !(read_hit[b][0] && read_hit[b][1]))
    `CHB_ASSERT(a_write_idle_bank, wr_en_i[b] |-> !busy_o[b] && free_valid_o[b])
  end

  // DISCARD RETURN
  // Port 0 goes first when both return to one bank.
  assign reclaim_ready_o[0] = !busy_o[reclaim_bank[0]];
  assign reclaim_ready_o[1] = !busy_o[reclaim_bank[1]] &&
      !(reclaim_valid_i[0] && reclaim_bank[0] == reclaim_bank[1]);
  assign reclaim_take = reclaim_valid_i & reclaim_ready_o;

  // READ DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_bank_q <= '0;
    else begin
      if (rd_valid_i[0]) rd_bank_q[0] <= rd_bank[0];
      if (rd_valid_i[1]) rd_bank_q[1] <= rd_bank[1];
    end
  end

  assign rd_data_o[0] = bank_rdata[rd_bank_q[0]];
  assign rd_data_o[1] = bank_rdata[rd_bank_q[1]];

  // FREE COUNT
  // Granules promised to a cell in the writer are already taken off.
  assign reader_frees = 2'(rd_valid_i[0]) + 2'(rd_valid_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) credit_q <= (GranuleW + 1)'(EgressGranules);
    else
      credit_q <= credit_q + (GranuleW + 1)'(reader_frees) + (GranuleW + 1)'(reclaim_take[0])
                  + (GranuleW + 1)'(reclaim_take[1])
                  - (GranuleW + 1)'(reserve_i);
  end

  assign free_granules_o = credit_q;

  assign bank_count_o = bank_count;

  // BANK ORDER
  logic [NumBanks-1:0][NumBanks-1:0] more_q;  // [i][b]: bank i holds more than bank b
  logic [NumBanks-1:0][NumBanks-1:0] same_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      more_q <= '0;
      same_q <= '1;
    end else begin
      for (int i = 0; i < NumBanks; i++) begin
        for (int b = 0; b < NumBanks; b++) begin
          more_q[i][b] <= bank_count[i] > bank_count[b];
          same_q[i][b] <= bank_count[i] == bank_count[b];
        end
      end
    end
  end

  // WORST BANK
  // The credit scheduler grants against six times the smallest bank count, less a reserve per
  // bank. The writer takes a cell's granules from the fullest usable banks and at most two banks
  // are read in a cycle, so six granules written lower the smallest count by one at most. The
  // reserve covers the cycles by which the figure trails the counts, and keeps a refilled head
  // in every bank's free list.
  logic [NumBanks-1:0] is_least;
  logic [CountW-1:0] least_q;
  logic [GranuleW:0] bank_free_q;

  always_comb begin
    is_least = '0;
    for (int b = 0; b < NumBanks; b++) begin
      is_least[b] = 1'b1;
      for (int i = 0; i < NumBanks; i++) begin
        if (more_q[b][i] || (i < b && same_q[b][i])) is_least[b] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      least_q <= CountW'(BankWords);
      bank_free_q <= (GranuleW + 1)'(BankFreeScale * (BankWords - BankReserve));
    end else begin
      for (int b = 0; b < NumBanks; b++) if (is_least[b]) least_q <= bank_count[b];
      bank_free_q <= (32'(least_q) > BankReserve) ?
          (GranuleW + 1)'(BankFreeScale * (32'(least_q) - BankReserve)) : '0;
    end
  end

  assign bank_free_o = bank_free_q;

  function automatic int unsigned listed(input logic [NumBanks-1:0][CountW-1:0] counts);
    int unsigned sum = 0;
    for (int b = 0; b < NumBanks; b++) sum += 32'(counts[b]);
    return sum;
  endfunction

  `CHB_ASSERT(a_one_least, $onehot(is_least))
  `CHB_ASSERT(a_bank_free_below_total, 32'(bank_free_q) <= EgressGranules)
  `CHB_ASSERT(a_credit_backed, 32'(credit_q) <= listed(bank_count))
  `CHB_ASSERT(a_reserve_covered, 32'(reserve_i) <= 32'(credit_q))
  `CHB_ASSERT(a_credit_range, 32'(credit_q) <= EgressGranules)
  `CHB_ASSERT(a_reads_distinct, &rd_valid_i |-> rd_bank[0] != rd_bank[1])
  `CHB_ASSERT(a_returns_distinct, &reclaim_take |-> reclaim_bank[0] != reclaim_bank[1])

endmodule
