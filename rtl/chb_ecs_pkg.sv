// Types shared by the modules of the egress credit scheduler.
package chb_ecs_pkg;
  import chb_pkg::*;

  localparam int unsigned GrantShift = $clog2(GrantBytes);
  localparam int unsigned IssuedW = 32 - GrantShift;  // grant bytes wrap with credit_cum
  localparam int unsigned SrcOutW = 9;
  localparam int unsigned RelW = 32 + SeqW;  // release position and next done sequence
  localparam int unsigned SpanW = 16 + GrantShift;  // grant_cum in bytes, modulo
  localparam int unsigned CatchMax = 16;  // largest catch-up step in grants

  typedef enum logic [2:0] {
    OpNone   = 3'd0,
    OpReport = 3'd1,
    OpRead   = 3'd2,
    OpIssue  = 3'd3,
    OpResync = 3'd4
  } mop_e;

  // Last report and grants issued, owned by the message lane
  typedef struct packed {
    logic [23:0] backlog;
    logic [15:0] acked;  // grants applied at the source when it reported
    logic [15:0] report_seq;
    logic [SeqW-1:0] next;
    logic [31:0] cum;
    logic [IssuedW-1:0] issued;
  } rpt_state_t;

  function automatic logic within_granted(input logic [31:0] cum, input logic [IssuedW-1:0] issued);
    return $signed({issued, GrantShift'(0)} - cum) >= 0;
  endfunction

  function automatic logic wants_more(input logic [23:0] backlog, input logic [15:0] issued,
                                      input logic [15:0] acked);
    return {3'd0, backlog} > {issued - acked, GrantShift'(0)};
  endfunction

endpackage
