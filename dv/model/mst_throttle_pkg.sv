package mst_throttle_pkg;

  localparam integer THR_SESSIONS      = 64;
  localparam integer THR_BURST_RESET   = 16;
  localparam integer THR_PERIOD_RESET  = 1000;
  localparam integer THR_TICK_RESET    = 391;
  localparam integer THR_TICK_MIN      = 64;

  // Session register selects, as the offsets 0x20 to 0x2C of the session region
  localparam integer THR_REG_EN        = 0;
  localparam integer THR_REG_BURST     = 1;
  localparam integer THR_REG_PERIOD    = 2;
  localparam integer THR_REG_HOST      = 3;

  // Outcome of an ARM's token check
  typedef enum int {
    THR_PENDING,        // its check edge is not yet modelled
    THR_PASS,           // not throttled (an order that opens takes a token when the throttle is on)
    THR_THROTTLED,      // REJ_THROTTLED
    THR_UNDETERMINED    // the edge windows of earlier events leave both outcomes possible
  } thr_result_t;

  // Events that the testbench places on edges. The model applies an event of a window [lo, hi] on
  // lo in one copy of the state and on hi in the other, and an outcome is determined only when
  // both copies agree.
  typedef enum int {
    THR_EV_RESET,       // last edge on which rst is high
    THR_EV_TICK_WRITE,  // THR_TICK_CYCLES write, on the edge that raises its bvalid
    THR_EV_REG_WRITE,   // THR_* session register write, one edge before its bvalid rises
    THR_EV_OPEN,        // the edge after an open command is answered without error
    THR_EV_ARM,         // ARM accepted on edge e, checked on e + 1 (the event carries e + 1)
    THR_EV_END,         // token of an ended order moves: SENT spends, every other end returns
    THR_EV_HOST_WAIT,   // a host segment of the session is queued (value 1) or prepared (0)
    THR_EV_HOST_TAKE,   // host segment prepared, takes the credit or a free token
    THR_EV_HOST_SPEND,  // prepared host frame started
    THR_EV_HOST_RETURN  // prepared host frame cancelled or dropped
  } thr_event_kind_t;

  // How an order ended. With whether its frame had started this gives the end edge.
  typedef enum int {
    THR_CAUSE_SENT,
    THR_CAUSE_ABORT,         // strategy abort
    THR_CAUSE_RANGE,
    THR_CAUSE_RESET,         // session reset
    THR_CAUSE_COMMIT_SHORT,  // the order's own commit beat found a late field missing
    THR_CAUSE_DEADLINE,      // a field or commit deadline passed
    THR_CAUSE_EITHER         // a short commit on the edge on which a deadline miss takes effect
  } thr_end_cause_t;

  typedef struct {
    thr_event_kind_t kind;
    int              session;
    int              order_id;
    int              which;
    longint          value;
    longint          lo;
    longint          hi;
    int              serial;
  } thr_event_t;

  typedef struct {
    longint at;
    int     tokens;
  } thr_sample_t;

  // EXACT STATE
  // One copy of every session's bucket, stepped edge by edge with each event on one edge.
  class mst_throttle_state;
    bit     en[THR_SESSIONS];
    int     burst[THR_SESSIONS];
    int     period[THR_SESSIONS];
    bit     host_mode[THR_SESSIONS];
    int     free_count[THR_SESSIONS];
    int     countdown[THR_SESSIONS];
    int     credit[THR_SESSIONS];
    bit     phase[THR_SESSIONS];
    int     holds[THR_SESSIONS];
    int     host_queued[THR_SESSIONS];   // host segments queued and not prepared
    int     host_holds[THR_SESSIONS];
    int     held[int];                 // session of every order that holds a token, by order id

    int     tick_cycles;
    int     tick_count;
    longint last_tick;
    longint now;                       // last edge applied
    longint origin;

    // counts since the last reset
    int     checked[THR_SESSIONS];
    int     throttled[THR_SESSIONS];
    int     taken[THR_SESSIONS];
    int     spent[THR_SESSIONS];
    int     returned[THR_SESSIONS];
    int     refills[THR_SESSIONS];     // visits that made a refill
    int     added[THR_SESSIONS];       // of those, tokens added to the free count
    int     to_credit[THR_SESSIONS];   // of those, tokens added to the host credit
    int     lost[THR_SESSIONS];        // of those, refills lost at a full bucket
    int     host_taken[THR_SESSIONS];
    int     host_spent[THR_SESSIONS];
    int     clamped[THR_SESSIONS];
    int     dropped[THR_SESSIONS];     // returns dropped above a lowered burst
    int     followed[THR_SESSIONS];    // ARMs on which the state took the engine's outcome over its own
    longint throttle_edges[THR_SESSIONS][$];
    longint reset_edges[$];
    longint refill_edges[THR_SESSIONS][$];   // visits that made a refill, added or lost
    int     refill_to[THR_SESSIONS][$];      // where each of them went: 0 lost, 1 F, 2 C
    bit     refill_toggled[THR_SESSIONS][$]; // each of them toggled the phase bit
    thr_sample_t supply[THR_SESSIONS][$];    // tokens made available by loads and refills, cumulative
    thr_sample_t history[THR_SESSIONS][$];
    int     results[int];              // thr_result_t of each ARM by order id
    bit     steer[int];                // the engine's outcome (1 throttled) of each ARM seen so far
    string  notes[$];                  // events that the specification does not decide

    function new();
      clear(-1);
    endfunction

    function void clear(longint at);
      foreach (en[s]) begin
        en[s] = 1'b0;
        burst[s] = THR_BURST_RESET;
        period[s] = THR_PERIOD_RESET;
        host_mode[s] = 1'b0;
        free_count[s] = 0;
        countdown[s] = 0;
        credit[s] = 0;
        phase[s] = 1'b0;
        holds[s] = 0;
        host_queued[s] = 0;
        host_holds[s] = 0;
        checked[s] = 0;
        throttled[s] = 0;
        taken[s] = 0;
        spent[s] = 0;
        returned[s] = 0;
        refills[s] = 0;
        added[s] = 0;
        to_credit[s] = 0;
        lost[s] = 0;
        host_taken[s] = 0;
        host_spent[s] = 0;
        clamped[s] = 0;
        dropped[s] = 0;
        followed[s] = 0;
        history[s].push_back('{at, 0});
        supply[s].push_back('{at, 0});
      end
      held.delete();
      reset_edges.push_back(at);
      tick_cycles = THR_TICK_RESET;
      tick_count = 0;
      last_tick = -1000;
      now = at;
      origin = at;
    endfunction

    function int level(int s);
      return free_count[s] + credit[s] + holds[s] + host_holds[s];
    endfunction

    function void note(string what);
      notes.push_back($sformatf("edge %0d: %s", now, what));
    endfunction

    function void supplied(int s, int tokens);
      supply[s].push_back('{now, supply[s][$].tokens + tokens});
    endfunction

    function void sample(int s);
      if (history[s][$].tokens != free_count[s]) history[s].push_back('{now, free_count[s]});
    endfunction

    // F and D loaded at an open or an enable, holds of the session kept
    function void load(int s);
      int h;
      h = holds[s] + host_holds[s];
      if (burst[s] - h > free_count[s] + credit[s]) supplied(s, burst[s] - h - free_count[s] - credit[s]);
      free_count[s] = (burst[s] > h) ? burst[s] - h : 0;
      countdown[s] = period[s];
      credit[s] = 0;
      phase[s] = 1'b0;
    endfunction

    // One edge: the tick and the visit decide from the state before the edge, then the checks,
    // takes, ends and host moves of the edge, then loads and writes, the burst clamp last.
    function void step(longint e, ref thr_event_t events[$]);
      int  visited;
      bit  tick;
      int  level_before[THR_SESSIONS];
      int  free_before[THR_SESSIONS];
      int  credit_before[THR_SESSIONS];
      bit  en_before[THR_SESSIONS];
      int  burst_before[THR_SESSIONS];
      bit  waiting_before[THR_SESSIONS];
      bit  checked_here[THR_SESSIONS];
      int  next_tick_cycles;
      bit  clamp[THR_SESSIONS];
      int  returns[THR_SESSIONS];

      now = e;
      foreach (en[s]) begin
        level_before[s] = level(s);
        free_before[s] = free_count[s];
        credit_before[s] = credit[s];
        en_before[s] = en[s];
        burst_before[s] = burst[s];
        waiting_before[s] = en[s] && host_mode[s] && host_queued[s] > 0 && credit[s] == 0;
        checked_here[s] = 1'b0;
        clamp[s] = 1'b0;
        returns[s] = 0;
      end

      // tick counter, from the register value before this edge
      tick = (tick_count + 1 >= tick_cycles);
      tick_count = tick ? 0 : tick_count + 1;

      // refill visit of the tick before, if one is due
      visited = int'(e - last_tick - 1);
      if (visited >= 0 && visited < THR_SESSIONS && en_before[visited]) begin
        int s;
        s = visited;
        if (countdown[s] <= 1) begin
          countdown[s] = period[s];
          refills[s]++;
          refill_edges[s].push_back(e);
          if (level_before[s] >= burst_before[s]) begin
            lost[s]++;
            refill_to[s].push_back(0);
          end else if (waiting_before[s] && phase[s]) begin
            credit[s]++;
            to_credit[s]++;
            supplied(s, 1);
            refill_to[s].push_back(2);
          end else begin
            free_count[s]++;
            added[s]++;
            supplied(s, 1);
            refill_to[s].push_back(1);
          end
          refill_toggled[s].push_back(waiting_before[s]);
          if (waiting_before[s]) phase[s] = !phase[s];
        end else countdown[s]--;
      end
      if (tick) last_tick = e;

      // checks, takes, ends and host moves
      next_tick_cycles = tick_cycles;
      foreach (events[i]) begin
        thr_event_t v;
        int s;
        v = events[i];
        s = v.session;
        case (v.kind)
          // The outcome is the model's own and is judged against the engine's. The state then
          // follows the engine's outcome where the status came in time, so that one fault is
          // reported once and not again on every later ARM. An ARM that the engine passed on an
          // empty bucket takes its token all the same, and F stays below 0 until the token that
          // the model still owes arrives.
          THR_EV_ARM: begin
            checked_here[s] = 1'b1;
            if (!en_before[s]) results[v.order_id] = THR_PASS;
            else begin
              bit refused;
              checked[s]++;
              results[v.order_id] = (free_before[s] <= 0) ? THR_THROTTLED : THR_PASS;
              refused = steer.exists(v.order_id) ? steer[v.order_id] : free_before[s] <= 0;
              if (refused != (free_before[s] <= 0)) followed[s]++;
              if (refused) begin
                throttled[s]++;
                throttle_edges[s].push_back(e);
              end else if (v.value != 0) begin
                free_count[s]--;
                holds[s]++;
                taken[s]++;
                held[v.order_id] = s;
              end
            end
          end
          THR_EV_END:
            if (held.exists(v.order_id)) begin
              s = held[v.order_id];
              held.delete(v.order_id);
              holds[s]--;
              if (v.value != 0) spent[s]++;
              else begin
                free_count[s]++;
                returned[s]++;
                returns[s]++;
              end
            end
          // Segments are counted, because one queued behind a prepared or started segment waits
          // as well
          THR_EV_HOST_WAIT:
            if (v.value != 0) host_queued[s]++;
            else if (host_queued[s] > 0) host_queued[s]--;
            else note($sformatf("session %0d: host segment prepared with none queued", s));
          THR_EV_HOST_TAKE:
            if (en_before[s] && host_mode[s]) begin
              if (checked_here[s]) note($sformatf("session %0d: host token taken on the check edge of an ARM", s));
              if (credit_before[s] > 0) credit[s]--;
              else if (free_before[s] > 0) free_count[s]--;
              else note($sformatf("session %0d: host segment prepared with no token", s));
              host_holds[s]++;
              host_taken[s]++;
            end
          THR_EV_HOST_SPEND:
            if (host_holds[s] > 0) begin
              host_holds[s]--;
              host_spent[s]++;
            end
          THR_EV_HOST_RETURN:
            if (host_holds[s] > 0) begin
              host_holds[s]--;
              free_count[s]++;
              returns[s]++;
            end
          default: ;
        endcase
      end

      // Returns that would lift the level above the burst are dropped. Only a session whose holds
      // exceed a lowered burst can get there, because a return leaves the level as it was.
      foreach (returns[s])
        if (returns[s] > 0 && level(s) > burst_before[s]) begin
          int excess;
          excess = level(s) - burst_before[s];
          if (excess > returns[s]) excess = returns[s];
          free_count[s] -= excess;
          dropped[s] += excess;
        end

      // loads and writes
      foreach (events[i]) begin
        thr_event_t v;
        int s;
        v = events[i];
        s = v.session;
        case (v.kind)
          THR_EV_OPEN: load(s);
          THR_EV_TICK_WRITE: next_tick_cycles = int'(v.value[15:0]);
          THR_EV_REG_WRITE:
            case (v.which)
              THR_REG_EN: begin
                if (v.value[0] && !en[s]) begin
                  en[s] = 1'b1;
                  load(s);
                end else if (!v.value[0]) en[s] = 1'b0;
              end
              THR_REG_PERIOD: begin
                period[s] = int'(v.value[15:0]);
                countdown[s] = period[s];
              end
              THR_REG_HOST: host_mode[s] = v.value[0];
              THR_REG_BURST: begin
                burst[s] = int'(v.value[9:0]);
                clamp[s] = 1'b1;
              end
              default: ;
            endcase
          default: ;
        endcase
      end
      tick_cycles = next_tick_cycles;

      // a lowered burst takes the excess from the free count first, then from the credit
      foreach (clamp[s])
        if (clamp[s] && level(s) > burst[s]) begin
          int excess, cut;
          excess = level(s) - burst[s];
          cut = (free_count[s] < excess) ? free_count[s] : excess;
          if (cut < 0) cut = 0;
          free_count[s] -= cut;
          excess -= cut;
          cut = (credit[s] < excess) ? credit[s] : excess;
          credit[s] -= cut;
          clamped[s]++;
        end

      foreach (en[s]) sample(s);
    endfunction

    // Free count at the end of edge e
    function int tokens_at(int s, longint e);
      int v;
      v = history[s][0].tokens;
      for (int i = 0; i < history[s].size(); i++) if (history[s][i].at <= e) v = history[s][i].tokens;
      return v;
    endfunction

    // Whether the free count was v at the end of some edge in [lo, hi]
    function bit tokens_seen(int s, longint lo, longint hi, int v);
      if (tokens_at(s, lo) == v) return 1'b1;
      for (int i = 0; i < history[s].size(); i++) if (history[s][i].at > lo && history[s][i].at <= hi && history[s][i].tokens == v) return 1'b1;
      return 1'b0;
    endfunction

    // Tokens made available up to the end of edge e since the last reset: good frames of the session
    // started by e can never outnumber them while the throttle stays on
    function int supplied_until(int s, longint e);
      int v;
      v = 0;
      for (int i = 0; i < supply[s].size(); i++) if (supply[s][i].at <= e) v = supply[s][i].tokens;
      return v;
    endfunction

    function int throttled_until(int s, longint e);
      int n;
      longint from;
      from = -1;
      foreach (reset_edges[i]) if (reset_edges[i] <= e) from = reset_edges[i];
      n = 0;
      for (int i = 0; i < throttle_edges[s].size(); i++) if (throttle_edges[s][i] > from && throttle_edges[s][i] <= e) n++;
      return n;
    endfunction
  endclass

  // MODEL
  // The throttle of the whole block, seen from the top-level ports. Every edge is a rising edge
  // of clk numbered as the testbench counts them. The testbench posts each event with its edge
  // (or a window of edges when the top does not show it exactly), and calls advance(h) once it
  // has posted every event whose window starts at or before h.
  //
  // The edges it needs and where the testbench finds them:
  //   reset        the last edge on which rst is high. The cycle counter reads e - that edge
  //                after edge e, and the tick fires on edges whose count is a multiple of
  //                THR_TICK_CYCLES until the register is written.
  //   tick write   THR_TICK_CYCLES applies from the edge that raises s_axil_bvalid of its
  //                write (the global region answers on the edge after the access starts).
  //   THR_* write  edge b - 1, b the edge that raises s_axil_bvalid of the write.
  //   open         the edge after the one that raises s_axil_bvalid of an open command answered
  //                OKAY.
  //   ARM          the edge that accepted it on the strategy port. The model checks it one edge
  //                later and reports whether it is REJ_THROTTLED.
  //   order end    the order's decision edge and its cause: a strategy abort on the edge of its
  //                beat, a range failure on the edge after the FIELD beat, a short commit on the
  //                edge of the commit beat, a deadline miss on the edge after the deadline (from
  //                the start word's edge on the wire), SENT on the edge that places the last data
  //                word in the MAC's first register. A session reset is not seen exactly and is
  //                posted as a window from the command's write to the status beat. An order whose
  //                start word left ends on the edge after its decision, unless a deadline
  //                miss or a range failure ended it, and every other order ends on its
  //                decision edge. Its token moves on the edge after the end.
  //   host moves   queued, prepared and cancelled are not seen at the top and are posted as
  //                windows, one wait of value 1 when a segment is queued and one of value 0 when
  //                it is prepared. The spend is the start word's edge on the wire.
  // Outcomes that depend on where an event falls in its window are reported as undetermined
  // instead of guessed.
  class mst_throttle_model;
    mst_throttle_state early;
    mst_throttle_state late;
    thr_event_t        pending_early[$];
    thr_event_t        pending_late[$];
    longint            horizon;
    int                serial;
    int                observed[int];       // 1 REJ_THROTTLED seen, 0 another status, by order id
    int                arm_session[int];
    int                arm_order_id[int];
    bit                judged[int];
    bit                pending_arms[int];   // ARMs posted and not yet judged
    string             errors[$];
    int                undetermined;
    bit                undetermined_ok;     // the test judges such ARMs itself, they are reported only
    bit                unjudged[THR_SESSIONS];  // sessions whose host preparations the top cannot place
    int                skipped;
    int                mismatches;
    int                passed_total;
    int                throttled_total;

    function new();
      early = new();
      late = new();
      horizon = -1;
    endfunction

    function void error(string what);
      errors.push_back(what);
    endfunction

    // EVENTS

    function void post(thr_event_kind_t kind, int session, int order_id, int which, longint value, longint lo,
                       longint hi);
      thr_event_t v;
      if (hi < lo) hi = lo;
      if (lo <= horizon) error($sformatf("event %s of session %0d on edge %0d posted after the model passed edge %0d",
                                         kind.name(), session, lo, horizon));
      v.kind = kind;
      v.session = session;
      v.order_id = order_id;
      v.which = which;
      v.value = value;
      v.lo = lo;
      v.hi = hi;
      v.serial = serial++;
      put(pending_early, v, lo);
      put(pending_late, v, hi);
    endfunction

    function void put(ref thr_event_t q[$], input thr_event_t v, input longint at);
      int i;
      v.lo = at;
      i = q.size();
      while (i > 0 && q[i-1].lo > at) i--;
      q.insert(i, v);
    endfunction

    function void reset(longint last_high_edge);
      post(THR_EV_RESET, 0, 0, 0, 0, last_high_edge, last_high_edge);
    endfunction

    function void tick_write(longint bvalid_edge, int value);
      post(THR_EV_TICK_WRITE, 0, 0, 0, value, bvalid_edge, bvalid_edge);
    endfunction

    function void reg_write(int session, int which, bit [31:0] value, longint bvalid_edge);
      post(THR_EV_REG_WRITE, session, 0, which, value, bvalid_edge - 1, bvalid_edge - 1);
    endfunction

    function void open(int session, longint bvalid_edge);
      post(THR_EV_OPEN, session, 0, 0, 0, bvalid_edge + 1, bvalid_edge + 1);
    endfunction

    // opens: the ARM passes every earlier check and opens an order unless throttled, that is no
    // other rejection, no abort on the ARM and no commit on it that finds a late field missing
    // key: a number of the ARM that no other ARM of the run shares (order ids repeat after rst and
    // wrap), order_id for the messages
    function void arm(int session, int key, longint accepted_edge, bit opens, int order_id = -1);
      arm_session[key] = session;
      pending_arms[key] = 1'b1;
      arm_order_id[key] = (order_id < 0) ? key : order_id;
      post(THR_EV_ARM, session, key, 0, opens, accepted_edge + 1, accepted_edge + 1);
    endfunction

    // Decision edge, or a window of them, the cause and whether the frame had started. A frame on
    // the wire ends one edge after its decision unless the patch point found a deadline miss or a
    // range failure, which end it on the decision edge, also with a short commit on that edge.
    function void end_order(int order_id, thr_end_cause_t cause, bit started, longint lo, longint hi = -1);
      longint first, last;
      if (hi < 0) hi = lo;
      first = lo + 1;
      last = hi + 1;
      if (started && cause != THR_CAUSE_DEADLINE && cause != THR_CAUSE_RANGE &&
          cause != THR_CAUSE_EITHER) begin
        first++;
        last++;
      end
      post(THR_EV_END, 0, order_id, 0, cause == THR_CAUSE_SENT, first, last);
    endfunction

    function void host_wait(int session, bit waiting, longint lo, longint hi = -1);
      post(THR_EV_HOST_WAIT, session, 0, 0, waiting, lo, (hi < 0) ? lo : hi);
    endfunction

    function void host_take(int session, longint lo, longint hi = -1);
      post(THR_EV_HOST_TAKE, session, 0, 0, 0, lo, (hi < 0) ? lo : hi);
    endfunction

    function void host_spend(int session, longint start_edge);
      post(THR_EV_HOST_SPEND, session, 0, 0, 0, start_edge, start_edge);
    endfunction

    function void host_return(int session, longint lo, longint hi = -1);
      post(THR_EV_HOST_RETURN, session, 0, 0, 0, lo, (hi < 0) ? lo : hi);
    endfunction

    // The status that the engine gave the ARM: REJ_THROTTLED or any other
    function void observe(int order_id, bit throttled);
      observed[order_id] = throttled;
      early.steer[order_id] = throttled;
      late.steer[order_id] = throttled;
      judge(order_id);
    endfunction

    // STEPPING

    function void run(mst_throttle_state st, ref thr_event_t q[$], input longint h);
      thr_event_t on_edge[$];
      forever begin
        longint e, next;

        // a reset wipes every state before it
        while (q.size() > 0 && q[0].kind == THR_EV_RESET && q[0].lo <= h) begin
          st.clear(q[0].lo);
          void'(q.pop_front());
        end
        if (st.now >= h) return;

        // quiet edges up to the next event, tick or visit only count the tick
        e = st.now + 1;
        next = h;
        if (q.size() > 0 && q[0].lo < next) next = q[0].lo;
        if (st.now + st.tick_cycles - st.tick_count < next) next = st.now + st.tick_cycles - st.tick_count;
        if (st.last_tick + THR_SESSIONS >= e) next = e;
        if (next < e) next = e;
        st.tick_count += int'(next - e);
        st.now = next - 1;

        on_edge.delete();
        while (q.size() > 0 && q[0].lo <= next && q[0].kind != THR_EV_RESET) on_edge.push_back(q.pop_front());
        st.step(next, on_edge);
      end
    endfunction

    // Applies every event up to edge h and judges the ARMs checked by then
    function void advance(longint h);
      if (h <= horizon) return;
      run(early, pending_early, h);
      run(late, pending_late, h);
      horizon = h;
      begin
        int ready[$];
        foreach (pending_arms[id]) if (observed.exists(id)) ready.push_back(id);
        foreach (ready[i]) judge(ready[i]);
      end
    endfunction

    function thr_result_t result(int order_id);
      if (!early.results.exists(order_id) || !late.results.exists(order_id)) return THR_PENDING;
      if (early.results[order_id] != late.results[order_id]) return THR_UNDETERMINED;
      return thr_result_t'(early.results[order_id]);
    endfunction

    function void judge(int order_id);
      thr_result_t r;
      if (judged.exists(order_id) || !observed.exists(order_id)) return;
      r = result(order_id);
      if (r == THR_PENDING) return;
      judged[order_id] = 1'b1;
      pending_arms.delete(order_id);
      if (unjudged[arm_session[order_id]]) begin
        skipped++;
        return;
      end
      if (r == THR_UNDETERMINED) begin
        undetermined++;
        if (undetermined_ok) return;
        error($sformatf("order id %0d of session %0d: the throttle outcome depends on edges the top does not show",
                        arm_order_id[order_id], arm_session[order_id]));
        return;
      end
      if (r == THR_THROTTLED) throttled_total++;
      else passed_total++;
      if ((r == THR_THROTTLED) != (observed[order_id] != 0)) begin
        mismatches++;
        error($sformatf("order id %0d of session %0d: %s, model %s", arm_order_id[order_id], arm_session[order_id],
                        observed[order_id] ? "REJ_THROTTLED" : "not throttled", r.name()));
      end
    endfunction

    // Prediction from the events posted so far, for a scoreboard that must expect a status
    // before the model can judge it. It leaves the model as it was.
    function thr_result_t predict(int order_id, longint check_edge);
      mst_throttle_state a, b;
      thr_event_t qa[$], qb[$];
      a = new early;
      b = new late;
      qa = pending_early;
      qb = pending_late;
      run(a, qa, check_edge);
      run(b, qb, check_edge);
      if (!a.results.exists(order_id) || !b.results.exists(order_id)) return THR_PENDING;
      if (a.results[order_id] != b.results[order_id]) return THR_UNDETERMINED;
      return thr_result_t'(a.results[order_id]);
    endfunction

    // First visit after edge 'after' that makes a refill for session s, from the events posted so
    // far, or -1 within 'limit' edges. A refill visit does not depend on order ends, only on the
    // tick, the period and the loads.
    function longint next_refill(int s, longint after, longint limit = 5_000_000);
      mst_throttle_state a;
      thr_event_t qa[$];
      a = new early;
      qa = pending_early;
      for (longint h = (a.now > after) ? a.now : after; h < after + limit; h += 1024) begin
        run(a, qa, h + 1024);
        for (int i = 0; i < a.refill_edges[s].size(); i++) if (a.refill_edges[s][i] > after) return a.refill_edges[s][i];
      end
      return -1;
    endfunction

    // First edge at or after 'from' on which a host segment of session s can be prepared, from the
    // events posted so far: the state before the edge holds the credit or a free token, or the
    // session's host segments no longer take tokens. An edge that checks an ARM of the session is
    // skipped, because no preparation is made on it. -1 within 'limit' edges.
    function longint first_host_token(int s, longint from, longint limit = 100_000);
      mst_throttle_state a;
      thr_event_t qa[$];
      bit checks[longint];
      a = new early;
      qa = pending_early;
      foreach (qa[i]) if (qa[i].kind == THR_EV_ARM && qa[i].session == s) checks[qa[i].lo] = 1'b1;
      for (longint e = from; e < from + limit; e++) begin
        run(a, qa, e - 1);
        if (checks.exists(e)) continue;
        if (!a.en[s] || !a.host_mode[s] || a.credit[s] > 0 || a.free_count[s] > 0) return e;
      end
      return -1;
    endfunction

    // READ-BACK

    // A THR_TOKENS read whose address was taken on edge lo and whose data was valid on edge hi
    function bit tokens_ok(int s, longint lo, longint hi, int value);
      return early.tokens_seen(s, lo, hi, value) || late.tokens_seen(s, lo, hi, value);
    endfunction

    function int supplied(int s, longint e);
      int a, b;
      a = early.supplied_until(s, e);
      b = late.supplied_until(s, e);
      return (a > b) ? a : b;
    endfunction

    function int tokens(int s, longint e);
      return early.tokens_at(s, e);
    endfunction

    function bit tokens_determined(int s, longint e);
      return early.tokens_at(s, e) == late.tokens_at(s, e);
    endfunction

    // Throttled ARMs of the session checked up to edge e
    function int throttled_count(int s, longint e);
      return early.throttled_until(s, e);
    endfunction

    function void forget_unobserved();
      int gone[$];
      foreach (arm_session[key]) if (!observed.exists(key)) gone.push_back(key);
      foreach (gone[i]) begin
        arm_session.delete(gone[i]);
        pending_arms.delete(gone[i]);
      end
    endfunction

    // Every ARM posted must have been judged against a status by the end of a test, and the state
    // may have taken the engine's outcome only where that outcome was reported as a mismatch or
    // left undetermined
    function void final_check();
      foreach (arm_session[id])
        if (!judged.exists(id))
          error($sformatf("order id %0d of session %0d: %s", arm_order_id[id], arm_session[id],
                          observed.exists(id) ? "checked after the last modelled edge" : "no status seen"));
      if (judged_follows() > mismatches + undetermined)
        error($sformatf("the state took the engine's outcome on %0d ARMs, more than the %0d mismatches and %0d undetermined",
                        judged_follows(), mismatches, undetermined));
    endfunction

    // ARMs of judged sessions on which a copy of the state took the engine's outcome over its own
    function int judged_follows();
      int n;
      n = 0;
      foreach (early.followed[s]) if (!unjudged[s]) n += (early.followed[s] > late.followed[s]) ? early.followed[s] : late.followed[s];
      return n;
    endfunction

    function void report(string name = "throttle model");
      $display("%s: %0d ARMs passed, %0d throttled, %0d undetermined, %0d mismatches, %0d not judged, state set to the engine's outcome on %0d ARMs of judged sessions",
               name, passed_total, throttled_total, undetermined, mismatches, skipped, judged_follows());
      foreach (early.notes[i]) $display("%s: note: %s", name, early.notes[i]);
    endfunction
  endclass

endpackage
