// Close timers of the open-cell pool: cycles without a byte added, and cycles of credit held.
module chb_seg_timers
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input seg_cfg_t cfg_i,
  input logic [NumEntries-1:0] open_i,  // the entry holds a cell
  input logic [NumEntries-1:0] touch_i,  // bytes placed in the entry's cell
  input logic [NumEntries-1:0] fresh_i,  // the entry took a new cell
  input logic [NumEntries-1:0][VoqW-1:0] voq_i,
  input logic [NumVoqs-1:0] credit_idle_i,
  output logic [NumEntries-1:0] expired_o
);
  `include "chb_assert.svh"

  localparam int unsigned TimerW = 12;

  logic [NumEntries-1:0][TimerW-1:0] idle_q, idle_d;
  logic [NumEntries-1:0][TimerW-1:0] hold_q, hold_d;
  logic [NumEntries-1:0] credit_q;
  seg_cfg_t cfg_q;  // taken a cycle late, so the port budget is not spent on the closes

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      if (open_i[i]) begin
        idle_d[i] = (idle_q[i] == '1) ? idle_q[i] : idle_q[i] + 1'b1;
        hold_d[i] = !credit_q[i] ? '0 : (hold_q[i] == '1) ? hold_q[i] : hold_q[i] + 1'b1;
      end else begin
        idle_d[i] = '0;
        hold_d[i] = '0;
      end
      if (touch_i[i] || fresh_i[i]) idle_d[i] = '0;
      if (fresh_i[i]) hold_d[i] = '0;
      // An idle time of 0 expires every open cell at once. It is never off, because the
      // hold timer alone keeps a lone packet whose VOQ gets no credit for ever.
      expired_o[i] = (idle_q[i] >= cfg_q.pack_idle) ||
                     (cfg_q.pack_hold != '0 && hold_q[i] >= cfg_q.pack_hold);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q   <= '0;
      hold_q   <= '0;
      credit_q <= '0;
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
      idle_q <= idle_d;
      hold_q <= hold_d;
      for (int i = 0; i < NumEntries; i++) credit_q[i] <= credit_idle_i[voq_i[i]];
    end
  end

  `CHB_ASSERT(a_fresh_touch, (fresh_i & ~touch_i) == '0)

endmodule
