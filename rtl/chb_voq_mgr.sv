// Ingress cell buffer with per-VOQ linked lists on a fixed 2-cycle bank schedule.
module chb_voq_mgr
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input voq_cfg_t cfg_i,
  input logic [1:0] adm_req_valid_i,
  input adm_req_t [1:0] adm_req_i,
  output logic [1:0] adm_rsp_valid_o,
  output logic [1:0] adm_rsp_ok_o,
  input logic adm_ret_valid_i,
  input adm_ret_t adm_ret_i,
  input logic cell_valid_i,
  output logic cell_ready_o,
  input icell_t cell_i,
  input logic deq_valid_i,
  input logic [VoqW-1:0] deq_voq_i,
  output logic deq_rsp_valid_o,
  output icell_t deq_rsp_o,
  output logic upd_valid_o,
  output voq_upd_t upd_o,
  input logic ph_flush_valid_i,
  input logic [AdapterW-1:0] ph_flush_dest_i,
  input logic sw_flush_valid_i,
  input logic [VoqW-1:0] sw_flush_voq_i,
  output logic flush_valid_o,
  output logic [VoqW-1:0] flush_voq_o,
  output logic init_done_o,
  output voq_ev_t ev_o
);
  `include "chb_assert.svh"

  localparam int unsigned HalfBits = 1024;
  localparam int unsigned WordBits = 2 * HalfBits;
  localparam int unsigned MetaBits = $bits(icell_meta_t);
  localparam int unsigned SpareBits = WordBits - MetaBits - 32 - PayloadBits;
  localparam int unsigned CountW = IcellW + 1;
  localparam int unsigned BacklogW = 24;
  localparam int unsigned NumPending = (2 * PoolEntries < NumVoqs) ? 2 * PoolEntries : NumVoqs;

  typedef struct packed {
    logic [IcellW-1:0] head;
    logic [7:0] head_charge;
    logic [IcellW-1:0] tail;
    logic [CountW-1:0] cells;
    logic [BacklogW-1:0] backlog;
  } voq_state_t;

  // Each entry holds the successor and the successor's charge, so a dequeue learns the
  // new head charge from the same read.
  typedef struct packed {
    logic [IcellW-1:0] next;
    logic [7:0] charge;
  } link_t;

  // PHASE AND INIT
  logic phase_q;  // 0: bank 0 writes and bank 1 reads; 1: the reverse
  logic init_done_q;
  logic [VoqW-1:0] init_addr_q;
  logic slot_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else begin
      phase_q <= !phase_q;
      if (!init_done_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (init_addr_q == VoqW'(NumVoqs - 1)) init_done_q <= 1'b1;
      end
    end
  end

  assign slot_start = !phase_q;
  assign init_done_o = init_done_q;

  // FLUSH REQUESTS AND FENCE
  logic deq_fenced;
  logic splice_valid;
  logic [VoqW-1:0] splice_voq;

  chb_voq_flush u_flush (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_i        (init_done_q),
    .slot_start_i    (slot_start),
    .ph_flush_valid_i(ph_flush_valid_i),
    .ph_flush_dest_i (ph_flush_dest_i),
    .sw_flush_valid_i(sw_flush_valid_i),
    .sw_flush_voq_i  (sw_flush_voq_i),
    .deq_voq_i       (deq_voq_i),
    .deq_fenced_o    (deq_fenced),
    .splice_valid_o  (splice_valid),
    .splice_voq_o    (splice_voq)
  );

  // DEQUEUE INTAKE
  logic deq_take;
  logic hold_valid_q;
  logic [VoqW-1:0] hold_voq_q;
  logic s0_deq_valid;
  logic [VoqW-1:0] s0_deq_voq;

  assign deq_take = deq_valid_i && init_done_q && !deq_fenced;
  assign s0_deq_valid = slot_start && (hold_valid_q || deq_take);
  assign s0_deq_voq = hold_valid_q ? hold_voq_q : deq_voq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_voq_q <= '0;
    end else begin
      hold_valid_q <= phase_q && deq_take;
      if (phase_q && deq_take) hold_voq_q <= deq_voq_i;
    end
  end

  // ENQUEUE STAGING
  logic stage_valid_q;
  icell_t stage_q;
  logic [WordBits-1:0] stage_word;
  logic stage_leave;
  logic cell_accept;

  // FREE CELLS
  logic [CountW-1:0] fresh_q;  // cells never used start at this index
  logic [IcellW-1:0] free_head_q;  // linked free list
  logic [CountW-1:0] free_count_q;
  logic [1:0] recycle_valid_q;  // cells freed by a dequeue wait two slots for its reads
  logic [1:0][IcellW-1:0] recycle_cell_q;
  logic [CountW-1:0] used_q;

  logic enq_slot;
  logic enq_go;
  logic enq_drop;
  logic cells_free;
  logic alloc_recycle;
  logic alloc_list;
  logic [IcellW-1:0] alloc_cell;
  logic spill;

  assign stage_word = {SpareBits'(0), stage_q.meta, stage_q.pcrc, stage_q.payload};
  assign enq_slot = slot_start && init_done_q && stage_valid_q && !splice_valid;
  assign cells_free = recycle_valid_q[1] || (free_count_q != '0) ||
      (fresh_q != CountW'(IngressCells));
  assign enq_go = enq_slot && cells_free;
  assign enq_drop = enq_slot && !cells_free;
  assign alloc_recycle = recycle_valid_q[1];
  assign alloc_list = !recycle_valid_q[1] && (free_count_q != '0);
  assign spill = slot_start && recycle_valid_q[1] && !enq_go;

  always_comb begin
    if (alloc_recycle) alloc_cell = recycle_cell_q[1];
    else if (alloc_list) alloc_cell = free_head_q;
    else alloc_cell = fresh_q[IcellW-1:0];
  end

  // SLOT STAGE 1 REGISTERS
  logic s1_deq_valid_q;
  logic [VoqW-1:0] s1_deq_voq_q;
  logic s1_deq_late_q;  // dequeue arrived in the second cycle of the previous slot
  logic s1_enq_valid_q;
  logic [VoqW-1:0] s1_enq_voq_q;
  logic [IcellW-1:0] s1_cell_q;
  logic [7:0] s1_charge_q;
  logic s1_pop_q;
  logic s1_flush_valid_q;
  logic [VoqW-1:0] s1_flush_voq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_deq_valid_q <= 1'b0;
      s1_deq_voq_q <= '0;
      s1_deq_late_q <= 1'b0;
      s1_enq_valid_q <= 1'b0;
      s1_enq_voq_q <= '0;
      s1_cell_q <= '0;
      s1_charge_q <= '0;
      s1_pop_q <= 1'b0;
      s1_flush_valid_q <= 1'b0;
      s1_flush_voq_q <= '0;
    end else if (slot_start) begin
      s1_deq_valid_q <= s0_deq_valid;
      s1_deq_voq_q <= s0_deq_voq;
      s1_deq_late_q <= hold_valid_q;
      s1_enq_valid_q <= enq_go;
      if (enq_go) begin
        s1_enq_voq_q <= stage_q.voq;
        s1_cell_q <= alloc_cell;
        s1_charge_q <= stage_q.meta.charge;
      end
      s1_pop_q <= enq_go && alloc_list;
      s1_flush_valid_q <= splice_valid;
      s1_flush_voq_q <= splice_voq;
    end else begin
      s1_deq_valid_q <= 1'b0;
      s1_enq_valid_q <= 1'b0;
      s1_pop_q <= 1'b0;
      s1_flush_valid_q <= 1'b0;
    end
  end

  // STATE RAMS
  // Copy a serves dequeues and copy b serves enqueues and flushes. Both take every write.
  logic state_a_rd;
  logic state_b_rd;
  logic [VoqW-1:0] state_b_addr;
  voq_state_t state_a_rdata;
  voq_state_t state_b_rdata;
  logic state_wr;
  logic [VoqW-1:0] state_wr_addr;
  voq_state_t state_wr_data;

  assign state_a_rd = s0_deq_valid;
  assign state_b_rd = enq_go || splice_valid;
  assign state_b_addr = splice_valid ? splice_voq : stage_q.voq;

  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width($bits(voq_state_t))
  ) u_state_a (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (state_a_rd),
    .rd_addr_i(s0_deq_voq),
    .rd_data_o(state_a_rdata),
    .wr_en_i  (state_wr),
    .wr_addr_i(state_wr_addr),
    .wr_data_i(state_wr_data)
  );

  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width($bits(voq_state_t))
  ) u_state_b (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (state_b_rd),
    .rd_addr_i(state_b_addr),
    .rd_data_o(state_b_rdata),
    .wr_en_i  (state_wr),
    .wr_addr_i(state_wr_addr),
    .wr_data_i(state_wr_data)
  );

  // LINK RAM
  logic link_rd;
  logic [IcellW-1:0] link_rd_addr;
  link_t link_rdata;
  logic link_wr;
  logic [IcellW-1:0] link_wr_addr;
  link_t link_wr_data;

  chb_ram_1r1w #(
    .Words(IngressCells),
    .Width($bits(link_t))
  ) u_link (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (link_rd),
    .rd_addr_i(link_rd_addr),
    .rd_data_o(link_rdata),
    .wr_en_i  (link_wr),
    .wr_addr_i(link_wr_addr),
    .wr_data_i(link_wr_data)
  );

  // SLOT STAGE 1: LIST UPDATE
  // The dequeue write of the previous slot lands in the cycle these reads were issued,
  // so it is forwarded here.
  logic fwd_valid_q;
  logic [VoqW-1:0] fwd_voq_q;
  voq_state_t fwd_state_q;
  voq_state_t deq_state;
  voq_state_t ev_state;
  logic [VoqW-1:0] ev_voq;
  logic deq_ok;
  logic same;
  logic deq_single;
  logic enq_into_empty;
  voq_state_t enq_state;

  assign ev_voq = s1_flush_valid_q ? s1_flush_voq_q : s1_enq_voq_q;
  assign deq_state = (fwd_valid_q && fwd_voq_q == s1_deq_voq_q) ? fwd_state_q : state_a_rdata;
  assign ev_state = (fwd_valid_q && fwd_voq_q == ev_voq) ? fwd_state_q : state_b_rdata;
  assign deq_ok = s1_deq_valid_q && (deq_state.cells != '0);
  assign same = deq_ok && s1_enq_valid_q && (s1_enq_voq_q == s1_deq_voq_q);
  assign deq_single = deq_state.cells == CountW'(1);
  assign enq_into_empty = same ? deq_single : (ev_state.cells == '0);

  always_comb begin
    enq_state.head = enq_into_empty ? s1_cell_q : ev_state.head;
    enq_state.head_charge = enq_into_empty ? s1_charge_q : ev_state.head_charge;
    enq_state.tail = s1_cell_q;
    enq_state.cells = ev_state.cells + 1'b1;
    enq_state.backlog = ev_state.backlog + BacklogW'(s1_charge_q);
  end

  // SLOT STAGE 2 REGISTERS
  logic s2_valid_q;
  logic [VoqW-1:0] s2_voq_q;
  logic s2_from_link_q;
  logic s2_from_new_q;
  logic s2_same_q;
  logic [IcellW-1:0] s2_new_cell_q;
  logic [7:0] s2_new_charge_q;
  logic [IcellW-1:0] s2_tail_q;
  logic [CountW-1:0] s2_cells_q;
  logic [BacklogW-1:0] s2_backlog_q;
  voq_state_t s2_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_voq_q <= '0;
      s2_from_link_q <= 1'b0;
      s2_from_new_q <= 1'b0;
      s2_same_q <= 1'b0;
      s2_new_cell_q <= '0;
      s2_new_charge_q <= '0;
      s2_tail_q <= '0;
      s2_cells_q <= '0;
      s2_backlog_q <= '0;
    end else if (phase_q) begin
      s2_valid_q <= deq_ok;
      s2_voq_q <= s1_deq_voq_q;
      s2_from_link_q <= !deq_single;
      s2_from_new_q <= same && deq_single;
      s2_same_q <= same;
      s2_new_cell_q <= s1_cell_q;
      s2_new_charge_q <= s1_charge_q;
      s2_tail_q <= same ? s1_cell_q : deq_state.tail;
      s2_cells_q <= deq_state.cells - 1'b1 + CountW'(same);
      s2_backlog_q <= deq_state.backlog - BacklogW'(deq_state.head_charge) +
          (same ? BacklogW'(s1_charge_q) : '0);
    end else begin
      s2_valid_q <= 1'b0;
    end
  end

  // SLOT STAGE 2: NEW HEAD
  always_comb begin
    s2_state.cells = s2_cells_q;
    s2_state.backlog = s2_backlog_q;
    s2_state.tail = (s2_cells_q != '0) ? s2_tail_q : '0;
    s2_state.head = '0;
    s2_state.head_charge = '0;
    if (s2_from_link_q) begin
      s2_state.head = link_rdata.next;
      s2_state.head_charge = link_rdata.charge;
    end else if (s2_from_new_q) begin
      s2_state.head = s2_new_cell_q;
      s2_state.head_charge = s2_new_charge_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_voq_q <= '0;
      fwd_state_q <= '0;
    end else begin
      fwd_valid_q <= slot_start && s2_valid_q;
      if (slot_start && s2_valid_q) begin
        fwd_voq_q <= s2_voq_q;
        fwd_state_q <= s2_state;
      end
    end
  end

  // STATE WRITE PORT
  always_comb begin
    state_wr = 1'b0;
    state_wr_addr = ev_voq;
    state_wr_data = enq_state;
    if (!init_done_q) begin
      state_wr = 1'b1;
      state_wr_addr = init_addr_q;
      state_wr_data = '0;
    end else if (slot_start) begin
      state_wr = s2_valid_q;
      state_wr_addr = s2_voq_q;
      state_wr_data = s2_state;
    end else if (s1_flush_valid_q) begin
      state_wr = 1'b1;
      state_wr_data = '0;
    end else begin
      state_wr = s1_enq_valid_q && !same;
    end
  end

  // LINK PORTS
  always_comb begin
    link_rd = 1'b0;
    link_rd_addr = free_head_q;
    link_wr = 1'b0;
    link_wr_addr = recycle_cell_q[1];
    link_wr_data = '{next: free_head_q, charge: '0};
    if (slot_start) begin
      link_rd = enq_go && alloc_list;
      link_wr = spill;
    end else begin
      link_rd = deq_ok && !deq_single;
      link_rd_addr = deq_state.head;
      link_wr_addr = ev_state.tail;
      if (s1_flush_valid_q) begin
        link_wr = ev_state.cells != '0;
      end else begin
        link_wr = s1_enq_valid_q && !enq_into_empty;
        link_wr_data = '{next: s1_cell_q, charge: s1_charge_q};
      end
    end
  end

  // FREE CELL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      free_head_q <= '0;
      free_count_q <= '0;
      recycle_valid_q <= '0;
      recycle_cell_q <= '0;
      used_q <= '0;
    end else if (slot_start) begin
      if (enq_go) begin
        if (!alloc_recycle && !alloc_list) fresh_q <= fresh_q + 1'b1;
        if (alloc_list) free_count_q <= free_count_q - 1'b1;
      end
      if (spill) begin
        free_head_q <= recycle_cell_q[1];
        free_count_q <= free_count_q + 1'b1;
      end
      recycle_valid_q[1] <= 1'b0;
      used_q <= used_q + CountW'(enq_go);
    end else begin
      if (s1_pop_q) free_head_q <= link_rdata.next;
      if (s1_flush_valid_q && ev_state.cells != '0) begin
        free_head_q <= ev_state.head;
        free_count_q <= free_count_q + ev_state.cells;
      end
      recycle_valid_q <= {recycle_valid_q[0], deq_ok};
      recycle_cell_q <= {recycle_cell_q[0], deq_state.head};
      used_q <= used_q - CountW'(deq_ok) - (s1_flush_valid_q ? ev_state.cells : '0);
    end
  end

  // STAGING REGISTER
  assign stage_leave = (phase_q && s1_enq_valid_q) || enq_drop;
  assign cell_ready_o = init_done_q && (!stage_valid_q || stage_leave);
  assign cell_accept = cell_valid_i && cell_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (cell_accept) begin
      stage_valid_q <= 1'b1;
    end else if (stage_leave) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_accept) stage_q <= cell_i;
  end

  // CELL BANKS
  chb_voq_cells u_cells (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .slot_start_i     (slot_start),
    .enq_first_i      (enq_go),
    .enq_first_cell_i (alloc_cell),
    .enq_second_i     (s1_enq_valid_q),
    .enq_second_cell_i(s1_cell_q),
    .enq_word_i       (stage_word),
    .deq_valid_i      (phase_q && deq_ok),
    .deq_late_i       (s1_deq_late_q),
    .deq_cell_i       (deq_state.head),
    .deq_voq_i        (s1_deq_voq_q),
    .rsp_valid_o      (deq_rsp_valid_o),
    .rsp_o            (deq_rsp_o)
  );

  // UPDATES, FLUSH NOTICE AND EVENTS
  // Enqueues and flushes report in the first cycle of the next slot, dequeues in the second.
  logic upd_valid_q;
  voq_upd_t upd_q;
  logic upd_enq_q;
  logic upd_deq_q;
  logic upd_flush_q;
  logic [CountW-1:0] flush_cells_q;
  logic flush_valid_q;
  logic [VoqW-1:0] flush_voq_q;
  logic [15:0] ev_flush_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
      upd_q <= '0;
      upd_enq_q <= 1'b0;
      upd_deq_q <= 1'b0;
      upd_flush_q <= 1'b0;
      flush_cells_q <= '0;
      flush_valid_q <= 1'b0;
      flush_voq_q <= '0;
      ev_flush_cells_q <= '0;
    end else if (phase_q) begin
      upd_valid_q <= (s1_enq_valid_q && !same) || s1_flush_valid_q;
      if (s1_flush_valid_q) begin
        upd_q <= '{voq: s1_flush_voq_q, default: '0};
        flush_cells_q <= ev_state.cells;
        flush_voq_q <= s1_flush_voq_q;
      end else if (s1_enq_valid_q) begin
        upd_q.voq <= s1_enq_voq_q;
        upd_q.cells <= enq_state.cells;
        upd_q.backlog <= enq_state.backlog;
        upd_q.head_charge <= enq_state.head_charge;
      end
      upd_enq_q <= !s1_flush_valid_q;
      upd_deq_q <= 1'b0;
      upd_flush_q <= s1_flush_valid_q;
      flush_valid_q <= s1_flush_valid_q;
      ev_flush_cells_q <= s1_flush_valid_q ? 16'(ev_state.cells) : '0;
    end else begin
      upd_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        upd_q.voq <= s2_voq_q;
        upd_q.cells <= s2_state.cells;
        upd_q.backlog <= s2_state.backlog;
        upd_q.head_charge <= s2_state.head_charge;
      end
      upd_enq_q <= s2_same_q;
      upd_deq_q <= 1'b1;
      upd_flush_q <= 1'b0;
      flush_valid_q <= 1'b0;
      ev_flush_cells_q <= 16'(enq_drop);
    end
  end

  assign upd_valid_o = upd_valid_q;
  assign upd_o = upd_q;
  assign flush_valid_o = flush_valid_q;
  assign flush_voq_o = flush_voq_q;

  // ADMISSION
  logic [NumClasses-1:0][1:0] tail_drop;

  chb_voq_admit #(
    .NumPending(NumPending)
  ) u_admit (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg_i),
    .active_i         (init_done_q),
    .init_wr_i        (!init_done_q),
    .init_addr_i      (init_addr_q),
    .req_valid_i      (adm_req_valid_i),
    .req_i            (adm_req_i),
    .rsp_valid_o      (adm_rsp_valid_o),
    .rsp_ok_o         (adm_rsp_ok_o),
    .drop_o           (tail_drop),
    .ret_valid_i      (adm_ret_valid_i),
    .ret_i            (adm_ret_i),
    .upd_valid_i      (upd_valid_q),
    .upd_voq_i        (upd_q.voq),
    .upd_cells_i      (upd_q.cells),
    .upd_enq_i        (upd_enq_q),
    .upd_deq_i        (upd_deq_q),
    .upd_flush_i      (upd_flush_q),
    .upd_flush_cells_i(flush_cells_q)
  );

  assign ev_o.tail_drop = tail_drop;
  assign ev_o.flush_cells = ev_flush_cells_q;

  // ASSERTIONS
  `CHB_ASSERT(a_deq_spacing, deq_valid_i |=> !deq_valid_i)
  `CHB_ASSERT(a_deq_after_init, deq_valid_i |-> init_done_q)
  `CHB_ASSERT(a_deq_not_empty, s1_deq_valid_q |-> deq_state.cells != '0)
  `CHB_ASSERT(a_no_deq_of_spliced, s1_flush_valid_q && s1_deq_valid_q |-> s1_deq_voq_q != ev_voq)
  `CHB_ASSERT(
    a_cells_conserved,
    used_q + free_count_q + (CountW'(IngressCells) - fresh_q) + CountW'(recycle_valid_q[0]) + CountW'(recycle_valid_q[1]) == CountW'(IngressCells))
  `CHB_ASSERT(a_fresh_range, fresh_q <= CountW'(IngressCells))
  `CHB_ASSERT(a_pop_or_splice, !(s1_pop_q && s1_flush_valid_q))
  `CHB_ASSERT(a_rsp_latency, deq_rsp_valid_o |-> $past(deq_valid_i, DeqLatency))
  `CHB_ASSERT(a_cell_hold, cell_valid_i && !cell_ready_o |=> cell_valid_i && $stable(cell_i))
  `CHB_ASSERT(a_cell_after_init, cell_valid_i && cell_ready_o |-> init_done_q)
  `CHB_ASSERT_KNOWN(a_deq_known, deq_valid_i)
  `CHB_ASSERT_KNOWN(a_cell_known, cell_valid_i)
  `CHB_ASSERT_KNOWN(a_upd_known, upd_valid_o)
  `CHB_COVER(c_same_slot_single, phase_q && same && deq_single)
  `CHB_COVER(c_same_slot_deep, phase_q && same && !deq_single)
  `CHB_COVER(c_flush_nonempty, phase_q && s1_flush_valid_q && ev_state.cells != '0)
  `CHB_COVER(c_enq_drop, enq_drop)
  `CHB_COVER(c_spill, spill)

endmodule
