// Types shared by the modules of the request and credit unit.
package chb_credit_pkg;
  import chb_pkg::*;

  localparam int unsigned CreditW = 24;
  localparam int unsigned TimeW = 16;
  localparam int unsigned CellsW = IcellW + 1;
  // Head charge plus up to DeqTokenMax worst-case charges
  localparam int unsigned NeedW = 12;
  localparam int unsigned GrantShift = $clog2(GrantBytes);

  typedef enum logic [2:0] {
    OpNone = 3'd0,
    OpDep = 3'd1,
    OpGrant = 3'd2,
    OpFlush = 3'd3,
    OpReport = 3'd4,
    OpEval = 3'd5,
    OpResync = 3'd6
  } credit_op_e;

  // Sequence side of a VOQ
  typedef struct packed {
    logic [15:0] applied;
    logic [15:0] report_seq;
    logic [SeqW-1:0] seq;
    logic [31:0] cum;
  } seq_state_t;

  // Credit side of a VOQ, written by the credit lane and read by both lanes
  typedef struct packed {
    logic [CreditW-1:0] credit;
    logic [DeqTokenW-1:0] tokens;  // issued to the spray scheduler and not departed
    logic [23:0] rep_demand;  // uncredited backlog last reported
    logic [TimeW-1:0] rep_time;
    logic grant_new;  // grant applied since the last report
  } credit_state_t;

  // Last VOQ update
  typedef struct packed {
    logic [CellsW-1:0] cells;
    logic [23:0] backlog;
    logic [7:0] head;
  } mirror_t;

  // Report triggers of one evaluation
  typedef struct packed {
    logic need;
    logic urgent;
    logic gap_ok;
    logic dem_nz;
    logic idle;
  } credit_eval_t;

  function automatic logic [23:0] demand_of(input logic [CreditW-1:0] credit,
                                            input logic [23:0] backlog);
    return (backlog > credit) ? backlog - credit : '0;
  endfunction

  function automatic credit_eval_t evaluate(input logic [CreditW-1:0] credit,
                                            input logic [23:0] rep_demand,
                                            input logic [TimeW-1:0] rep_time,
                                            input logic grant_new, input mirror_t m,
                                            input logic [TimeW-1:0] now, input logic [7:0] gap);
    credit_eval_t e;
    logic [23:0] demand;
    logic [TimeW-1:0] elapsed;
    demand = demand_of(credit, m.backlog);
    elapsed = now - rep_time;
    e.idle = (credit != '0) && (m.cells == '0);
    e.dem_nz = (demand != '0);
    // Demand is compared in whole grants. Every move of a grant or more changes that count,
    // and so may a smaller move across a grant boundary, which keeps this to one compare.
    e.need = (demand[23:GrantShift] != rep_demand[23:GrantShift])
           || (e.dem_nz != (rep_demand != '0)) || grant_new || (credit > m.backlog)
           || ((credit != '0) && (credit < CreditW'(m.head)));
    e.urgent = e.dem_nz != (rep_demand != '0);
    e.gap_ok = elapsed >= {4'd0, gap, 4'd0};
    return e;
  endfunction

  // Worst-case charge of n cells after the head
  function automatic logic [NeedW-1:0] tail_bound(input logic [DeqTokenW:0] n);
    return NeedW'(n) * NeedW'(PayloadBytes);
  endfunction

endpackage
