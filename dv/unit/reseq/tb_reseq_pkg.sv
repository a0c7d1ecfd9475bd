// Transaction-level model of the resequencer, checked against its outputs.
package tb_reseq_pkg;
  import chb_pkg::*;

  localparam int SeqMod = 1 << SeqW;
  localparam int Win = SeqWindow;
  localparam int Sets = ReseqEntries / 8;
  localparam int SetW = $clog2(Sets);
  localparam int StashEntries = 64;
  localparam int Ways = 4;
  localparam int OutDepth = 8;

  typedef enum int {
    CauseDuplicate,
    CauseLate,
    CauseOutOfWindow,
    CauseStashFull,
    CauseOther,
    NumCauses
  } cause_e;

  typedef enum int {
    SkipInference,
    SkipTimeout,
    SkipFlush,
    NumSkipKinds
  } skip_e;

  typedef enum int {
    StateInFlight,
    StateStored,  // stored or released at once
    StateDropped,
    StateReleased
  } state_e;

  function automatic int seq_dist(int s, int base);
    return (s - base) & (SeqMod - 1);
  endfunction

  function automatic int seq_add(int s, int n);
    return (s + n) & (SeqMod - 1);
  endfunction

  // Set of a key
  function automatic int set_of(int ctx, int seq);
    int spread;
    spread = 0;
    for (int i = 0; i < CtxW; i++) if (ctx[i]) spread ^= 1 << (SetW - 1 - i % SetW);
    return ((seq >> 1) ^ spread) & (Sets - 1);
  endfunction

  function automatic string cause_name(int c);
    case (c)
      CauseDuplicate: return "duplicate";
      CauseLate: return "late";
      CauseOutOfWindow: return "out_of_window";
      CauseStashFull: return "stash_full";
      CauseOther: return "ahead_drop or unsynced";
      default: return "stored or released";
    endcase
  endfunction

  class arrival;
    int id;
    int ctx;
    int seq;
    int handle;
    int plane;
    bit no_evidence;
    logic [31:0] cum;
    longint t_acc;
    state_e state;
    int cause;
    int bank;
    int set;
    bit maybe_stash;
  endclass

  typedef struct {
    longint t;  // classify cycle
    int plane;
    bit no_evidence;  // shows nothing about its plane
    int seq;
  } stored_t;

  typedef struct {
    longint t_start;
    int target;  // exclusive
    bit certain;
    bit restart;  // started at the expiry of another, when its turn came
  } timer_t;

  typedef struct {
    int ctx;
    int seq;
    longint items;
    longint t;
  } late_claim_t;

  typedef struct {
    longint t;
    logic [NumPlanes-1:0] live;
  } live_rec_t;

  class reseq_model;
    // Output items of a context that may sit between the design's next expected and
    // the items taken, and the bounds of what the specification leaves free.
    int lag = OutDepth + 1;
    int due_bound = 64;
    int starve_bound = 1024;
    int quiet;  // ready cycles since the last release or gap item
    longint timeout = 2300;
    longint expiry_slack = 16;  // due timers queued ahead of one another
    bit exact_stash = 1'b0;
    int ev_latency = 2;  // classify cycle after the arrival is taken
    int merge_window = 32;
    bit verbose;

    // CONTEXT STATE (as taken at the output)
    int next[NumContexts];
    int hi[NumContexts];
    int held_n[NumContexts];
    longint t_moved[NumContexts];
    int target[NumContexts];  // furthest skip target seen to be set, exclusive
    bit target_on[NumContexts];
    skip_e target_kind[NumContexts];
    stored_t stored_q[NumContexts][$];
    timer_t timers[NumContexts][$];
    int release_wait[NumContexts];
    int infer_wait[NumContexts];
    bit infer_due[NumContexts];
    longint flush_due[NumContexts];
    int flush_target[NumContexts];
    bit flush_on[NumContexts];
    bit active[int];

    // ARRIVALS
    arrival by_handle[int];
    arrival held[int][$];  // key ctx * SeqMod + seq, stored and not yet released
    arrival pipe[$];  // taken, not yet classified
    longint passed_at[int];  // key, cycle its item was taken
    late_claim_t late_claims[$];
    live_rec_t live_hist[$];
    int set_count[2][Sets];
    int stash_count;
    int next_id;
    longint items_taken;

    // COUNTS
    longint accepted;
    longint released;
    longint dropped;
    longint skipped;
    longint cause_count[NumCauses];
    longint skip_kind_count[NumSkipKinds];
    longint ev_gap;
    longint gap_items;
    longint wraps;
    longint dup_before;
    longint dup_after;
    longint stored_total;
    longint timeout_late_min;
    longint timeout_late_max;
    int errors;
    longint now;

    function new();
      accepted = 0;
      released = 0;
      dropped = 0;
      skipped = 0;
      ev_gap = 0;
      gap_items = 0;
      wraps = 0;
      dup_before = 0;
      dup_after = 0;
      stored_total = 0;
      errors = 0;
      items_taken = 0;
      timeout_late_min = 64'h7fff_ffff;
      timeout_late_max = 0;
      foreach (cause_count[i]) cause_count[i] = 0;
      foreach (skip_kind_count[i]) skip_kind_count[i] = 0;
      reset(0, '1);
    endfunction

    function void fail(string msg);
      errors++;
      $error("[%0d] %s", now, msg);
      if (errors >= 5) $fatal(1, "tb_reseq: too many errors");
    endfunction

    // Init leaves every context expecting 0 with nothing above it.
    function void reset(longint t, logic [NumPlanes-1:0] live);
      now = t;
      for (int c = 0; c < NumContexts; c++) begin
        next[c] = 0;
        hi[c] = SeqMod - 1;
        held_n[c] = 0;
        t_moved[c] = t;
        target_on[c] = 1'b0;
        release_wait[c] = 0;
        infer_wait[c] = 0;
        infer_due[c] = 1'b0;
        flush_on[c] = 1'b0;
        stored_q[c].delete();
        timers[c].delete();
      end
      for (int b = 0; b < 2; b++) for (int s = 0; s < Sets; s++) set_count[b][s] = 0;
      stash_count = 0;
      by_handle.delete();
      held.delete();
      pipe.delete();
      passed_at.delete();
      late_claims.delete();
      live_hist.delete();
      live_hist.push_back('{t: t, live: live});
      active.delete();
    endfunction

    function int key(int c, int s);
      return c * SeqMod + s;
    endfunction

    function bit is_held(int c, int s);
      return held.exists(key(c, s)) && held[key(c, s)].size() > 0;
    endfunction

    function logic [NumPlanes-1:0] live_at(longint t);
      logic [NumPlanes-1:0] v;
      v = live_hist[0].live;
      foreach (live_hist[i]) if (live_hist[i].t <= t) v = live_hist[i].live;
      return v;
    endfunction

    // Planes of the inference mask at t: the live set, and every plane that was live within
    // the last gap timeout, which the design keeps in the mask after it leaves. The mask is
    // registered, so slack widens (strict) or narrows (loose) the window by a few cycles.
    function logic [NumPlanes-1:0] infer_mask_at(longint t, longint slack);
      logic [NumPlanes-1:0] v;
      longint from;
      from = t - timeout - slack;
      v = live_at(t);
      foreach (live_hist[i]) begin
        longint last_t;
        last_t = (i + 1 < live_hist.size()) ? live_hist[i+1].t : t;
        if (live_hist[i].t <= t && last_t >= from) v |= live_hist[i].live;
      end
      return v;
    endfunction

    function void set_live(logic [NumPlanes-1:0] live, longint t);
      if (live_hist[$].live !== live) live_hist.push_back('{t: t, live: live});
    endfunction

    // A sequence at or above next expected, as the design may see it
    function bit gap_open(int c);
      return seq_dist(hi[c], next[c]) < Win;
    endfunction

    // ARRIVAL TAKEN
    function void accept(int c, int s, int h, int p, bit no_evidence, logic [31:0] cum, longint t);
      arrival a;
      now = t;
      a = new();
      a.id = next_id++;
      a.ctx = c;
      a.seq = s;
      a.handle = h;
      a.plane = p;
      a.no_evidence = no_evidence;
      a.cum = cum;
      a.t_acc = t;
      a.state = StateInFlight;
      a.cause = -1;
      a.bank = s & 1;
      a.set = set_of(c, s);
      if (by_handle.exists(h)) fail($sformatf("handle %0d taken while still held", h));
      by_handle[h] = a;
      pipe.push_back(a);
      active[c] = 1'b1;
      accepted++;
    endfunction

    // Items of a context the design may have passed but not yet given out
    function int lag_of(int c);
      if (held_n[c] == 0 && !target_on[c] && timers[c].size() == 0) return 0;
      return lag;
    endfunction

    // How far the design's next expected may be ahead of the model's: the items in flight,
    // and a skip that may already have moved it to its target in one step
    function int reach_of(int c);
      int span;
      span = 0;
      if (target_on[c] && seq_dist(target[c], next[c]) > span) span = seq_dist(target[c], next[c]);
      if (flush_on[c] && seq_dist(flush_target[c], next[c]) > span) span = seq_dist(flush_target[c], next[c]);
      foreach (timers[c][i]) begin
        int d;
        d = seq_dist(timers[c][i].target, next[c]);
        if (timers[c][i].t_start + timeout <= now && d <= Win && d > span) span = d;
      end
      return lag_of(c) + span;
    endfunction

    // CLASSIFY, two cycles after the arrival was taken
    function void classify(arrival a, int cause);
      int c;
      int s;
      int d_lo;
      bit may_late;
      bit may_oow;
      bit may_store;
      bit copy_held;
      int reach;
      string what;
      c = a.ctx;
      s = a.seq;
      d_lo = seq_dist(s, next[c]);
      may_late = 1'b0;
      may_oow = 1'b0;
      may_store = 1'b0;
      reach = reach_of(c);
      for (int k = 0; k <= reach; k++) begin
        int d;
        d = seq_dist(d_lo, k);
        if (d >= SeqMod - Win) may_late = 1'b1;
        else if (d >= Win) may_oow = 1'b1;
        else may_store = 1'b1;
      end
      copy_held = is_held(c, s);
      what = $sformatf("ctx %0d seq %0d handle %0d (next taken %0d, highest %0d)", c, s,
                       a.handle, next[c], hi[c]);

      if (cause < 0) begin
        if (!may_store && may_late) fail({what, " is behind next expected and was not dropped as late"});
        else if (!may_store) fail({what, " is out of the window and was not dropped"});
        else if (copy_held) fail({what, " is a copy of a stored cell and was not dropped"});
        else if (exact_stash && stash_must(a)) fail({what, " was stored with its set and the stash full"});
        a.state = StateStored;
        store(a);
        return;
      end

      case (cause)
        CauseLate: begin
          if (!may_late) fail({what, " dropped as late"});
          else if (seq_dist(d_lo, 0) < SeqMod - Win) begin
            late_claims.push_back('{ctx: c, seq: s, items: items_taken, t: now});
          end
          if (copy_held) dup_before++;
          else dup_after++;
        end
        CauseOutOfWindow: if (!may_oow) fail({what, " dropped as out of window"});
        CauseDuplicate: begin
          if (!copy_held || !may_store) fail({what, " dropped as a duplicate with no stored copy"});
          dup_before++;
        end
        CauseStashFull: begin
          if (!may_store || copy_held || !stash_possible(a)) begin
            fail($sformatf("%s dropped as stash full (set %0d of bank %0d holds %0d, stash %0d)",
                           what, a.set, a.bank, set_count[a.bank][a.set], stash_count));
          end
        end
        default: fail({what, " dropped with a counter that must stay 0"});
      endcase
      a.state = StateDropped;
      a.cause = cause;
      cause_count[cause]++;
    endfunction

    function bit stash_possible(arrival a);
      return set_count[a.bank][a.set] >= Ways && stash_count >= StashEntries;
    endfunction

    function bit stash_must(arrival a);
      return set_count[a.bank][a.set] >= Ways && stash_count >= StashEntries;
    endfunction

    // A stored cell counts in its set until its release is taken, so the counts
    // bound the design's from above.
    function void store(arrival a);
      int c;
      int d;
      c = a.ctx;
      held[key(c, a.seq)].push_back(a);
      stored_total++;
      if (set_count[a.bank][a.set] >= Ways) begin
        a.maybe_stash = 1'b1;
        stash_count++;
      end
      set_count[a.bank][a.set]++;
      held_n[c]++;
      d = seq_dist(a.seq, next[c]);
      if (!gap_open(c) || d > seq_dist(hi[c], next[c])) hi[c] = a.seq;
      raise_restarts(c);
      stored_q[c].push_back('{t: now, plane: a.plane, no_evidence: a.no_evidence, seq: a.seq});
      timer_on_op(c, d > reach_of(c));
      if (inference_covers(c, next[c], now, 1'b1)) infer_due[c] = 1'b1;
    endfunction

    // GAP TIMER
    // An operation that leaves a gap with no timer starts one. Whether a timer is
    // running is known only within the expiry slack, so an uncertain start is kept as
    // a possible timer too.
    function bit timer_running(int c, output bit sure);
      bit any;
      any = 1'b0;
      sure = 1'b0;
      // Starts are kept in order, so only the newest few can still run.
      for (int i = timers[c].size() - 1; i >= 0; i--) begin
        if (timers[c][i].t_start + timeout + expiry_slack < now) break;
        any = 1'b1;
        if (timers[c][i].certain && timers[c][i].t_start + timeout > now) sure = 1'b1;
      end
      return any;
    endfunction

    function void timer_on_op(int c, bit gap_sure);
      bit sure;
      bit any;
      if (!gap_open(c)) return;
      any = timer_running(c, sure);
      if (sure) return;
      // An uncertain start close after another is folded into it, which only widens
      // what the model allows.
      if (!(gap_sure && !any) && timers[c].size() > 0 && !timers[c][$].certain
          && !timers[c][$].restart && now - timers[c][$].t_start <= merge_window) begin
        if (seq_dist(seq_add(hi[c], 1), next[c]) > seq_dist(timers[c][$].target, next[c])) begin
          timers[c][$].target = seq_add(hi[c], 1);
        end
        return;
      end
      timers[c].push_back('{t_start: now, target: seq_add(hi[c], 1), certain: gap_sure && !any,
                            restart: 1'b0});
    endfunction

    // A timer restarted at an expiry records the highest seen when its turn came.
    function void raise_restarts(int c);
      for (int i = timers[c].size() - 1; i >= 0; i--) begin
        if (timers[c][i].t_start + expiry_slack < now) break;
        if (timers[c][i].restart && timers[c][i].t_start <= now
            && seq_dist(seq_add(hi[c], 1), next[c]) > seq_dist(timers[c][i].target, next[c])) begin
          timers[c][i].target = seq_add(hi[c], 1);
        end
      end
    endfunction

    function void restart_timers(int c);
      int n;
      n = timers[c].size();
      for (int i = n - 1; i >= 0; i--) begin
        if (timers[c][i].t_start + timeout < now) break;
        if (timers[c][i].t_start + timeout == now && gap_open(c)) begin
          timers[c].push_back('{t_start: now, target: seq_add(hi[c], 1), certain: 1'b0,
                                restart: 1'b1});
        end
      end
    endfunction

    // EVIDENCE FOR LOSS INFERENCE
    // Stored arrivals above m since the design's next expected may have reached m
    // (loose), or since it certainly has (strict).
    function bit inference_covers(int c, int m, longint t_trigger, bit strict);
      logic [NumPlanes-1:0] e;
      logic [NumPlanes-1:0] live;
      longint since;
      bit covered;
      if (strict) since = t_moved[c];
      else if (passed_at.exists(key(c, seq_add(m, SeqMod - lag - 1)))) since = passed_at[key(c, seq_add(m, SeqMod - lag - 1))];
      else since = 0;
      e = '0;
      covered = 1'b0;
      for (int i = 0; i < stored_q[c].size(); i++) begin
        int d;
        d = seq_dist(stored_q[c][i].seq, m);
        if (stored_q[c][i].t >= since && stored_q[c][i].t <= t_trigger && d >= 1 && d < Win
            && !stored_q[c][i].no_evidence) begin
          e[stored_q[c][i].plane] = 1'b1;
          live = infer_mask_at(stored_q[c][i].t, strict ? 3 : -3);
          if (live != '0 && (live & ~e) == '0) covered = 1'b1;
        end
      end
      return covered;
    endfunction

    // REPORT AND FLUSH, at classify
    function void report(int c, int next_seq);
      int d;
      int h;
      d = seq_dist(next_seq, next[c]);
      active[c] = 1'b1;
      if (d == 0 || d > Win) return;
      h = seq_add(next_seq, SeqMod - 1);
      if (!gap_open(c) || seq_dist(h, next[c]) > seq_dist(hi[c], next[c])) hi[c] = h;
      raise_restarts(c);
      timer_on_op(c, d > reach_of(c) + 1 && d + reach_of(c) <= Win);
    endfunction

    function void flush(int c, int seq);
      int d;
      d = seq_dist(seq, next[c]);
      active[c] = 1'b1;
      if (d == 0 || d > Win) return;
      if (!gap_open(c) || seq_dist(seq_add(seq, SeqMod - 1), next[c]) > seq_dist(hi[c], next[c])) begin
        hi[c] = seq_add(seq, SeqMod - 1);
      end
      raise_restarts(c);
      set_target(c, seq, SkipFlush);
      if (d > reach_of(c) && d + reach_of(c) <= Win) begin
        flush_on[c] = 1'b1;
        flush_target[c] = seq;
        flush_due[c] = now;
      end
      timer_on_op(c, 1'b0);
    endfunction

    function void set_target(int c, int t, skip_e kind);
      if (!target_on[c] || seq_dist(t, next[c]) > seq_dist(target[c], next[c])) begin
        target[c] = t;
        target_on[c] = 1'b1;
        target_kind[c] = kind;
      end
    endfunction

    // OUTPUT ITEM TAKEN, with its done pulse
    function void item(rsq_out_t o, bit done_valid, seq_done_t d, longint t);
      int c;
      int m;
      now = t;
      c = int'(o.ctx);
      items_taken++;
      active[c] = 1'b1;
      if (o.kind == RsqDrop) begin
        arrival a;
        if (done_valid) fail($sformatf("done pulse with a drop item of ctx %0d", c));
        if (!by_handle.exists(int'(o.handle))) begin
          fail($sformatf("drop of handle %0d, which is not held", o.handle));
          return;
        end
        a = by_handle[int'(o.handle)];
        if (now < a.t_acc + 3) fail($sformatf("drop of handle %0d offered before the third cycle", o.handle));
        if (a.ctx != c) fail($sformatf("drop of handle %0d names ctx %0d, taken on ctx %0d", o.handle, c, a.ctx));
        if (a.state != StateDropped) begin
          fail($sformatf("handle %0d (ctx %0d seq %0d) dropped with no drop counted for it", o.handle,
                         a.ctx, a.seq));
        end
        by_handle.delete(int'(o.handle));
        dropped++;
        return;
      end
      if (o.kind != RsqRelease && o.kind != RsqGap) begin
        fail($sformatf("output item of kind %0d", o.kind));
        return;
      end
      if (!done_valid) fail($sformatf("ctx %0d: item of kind %0d taken with no done pulse", c, o.kind));
      else if (d.ctx !== o.ctx) fail($sformatf("done names ctx %0d, item ctx %0d", d.ctx, o.ctx));
      else if (d.skipped !== (o.kind == RsqGap)) fail($sformatf("done skipped %0d for item kind %0d", d.skipped, o.kind));
      m = next[c];
      quiet = 0;
      if (o.kind == RsqRelease) begin
        arrival a;
        if (!by_handle.exists(int'(o.handle))) begin
          fail($sformatf("ctx %0d: release of handle %0d, which is not held", c, o.handle));
        end else begin
          a = by_handle[int'(o.handle)];
          if (now < a.t_acc + 3) fail($sformatf("release of handle %0d offered before the third cycle", o.handle));
          if (a.ctx != c || a.seq != m) begin
            fail($sformatf("ctx %0d: released handle %0d (ctx %0d seq %0d), expected sequence %0d",
                           c, o.handle, a.ctx, a.seq, m));
          end else if (a.state != StateStored) begin
            fail($sformatf("ctx %0d seq %0d: handle %0d released after it was dropped", c, m, o.handle));
          end else if (d.credit_cum !== a.cum) begin
            fail($sformatf("ctx %0d seq %0d: credit_cum %h, expected %h", c, m, d.credit_cum, a.cum));
          end
          unhold(a);
          a.state = StateReleased;
          by_handle.delete(int'(o.handle));
        end
        released++;
        pass(c, m);
      end else begin
        int n;
        // A gap item stands for a run of skipped sequence numbers, one more than its
        // credit_cum field.
        n = 1;
        if ($isunknown(o.credit_cum) || d.credit_cum !== o.credit_cum) begin
          fail($sformatf("gap item of ctx %0d with span field %h, done %h", c, o.credit_cum, d.credit_cum));
        end else if (o.credit_cum >= 32'(Win)) begin
          fail($sformatf("gap item of ctx %0d spans %0d sequence numbers", c, o.credit_cum + 1));
        end else begin
          n = int'(o.credit_cum) + 1;
        end
        if (o.handle != '0) fail($sformatf("gap item of ctx %0d with handle %0d", c, o.handle));
        gap_items++;
        for (int i = 0; i < n; i++) begin
          m = next[c];
          if (is_held(c, m)) begin
            fail($sformatf("ctx %0d: sequence %0d skipped while its cell (handle %0d) is stored", c, m,
                           held[key(c, m)][0].handle));
          end
          skip_cause(c, m);
          skipped++;
          pass(c, m);
        end
      end
    endfunction

    // Next expected of the model passes sequence m.
    function void pass(int c, int m);
      passed_at[key(c, m)] = now;
      next[c] = seq_add(m, 1);
      if (next[c] == 0) wraps++;
      t_moved[c] = now;
      release_wait[c] = 0;
      infer_wait[c] = 0;
      infer_due[c] = 1'b0;
      if (target_on[c] && seq_dist(target[c], next[c]) >= Win) target_on[c] = 1'b0;
      if (target_on[c] && target[c] == next[c]) target_on[c] = 1'b0;
      if (flush_on[c] && (flush_target[c] == next[c] || seq_dist(flush_target[c], next[c]) >= Win)) begin
        flush_on[c] = 1'b0;
      end
      while (stored_q[c].size() > 0 && seq_dist(stored_q[c][0].seq, next[c]) >= Win) begin
        void'(stored_q[c].pop_front());
      end
      for (int i = late_claims.size() - 1; i >= 0; i--) begin
        if (late_claims[i].ctx == c && late_claims[i].seq == m) late_claims.delete(i);
      end
    endfunction

    function void unhold(arrival a);
      int k;
      k = key(a.ctx, a.seq);
      for (int i = 0; i < held[k].size(); i++) begin
        if (held[k][i] == a) begin
          held[k].delete(i);
          break;
        end
      end
      if (held[k].size() == 0) held.delete(k);
      set_count[a.bank][a.set]--;
      held_n[a.ctx]--;
      if (a.maybe_stash) stash_count--;
    endfunction

    // A skip needs a target set by inference, a timer or a flush.
    function void skip_cause(int c, int m);
      if (target_on[c] && seq_dist(m, next[c]) < seq_dist(target[c], next[c])) begin
        skip_kind_count[target_kind[c]]++;
        return;
      end
      if (inference_covers(c, m, now, 1'b0)) begin
        skip_kind_count[SkipInference]++;
        set_target(c, seq_add(m, 1), SkipInference);
        return;
      end
      for (int i = 0; i < timers[c].size(); i++) begin
        if (timers[c][i].t_start + timeout <= now && seq_dist(m, next[c]) < seq_dist(timers[c][i].target, next[c])
            && seq_dist(timers[c][i].target, next[c]) <= Win) begin
          longint late;
          late = now - timers[c][i].t_start - timeout;
          if (late < timeout_late_min) timeout_late_min = late;
          if (late > timeout_late_max) timeout_late_max = late;
          if (verbose) $display("[%0d] ctx %0d seq %0d skip by timer started %0d target %0d restart %0d certain %0d",
                                now, c, m, timers[c][i].t_start, timers[c][i].target, timers[c][i].restart, timers[c][i].certain);
          skip_kind_count[SkipTimeout]++;
          set_target(c, timers[c][i].target, SkipTimeout);
          return;
        end
      end
      fail($sformatf("ctx %0d: sequence %0d skipped with no cause (highest %0d, %0d timers, first at %0d)",
                     c, m, hi[c], timers[c].size(),
                     timers[c].size() > 0 ? timers[c][0].t_start : -1));
    endfunction

    // COUNTER EVENTS, every cycle
    function void ev(rsq_ev_t e);
      ev_gap += longint'(e.gap_skip);
    endfunction

    // EVERY CYCLE, after the items and arrivals of the cycle
    function void cycle(longint t, rsq_ev_t e, logic [NumPlanes-1:0] live, bit out_ready);
      int cause;
      int n;
      now = t;
      set_live(live, t);

      // Classify the arrival taken two cycles ago
      n = 0;
      cause = -1;
      if (e.duplicate) begin
        cause = CauseDuplicate;
        n++;
      end
      if (e.late) begin
        cause = CauseLate;
        n++;
      end
      if (e.out_of_window) begin
        cause = CauseOutOfWindow;
        n++;
      end
      if (e.stash_full) begin
        cause = CauseStashFull;
        n++;
      end
      if (e.ahead_drop || e.unsynced) begin
        cause = CauseOther;
        n++;
      end
      if (n > 1) fail($sformatf("%0d drop counters in one cycle", n));
      if (pipe.size() > 0 && pipe[0].t_acc + ev_latency == t) begin
        classify(pipe.pop_front(), cause);
      end else if (cause >= 0) begin
        fail($sformatf("drop counted as %s with no arrival taken %0d cycles before", cause_name(cause),
                       ev_latency));
      end
      if (pipe.size() > 0 && pipe[0].t_acc + ev_latency < t) fail("arrival left unclassified");
      ev(e);
      if (ev_gap < skipped) fail($sformatf("%0d gap items taken, %0d skips counted", skipped, ev_gap));
      if (ev_gap > skipped + OutDepth + 2) fail($sformatf("%0d skips counted, %0d gap items taken", ev_gap, skipped));

      // Late claims must be passed by items already queued.
      while (late_claims.size() > 0 && items_taken - late_claims[0].items > lag + 1) begin
        fail($sformatf("ctx %0d seq %0d dropped as late at %0d, but its sequence had not been passed",
                       late_claims[0].ctx, late_claims[0].seq, late_claims[0].t));
        void'(late_claims.pop_front());
      end

      if (!out_ready) begin
        foreach (active[c]) restart_timers(c);
        return;
      end
      quiet++;
      begin
        int idle[$];
        foreach (active[c]) begin
          restart_timers(c);
          due_checks(c, t);
          if (stored_q[c].size() == 0 && timers[c].size() == 0 && !flush_on[c] && !is_held(c, next[c])
              && !gap_open(c)) begin
            idle.push_back(c);
          end
        end
        foreach (idle[i]) active.delete(idle[i]);
      end
    endfunction

    function void due_checks(int c, longint t);
      int m;
      m = next[c];

      // A stored cell at next expected must leave. Starts wait their turn for the
      // lookup lane, so the lane must not go quiet meanwhile, and the wait is bounded
      // by the cascades that can be ahead.
      if (is_held(c, m)) begin
        release_wait[c]++;
        // Idle cycles count only while the cell is held, since it may come after a quiet spell.
        if ((quiet < release_wait[c] ? quiet : release_wait[c]) == due_bound) begin
          fail($sformatf("ctx %0d: sequence %0d is stored and the lookup lane is idle", c, m));
        end
        if (release_wait[c] == starve_bound) begin
          fail($sformatf("ctx %0d: sequence %0d is stored and not released", c, m));
        end
      end else begin
        release_wait[c] = 0;
      end

      // Loss inference proved since next expected certainly reached m
      if (infer_due[c] && !is_held(c, m)) begin
        infer_wait[c]++;
        if (infer_wait[c] == starve_bound) begin
          fail($sformatf("ctx %0d: sequence %0d is shown lost by every live plane and not skipped", c, m));
        end
      end

      // Timers with a certain start must have fired by now. Older starts are no
      // longer needed to explain a skip.
      while (timers[c].size() > 0 && t > timers[c][0].t_start + timeout + expiry_slack + 3 * starve_bound) begin
        if (timers[c][0].certain && seq_dist(timers[c][0].target, m) < Win && timers[c][0].target != m) begin
          fail($sformatf("ctx %0d: timer started at %0d with target %0d has not skipped (next %0d)",
                         c, timers[c][0].t_start, timers[c][0].target, m));
        end
        void'(timers[c].pop_front());
      end

      // A flush must reach its target.
      if (flush_on[c] && quiet == due_bound) begin
        fail($sformatf("ctx %0d: flush to %0d waits and the lookup lane is idle", c, flush_target[c]));
      end
      if (flush_on[c] && t > flush_due[c] + 3 * starve_bound) begin
        fail($sformatf("ctx %0d: flush to %0d stopped at %0d", c, flush_target[c], m));
        flush_on[c] = 1'b0;
      end
    endfunction

    // END OF TEST
    function void final_check();
      if (pipe.size() != 0) fail("arrivals left unclassified");
      if (by_handle.size() != 0) begin
        foreach (by_handle[h]) begin
          fail($sformatf("handle %0d (ctx %0d seq %0d, taken at %0d, %s) never came back", h,
                         by_handle[h].ctx, by_handle[h].seq, by_handle[h].t_acc,
                         by_handle[h].state == StateDropped ? "dropped" : "stored"));
          break;
        end
      end
      if (ev_gap != skipped) fail($sformatf("gap_skip %0d against %0d gap items", ev_gap, skipped));
      if (late_claims.size() != 0) fail("late drops of sequences never passed");
    endfunction

    function void report_counts();
      $display("model: taken %0d stored %0d released %0d dropped %0d skipped %0d wraps %0d",
               accepted, stored_total, released, dropped, skipped, wraps);
      $display("model: drops duplicate %0d late %0d out_of_window %0d stash_full %0d",
               cause_count[CauseDuplicate], cause_count[CauseLate],
               cause_count[CauseOutOfWindow], cause_count[CauseStashFull]);
      $display("model: copies dropped before release %0d, after release %0d", dup_before,
               dup_after);
      $display("model: sequences skipped by inference %0d, timeout %0d, flush %0d",
               skip_kind_count[SkipInference], skip_kind_count[SkipTimeout],
               skip_kind_count[SkipFlush]);
      if (skip_kind_count[SkipTimeout] > 0) begin
        $display("model: timeout skips taken %0d to %0d cycles after the timer expired",
                 timeout_late_min, timeout_late_max);
      end
    endfunction
  endclass

endpackage
