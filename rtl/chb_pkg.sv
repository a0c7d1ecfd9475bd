// Parameters, wire formats and unit interfaces of the fabric adapter.
// Every unit takes a different subset of these parameters, so unused ones are expected.
/* verilator lint_off UNUSEDPARAM */
package chb_pkg;

  // BUILD SIZE
`ifdef CHB_PROOF
  localparam int unsigned NumAdapters = 4;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned NumPlanes = 4;
  localparam int unsigned IngressCells = 64;
  localparam int unsigned EgressGranules = 128;
  localparam int unsigned CellHandles = 64;
  localparam int unsigned ReseqEntries = 64;
`elsif CHB_PNR
  localparam int unsigned NumAdapters = 256;
  localparam int unsigned NumClasses = 8;
  localparam int unsigned NumPlanes = 8;
  localparam int unsigned IngressCells = 1024;
  localparam int unsigned EgressGranules = 2048;
  localparam int unsigned CellHandles = 1024;
  localparam int unsigned ReseqEntries = 1024;
`else
  localparam int unsigned NumAdapters = 256;
  localparam int unsigned NumClasses = 8;
  localparam int unsigned NumPlanes = 8;
  localparam int unsigned IngressCells = 16384;
  localparam int unsigned EgressGranules = 16384;
  localparam int unsigned CellHandles = 8192;
  localparam int unsigned ReseqEntries = 8192;
`endif

  // BUILD OPTIONS
`ifdef CHB_NO_PACKING
  localparam bit Packing = 1'b0;
`else
  localparam bit Packing = 1'b1;
`endif
`ifdef CHB_NO_MULTICAST
  localparam bit Multicast = 1'b0;
