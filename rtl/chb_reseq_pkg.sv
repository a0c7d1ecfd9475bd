// Context state, operations and sequence helpers shared inside the resequencer.
package chb_reseq_pkg;
  import chb_pkg::*;

  localparam int unsigned CountW = $clog2(SeqWindow) + 1;
  localparam int unsigned TimeW = 17;
  localparam logic [SeqW-1:0] Window = SeqW'(SeqWindow);
  localparam logic [SeqW-1:0] LateFrom = SeqW'((1 << SeqW) - SeqWindow);

  typedef struct packed {
    logic [SeqW-1:0] next;
    logic [SeqW-1:0] highest;  // highest seen, from next - 1 to next + W - 1
    logic [CountW-1:0] count;  // stored cells
    logic [NumPlanes-1:0] evidence;
    logic skip;
    logic [SeqW-1:0] skip_to;  // exclusive
    logic timer;  // a timer of this context is queued
    logic [SeqW-1:0] timer_to;
    logic start;  // a cascade start is queued
  } ctx_state_t;

  localparam ctx_state_t StateAfterReset = '{highest: '1, default: '0};

  typedef enum logic [2:0] {
    OpArrival,
    OpReport,
    OpFlush,
    OpTimer,
    OpStart
  } op_e;

  typedef struct packed {
    op_e kind;
    logic [CtxW-1:0] ctx;
    logic [SeqW-1:0] seq;
    logic [HandleW-1:0] handle;
    logic [PlaneW-1:0] plane;
    logic no_evidence;
    logic [31:0] credit;
  } op_t;

  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [TimeW-1:0] start;
  } timer_t;

  // Sequence a is ahead of b by 1 to W.
  function automatic logic ahead(logic [SeqW-1:0] a, logic [SeqW-1:0] b);
    logic [SeqW-1:0] offset;
    offset = a - b;
    return (offset != '0) && (offset <= Window);
  endfunction

  // Next expected moves by one: highest seen follows when no gap is open.
  function automatic ctx_state_t advance(ctx_state_t s);
    ctx_state_t r;
    r = s;
    r.next = s.next + 1'b1;
    if (s.highest == s.next - 1'b1) r.highest = s.next;
    r.evidence = '0;
    if (s.skip && s.skip_to == s.next + 1'b1) r.skip = 1'b0;
    return r;
  endfunction

  // Next expected moves to the skip target at once: highest seen follows unless it is
  // already beyond.
  function automatic ctx_state_t jump(ctx_state_t s);
    ctx_state_t r;
    logic [SeqW-1:0] base;
    r = s;
    base = s.next - 1'b1;
    r.next = s.skip_to;
    if (SeqW'(s.highest - base) < SeqW'(s.skip_to - base)) r.highest = s.skip_to - 1'b1;
    r.evidence = '0;
    r.skip = 1'b0;
    return r;
  endfunction

  // Gap item of a run of skipped sequence numbers. Its count field holds the length
  // of the run less one.
  function automatic rsq_out_t gap_item(logic [CtxW-1:0] ctx, logic [SeqW-1:0] run_less_one);
    rsq_out_t r;
    r = '0;
    r.kind = RsqGap;
    r.ctx = ctx;
    r.credit_cum = 32'(run_less_one);
    return r;
  endfunction

  // The later of a pending skip target and a new one.
  function automatic ctx_state_t add_skip(ctx_state_t s, logic [SeqW-1:0] target);
    ctx_state_t r;
    r = s;
    if (!s.skip || ahead(target, s.skip_to)) begin
      r.skip = 1'b1;
      r.skip_to = target;
    end
    return r;
  endfunction

endpackage
