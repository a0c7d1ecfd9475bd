// Link transmit looped into link receive through a faulty channel, with plane health alongside.
module tb_link;
  import chb_pkg::*;

  localparam int unsigned Lk = 1;  // link under test
  localparam int unsigned ReportLatency = 4;  // cycles from the deciding beat to its pulse
  localparam int unsigned WireLimit = 48;  // channel beats before the PCS stalls transmit
  localparam int unsigned MaxShift = 3;
  localparam int unsigned DataSlots = 2;  // data cells the receive buffer holds
  localparam int unsigned TurnLimit = 16;  // latest valid cycle in which a data cell may leave
  localparam int unsigned XoffHold = 64;  // xoff on a queued cell's class before it is handed back
  localparam int unsigned StallHold = 32;  // PCS stall before every queued cell is handed back
  localparam int unsigned FlagTime = 700;  // gap timeout given to the transmitter

  typedef logic [CellBeats-1:0][BeatBits-1:0] beats_t;

  typedef enum int {
    EvFraming,
    EvHdrCrc,
    EvPayCrc,
    EvType,
    EvNotSelf,
    EvSrc,
    EvPlane,
    EvKeepalive,
    EvError,
    NumEv
  } ev_e;

  typedef enum int {
    FaultNone,
    FaultHdrBit,
    FaultPayBit,
    FaultField,
    FaultTruncate,
    FaultNoStart,
    FaultMidStart,
    FaultJunk,
    FaultForged,
    NumFaults
  } fault_e;

  // COUNTS
  int unsigned n_tx[8];  // cells sent by type
  int unsigned n_ret = 0;  // data cells handed back
  int unsigned n_ret_cause[3];  // by plane down, long xoff and long stall
  int unsigned n_withdrawn = 0;  // data starts taken back while the plane was down
  int unsigned n_bypass = 0;  // data cells started ahead of an older cell of another class
  int unsigned n_flagged = 0;  // data cells sent with no_evidence
  longint last_offer;  // last cycle a cell was on offer to the spray
  int unsigned n_pushed_data = 0;
  int unsigned n_pushed_ctrl = 0;
  int unsigned n_rx_data = 0;
  int unsigned n_rx_ctrl = 0;
  int unsigned n_rx_reach = 0;
  int unsigned n_faults[NumFaults];
  int unsigned expc[NumEv];
  int unsigned obs[NumEv];
  int unsigned obs_overrun = 0;
  int unsigned presumed_overrun = 0;
  int unsigned xoff_exercised = 0;
  int unsigned ka_gaps_checked = 0;
  int unsigned share_gaps_checked = 0;
  int unsigned live_drops_checked = 0;
  int unsigned resets_done = 0;
  int unsigned first_cycle_offers = 0;
  int unsigned n_flush[NumAdapters];

  int unsigned n_down[NumPlanes];
  int unsigned n_up[NumPlanes];

  function automatic int unsigned total(input int unsigned counts[]);
    int unsigned sum;
    sum = 0;
    foreach (counts[i]) sum += counts[i];
    return sum;
  endfunction

  function automatic void report();
    $display("cells sent: idle %0d data %0d control %0d keepalive %0d, data handed back %0d (plane %0d, xoff %0d, stall %0d), starts taken back %0d, bypasses %0d, flagged %0d",
             n_tx[CellIdle], n_tx[CellData], n_tx[CellControl], n_tx[CellKeepalive], n_ret,
             n_ret_cause[0], n_ret_cause[1], n_ret_cause[2], n_withdrawn, n_bypass, n_flagged);
    $display("received: data %0d control %0d fabric %0d keepalive %0d, overruns %0d", n_rx_data,
             n_rx_ctrl, n_rx_reach, obs[EvKeepalive], obs_overrun);
    $display("errors: framing %0d header %0d payload %0d type %0d self %0d source %0d plane %0d",
             obs[EvFraming], obs[EvHdrCrc], obs[EvPayCrc], obs[EvType], obs[EvNotSelf], obs[EvSrc],
             obs[EvPlane]);
    $display("checked: keepalive gaps %0d, share gaps %0d, xoff holds %0d, resets %0d, offers %0d",
             ka_gaps_checked, share_gaps_checked, xoff_exercised, resets_done, ret_offers_checked);
    $display("plane health: %0d planes down, %0d up, %0d flushes", total(n_down), total(n_up),
             total(n_flush));
  endfunction

  // CLOCK, RESET AND CONFIGURATION
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint now = 0;
  longint reset_end = 0;  // first cycle out of reset
  int unsigned reset_ticks = 0;

  always #1 clk = ~clk;

  link_cfg_t link_cfg;
  glb_cfg_t glb_cfg;
  ph_cfg_t ph_cfg;
  logic [AdapterIdW-1:0] self_id = 8'd5;
  logic init_done = 1'b0;

  // LINK TRANSMIT
  logic data_valid = 1'b0;
  logic data_ready;
  txcell_t data_cell;
  logic ctrl_valid = 1'b0;
  logic ctrl_ready;
  ctrl_cell_t ctrl_cell;
  logic [NumClasses-1:0] xoff = '0;
  logic plane_live = 1'b1;
  logic tx_valid;
  logic tx_start;
  logic [BeatBits-1:0] tx_data;
  logic tx_ready = 1'b1;
  logic data_open;
  logic ret_valid;
  logic ret_ready = 1'b0;
  txcell_t ret_cell;
  cell_hdr_t tx_hdr;

  assign tx_hdr = cell_hdr_t'(tx_data);

  chb_link_tx #(
    .LinkId(Lk)
  ) u_tx (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cfg_i       (link_cfg),
    .self_id_i   (self_id),
    .init_done_i (init_done),
    .data_valid_i(data_valid),
    .data_ready_o(data_ready),
    .data_cell_i (data_cell),
    .ctrl_valid_i(ctrl_valid),
    .ctrl_ready_o(ctrl_ready),
    .ctrl_cell_i (ctrl_cell),
    .ctrl_owed_o (),
    .xoff_i      (xoff),
    .plane_live_i(plane_live),
    .gap_timeout_i(16'(FlagTime)),
    .data_open_o (data_open),
    .ret_valid_o (ret_valid),
    .ret_ready_i (ret_ready),
    .ret_cell_o  (ret_cell),
    .tx_valid_o  (tx_valid),
    .tx_start_o  (tx_start),
    .tx_data_o   (tx_data),
    .tx_ready_i  (tx_ready)
  );

  // LINK RECEIVE
  logic rx_valid = 1'b0;
  logic rx_start = 1'b0;
  logic [BeatBits-1:0] rx_data = '0;
  logic rx_data_valid;
  logic rx_data_ready = 1'b1;
  rxcell_t rx_data_cell;
  logic rx_ctrl_valid;
  logic rx_ctrl_ready = 1'b1;
  rxcell_t rx_ctrl_cell;
  logic rx_reach_valid;
  reach_upd_t rx_reach;
  logic rx_keepalive;
  logic rx_error;
  logic [NumEv-1:0] rx_ev;
  logic rx_overrun;
  logic rx_data_beyond;
  logic rx_check_valid;
  rx_check_t rx_check;

  // GRANT CHECK
  // Every header passes, and its verdict comes back at the latest cycle that the arrival
  // check of the adapter allows.
  localparam int unsigned VerdictDelay = 9;
  logic [VerdictDelay-1:0] verdict_pipe = '0;
  logic [VerdictDelay-1:0][CheckTagW-1:0] verdict_tags = '0;
  rx_verdict_t rx_verdict;

  always @(posedge clk) begin
    verdict_pipe <= {verdict_pipe[VerdictDelay-2:0], rx_check_valid};
    verdict_tags <= {verdict_tags[VerdictDelay-2:0], rx_check.tag};
  end

  assign rx_verdict.tag = verdict_tags[VerdictDelay-1];
  assign rx_verdict.ok = 1'b1;

  chb_link_rx #(
    .LinkId(Lk)
  ) u_rx (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .glb_i        (glb_cfg),
    .self_id_i    (self_id),
    .init_done_i  (init_done),
    .rx_valid_i   (rx_valid),
    .rx_start_i   (rx_start),
    .rx_data_i    (rx_data),
    .data_valid_o (rx_data_valid),
    .data_ready_i (rx_data_ready),
    .data_cell_o  (rx_data_cell),
    .data_beyond_o(rx_data_beyond),
    .check_valid_o(rx_check_valid),
    .check_o      (rx_check),
    .verdict_valid_i(verdict_pipe[VerdictDelay-1]),
    .verdict_i    (rx_verdict),
    .ctrl_valid_o (rx_ctrl_valid),
    .ctrl_ready_i (rx_ctrl_ready),
    .ctrl_cell_o  (rx_ctrl_cell),
    .reach_valid_o(rx_reach_valid),
    .reach_o      (rx_reach),
    .keepalive_o  (rx_keepalive),
    .error_o      (rx_error),
    .framing_o    (rx_ev[EvFraming]),
    .hdr_crc_o    (rx_ev[EvHdrCrc]),
    .pay_crc_o    (rx_ev[EvPayCrc]),
    .bad_type_o   (rx_ev[EvType]),
    .not_self_o   (rx_ev[EvNotSelf]),
    .bad_src_o    (rx_ev[EvSrc]),
    .bad_plane_o  (rx_ev[EvPlane]),
    .overrun_o    (rx_overrun)
  );

  assign rx_ev[EvKeepalive] = rx_keepalive;
  assign rx_ev[EvError] = rx_error;

  // PLANE HEALTH
  logic [NumPlanes-1:0] tb_link_up = '1;
  logic [NumPlanes-1:0] tb_error = '0;
  logic [NumPlanes-1:0] tb_keepalive = '0;
  logic [NumPlanes-1:0] tb_reach_valid = '0;
  reach_upd_t [NumPlanes-1:0] tb_reach = '0;
  logic [NumPlanes-1:0] ph_error;
  logic [NumPlanes-1:0] ph_keepalive;
  logic [NumPlanes-1:0] ph_reach_valid;
  reach_upd_t [NumPlanes-1:0] ph_reach;
  logic [NumPlanes-1:0] spray_mask;
  logic [NumAdapters-1:0][NumPlanes-1:0] reach;
  logic [NumPlanes-1:0] rx_live;
  logic flush_valid;
  logic [AdapterW-1:0] flush_dest;
  ph_ev_t ph_ev;

  always_comb begin
    ph_error = tb_error;
    ph_error[Lk] = tb_error[Lk] || rx_error;
    ph_keepalive = tb_keepalive;
    ph_keepalive[Lk] = tb_keepalive[Lk] || rx_keepalive;
    ph_reach_valid = tb_reach_valid;
    ph_reach_valid[Lk] = tb_reach_valid[Lk] || rx_reach_valid;
    ph_reach = tb_reach;
    if (rx_reach_valid) ph_reach[Lk] = rx_reach;
  end

  chb_plane_health u_ph (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .glb_i         (glb_cfg),
    .cfg_i         (ph_cfg),
    .link_up_i     (tb_link_up),
    .rx_error_i    (ph_error),
    .rx_keepalive_i(ph_keepalive),
    .reach_valid_i (ph_reach_valid),
    .reach_i       (ph_reach),
    .spray_mask_o  (spray_mask),
    .reach_o       (reach),
    .rx_live_o     (rx_live),
    .flush_valid_o (flush_valid),
    .flush_dest_o  (flush_dest),
    .ev_o          (ph_ev)
  );

  // FAILURE
  function automatic void fail(input string msg);
    report();
    $display("ERROR at cycle %0d: %s", now, msg);
    $fatal(1, "tb_link failed");
  endfunction

  function automatic string ev_name(input int e);
    unique case (e)
      EvFraming: return "framing";
      EvHdrCrc: return "header CRC";
      EvPayCrc: return "payload CRC";
      EvType: return "type";
      EvNotSelf: return "destination";
      EvSrc: return "source";
      EvPlane: return "plane";
      EvKeepalive: return "keepalive";
      default: return "error";
    endcase
  endfunction

  function automatic string fault_name(input int f);
    unique case (f)
      FaultHdrBit: return "header bit";
      FaultPayBit: return "payload bit";
      FaultField: return "header field";
      FaultTruncate: return "truncated cell";
      FaultNoStart: return "missing start";
      FaultMidStart: return "start inside a cell";
      FaultJunk: return "junk beats";
      FaultForged: return "forged header";
      default: return "none";
    endcase
  endfunction

  // RANDOM NUMBERS
  // A local xorshift generator gives the same stimulus in both simulators.
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rnd_range(input int unsigned low, input int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned per_mille);
    return (rnd() % 1000) < per_mille;
  endfunction

  function automatic logic [PayloadBits-1:0] random_payload();
    logic [PayloadBits-1:0] value;
    for (int w = 0; w < PayloadBits / 32; w++) value[32*w+:32] = rnd();
    return value;
  endfunction

  // REFERENCE CRC
  // Table driven, byte at a time, written apart from the package functions.
  logic [31:0] crc32c_table[256];
  logic [15:0] crc16_table[256];

  function automatic void crc_tables();
    for (int i = 0; i < 256; i++) begin
      logic [31:0] c;
      logic [15:0] h;
      c = 32'(i);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      crc32c_table[i] = c;
      h = 16'(i) << 8;
      for (int k = 0; k < 8; k++) h = h[15] ? ((h << 1) ^ 16'h1021) : (h << 1);
      crc16_table[i] = h;
    end
  endfunction

  function automatic logic [15:0] crc16_bytes(input logic [7:0] bytes[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (bytes[i]) crc = (crc << 8) ^ crc16_table[crc[15:8]^bytes[i]];
    return crc;
  endfunction

  function automatic logic [31:0] crc32c_bytes(input logic [7:0] bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) crc = crc32c_table[crc[7:0]^bytes[i]] ^ (crc >> 8);
    return ~crc;
  endfunction

  function automatic logic [15:0] ref_hcrc(input logic [BeatBits-1:0] header);
    logic [7:0] bytes[$];
    for (int b = 15; b >= 2; b--) bytes.push_back(header[8*b+:8]);
    return crc16_bytes(bytes);
  endfunction

  function automatic logic [31:0] ref_pcrc(input logic [PayloadBits-1:0] payload);
    logic [7:0] bytes[$];
    for (int b = 0; b < PayloadBytes; b++) bytes.push_back(payload[8*b+:8]);
    return crc32c_bytes(bytes);
  endfunction

  function automatic void crc_self_test();
    logic [7:0] check[$];
    for (int i = 0; i < 9; i++) check.push_back(8'h31 + 8'(i));
    if (crc16_bytes(check) != 16'h29B1) fail("CRC-16 check value");
    if (crc32c_bytes(check) != 32'hE306_9283) fail("CRC-32C check value");
  endfunction

  // CELL HELPERS
  function automatic beats_t make_beats(input logic [BeatBits-1:0] header,
                                        input logic [PayloadBits-1:0] payload,
                                        input logic [31:0] trailer);
    beats_t b;
    b[0] = header;
    for (int k = 1; k < CellBeats - 1; k++) b[k] = payload[BeatBits*(k-1)+:BeatBits];
    b[CellBeats-1] = {trailer, payload[BeatBits*(CellBeats-2)+:96]};
    return b;
  endfunction

  function automatic logic [PayloadBits-1:0] payload_of(input beats_t b);
    logic [PayloadBits-1:0] payload;
    for (int k = 1; k < CellBeats - 1; k++) payload[BeatBits*(k-1)+:BeatBits] = b[k];
    payload[BeatBits*(CellBeats-2)+:96] = b[CellBeats-1][95:0];
    return payload;
  endfunction

  function automatic cell_hdr_t seal(input cell_hdr_t hdr);
    cell_hdr_t sealed;
    sealed = hdr;
    sealed.hcrc = ref_hcrc(sealed);
    return sealed;
  endfunction

  // TEST KNOBS
  string test_name = "basic";
  int unsigned seed = 1;
  int unsigned data_pm = 0;  // chance per mille that a free source offers a cell
  int unsigned ctrl_pm = 0;
  int unsigned misroute_pm = 0;  // data and control cells for another adapter
  int unsigned bad_src_pm = 0;
  int unsigned bad_pcrc_pm = 0;  // data cells whose carried CRC is wrong
  int unsigned stall_pm = 0;  // PCS ready low
  bit stall_hold = 1'b0;  // PCS ready held low
  bit stall_down = 1'b0;  // PCS ready low while the plane is down
  int unsigned bubble_pm = 0;  // receive valid low
  int unsigned rx_stall_pm = 0;  // receive outputs not ready
  int unsigned fault_pm = 0;
  int unsigned fabric_pm = 0;  // idle cells replaced by fabric cells
  bit xoff_random = 1'b0;
  logic [NumClasses-1:0] xoff_held = '0;  // classes held in xoff by a test
  bit live_random = 1'b0;
  bit rx_hold = 1'b0;  // receive data port held not ready
  int unsigned rx_turn = 0;  // data port ready only in this valid cycle of each cell, 0 for off
  int unsigned rx_age = 1;
  bit keep_wire = 1'b0;  // channel keeps its beats over a reset

  // TRANSMIT SCOREBOARD
  txcell_t tx_data_exp[$];
  longint tx_data_exp_t[$];
  ctrl_cell_t tx_ctrl_exp[$];
  beats_t txm_beats;
  int unsigned txm_count = 0;  // beats of the cell on the wire, 16 once complete
  cell_type_e txm_kind;
  txcell_t txm_data;
  ctrl_cell_t txm_ctrl;
  bit txm_stalled_start = 1'b0;
  bit txm_seen_valid = 1'b0;
  logic prev_live = 1'b1;
  logic prev_init = 1'b0;
  int unsigned live_low_cycles = 0;
  longint ka_last = -1;
  int unsigned ka_clean = 0;  // keepalives since the last stall or init
  bit share_check = 1'b0;
  bit fill_check = 1'b0;  // no idle cell may start
  int share_since = -1;  // cells since the last control cell
  int unsigned xoff_age[NumClasses];
  int unsigned stall_age = 0;  // cycles with a beat waiting since a beat last moved
  longint plane_low_last = -1000;  // last cycle each cause of a hand-back held
  longint xoff_long_last[NumClasses];
  longint stall_long_last = -1000;
  int unsigned ret_busy_pm = 0;  // hand-backs refused, as by a busy spray
  int unsigned ret_offers_checked = 0;

  // RECEIVE REFERENCE
  typedef struct packed {
    logic start;
    logic [BeatBits-1:0] data;
  } wire_beat_t;

  wire_beat_t wire_q[$];
  beats_t ref_beats;
  bit ref_in_cell = 1'b0;
  bit ref_hunt = 1'b1;
  bit ref_live = 1'b0;
  int unsigned ref_count = 0;
  int unsigned ref_discarded = 0;  // cells that arrived during init
  rxcell_t exp_data_q[$];
  rxcell_t exp_ctrl_q[$];
  logic [NumAdapters-1:0] exp_reach_q[$];
  longint pend[NumEv][$];

  function automatic void expect_event(input ev_e e);
    pend[e].push_back(now);
    expc[e]++;
  endfunction

  // Checks a complete received cell in the order of precedence of the specification.
  function automatic void ref_check_cell(input beats_t b);
    cell_hdr_t hdr;
    logic [PayloadBits-1:0] payload;
    bit routed;
    rxcell_t good;
    hdr = cell_hdr_t'(b[0]);
    payload = payload_of(b);
    routed = (hdr.ctype == CellData) || (hdr.ctype == CellControl);
    if (ref_hcrc(b[0]) != hdr.hcrc) expect_event(EvHdrCrc);
    else if (32'(hdr.ctype) > 4) expect_event(EvType);
    else if (32'(hdr.plane) != Lk) expect_event(EvPlane);
    else if (routed && (hdr.dest != self_id)) expect_event(EvNotSelf);
    else if (routed && (32'(hdr.src) >= 32'(glb_cfg.adapter_count))) expect_event(EvSrc);
    else if (ref_pcrc(payload) != b[CellBeats-1][127:96]) expect_event(EvPayCrc);
    else begin
      good.hdr = hdr;
      good.payload = payload;
      unique case (hdr.ctype)
        CellData: exp_data_q.push_back(good);
        CellControl: exp_ctrl_q.push_back(good);
        CellFabric: exp_reach_q.push_back(payload[NumAdapters-1:0]);
        CellKeepalive: expect_event(EvKeepalive);
        default: ;
      endcase
      return;
    end
    expect_event(EvError);
  endfunction

  function automatic void ref_rx_beat(input logic start, input logic [BeatBits-1:0] data,
                                      input logic live);
    if (start) begin
      if (ref_in_cell && ref_live) begin
        expect_event(EvFraming);
        expect_event(EvError);
      end
      ref_in_cell = 1'b1;
      ref_hunt = 1'b0;
      ref_live = live;
      ref_beats[0] = data;
      ref_count = 1;
    end else if (ref_in_cell) begin
      ref_beats[ref_count] = data;
      ref_count++;
      if (ref_count == CellBeats) begin
        ref_in_cell = 1'b0;
        if (ref_live) ref_check_cell(ref_beats);
        else ref_discarded++;
      end
    end else begin
      if (!ref_hunt && live) begin
        expect_event(EvFraming);
        expect_event(EvError);
      end
      ref_hunt = 1'b1;
    end
  endfunction

  // Delivered cells must come in order. One skipped over can only have been an overrun.
  function automatic void match_data(input rxcell_t got);
    while ((exp_data_q.size() != 0) && (exp_data_q[0] != got)) begin
      void'(exp_data_q.pop_front());
      presumed_overrun++;
    end
    if (exp_data_q.size() == 0) fail("data cell delivered that was not expected");
    void'(exp_data_q.pop_front());
    n_rx_data++;
    if (presumed_overrun > obs_overrun) fail("data cell lost without an overrun count");
  endfunction

  function automatic void match_ctrl(input rxcell_t got);
    while ((exp_ctrl_q.size() != 0) && (exp_ctrl_q[0] != got)) begin
      void'(exp_ctrl_q.pop_front());
      presumed_overrun++;
    end
    if (exp_ctrl_q.size() == 0) fail("control cell delivered that was not expected");
    void'(exp_ctrl_q.pop_front());
    n_rx_ctrl++;
    if (presumed_overrun > obs_overrun) fail("control cell lost without an overrun count");
  endfunction

  function automatic void match_reach(input logic [NumAdapters-1:0] got);
    while ((exp_reach_q.size() != 0) && (exp_reach_q[0] != got)) begin
      void'(exp_reach_q.pop_front());
      presumed_overrun++;
    end
    if (exp_reach_q.size() == 0) fail("reachability delivered that was not expected");
    void'(exp_reach_q.pop_front());
    n_rx_reach++;
    if (presumed_overrun > obs_overrun) fail("fabric cell lost without an overrun count");
  endfunction

  // SOURCES
  function automatic logic [AdapterIdW-1:0] other_adapter();
    logic [AdapterIdW-1:0] id;
    id = AdapterIdW'(rnd());
    if (id == self_id) id = id + 1'b1;
    return id;
  endfunction

  function automatic txcell_t new_data_cell();
    txcell_t c;
    c.hdr = '0;
    c.hdr.ctype = CellData;
    c.hdr.dest = chance(misroute_pm) ? other_adapter() : self_id;
    if (chance(bad_src_pm) && (glb_cfg.adapter_count < 256)) begin
      // Half of the bad sources sit exactly on the limit
      c.hdr.src = AdapterIdW'(glb_cfg.adapter_count);
      if (chance(500)) c.hdr.src = AdapterIdW'(rnd_range(32'(glb_cfg.adapter_count), 255));
    end else begin
      c.hdr.src = AdapterIdW'(rnd() % 32'(glb_cfg.adapter_count));
    end
    c.hdr.cls = ClassIdW'(rnd() % NumClasses);
    c.hdr.seq = SeqW'(rnd());
    c.hdr.plane = PlaneIdW'(Lk);
    c.hdr.first_offset = 8'(rnd());
    c.hdr.fill = 8'(rnd());
    c.hdr.cont_bad = 1'(rnd());
    c.hdr.credit_cum = rnd();
    c.hdr.hcrc = 16'(rnd());  // replaced by link transmit
    c.payload = random_payload();
    c.pcrc = ref_pcrc(c.payload);
    if (chance(bad_pcrc_pm)) c.pcrc = c.pcrc ^ (32'd1 << (rnd() % 32));
    return c;
  endfunction

  function automatic ctrl_cell_t new_ctrl_cell();
    ctrl_cell_t c;
    c.dest = chance(misroute_pm) ? other_adapter() : self_id;
    c.msg_count = 4'(rnd_range(1, MaxMsgs));
    c.payload = random_payload();
    for (int b = 0; b < PayloadBytes; b++) begin
      if (b >= MsgBytes * 32'(c.msg_count)) c.payload[8*b+:8] = '0;
    end
    return c;
  endfunction

  // CHANNEL
  function automatic beats_t new_fabric_cell();
    cell_hdr_t hdr;
    logic [PayloadBits-1:0] payload;
    hdr = cell_hdr_t'({rnd(), rnd(), rnd(), rnd()});
    hdr.ctype = CellFabric;
    hdr.plane = PlaneIdW'(Lk);
    hdr = seal(hdr);
    payload = random_payload();
    return make_beats(hdr, payload, ref_pcrc(payload));
  endfunction

  function automatic void channel_push(input beats_t b, input int first, input int last,
                                       input int mid_start);
    for (int k = first; k <= last; k++) begin
      wire_beat_t w;
      w.start = (k == 0) || (k == mid_start);
      w.data = b[k];
      wire_q.push_back(w);
    end
  endfunction

  function automatic void channel_cell(input beats_t sent, input cell_type_e kind);
    beats_t b;
    cell_hdr_t hdr;
    fault_e fault;
    int unsigned bit_index;
    int unsigned beat_index;
    int unsigned field;
    bit_index = rnd() % BeatBits;
    beat_index = rnd_range(1, CellBeats - 1);
    field = rnd() % 4;
    b = sent;
    if ((kind == CellIdle) && chance(fabric_pm)) b = new_fabric_cell();

    fault = FaultNone;
    if (chance(fault_pm)) fault = fault_e'(rnd_range(1, NumFaults - 1));
    n_faults[fault]++;

    unique case (fault)
      FaultHdrBit: b[0][bit_index] = !b[0][bit_index];
      FaultPayBit: b[beat_index][bit_index] = !b[beat_index][bit_index];
      FaultField: begin
        hdr = cell_hdr_t'(b[0]);
        unique case (field)
          0: hdr.ctype = cell_type_e'(3'(rnd()));
          1: hdr.dest = AdapterIdW'(rnd());
          2: hdr.src = AdapterIdW'(rnd());
          default: hdr.plane = PlaneIdW'(rnd());
        endcase
        b[0] = seal(hdr);
      end
      FaultForged: b[0] = seal(cell_hdr_t'({rnd(), rnd(), rnd(), rnd()}));
      default: ;
    endcase

    unique case (fault)
      FaultTruncate: channel_push(b, 0, beat_index - 1, -1);
      FaultNoStart: channel_push(b, 1, CellBeats - 1, -1);
      FaultMidStart: channel_push(b, 0, CellBeats - 1, beat_index);
      FaultJunk: begin
        channel_push(b, 0, CellBeats - 1, -1);
        for (int j = 0; j <= field % 3; j++) begin
          wire_beat_t w;
          w.start = 1'b0;
          w.data = {rnd(), rnd(), rnd(), rnd()};
          wire_q.push_back(w);
        end
      end
      default: channel_push(b, 0, CellBeats - 1, -1);
    endcase
  endfunction

  // TRANSMIT MONITOR
  function automatic void tx_cell_done();
    cell_hdr_t hdr;
    cell_hdr_t want;
    logic [PayloadBits-1:0] payload;
    logic [31:0] trailer;
    hdr = cell_hdr_t'(txm_beats[0]);
    payload = payload_of(txm_beats);
    trailer = txm_beats[CellBeats-1][127:96];
    if (ref_hcrc(txm_beats[0]) != hdr.hcrc) fail("transmit header CRC");
    want = '0;
    want.src = self_id;
    want.plane = PlaneIdW'(Lk);
    want.ctype = txm_kind;
    unique case (txm_kind)
      CellData: begin
        want = txm_data.hdr;
        want.no_evidence = hdr.no_evidence;
        if (payload != txm_data.payload) fail("data cell payload changed on transmit");
        if (trailer != txm_data.pcrc) fail("data cell CRC changed on transmit");
      end
      CellControl: begin
        want.dest = txm_ctrl.dest;
        want.msg_count = txm_ctrl.msg_count;
        if (payload != txm_ctrl.payload) fail("control cell payload");
        if (trailer != ref_pcrc(payload)) fail("control cell CRC");
      end
      default: begin
        if (payload != '0) fail("idle or keepalive payload not zero");
        if (trailer != ref_pcrc(payload)) fail("idle or keepalive CRC");
      end
    endcase
    want.hcrc = hdr.hcrc;
    if (hdr != want) begin
      fail($sformatf("transmit header %h, expected %h", hdr, want));
    end
    n_tx[txm_kind]++;
    channel_cell(txm_beats, txm_kind);
  endfunction

  // Index of a queued data cell equal to c but for the header CRC, -1 if none.
  function automatic int find_queued(input txcell_t c);
    foreach (tx_data_exp[i]) begin
      txcell_t q;
      q = tx_data_exp[i];
      q.hdr.hcrc = c.hdr.hcrc;
      if (q == c) return i;
    end
    return -1;
  endfunction

  // A data cell may start ahead of an older one, whose class is in xoff or which is on
  // offer to the spray.
  function automatic void take_queued(input int i, input bit started);
    if (started && (i != 0)) n_bypass++;
    tx_data_exp.delete(i);
    tx_data_exp_t.delete(i);
  endfunction

  // Called when the first beat of a cell is first shown on the link.
  function automatic void tx_cell_start(input cell_hdr_t hdr);
    int unsigned gap;
    int share_gap;
    txm_kind = hdr.ctype;
    if ((hdr.ctype != CellIdle) && !prev_init) fail("cell other than idle sent during init");
    unique case (hdr.ctype)
      CellData: begin
        int i;
        txcell_t c;
        if (!prev_live) fail("data cell started while the plane was not live");
        // Flagged while a cell was on offer in its deciding cycle or up to FlagTime before
        if (hdr.no_evidence != (now - 1 - last_offer <= longint'(FlagTime))) begin
          fail($sformatf("data cell no_evidence %0d, %0d cycles after the last offer", hdr.no_evidence,
                         now - 1 - last_offer));
        end
        if (hdr.no_evidence) n_flagged++;
        i = -1;
        foreach (tx_data_exp[k]) begin
          c = tx_data_exp[k];
          c.hdr.hcrc = hdr.hcrc;
          c.hdr.no_evidence = hdr.no_evidence;
          if ((i < 0) && (c.hdr == hdr)) i = k;
        end
        if (i < 0) fail("data cell sent that was never pushed");
        txm_data = tx_data_exp[i];
        take_queued(i, 1'b1);
      end
      CellControl: begin
        if (tx_ctrl_exp.size() == 0) fail("control cell sent that was never pushed");
        txm_ctrl = tx_ctrl_exp.pop_front();
      end
      CellKeepalive: begin
        // The first keepalive after a stall or init may have waited, so it starts no gap.
        gap = 32'(now - ka_last);
        if (ka_clean >= 2) begin
          if ((gap + 33 < 32'(link_cfg.keepalive_interval))
              || (gap > 32'(link_cfg.keepalive_interval) + 33)) begin
            fail($sformatf("keepalive gap %0d for interval %0d", gap, link_cfg.keepalive_interval));
          end
          ka_gaps_checked++;
        end
        ka_last = now;
        if (ka_clean < 2) ka_clean++;
      end
      CellIdle: if (fill_check) fail("idle cell started while data or control waited");
      default: fail($sformatf("transmit cell type %0d", hdr.ctype));
    endcase

    if (share_check) begin
      share_gap = (link_cfg.ctrl_share == 0) ? 0 : int'(link_cfg.ctrl_share) - 1;
      if (hdr.ctype == CellControl) begin
        if ((share_since >= 0) && (share_since != share_gap)) begin
          fail($sformatf("control cell after %0d other cells, share %0d", share_since,
                         link_cfg.ctrl_share));
        end
        if (share_since >= 0) share_gaps_checked++;
        share_since = 0;
      end else if ((hdr.ctype != CellKeepalive) && (share_since >= 0)) begin
        share_since++;
      end
    end
  endfunction

  function automatic void tx_monitor();
    bit new_start;
    if (tx_valid && !txm_seen_valid && !tx_start) fail("first beat after reset not a start");
    if (tx_valid) txm_seen_valid = 1'b1;
    // A data start that the plane never took may be taken back while the plane is down or
    // after a long PCS stall. Its cell was taken from the queue at its first showing and
    // now goes back, as the oldest.
    if (txm_stalled_start && !tx_valid) begin
      if (txm_kind != CellData) fail("transmit start other than data taken back");
      if (prev_live && (stall_age < StallHold))
        fail("transmit start taken back while the plane was live and the PCS not stalled");
      tx_data_exp.push_front(txm_data);
      tx_data_exp_t.push_front(now);
      n_withdrawn++;
      txm_kind = CellIdle;
    end
    if (tx_valid && tx_start && (tx_hdr.ctype == CellData) && (live_low_cycles >= 24))
      fail("data cell start held for a plane that is down");
    new_start = tx_valid && tx_start && !txm_stalled_start;
    txm_stalled_start = tx_valid && tx_start && !tx_ready;
    if (new_start) tx_cell_start(tx_hdr);

    if (tx_valid && tx_ready) begin
      if (tx_start) begin
        if ((txm_count != 0) && (txm_count != CellBeats)) fail("transmit start inside a cell");
        txm_count = 0;
      end else if ((txm_count == 0) || (txm_count == CellBeats)) begin
        fail("transmit beat outside a cell");
      end
      txm_beats[txm_count] = tx_data;
      txm_count++;
      if (txm_count == CellBeats) tx_cell_done();
    end

    // HAND-BACK
    // A cell is handed back only for a cause that held in the last few cycles: the plane
    // down, its class in xoff for XoffHold cycles or the PCS stalled for StallHold.
    if (!plane_live) plane_low_last = now;
    if (stall_age >= StallHold) stall_long_last = now;
    for (int c = 0; c < NumClasses; c++) if (xoff_age[c] >= XoffHold) xoff_long_last[c] = now;
    if (ret_valid && ret_ready) begin
      int i;
      int c;
      i = find_queued(ret_cell);
      if (i < 0) fail("handed back a data cell that is not queued");
      c = int'(ret_cell.hdr.cls);
      if (now - plane_low_last <= 3) n_ret_cause[0]++;
      else if (now - xoff_long_last[c] <= 3) n_ret_cause[1]++;
      else if (now - stall_long_last <= 3) n_ret_cause[2]++;
      else fail("data cell handed back with its link able to send it");
      take_queued(i, 1'b0);
      n_ret++;
    end

    // A cell queued for a blocked link must be on offer.
    if (tx_data_exp_t.size() != 0) begin
      bit due;
      due = (live_low_cycles >= 4) || (stall_age >= StallHold + 3);
      foreach (tx_data_exp[i]) begin
        if ((xoff_age[tx_data_exp[i].hdr.cls] >= XoffHold + 3)
            && (tx_data_exp_t[i] + XoffHold + 3 < now)) due = 1'b1;
      end
      if (tx_data_exp_t[0] + 4 >= now) due = 1'b0;
      if (due) begin
        if (!ret_valid) fail("data cell kept on a blocked link and not offered back");
        ret_offers_checked++;
      end
    end
    if (ret_valid) last_offer = now;
    if ((stall_age >= StallHold) == data_open) fail("data_open_o does not follow the PCS stall");
    if (tx_valid && tx_ready) stall_age = 0;
    else if (tx_valid) stall_age++;

    if (tx_valid && !tx_ready) ka_clean = 0;
    if (!init_done) ka_clean = 0;
    if ((ka_clean != 0) && (link_cfg.keepalive_interval != 0)
        && (now - ka_last > longint'(link_cfg.keepalive_interval) + 34)) begin
      fail("keepalive missing");
    end
  endfunction

  // XOFF BOUND
  logic [NumClasses-1:0] data_start_cls;
  logic tx_prev_stalled_start = 1'b0;

  always @(posedge clk) tx_prev_stalled_start <= tx_valid && tx_start && !tx_ready;

  always_comb begin
    data_start_cls = '0;
    if (tx_valid && tx_start && !tx_prev_stalled_start
        && (tx_hdr.ctype == CellData)) begin
      data_start_cls[tx_hdr.cls[ClassW-1:0]] = 1'b1;
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_xoff
    a_xoff_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      xoff[c] [* XoffBound + 2] |-> !data_start_cls[c])
    else fail($sformatf("class %0d data cell started past the xoff bound", c));
  end

  // PORT HANDSHAKES
  a_rx_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_data_valid && !rx_data_ready |=> rx_data_valid && $stable(rx_data_cell))
  else fail("receive data port dropped or changed a cell before ready");

  a_rx_within_grants :
  assert property (@(posedge clk) disable iff (!rst_n) rx_data_valid |-> !rx_data_beyond)
  else fail("receive data cell flagged beyond its grants, though every verdict passed");

  a_rx_ctrl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_ctrl_valid && !rx_ctrl_ready |=> rx_ctrl_valid && $stable(rx_ctrl_cell))
  else fail("receive control port dropped or changed a cell before ready");

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid && !tx_ready |=> (tx_valid && $stable(tx_data) && $stable(tx_start))
        || (!tx_valid && !$past(data_open && plane_live)))
  else fail("transmit beat changed before ready");

  // PLANE HEALTH MODEL
  int unsigned m_window = 0;
  int unsigned m_err[NumPlanes];
  longint m_ka_last[NumPlanes];
  bit m_failed[NumPlanes];
  longint unsigned m_clean[NumPlanes];
  int unsigned m_shift[NumPlanes];
  longint m_rejoin[NumPlanes];
  longint m_reach_last[NumPlanes];
  logic [NumAdapters-1:0] m_reach_map[NumPlanes];
  logic [NumPlanes-1:0] m_mask;
  logic [NumPlanes-1:0] m_live;
  logic [NumPlanes-1:0] m_down;
  logic [NumPlanes-1:0] m_up;
  logic [NumAdapters-1:0][NumPlanes-1:0] m_reach;
  longint never = -(64'sd1 << 40);

  // Flush model
  longint unreach_count[NumAdapters];
  logic [1:0] flush_due;
  logic [AdapterW-1:0] flush_due_dest[2];

  function automatic void ph_model_reset();
    m_window = 0;
    for (int p = 0; p < NumPlanes; p++) begin
      m_err[p] = 0;
      m_ka_last[p] = never;
      m_failed[p] = 1'b1;
      m_clean[p] = 0;
      m_shift[p] = 0;
      m_rejoin[p] = never;
      m_reach_last[p] = never;
      m_reach_map[p] = '0;
    end
    m_mask = '0;
    m_live = '0;
    m_down = '0;
    m_up = '0;
    m_reach = '0;
    for (int d = 0; d < NumAdapters; d++) unreach_count[d] = 0;
    flush_due = '0;
  endfunction

  // Steps the model over the inputs of cycle now, giving the outputs of the next cycle.
  function automatic void ph_model_step();
    longint unsigned target;
    int unsigned err_now;
    int unsigned hold;
    bit present;
    bit fail_now;
    bit flap;
    for (int p = 0; p < NumPlanes; p++) begin
      present = (now - m_ka_last[p]) <= longint'(ph_cfg.keepalive_timeout);
      err_now = (m_window == 0) ? 0 : m_err[p];
      if (ph_error[p] && (err_now < 511)) err_now++;
      fail_now = !tb_link_up[p] || !present || (err_now > ph_cfg.err_threshold);
      m_down[p] = 1'b0;
      m_up[p] = 1'b0;
      if (!m_failed[p]) begin
        if (fail_now) begin
          flap = (now - m_rejoin[p]) <= longint'(ph_cfg.flap_hold);
          m_shift[p] = flap ? ((m_shift[p] == MaxShift) ? MaxShift : m_shift[p] + 1) : 0;
          m_failed[p] = 1'b1;
          m_clean[p] = 0;
          m_down[p] = 1'b1;
        end
      end else if (fail_now || ph_error[p]) begin
        m_clean[p] = 0;
      end else begin
        m_clean[p]++;
        target = longint'(ph_cfg.clean_interval) << m_shift[p];
        if (m_clean[p] >= target) begin
          m_failed[p] = 1'b0;
          m_rejoin[p] = now;
          m_up[p] = 1'b1;
        end
      end
      m_err[p] = err_now;
      if (ph_keepalive[p]) m_ka_last[p] = now;
      m_live[p] = tb_link_up[p] && ((now + 1 - m_ka_last[p]) <= longint'(ph_cfg.keepalive_timeout));
      m_mask[p] = ph_cfg.plane_enable[p] && tb_link_up[p] && !m_failed[p];

      if (ph_reach_valid[p]) begin
        m_reach_map[p] = ph_reach[p].reach;
        m_reach_last[p] = now;
      end
      hold = (ph_cfg.reach_age == 0) ? 1 : 32'(ph_cfg.reach_age);
      for (int d = 0; d < NumAdapters; d++) begin
        m_reach[d][p] = ((now + 1 - m_reach_last[p]) <= longint'(hold)) ? m_reach_map[p][d] : 1'b0;
      end
    end
    m_window = ((m_window + 1) >= ph_cfg.err_window) ? 0 : m_window + 1;
  endfunction

  function automatic void ph_compare();
    for (int p = 0; p < NumPlanes; p++) begin
      if (spray_mask[p] !== m_mask[p]) fail($sformatf("plane %0d spray mask %b, model %b", p,
                                                      spray_mask[p], m_mask[p]));
      if (rx_live[p] !== m_live[p]) fail($sformatf("plane %0d receive live %b, model %b", p,
                                                   rx_live[p], m_live[p]));
      if (ph_ev.plane_down[p] !== m_down[p]) fail($sformatf("plane %0d down event", p));
      if (ph_ev.plane_up[p] !== m_up[p]) fail($sformatf("plane %0d up event", p));
      if (ph_ev.plane_down[p]) n_down[p]++;
      if (ph_ev.plane_up[p]) n_up[p]++;
    end
    if (reach !== m_reach) fail("reachability differs from the model");
  endfunction

  // Destination d is sampled in the cycles d, d + NumAdapters, ... after reset, and its
  // request shows two cycles after the sample that finds it unreachable once too often.
  function automatic void flush_check();
    int d;
    longint rounds;
    rounds = (longint'(ph_cfg.unreach_flush_time) + NumAdapters - 1) / NumAdapters;
    if (flush_valid !== flush_due[0]) begin
      fail($sformatf("flush request %b, model %b", flush_valid, flush_due[0]));
    end
    if (flush_valid && (flush_dest != flush_due_dest[0])) begin
      fail($sformatf("flush of destination %0d, model %0d", flush_dest, flush_due_dest[0]));
    end
    if (flush_valid) n_flush[flush_dest]++;
    flush_due[0] = flush_due[1];
    flush_due_dest[0] = flush_due_dest[1];
    flush_due[1] = 1'b0;

    d = int'((now - reset_end) % NumAdapters);
    if ((reach[d] & spray_mask) != '0) begin
      unreach_count[d] = 0;
    end else begin
      unreach_count[d]++;
      if ((unreach_count[d] > rounds) && (d < int'(glb_cfg.adapter_count))) begin
        flush_due[1] = 1'b1;
        flush_due_dest[1] = AdapterW'(d);
        unreach_count[d] = 1;
      end
    end
  endfunction

  // PLANE HEALTH STIMULUS
  int unsigned ka_period[NumPlanes];  // zero for none
  int unsigned reach_period[NumPlanes];
  logic [NumAdapters-1:0] reach_map[NumPlanes];

  // STATE CLEARED BY A RESET
  function automatic void tb_reset_state();
    last_offer = -1_000_000;
    tx_data_exp.delete();
    tx_data_exp_t.delete();
    tx_ctrl_exp.delete();
    txm_count = 0;
    txm_stalled_start = 1'b0;
    txm_seen_valid = 1'b0;
    stall_age = 0;
    plane_low_last = -1000;
    stall_long_last = -1000;
    foreach (xoff_long_last[c]) xoff_long_last[c] = -1000;
    ka_last = -1;
    ka_clean = 0;
    share_since = -1;
    if (!keep_wire) wire_q.delete();
    ref_in_cell = 1'b0;
    ref_hunt = 1'b1;
    exp_data_q.delete();
    exp_ctrl_q.delete();
    exp_reach_q.delete();
    for (int e = 0; e < NumEv; e++) pend[e].delete();
    presumed_overrun = 0;
    obs_overrun = 0;
    ph_model_reset();
  endfunction

  // CYCLE
  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      // The first edge of the initial reset may still see flops from their random start.
      reset_ticks++;
      if ((reset_ticks > 1) && (data_ready || ctrl_ready || tx_valid || rx_data_valid
          || rx_ctrl_valid || rx_reach_valid || (rx_ev != '0) || rx_overrun || ret_valid
          || (spray_mask != '0) || (rx_live != '0) || flush_valid || (reach != '0))) begin
        fail("output active during reset");
      end
      tb_reset_state();
      reset_end = now + 1;
    end else begin
      reset_ticks = 0;
      // Offers made in the first cycle out of reset
      if (now == reset_end && (data_valid || ctrl_valid)) first_cycle_offers++;

      // Sources
      if (data_valid && data_ready) begin
        tx_data_exp.push_back(data_cell);
        tx_data_exp_t.push_back(now);
        n_pushed_data++;
      end
      if (ctrl_valid && ctrl_ready) begin
        tx_ctrl_exp.push_back(ctrl_cell);
        n_pushed_ctrl++;
      end

      tx_monitor();

      // Receive reference, over the beat the receiver saw in this cycle
      if (rx_valid) ref_rx_beat(rx_start, rx_data, init_done);

      // Receive outputs
      if (rx_data_valid && rx_data_ready) match_data(rx_data_cell);
      if (rx_ctrl_valid && rx_ctrl_ready) match_ctrl(rx_ctrl_cell);
      if (rx_reach_valid) begin
        if (32'(rx_reach.plane) != Lk) fail("reachability plane");
        match_reach(rx_reach.reach);
      end
      if (rx_overrun) obs_overrun++;
      for (int e = 0; e < NumEv; e++) begin
        if (rx_ev[e]) begin
          if (pend[e].size() == 0) fail($sformatf("unexpected receive report: %s", ev_name(e)));
          void'(pend[e].pop_front());
          obs[e]++;
        end
        if ((pend[e].size() != 0) && (now - pend[e][0] > ReportLatency)) begin
          fail($sformatf("missing receive report: %s", ev_name(e)));
        end
      end

      // Plane health
      ph_compare();
      flush_check();
      ph_model_step();

      // Xoff exercise: the queue head of a class held off long enough to test the bound
      for (int c = 0; c < NumClasses; c++) begin
        xoff_age[c] = xoff[c] ? xoff_age[c] + 1 : 0;
        if ((xoff_age[c] == XoffBound + 2) && (tx_data_exp.size() != 0)
            && (32'(tx_data_exp[0].hdr.cls) == c)) begin
          xoff_exercised++;
        end
      end
    end

    prev_live = plane_live;
    prev_init = init_done;
    live_low_cycles = plane_live ? 0 : live_low_cycles + 1;

    // DRIVERS
    // Like the spray, no new data cell is offered to a plane that has been down a while.
    if (!data_valid || data_ready) begin
      if ((data_pm != 0) && chance(data_pm) && (live_low_cycles < 8)) begin
        data_valid <= 1'b1;
        data_cell <= new_data_cell();
      end else begin
        data_valid <= 1'b0;
      end
    end
    if (!ctrl_valid || ctrl_ready) begin
      if ((ctrl_pm != 0) && chance(ctrl_pm)) begin
        ctrl_valid <= 1'b1;
        ctrl_cell <= new_ctrl_cell();
      end else begin
        ctrl_valid <= 1'b0;
      end
    end

    tx_ready <= !(stall_hold || (stall_down && !plane_live) || chance(stall_pm))
        && (wire_q.size() < WireLimit);
    ret_ready <= !chance(ret_busy_pm);

    if ((wire_q.size() != 0) && !chance(bubble_pm) && rst_n) begin
      wire_beat_t w;
      w = wire_q.pop_front();
      rx_valid <= 1'b1;
      rx_start <= w.start;
      rx_data <= w.data;
    end else begin
      rx_valid <= 1'b0;
      rx_start <= 1'(rnd());
      rx_data <= {rnd(), rnd(), rnd(), rnd()};
    end

    // The writer's turn: every data cell is taken in exactly its rx_turn-th cycle of valid.
    if (rx_data_valid && !rx_data_ready) rx_age = rx_age + 1;
    else rx_age = 1;
    if (rx_turn != 0) rx_data_ready <= !rx_hold && (rx_age >= rx_turn);
    else rx_data_ready <= !rx_hold && !chance(rx_stall_pm);
    rx_ctrl_ready <= !chance(rx_stall_pm);

    if (xoff_random) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (chance(8)) xoff[c] <= !xoff[c];
      end
    end else begin
      xoff <= xoff_held;
    end
    if (!live_random) plane_live <= 1'b1;
    else if (chance(4)) plane_live <= !plane_live;

    for (int p = 0; p < NumPlanes; p++) begin
      tb_keepalive[p] <= (ka_period[p] != 0) && ((now % ka_period[p]) == (p % ka_period[p]));
      tb_reach_valid[p] <= (reach_period[p] != 0) && ((now % reach_period[p]) == 3);
      tb_reach[p].plane <= PlaneW'(p);
      tb_reach[p].reach <= reach_map[p];
    end
  end

  // WATCHDOG
  longint watchdog_limit = 400000;

  always @(posedge clk) begin
    if (now > watchdog_limit) fail("watchdog: test did not finish");
  end

  // SEQUENCE HELPERS
  task automatic cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(input int unsigned init_delay);
    rst_n = 1'b0;
    cycles(rnd_range(1, 4));
    rst_n = 1'b1;
    resets_done++;
    if (init_delay != 0) begin
      init_done = 1'b0;
      cycles(init_delay);
    end
    init_done = 1'b1;
  endtask

  task automatic sources_off();
    data_pm = 0;
    ctrl_pm = 0;
  endtask

  // Stops traffic and faults, lets every cell through and settles the receive accounts.
  task automatic drain();
    int unsigned waited;
    sources_off();
    fault_pm = 0;
    fabric_pm = 0;
    stall_pm = 0;
    stall_hold = 1'b0;
    ret_busy_pm = 0;
    bubble_pm = 0;
    rx_stall_pm = 0;
    rx_hold = 1'b0;
    rx_turn = 0;
    xoff_random = 1'b0;
    live_random = 1'b0;
    waited = 0;
    while ((tx_data_exp.size() != 0) || (tx_ctrl_exp.size() != 0) || data_valid || ctrl_valid) begin
      cycles(1);
      waited++;
      if (waited > 5000) fail("transmit did not drain");
    end
    cycles(3 * WireLimit + 64);
    presumed_overrun += exp_data_q.size() + exp_ctrl_q.size() + exp_reach_q.size();
    exp_data_q.delete();
    exp_ctrl_q.delete();
    exp_reach_q.delete();
    if (presumed_overrun != obs_overrun) begin
      fail($sformatf("%0d cells lost against %0d overruns counted", presumed_overrun, obs_overrun));
    end
  endtask

  task automatic require(input bit condition, input string what);
    if (!condition) fail($sformatf("test did not exercise: %s", what));
  endtask

  // HEALTH HELPERS
  task automatic wait_mask(input int p, input bit value, input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (spray_mask[p] !== value) begin
      cycles(1);
      waited++;
      if (waited > limit) fail($sformatf("plane %0d mask did not become %b", p, value));
    end
  endtask

  // Takes a plane's link down for a few cycles and returns how long it stayed out after.
  task automatic link_blip(input int p, output longint out_cycles);
    longint restored;
    tb_link_up[p] = 1'b0;
    cycles(5);
    wait_mask(p, 1'b0, 2);
    tb_link_up[p] = 1'b1;
    restored = now;
    wait_mask(p, 1'b1, 20 * ph_cfg.clean_interval);
    out_cycles = now - restored;
  endtask

  task automatic check_out(input longint got, input longint want, input string what);
    if ((got < want) || (got > want + 2)) begin
      fail($sformatf("%s: plane out for %0d cycles, expected %0d", what, got, want));
    end
  endtask

  // LINK TESTS
  task automatic test_traffic(input int unsigned length, input bit faults);
    data_pm = 30;
    ctrl_pm = 8;
    if (faults) begin
      misroute_pm = 20;
      bad_src_pm = 20;
      bad_pcrc_pm = 20;
      fault_pm = 120;
      fabric_pm = 200;
      stall_pm = 100;
      bubble_pm = 150;
      rx_stall_pm = 300;
    end else begin
      fabric_pm = 100;
    end
    cycles(length);
    drain();
    require(n_rx_data > 50, "data cells delivered");
    require(n_rx_ctrl > 10, "control cells delivered");
    require(n_rx_reach > 5, "fabric cells delivered");
    require(obs[EvKeepalive] > 5, "keepalives received");
    require(n_tx[CellIdle] > 10, "idle cells");
    if (!faults) begin
      require(ka_gaps_checked > 5, "keepalive interval");
      if (obs_overrun != 0) fail("overrun with the receive ports always ready");
      for (int e = 0; e < EvKeepalive; e++) begin
        if (obs[e] != 0) fail($sformatf("%s error on a clean channel", ev_name(e)));
      end
    end else begin
      for (int e = 0; e < NumEv; e++) require(obs[e] > 0, $sformatf("report %s", ev_name(e)));
      for (int f = 1; f < NumFaults; f++) require(n_faults[f] > 0, fault_name(f));
    end
  endtask

  task automatic test_share();
    int unsigned shares[4] = '{16, 4, 1, 0};
    foreach (shares[i]) begin
      link_cfg.ctrl_share = 5'(shares[i]);
      data_pm = 1000;
      ctrl_pm = 1000;
      cycles(200);
      share_since = -1;
      share_check = 1'b1;
      fill_check = 1'b1;
      cycles(6000);
      share_check = 1'b0;
      fill_check = 1'b0;
      drain();
    end
    require(share_gaps_checked > 200, "control share");

    // Control alone, then data alone, fill every slot but keepalives
    ctrl_pm = 1000;
    cycles(200);
    fill_check = 1'b1;
    cycles(3000);
    fill_check = 1'b0;
    drain();
    data_pm = 1000;
    cycles(200);
    fill_check = 1'b1;
    cycles(3000);
    fill_check = 1'b0;
    drain();
    require(ka_gaps_checked > 20, "keepalive interval under load");
  endtask

  task automatic test_xoff();
    data_pm = 1000;
    ctrl_pm = 100;
    xoff_random = 1'b1;
    stall_pm = 50;
    cycles(40000);
    drain();
    require(xoff_exercised > 20, "xoff held on a waiting cell");
    require(n_rx_data > 200, "data cells delivered");
  endtask

  task automatic test_plane_down();
    data_pm = 800;
    ctrl_pm = 100;
    live_random = 1'b1;
    rx_stall_pm = 100;
    ret_busy_pm = 800;
    cycles(30000);
    drain();
    require(n_ret_cause[0] > 50, "cells handed back with the plane");
    require(ret_offers_checked > 20, "queue offered back while the plane was down");
    require(n_rx_data > 200, "data cells delivered");
  endtask

  // One class held off for 5,200 cycles at a time: its queued cells are handed back after
  // XoffHold, and the other classes keep the link busy meanwhile.
  task automatic test_xoff_long();
    int unsigned delivered;
    data_pm = 1000;
    ctrl_pm = 100;
    ret_busy_pm = 900;
    for (int round = 0; round < 4; round++) begin
      int c;
      c = (3 * round + 2) % NumClasses;
      cycles(rnd_range(100, 400));
      delivered = n_rx_data;
      xoff_held[c] = 1'b1;
      cycles(5200);
      xoff_held[c] = 1'b0;
      require(n_rx_data - delivered > 200, "other classes delivered through a long xoff");
    end
    drain();
    require(n_ret_cause[1] > 4, "cells handed back for a long xoff");
    require(n_bypass > 20, "cells of other classes passing a held one");
    require(ret_offers_checked > 100, "queue offered back under a long xoff");
  endtask

  // The PCS holds ready low for 2,000 cycles at a time, with a cell started.
  task automatic test_stall_long();
    data_pm = 1000;
    ctrl_pm = 100;
    ret_busy_pm = 300;
    for (int round = 0; round < 4; round++) begin
      cycles(rnd_range(300, 600));
      stall_hold = 1'b1;
      cycles(2000);
      stall_hold = 1'b0;
    end
    drain();
    require(n_ret_cause[2] > 8, "cells handed back behind a PCS stall");
    require(ret_offers_checked > 100, "queue offered back under a PCS stall");
  endtask

  // The plane leaves while its PCS holds ready low under a data start, and comes back.
  task automatic test_plane_held();
    data_pm = 1000;
    ctrl_pm = 50;
    stall_pm = 700;
    stall_down = 1'b1;
    live_random = 1'b1;
    cycles(200000);
    stall_pm = 0;
    stall_down = 1'b0;
    drain();
    require(n_withdrawn > 5, "data starts taken back with the plane");
    require(n_ret_cause[0] > 50, "cells handed back with the plane");
    require(n_rx_data > 200, "data cells delivered");
  endtask

  task automatic test_overrun();
    // A held data port keeps exactly its data slots, and control cells still flow.
    int unsigned held_base;
    int unsigned ctrl_base;
    data_pm = 1000;
    ctrl_pm = 1000;
    link_cfg.ctrl_share = 5'd4;
    cycles(200);
    ctrl_base = n_rx_ctrl;
    held_base = n_rx_data;
    rx_hold = 1'b1;
    cycles(2000);
    data_pm = 0;
    ctrl_pm = 0;
    cycles(200);
    if (exp_data_q.size() < 10) fail("too few data cells arrived while held");
    if (obs_overrun != exp_data_q.size() - DataSlots) begin
      fail($sformatf("%0d overruns with %0d cells waiting, %0d held", obs_overrun,
                     exp_data_q.size(), DataSlots));
    end
    if (exp_ctrl_q.size() != 0) fail("control cell held behind the data port");
    require(n_rx_ctrl > ctrl_base + 20, "control cells during the hold");
    rx_hold = 1'b0;
    cycles(20);
    if (n_rx_data != held_base + DataSlots) fail("held cells not delivered first");
    drain();
    require(obs_overrun > 10, "overruns");
  endtask

  // Back-to-back data cells, each taken in the given cycle of its valid. Up to TurnLimit no
  // cell may be lost; one cycle later the next cell finds both data slots taken.
  task automatic test_turn();
    int unsigned turn;
    if (!$value$plusargs("turn=%d", turn)) turn = TurnLimit;
    link_cfg.keepalive_interval = 16'd0;
    rx_turn = turn;
    data_pm = 1000;
    cycles(10000);
    data_pm = 1000;
    ctrl_pm = 1000;
    cycles(10000);
    drain();
    require(n_tx[CellData] > 1100, "back-to-back data cells");
    require(n_rx_ctrl > 30, "control cells between data cells");
    if (turn <= TurnLimit) begin
      if (obs_overrun != 0) fail($sformatf("%0d overruns with the writer's turn at cycle %0d",
                                           obs_overrun, turn));
      require(n_rx_data > 1100, "data cells delivered");
    end else begin
      require(obs_overrun > 100, "overruns past the latest turn");
    end
  endtask

  task automatic test_reset();
    for (int r = 0; r < 12; r++) begin
      data_pm = 400;
      ctrl_pm = 100;
      fault_pm = 60;
      fabric_pm = 100;
      stall_pm = 60;
      bubble_pm = 60;
      rx_stall_pm = 200;
      keep_wire = (r % 2) == 1;
      cycles(rnd_range(500, 3000));
      // Offer both sources in the first cycle out of reset
      @(negedge clk);
      do_reset((r % 3 == 0) ? 0 : rnd_range(1, 80));
    end
    drain();
    require(resets_done >= 12, "resets");
    require(first_cycle_offers >= 6, "offers in the first cycle out of reset");
    require(n_rx_data > 100, "data cells delivered");
  endtask

  task automatic test_init();
    // Hold init after a reset: idle cells go out and arrivals are discarded uncounted.
    data_pm = 500;
    ctrl_pm = 200;
    fault_pm = 100;
    cycles(1000);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(2);
    rst_n = 1'b1;
    init_done = 1'b0;
    cycles(2000);
    init_done = 1'b1;
    cycles(2000);
    drain();
    require(ref_discarded > 50, "cells discarded during init");
    require(n_rx_data > 20, "data cells after init");
  endtask

  // PLANE HEALTH TESTS
  task automatic test_health();
    longint out;
    int unsigned clean;
    int unsigned base;
    clean = ph_cfg.clean_interval;

    // Startup: every plane joins after one clean interval
    for (int p = 0; p < NumPlanes; p++) begin
      ka_period[p] = 50 + 3 * p;
      reach_period[p] = 100;
      reach_map[p] = '1;
    end
    wait_mask(0, 1'b1, clean + 200);
    cycles(300);
    if (spray_mask != ph_cfg.plane_enable) fail("not every enabled plane joined");

    // The first join counts as a rejoin, so wait out the flap hold before failing planes.
    cycles(ph_cfg.flap_hold);

    // Link down
    link_blip(2, out);
    check_out(out, clean, "link down");
    if (rx_live[2] !== 1'b1) fail("receive live after link up");

    // Error rate: the threshold in a window is allowed, one more fails the plane.
    base = 32'(now - reset_end) % ph_cfg.err_window;
    cycles(ph_cfg.err_window - base + 10);
    for (int i = 0; i < ph_cfg.err_threshold; i++) begin
      tb_error[3] = 1'b1;
      cycles(1);
      tb_error[3] = 1'b0;
      cycles(5);
    end
    cycles(ph_cfg.err_window);
    if (spray_mask[3] !== 1'b1) fail("plane failed at its error threshold");
    base = 32'(now - reset_end) % ph_cfg.err_window;
    cycles(ph_cfg.err_window - base + 10);
    for (int i = 0; i <= ph_cfg.err_threshold; i++) begin
      tb_error[3] = 1'b1;
      cycles(1);
      tb_error[3] = 1'b0;
      cycles(5);
    end
    cycles(2);
    if (spray_mask[3] !== 1'b0) fail("plane kept past its error threshold");
    wait_mask(3, 1'b1, 3 * clean + ph_cfg.err_window);

    // Keepalive loss
    ka_period[0] = 0;
    cycles(ph_cfg.keepalive_timeout + 80);
    if (spray_mask[0] || rx_live[0]) fail("plane kept after keepalive loss");
    ka_period[0] = 40;
    cycles(60);
    if (!rx_live[0]) fail("receive live not back with keepalives");
    wait_mask(0, 1'b1, clean + 100);

    // Flapping doubles the clean interval up to eight times, and a steady plane is forgiven.
    cycles(ph_cfg.flap_hold + 10);
    link_blip(4, out);
    check_out(out, clean, "first failure");
    for (int i = 1; i <= 5; i++) begin
      cycles(10);
      link_blip(4, out);
      check_out(out, longint'(clean) << ((i > MaxShift) ? MaxShift : i), "flap");
    end
    cycles(ph_cfg.flap_hold + 10);
    link_blip(4, out);
    check_out(out, clean, "failure after a steady spell");

    // Hold boundary: a failure exactly flap_hold cycles after the rejoin is a flap, one
    // cycle later it is not.
    cycles(ph_cfg.flap_hold - 1);
    link_blip(4, out);
    check_out(out, 2 * clean, "failure at the flap hold");
    cycles(ph_cfg.flap_hold);
    link_blip(4, out);
    check_out(out, clean, "failure just past the flap hold");

    // One error below the threshold restarts the clean count of a failed plane
    begin
      longint restored;
      tb_link_up[3] = 1'b0;
      cycles(5);
      tb_link_up[3] = 1'b1;
      restored = now;
      cycles(clean / 2);
      tb_error[3] = 1'b1;
      cycles(1);
      tb_error[3] = 1'b0;
      wait_mask(3, 1'b1, 3 * clean);
      check_out(now - restored, clean + clean / 2 + 1, "clean count after an error");
    end

    // Enable removes a plane from the mask without touching its health
    ph_cfg.plane_enable[5] = 1'b0;
    cycles(3);
    if (spray_mask[5]) fail("disabled plane in the mask");
    ph_cfg.plane_enable[5] = 1'b1;
    cycles(3);
    if (!spray_mask[5]) fail("enabled plane not back at once");

    // Reachability ages out when fabric cells stop
    reach_period[6] = 0;
    cycles(ph_cfg.reach_age + 150);
    for (int d = 0; d < NumAdapters; d++) if (reach[d][6]) fail("reachability did not age out");
    reach_period[6] = 100;

    // A destination gone from every live plane is flushed, again and again.
    for (int p = 0; p < NumPlanes; p++) reach_map[p][7] = 1'b0;
    cycles(3 * ph_cfg.unreach_flush_time + 4 * NumAdapters);
    for (int p = 0; p < NumPlanes; p++) reach_map[p][7] = 1'b1;
    cycles(200);
    require(n_flush[7] >= 3, "repeated flush");
    for (int d = 0; d < NumAdapters; d++) begin
      if ((d != 7) && (n_flush[d] != 0)) fail($sformatf("destination %0d flushed", d));
    end

    // A destination reachable only on failed planes is flushed too
    for (int p = 0; p < NumPlanes; p++) reach_map[p][9] = (p == 2);
    cycles(200);
    tb_link_up[2] = 1'b0;
    cycles(ph_cfg.unreach_flush_time + 2 * NumAdapters + 20);
    tb_link_up[2] = 1'b1;
    require(n_flush[9] >= 1, "flush behind a failed plane");
    for (int p = 0; p < NumPlanes; p++) reach_map[p][9] = 1'b1;
    cycles(clean + 300);
  endtask

  task automatic test_health_random();
    for (int p = 0; p < NumPlanes; p++) begin
      ka_period[p] = 40 + p;
      reach_period[p] = 90 + p;
      reach_map[p] = '1;
    end
    for (int step = 0; step < 400; step++) begin
      int p;
      p = rnd_range(0, NumPlanes - 1);
      unique case (rnd() % 6)
        0: tb_link_up[p] = !tb_link_up[p];
        1: ka_period[p] = (ka_period[p] == 0) ? 40 + p : 0;
        2: begin
          int unsigned bursts;
          bursts = rnd_range(1, 6);
          for (int i = 0; i < bursts; i++) begin
            tb_error[p] = 1'b1;
            cycles(1);
            tb_error[p] = 1'b0;
            cycles(rnd_range(0, 20));
          end
        end
        3: begin
          int unsigned d;
          d = rnd() % NumAdapters;
          reach_map[p][d] = !reach_map[p][d];
        end
        4: reach_period[p] = (reach_period[p] == 0) ? 90 + p : 0;
        default: ph_cfg.plane_enable[p] = !ph_cfg.plane_enable[p];
      endcase
      cycles(rnd_range(10, 400));
      if (rnd() % 50 == 0) begin
        @(negedge clk);
        do_reset(0);
      end
    end
    require(resets_done >= 2, "resets");
    require(total(n_down) > 20, "plane failures");
    require(total(n_flush) > 0, "flush requests");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = rng_state ^ (64'(seed) * 64'hD1B5_4A32_D192_ED03);
    void'(rnd());
    crc_tables();
    crc_self_test();

    link_cfg.keepalive_interval = 16'd600;
    link_cfg.ctrl_share = 5'd16;
    glb_cfg.enable = 1'b1;
    glb_cfg.adapter_count = 9'd16;
    ph_cfg = '0;
    ph_cfg.plane_enable = '1;
    ph_cfg.err_window = 16'd200;
    ph_cfg.err_threshold = 8'd3;
    ph_cfg.keepalive_timeout = 16'd1500;
    ph_cfg.clean_interval = 20'd400;
    ph_cfg.flap_hold = 20'd3000;
    ph_cfg.reach_age = 20'd600;
    ph_cfg.unreach_flush_time = 16'd2500;
    for (int p = 0; p < NumPlanes; p++) begin
      ka_period[p] = (p == Lk) ? 0 : 100;
      reach_period[p] = (p == Lk) ? 0 : 150;
      reach_map[p] = '1;
    end
    for (int k = 0; k < 8; k++) n_tx[k] = 0;
    foreach (n_faults[f]) n_faults[f] = 0;
    foreach (expc[e]) begin
      expc[e] = 0;
      obs[e] = 0;
    end
    foreach (n_flush[d]) n_flush[d] = 0;
    foreach (xoff_age[c]) xoff_age[c] = 0;
    if (test_name == "health" || test_name == "health_random") begin
      ph_cfg.keepalive_timeout = 16'd150;
      link_cfg.keepalive_interval = 16'd50;
      watchdog_limit = 600000;
    end
    ph_model_reset();

    rst_n = 1'b0;
    cycles(4);
    rst_n = 1'b1;
    cycles(3);
    init_done = 1'b1;

    case (test_name)
      "basic": test_traffic(30000, 1'b0);
      "faults": test_traffic(80000, 1'b1);
      "share": test_share();
      "xoff": test_xoff();
      "plane_down": test_plane_down();
      "plane_held": test_plane_held();
      "xoff_long": test_xoff_long();
      "stall_long": test_stall_long();
      "overrun": test_overrun();
      "turn": test_turn();
      "reset": test_reset();
      "init": test_init();
      "health": test_health();
      "health_random": test_health_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    report();
    $display("TEST PASSED");
    $finish;
  end

endmodule