`else
  localparam bit Multicast = 1'b1;
`endif

  // DERIVED WIDTHS
  localparam int unsigned AdapterW = $clog2(NumAdapters);
  localparam int unsigned ClassW = $clog2(NumClasses);
  localparam int unsigned PlaneW = $clog2(NumPlanes);
  localparam int unsigned NumVoqs = NumAdapters * NumClasses;
  localparam int unsigned VoqW = AdapterW + ClassW;
  localparam int unsigned NumContexts = NumVoqs;
  localparam int unsigned CtxW = VoqW;
  localparam int unsigned IcellW = $clog2(IngressCells);
  localparam int unsigned GranuleW = $clog2(EgressGranules);
  localparam int unsigned HandleW = $clog2(CellHandles);

  // WIRE FIELD WIDTHS (fixed in every build)
  localparam int unsigned AdapterIdW = 8;
  localparam int unsigned ClassIdW = 3;
  localparam int unsigned PlaneIdW = 3;
  localparam int unsigned NumPorts = 16;
  localparam int unsigned PortW = 4;
  localparam int unsigned NumQueues = NumPorts * NumClasses;
  localparam int unsigned QueueW = PortW + ClassW;
  localparam int unsigned SeqW = 14;
  localparam int unsigned SeqWindow = 4096;
  localparam int unsigned LenW = 14;
  localparam int unsigned McGroups = 4096;
  localparam int unsigned McGroupW = 12;
  localparam int unsigned PoolEntries = 32;

  // HOST BUS
  localparam int unsigned HostSegs = 2;
  localparam int unsigned SegLanes = 4;
  localparam int unsigned HostLanes = HostSegs * SegLanes;
  localparam int unsigned LaneBytes = 16;
  localparam int unsigned HostBytes = HostLanes * LaneBytes;
  localparam int unsigned HostBits = HostBytes * 8;
  localparam int unsigned MinPktBytes = 64;
  localparam int unsigned MaxPktBytes = 9216;
  localparam int unsigned PktLanesW = $clog2(MaxPktBytes / LaneBytes) + 1;  // lanes of a packet

  // CELL
  localparam int unsigned BeatBits = 128;
  localparam int unsigned CellBeats = 16;
  localparam int unsigned HeaderBytes = 16;
  localparam int unsigned PayloadBytes = 236;
  localparam int unsigned PayloadBits = PayloadBytes * 8;
  localparam int unsigned IchBytes = 8;
  localparam logic [7:0] OffsetNone = 8'hFF;
  localparam int unsigned MsgBytes = 16;
  localparam int unsigned MaxMsgs = 14;
  localparam int unsigned GrantBytes = 2048;
  localparam int unsigned GranuleBytes = 128;
  localparam int unsigned GranuleBits = GranuleBytes * 8;
  // Worst-case buffer of one grant: whole packets take one 128-byte granule per 32 packet
  // bytes at most (a 64-byte packet split over two cells), and the two packets cut by the
  // ends of the grant's byte range add one granule each.
  localparam int unsigned GrantGranules = GrantBytes / 32 + 2;
  // The oldest open packet's remaining bytes and one cell payload, in whole grants
  localparam int unsigned LowWaterGranules =
      ((MaxPktBytes + PayloadBytes + GrantBytes - 1) / GrantBytes) * GrantGranules;

  // CRC
  localparam logic [15:0] Crc16Poly = 16'h1021;
  localparam logic [15:0] Crc16Init = 16'hFFFF;
  localparam logic [31:0] Crc32cPolyReflected = 32'h82F63B78;

  // CELL HEADER
  typedef enum logic [2:0] {
    CellIdle = 3'd0,
    CellData = 3'd1,
    CellControl = 3'd2,
    CellFabric = 3'd3,
    CellKeepalive = 3'd4
  } cell_type_e;

  typedef struct packed {
    cell_type_e ctype;
    logic [AdapterIdW-1:0] dest;
    logic [AdapterIdW-1:0] src;
    logic [ClassIdW-1:0] cls;
    logic [SeqW-1:0] seq;
    logic [PlaneIdW-1:0] plane;
    logic [7:0] first_offset;  // OffsetNone when no packet starts
    logic [7:0] fill;  // payload bytes used
    logic cont_bad;  // packet continuing from the previous cell is bad
    logic [3:0] msg_count;
    logic [31:0] credit_cum;  // flow's packet bytes sent, this cell included
    logic no_evidence;  // sent soon after a hand-back, shows no loss
    logic [18:0] reserved;
    logic [15:0] hcrc;
  } cell_hdr_t;

  // IN-CELL PACKET HEADER (little-endian in the payload)
  typedef struct packed {
    logic [41:0] reserved;
    logic bad;
    logic [ClassIdW-1:0] cls;
    logic [PortW-1:0] port;
    logic [LenW-1:0] len;
  } ich_t;

  // CONTROL MESSAGES
  typedef enum logic [3:0] {
    MsgNone = 4'd0,
    MsgReport = 4'd1,
    MsgGrant = 4'd2,
    MsgResyncReq = 4'd3,
    MsgResyncAck = 4'd4
  } msg_type_e;

  typedef struct packed {
    logic [23:0] backlog;  // uncredited packet bytes
    logic [15:0] grant_cum;  // grants applied
    logic [15:0] report_seq;
    logic [31:0] credit_cum;  // packet bytes sent or returned
    logic [SeqW-1:0] next_seq;  // next send sequence
    logic [10:0] reserved;
  } report_body_t;

  typedef struct packed {
    logic [15:0] grant_cum;
    logic sync;  // resent by credit sync
    logic [95:0] reserved;
  } grant_body_t;

  // Pair resync. Hello, offer and commit share type 3 and differ in their step, so no
  // answer (type 4) can be read as an offer.
  localparam int unsigned EpochW = 4;
  localparam int unsigned GrantCumW = 21;  // grant counts that wrap with credit_cum

  typedef enum logic [1:0] {
    StepNone   = 2'd0,
    StepHello  = 2'd1,
    StepOffer  = 2'd2,
    StepCommit = 2'd3
  } resync_step_e;

  typedef struct packed {
    resync_step_e step;
    logic fresh;  // hello: the sender's contexts for the receiver are unsynchronized
    logic [EpochW-1:0] epoch;  // offer and commit, or the tag of a class commit
    logic single;  // commit: resync of the message's class alone
    logic skip;  // hello: the sender's contexts for the receiver skipped a number
    logic [103:0] reserved;
  } resync_body_t;

  typedef struct packed {
    logic [EpochW-1:0] epoch;
    logic [SeqW-1:0] rx_next;  // next expected from the requester
    logic [SeqW-1:0] tx_next;  // own next send sequence to the requester
    logic [GrantCumW-1:0] grant_cum;  // grants issued to the requester
    logic [GrantCumW-1:0] applied_cum;  // requester grants applied here, credit_cum / 2048
    logic [15:0] report_seq_kept;  // the requester's last report kept here
    logic [15:0] report_seq;  // own last report to the requester
    logic single;  // answer to a class commit
    logic [5:0] reserved;
  } resync_answer_t;

  typedef struct packed {
    msg_type_e mtype;
    logic [AdapterIdW-1:0] sender;
    logic [ClassIdW-1:0] cls;
    logic [112:0] body;
  } ctrl_msg_t;

  // HOST BUS
  typedef struct packed {
    logic [AdapterIdW-1:0] dest;
    logic [PortW-1:0] port;
    logic [ClassIdW-1:0] cls;
    logic [LenW-1:0] len;
    logic mcast;
    logic [McGroupW-1:0] group;
  } host_rx_meta_t;

  typedef struct packed {
    logic sop;
    logic [1:0] sop_lane;
    logic eop;
    logic [1:0] eop_lane;
    logic [3:0] eop_bytes;  // valid bytes in the end lane, less one
    logic err;
    host_rx_meta_t meta;
  } host_rx_seg_t;

  typedef struct packed {
    logic [AdapterIdW-1:0] src;
    logic [PortW-1:0] port;
    logic [ClassIdW-1:0] cls;
    logic [LenW-1:0] len;
  } host_tx_meta_t;

  typedef struct packed {
    logic sop;
    logic [1:0] sop_lane;
    logic eop;
    logic [1:0] eop_lane;
    logic [3:0] eop_bytes;
    host_tx_meta_t meta;
  } host_tx_seg_t;

  // SEGMENTER TO VOQ MANAGER
  typedef struct packed {
    logic [VoqW-1:0] voq;
    logic [6:0] cells;  // new cells the packet opens
  } adm_req_t;

  // Admitted cells a packet will not fill, given back to the VOQ's reservation
  typedef struct packed {
    logic [VoqW-1:0] voq;
    logic [6:0] cells;
  } adm_ret_t;

  typedef struct packed {
    logic [7:0] fill;
    logic [7:0] first_offset;
    logic cont_bad;
    logic [7:0] charge;  // packet bytes in the cell
  } icell_meta_t;

  typedef struct packed {
    logic [VoqW-1:0] voq;
    icell_meta_t meta;
    logic [PayloadBits-1:0] payload;
    logic [31:0] pcrc;
  } icell_t;

  // VOQ MANAGER TO CREDIT AND SPRAY
  typedef struct packed {
    logic [VoqW-1:0] voq;
    logic [IcellW:0] cells;
    logic [23:0] backlog;  // queued packet bytes
    logic [7:0] head_charge;
  } voq_upd_t;

  // Dequeue tokens, each covered by a queued cell and its worst-case charge
  localparam int unsigned DeqTokenW = 3;
  localparam int unsigned DeqTokenMax = (1 << DeqTokenW) - 1;

  typedef struct packed {
    logic [VoqW-1:0] voq;
    logic [1:0] tokens;  // added to the flow's count, 1 or 2
  } elig_upd_t;

  typedef struct packed {
    logic [VoqW-1:0] voq;
    logic [7:0] charge;
  } departure_t;

  // Sequence and cumulative bytes for a departure, StampLatency cycles after it
  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [31:0] credit_cum;
  } stamp_t;

  localparam int unsigned AdmLatency = 2;
  localparam int unsigned StampLatency = 2;
  localparam int unsigned DeqLatency = 5;  // deq_valid to deq_rsp_valid, VOQ manager to spray

  // BOUNDS STATED AT THE PORTS (cycles)
  localparam int unsigned XoffBound = 64;
  localparam int unsigned PauseBound = 64;

  // LINK TRANSMIT
  typedef struct packed {
    cell_hdr_t hdr;  // hcrc filled by link transmit
    logic [PayloadBits-1:0] payload;
    logic [31:0] pcrc;
  } txcell_t;

  typedef struct packed {
    logic [AdapterIdW-1:0] dest;
    logic [3:0] msg_count;
    logic [PayloadBits-1:0] payload;
  } ctrl_cell_t;

  // LINK RECEIVE
  typedef struct packed {
    cell_hdr_t hdr;
    logic [PayloadBits-1:0] payload;
  } rxcell_t;

  // GRANT CHECK OF A FILLING DATA CELL
  localparam int unsigned CheckTagW = 2;

  typedef struct packed {
    logic [CheckTagW-1:0] tag;  // counts the data cells started on the link
    logic [CtxW-1:0] ctx;
    logic [31:0] credit_cum;
  } rx_check_t;

  typedef struct packed {
    logic [CheckTagW-1:0] tag;
    logic ok;  // credit count within the grant bytes issued
  } rx_verdict_t;

  typedef struct packed {
    logic [PlaneW-1:0] plane;
    logic [NumAdapters-1:0] reach;
  } reach_upd_t;

  // CONTROL RECEIVE QUEUE
  localparam int unsigned CtrlRxDepth = NumPlanes;  // cells, one per link

  typedef struct packed {
    logic [AdapterIdW-1:0] src;
    logic [3:0] msg_count;
    logic [MaxMsgs*MsgBytes*8-1:0] msgs;
  } ctrl_rx_entry_t;

  // RESEQUENCER
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [SeqW-1:0] seq;
    logic [HandleW-1:0] handle;
    logic [PlaneW-1:0] plane;
    logic no_evidence;
    logic [31:0] credit_cum;
  } rsq_arrival_t;

  typedef enum logic [1:0] {
    RsqRelease = 2'd0,
    RsqDrop = 2'd1,
    RsqGap = 2'd2
  } rsq_kind_e;

  typedef struct packed {
    rsq_kind_e kind;
    logic [CtxW-1:0] ctx;
    logic [HandleW-1:0] handle;
    logic [31:0] credit_cum;  // the cell's count, or with a gap its run of numbers less one
  } rsq_out_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [SeqW-1:0] seq;  // skip target, exclusive
  } rsq_flush_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [SeqW-1:0] next_seq;  // the source's next send sequence
  } rsq_report_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic skipped;
    logic [31:0] credit_cum;  // the cell's count, or when skipped the run of numbers less one
  } seq_done_t;

  // OPEN PACKET OF A CONTEXT, REASSEMBLER TO EGRESS CREDIT SCHEDULER
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic open;  // a new packet opened, else the open one ended
    logic [31:0] credit_cum;  // count of the cell it opened in
    logic [LenW-1:0] remaining;  // its bytes after that cell
  } open_upd_t;

  // PAIR RESYNC OPERATIONS ON THE CREDIT UNITS
  typedef enum logic [1:0] {
    RsyRead  = 2'd0,  // answer again from the current state
    RsyServe = 2'd1,  // return the credit or clear the reservation of the pair
    RsyAdopt = 2'd2,  // take the counts of an answer
    RsyServeSkip = 2'd3  // serve, and take one sequence number
  } rsy_op_e;

  typedef struct packed {
    rsy_op_e op;
    logic [VoqW-1:0] voq;
    logic [GrantCumW-1:0] grant_cum;  // adopt: grants issued by the peer
    logic [SeqW-1:0] seq;  // adopt: next send sequence
    logic [15:0] report_seq;  // adopt: last report kept by the peer
  } rsy_credit_op_t;

  typedef struct packed {
    logic busy;  // dequeue tokens still out, nothing done
    logic [SeqW-1:0] seq;
    logic [31:0] credit_cum;
    logic [15:0] report_seq;
  } rsy_credit_res_t;

  typedef struct packed {
    rsy_op_e op;
    logic [CtxW-1:0] ctx;
    logic [GrantCumW-1:0] issued;  // adopt: grants applied by the peer
    logic [SeqW-1:0] next;  // adopt: the peer's next send sequence
    logic [15:0] report_seq;  // adopt: the peer's last report
  } rsy_egress_op_t;

  typedef struct packed {
    logic [GrantCumW-1:0] issued;
    logic [15:0] report_seq;
    logic [SeqW-1:0] next;  // next_seq of the kept report
  } rsy_egress_res_t;

  typedef struct packed {
    logic set;  // write released, else only read the release position
    logic [CtxW-1:0] ctx;
    logic [31:0] released;
  } rsy_release_op_t;

  // REASSEMBLER TO EGRESS SCHEDULER
  typedef struct packed {
    logic sop;
    logic eop;
    logic [7:0] bytes;  // 1 to GranuleBytes
    host_tx_meta_t meta;  // valid with sop
    logic [GranuleBits-1:0] data;
  } chunk_t;

  // MULTICAST GROUP TABLE ACCESS
  typedef struct packed {
    logic write;
    logic [McGroupW-1:0] group;
    logic [2:0] word;
    logic [31:0] wdata;
  } mcg_req_t;

  // CONFIGURATION
  typedef struct packed {
    logic enable;
    logic [8:0] adapter_count;
  } glb_cfg_t;

  typedef struct packed {
    logic [11:0] pack_hold;  // cycles a credited VOQ waits for a full cell
    logic [11:0] pack_idle;  // cycles an open cell waits for more bytes
  } seg_cfg_t;

  typedef struct packed {
    logic [NumClasses-1:0][IcellW:0] class_reserve;
    logic [IcellW:0] shared_limit;
    logic [IcellW:0] voq_limit;
  } voq_cfg_t;

  typedef struct packed {logic [3:0] threshold_shift;} spray_cfg_t;

  typedef struct packed {
    logic [15:0] keepalive_interval;
    logic [4:0] ctrl_share;  // control is owed 1 slot in this many
  } link_cfg_t;

  typedef struct packed {
    logic [7:0] hold;
    logic [15:0] refresh;
    logic [7:0] report_gap;
    logic [7:0] grant_cap;
    logic [7:0] spacing;  // least time between control cells to one destination, 16 cycles
    logic [15:0] resync_quiet;
    logic [19:0] silent_time;
  } ctrl_cfg_t;

  typedef struct packed {
    logic [NumClasses-1:0] class_strict;
    logic [NumClasses-1:0][7:0] class_weight;
    logic [NumPorts-1:0][13:0] port_rate;  // 1/64 byte per cycle
    logic [7:0] source_cap;  // outstanding grants per source
    logic [15:0] sync_interval;
    logic [15:0] low_water;  // granules
  } ecs_cfg_t;

  typedef struct packed {logic [15:0] gap_timeout;} rsq_cfg_t;

  typedef struct packed {
    logic [NumClasses-1:0] class_strict;
    logic [NumClasses-1:0][7:0] class_weight;
    logic [NumPorts-1:0][13:0] port_rate;
  } egr_cfg_t;

  typedef struct packed {
    logic [NumPlanes-1:0] plane_enable;
    logic [15:0] err_window;
    logic [7:0] err_threshold;
    logic [15:0] keepalive_timeout;
    logic [19:0] clean_interval;
    logic [19:0] flap_hold;
    logic [19:0] reach_age;
    logic [15:0] unreach_flush_time;  // cycles a destination is unreachable before a flush
  } ph_cfg_t;

  typedef struct packed {
    glb_cfg_t glb;
    seg_cfg_t seg;
    voq_cfg_t voq;
    spray_cfg_t spray;
    link_cfg_t link;
    ctrl_cfg_t ctrl;
    ecs_cfg_t ecs;
    rsq_cfg_t rsq;
    egr_cfg_t egr;
    ph_cfg_t ph;
  } cfg_t;

  // COUNTER EVENTS (increments per cycle)
  typedef struct packed {
    logic [1:0] pkts;
    logic [1:0] runt;
    logic [1:0] bad_dest;
    logic [1:0] len_mismatch;
    logic [1:0] missing_eop;
    logic [1:0] host_err;
    logic [1:0] adm_drop;
    logic [1:0] flush_cut;
    logic [1:0] mc_empty;
  } seg_ev_t;

  typedef struct packed {
    logic [NumClasses-1:0][1:0] tail_drop;  // 0 to 2 per class, one per admission lane
    logic [15:0] flush_cells;
  } voq_ev_t;

  typedef struct packed {
    logic framing;
    logic hdr_crc;
    logic pay_crc;
    logic bad_type;
    logic not_self;
    logic bad_src;
    logic bad_plane;
    logic rx_overrun;
    logic tx_down_drop;
  } link_ev_t;

  typedef struct packed {
    logic [3:0] msg_malformed;
    logic grant_stale;
    logic grant_over_cap;
    logic report_stale;  // report not newer than the last one kept
    logic report_bad;  // report acknowledges grants or bytes never issued
    logic release_bad;  // data cell credit_cum beyond the bytes granted
    logic focus_grant;  // grant issued below the low-buffer watermark
    logic resync_served;  // resync commits served, once per class
    logic resync_adopted;  // resync answers adopted, once per class
    logic resync_ignored;  // resync message not expected, or credit message during resync
    logic silent_source;  // pairs whose source fell silent
    logic ctrl_overrun;  // control cells that found the control receive queue full
    logic grant_drop;  // data cell credit_cum beyond the grants issued, dropped on arrival
    logic far_resync;  // pair resyncs started by a report too far ahead of the grants
  } ctrl_ev_t;

  localparam int unsigned SkipCountW = $clog2(SeqWindow) + 1;

  typedef struct packed {
    logic duplicate;
    logic late;
    logic out_of_window;
    logic ahead_drop;  // in window but ahead of next, in-order form only
    logic [3:0] unsynced;  // data cells of unsynchronized pairs, up to one per link
    logic stash_full;
    logic [SkipCountW-1:0] gap_skip;  // skipped sequence numbers
  } rsq_ev_t;

  typedef struct packed {
    logic no_buffer;
    logic no_handle;
    logic bad_discard;
    logic gap_discard;
  } reasm_ev_t;

  typedef struct packed {
    logic [NumPlanes-1:0] plane_down;
    logic [NumPlanes-1:0] plane_up;
    logic [NumPlanes-1:0] down_errors;  // causes of each failure, more than one may be set
    logic [NumPlanes-1:0] down_keepalive;
    logic [NumPlanes-1:0] down_link;
    logic unreach_flush;
  } ph_ev_t;

  // CRC FUNCTIONS
  function automatic logic [15:0] crc16_header(input logic [111:0] bits);
    logic [15:0] crc;
    crc = Crc16Init;
    for (int i = 111; i >= 0; i--) begin
      logic fb;
      fb = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (fb) crc = crc ^ Crc16Poly;
    end
    return crc;
  endfunction

  // Reflected CRC-32C over whole bytes, byte 0 in the low bits.
  function automatic logic [31:0] crc32c_update(input logic [31:0] crc, input logic [127:0] data,
                                                input int unsigned nbytes);
    logic [31:0] c;
    c = crc;
    for (int b = 0; b < 16; b++) begin
      if (b < nbytes) begin
        c = c ^ {24'd0, data[8*b+:8]};
        for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ Crc32cPolyReflected) : (c >> 1);
      end
    end
    return c;
  endfunction

  function automatic logic [31:0] crc32c_payload(input logic [PayloadBits-1:0] payload);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int b = 0; b < PayloadBytes; b++) begin
      c = c ^ {24'd0, payload[8*b+:8]};
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ Crc32cPolyReflected) : (c >> 1);
    end
    return ~c;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
