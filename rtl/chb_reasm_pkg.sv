// Sizes and types shared inside the reassembler.
package chb_reasm_pkg;
  import chb_pkg::*;

  // EGRESS BUFFER
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankW = 3;
  localparam int unsigned BankWords = EgressGranules / NumBanks;
  localparam int unsigned IndexW = GranuleW - BankW;
  localparam int unsigned BankCountW = $clog2(BankWords + 1);
  localparam int unsigned BankFreeScale = 6;  // banks a cell can write with two being read
  localparam int unsigned BankReserve = 8;  // granules per bank kept out of the credit figure

  // CELL SPLIT
  localparam int unsigned MaxStarts = 4;  // packets of MinPktBytes or more
  localparam int unsigned NumPieces = MaxStarts + 1;
  localparam int unsigned NumSlots = 2 * NumPieces;
  localparam int unsigned MaxCellGranules = 6;

  // PACKET QUEUES
  localparam int unsigned BlockSlots = 8;
  localparam int unsigned SlotW = 3;
  localparam int unsigned NumBlocks = EgressGranules / BlockSlots + 3 * NumQueues + 8;
  localparam int unsigned BlockW = $clog2(NumBlocks);

  typedef logic [GranuleW-1:0] granule_t;

  typedef struct packed {
    granule_t g0;
    granule_t g1;  // used only past GranuleBytes
    logic [7:0] bytes;
  } piece_t;

  typedef struct packed {
    logic [LenW-1:0] len;
    logic [PortW-1:0] port;
    logic [ClassIdW-1:0] cls;
    logic bad;
  } pkt_info_t;

  typedef struct packed {
    logic boundary;  // first_offset given
    logic cont_bad;
    logic [2:0] starts;
    piece_t cont;
    pkt_info_t [MaxStarts-1:0] info;
    piece_t [MaxStarts-1:0] piece;
  } cell_desc_t;

  typedef struct packed {
    host_tx_meta_t meta;
    piece_t first;
  } pkt_desc_t;

  typedef enum logic [1:0] {
    CauseNone = 2'd0,
    CauseBad  = 2'd1,
    CauseGap  = 2'd2
  } cause_e;

  typedef struct packed {
    logic discard;
    cause_e cause;
    pkt_desc_t desc;  // meta.len is the chain length of a discard
  } result_t;

  typedef struct packed {
    logic sop;
    logic eop;
    host_tx_meta_t meta;
    piece_t piece;
  } piece_op_t;

  function automatic logic [1:0] granules_of(input logic [7:0] bytes);
    return {1'b0, bytes != 8'd0} + {1'b0, bytes > 8'(GranuleBytes)};
  endfunction

endpackage
