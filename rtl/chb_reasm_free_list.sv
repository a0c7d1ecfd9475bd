// Free list that starts as a counter and recycles returned ids through a RAM.
module chb_reasm_free_list #(
  parameter int unsigned Entries = 16,
  parameter int unsigned Reserved = 0,
  localparam int unsigned IdW = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned CountW = $clog2(Entries + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  output logic head_valid_o,
  output logic [IdW-1:0] head_id_o,
  input logic pop_i,
  input logic push_i,
  input logic [IdW-1:0] push_id_i,
  output logic [CountW-1:0] count_o
);
  `include "chb_assert.svh"

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] fresh_q;
  logic [CountW-1:0] stored_q;
  logic [IdW-1:0] wr_ptr_q;
  logic [IdW-1:0] rd_ptr_q;
  logic [1:0] head_valid_q;
  logic [1:0][IdW-1:0] head_q;
  logic inflight_q;
  logic [IdW-1:0] ram_rdata;

  logic [1:0] occupied;
  logic refill;
  logic take_ram;
  logic take_fresh;
  logic insert;
  logic [IdW-1:0] insert_id;
  logic [1:0] head_valid_d;
  logic [1:0][IdW-1:0] head_d;

  function automatic logic [IdW-1:0] wrap_inc(input logic [IdW-1:0] ptr);
    return (32'(ptr) == Entries - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign head_valid_o = head_valid_q[0];
  assign head_id_o = head_q[0];
  assign count_o = count_q;

  // REFILL
  // Entries still held after this pop, counting the RAM read in flight.
  assign occupied = 2'(head_valid_q[0]) + 2'(head_valid_q[1]) - 2'(pop_i) + 2'(inflight_q);
  assign refill = (occupied < 2'd2);
  assign take_fresh = refill && !inflight_q && (32'(fresh_q) < Entries);
  assign take_ram = refill && !take_fresh && (stored_q != '0);

  chb_ram_1r1w #(
    .Words(Entries),
    .Width(IdW)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (take_ram),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(ram_rdata),
    .wr_en_i  (push_i),
    .wr_addr_i(wr_ptr_q),
    .wr_data_i(push_id_i)
  );

  // HEAD BUFFER
  assign insert = inflight_q || take_fresh;
  assign insert_id = inflight_q ? ram_rdata : IdW'(fresh_q);

  always_comb begin
    head_valid_d = head_valid_q;
    head_d = head_q;
    if (pop_i) begin
      head_valid_d = {1'b0, head_valid_q[1]};
      head_d[0] = head_q[1];
    end
    if (insert) begin
      if (!head_valid_d[0]) begin
        head_valid_d[0] = 1'b1;
        head_d[0] = insert_id;
      end else begin
        head_valid_d[1] = 1'b1;
        head_d[1] = insert_id;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= CountW'(Entries - Reserved);
      fresh_q <= CountW'(Reserved);
      stored_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      head_valid_q <= '0;
      head_q <= '0;
      inflight_q <= 1'b0;
    end else begin
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
      if (take_fresh) fresh_q <= fresh_q + 1'b1;
      stored_q <= stored_q + CountW'(push_i) - CountW'(take_ram);
      if (push_i) wr_ptr_q <= wrap_inc(wr_ptr_q);
      if (take_ram) rd_ptr_q <= wrap_inc(rd_ptr_q);
      head_valid_q <= head_valid_d;
      head_q <= head_d;
      inflight_q <= take_ram;
    end
  end

  // Ids held by the list besides the fresh ones
  int unsigned listed;
  assign listed = 32'(stored_q) + 32'(head_valid_q[0]) + 32'(head_valid_q[1]) + 32'(inflight_q);

  `CHB_ASSERT(a_pop_valid, pop_i |-> head_valid_q[0])
  `CHB_ASSERT(a_no_overfill, push_i |-> 32'(count_q) < Entries)
  `CHB_ASSERT(a_push_range, push_i |-> 32'(push_id_i) < Entries)
  `CHB_ASSERT(a_head_order, head_valid_q[1] |-> head_valid_q[0])
  `CHB_ASSERT(a_count_matches, 32'(count_q) + 32'(fresh_q) == Entries + listed)
  `CHB_ASSERT(a_head_follows, count_q != '0 |-> ##[0:2] head_valid_q[0])
  `CHB_ASSERT_KNOWN(a_pop_known, pop_i)
  `CHB_ASSERT_KNOWN(a_push_known, push_i)

endmodule
