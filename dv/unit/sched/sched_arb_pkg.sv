// =============================================================================
// sched_arb_pkg.sv
// Reference of the scheduler's fetch pick
// =============================================================================

package sched_arb_pkg;
  import mrn_cfg_pkg::*;

  localparam int NQ = NUM_QUEUES;

  // ===========================================================================
  // Timing of the pick as the reference sees it
  // ===========================================================================
  // Every cycle offset between the reference and the block is set here.
  //
  // PICK_LATENCY   cycles from the pick to the step of SQ_CONS that shows it:
  //                1 when the pick moves SQ_CONS at once, 2 when the grant is
  //                registered and every count moves from that register. The
  //                queue counts as served in the cycle its SQ_CONS steps, and
  //                its waiting counts take the pick in the cycle after. With
  //                a registered grant no other queue is picked in the grant
  //                cycle, and the granted queue only to keep a group of tag
  //                reads open.
  // HOLD_DELAY     the tag-read hold follows the tag-read state by a cycle
  // GROUP_MAX      descriptors in one grouped tag read
  //
  // A queue is promoted in the cycle after its age passes the limit, which
  // the recurrence in evaluate() gives. The descriptors left of a queue and
  // the free entries of its share count every pick before the cycle, also
  // one that SQ_CONS does not yet show.
  //
  // The reference follows some state a cycle or two apart from the block.
  // Such a bit counts as unknown within its settle time of a change, and a
  // pick is judged only once that window has passed.
  localparam int PICK_LATENCY  = 2;
  localparam int SERVE_DELAY   = PICK_LATENCY - 1;
  localparam bit GRANT_HOLD    = (PICK_LATENCY > 1);
  localparam int HOLD_DELAY    = 1;
  localparam int GROUP_MAX     = 4;
  localparam int PAUSE_SETTLE  = 2;
  localparam int LOCK_SETTLE   = 4;
  localparam int TAG_SETTLE    = 6;
  localparam int COUNT_SETTLE  = 4;
  localparam int EVAL_DELAY    = TAG_SETTLE + HOLD_DELAY;

  // three-valued logic, TX unknown
  localparam int TX = 2;

  function automatic int t_not(int a);
    return (a == TX) ? TX : 1 - a;
  endfunction

  function automatic int t_and(int a, int b);
    if (a == 0 || b == 0) return 0;
    if (a == 1 && b == 1) return 1;
    return TX;
  endfunction

  function automatic int t_or(int a, int b);
    if (a == 1 || b == 1) return 1;
    if (a == 0 && b == 0) return 0;
    return TX;
  endfunction

  function automatic int t_bit(bit b);
    return b ? 1 : 0;
  endfunction

  // ===========================================================================
  // State of one cycle as the testbench's model has it
  // ===========================================================================
  class arb_cycle;
    int cycle;
    bit paused       [NQ];
    bit clear        [NQ];
    int prod         [NQ];
    int cons         [NQ];
    int pend         [NQ];
    int pend_dec;
    int pend_enc;
    int online;
    bit is_dec       [NQ];
    int prio         [NQ];
    bit lockwait     [NQ];
    bit tag_want     [NQ];
    int tag_used     [NQ];
    int tag_depth;
    bit aborting     [NQ];
    bit counts_fuzzy;
    int age_limit;

    // the grant of this cycle, from the grant register in the next cycle
    int pick;
    int pick_idx;
    bit pick_tag;
    bit shown;
    int ring_size    [NQ];

    function new();
      pick = -1;
    endfunction
  endclass

  // ===========================================================================
  // Fetch pick reference
  // ===========================================================================
  // Strict priority among eligible queues, round robin within a priority,
  // queues promoted by age above every priority in the order of their
  // promotion, and tag reads of aborting queues ahead of every other fetch.
  // Each queue's eligibility, promotion and age are kept as known or
  // unknown, and a pick fails when no state within those bounds lets the
  // picked queue win.
  class arb_ref;
    arb_cycle hist [$];
    int       next_eval;
    int       started;

    // age counters as bounds, promotion as a three-valued flag with the
    // earliest and latest cycle it may have started
    int       age_lo     [NQ];
    int       age_hi     [NQ];
    int       promoted   [NQ];
    int       promo_lo   [NQ];
    int       promo_hi   [NQ];

    // possible round-robin pointers of each level, one bit a queue
    bit [NQ-1:0] rr_set  [4];

    // open tag-read group
    int       group_q;
    int       group_count;

    // results
    int       errors;
    string    messages [$];
    int       checks;
    int       unsure;
    int       promoted_picks;
    int       tag_picks;
    int       held_queue_limit;
    int       held_class_room;
    int       held_lock;
    int       held_tag_hold;
    int       picks_seen;
    bit       flushing;

    localparam int NEVER = 32'h7fff_ffff;

    function new();
      next_eval = -1;
      started   = 0;
      group_q   = -1;
      for (int q = 0; q < NQ; q++) begin
        age_lo[q]   = 0;
        age_hi[q]   = 0;
        promoted[q] = 0;
        promo_lo[q] = NEVER;
        promo_hi[q] = NEVER;
      end
      for (int l = 0; l < 4; l++) rr_set[l] = NQ'(1);
    endfunction

    function void fail(string msg);
      errors++;
      messages.push_back(msg);
    endfunction

    function arb_cycle at(int c);
      if (hist.size() == 0 || c < hist[0].cycle || c > hist[$].cycle) return null;
      return hist[c - hist[0].cycle];
    endfunction

    // -------------------------------------------------------------------------
    // Input from the testbench
    // -------------------------------------------------------------------------
    function void push(arb_cycle s);
      hist.push_back(s);
      if (next_eval < 0) next_eval = s.cycle;
      while (s.cycle - next_eval >= EVAL_DELAY) begin
        evaluate(next_eval);
        next_eval++;
      end
      while (hist.size() > 0 && hist[0].cycle < next_eval - 2 * EVAL_DELAY - PICK_LATENCY) begin
        void'(hist.pop_front());
      end
    endfunction

    // Every grant is judged, also a tag grant in the cycle its queue is
    // rewound, which moves no SQ_CONS.
    function void add_grant(int q, int c, int idx);
      arb_cycle s;
      s = at(c);
      if (s == null) return;
      picks_seen++;
      s.pick     = q;
      s.pick_idx = idx;
      s.pick_tag = s.aborting[q];
    endfunction

    // A step of SQ_CONS seen in cycle now belongs to the grant PICK_LATENCY
    // cycles earlier. Returns whether that grant was a tag read.
    function bit add_pick(int q, int now, int idx);
      arb_cycle s;
      s = at(now - PICK_LATENCY);
      if (s == null) return 1'b0;
`ifdef MRN_NETLIST
      // A netlist has no grant register, so the step stands for its grant.
      if (s.pick < 0) add_grant(q, s.cycle, idx);
`endif
      if (s.pick != q || s.pick_idx != idx) begin
        fail($sformatf("cycle %0d: SQ_CONS of queue %0d stepped from %0d, but the grant of cycle %0d was %0d at %0d",
                       now, q, idx, s.cycle, s.pick, s.pick_idx));
      end
      s.shown = 1'b1;
      return s.aborting[q];
    endfunction

    // Picks of the last cycles before a reset or the end of the run, with
    // the cycles not yet seen taken as unknown
    function void flush();
      if (hist.size() == 0) return;
      flushing = 1'b1;
      while (next_eval <= hist[$].cycle) begin
        evaluate(next_eval);
        next_eval++;
      end
    endfunction

    function bit aborting_at(int q, int c);
      arb_cycle s;
      s = at(c);
      return (s != null) && s.aborting[q];
    endfunction

    // -------------------------------------------------------------------------
    // Bits that the reference follows apart from the block
    // -------------------------------------------------------------------------
    function int fuzzy(int kind, int q, int c, int settle);
      int first;
      int value;
      first = -1;
      for (int k = c - settle; k <= c + settle; k++) begin
        arb_cycle s;
        s = at(k);
        if (s == null && flushing && k > hist[$].cycle) return TX;
        if (s == null) continue;
        case (kind)
          0: value = s.lockwait[q];
          1: value = tag_read_at(k, q);
          default: value = s.paused[q];
        endcase
        if (first < 0) first = value;
        else if (value != first) return TX;
      end
      return (first < 0) ? TX : first;
    endfunction

    // A queue has a tag read to issue while it wants one, has descriptors
    // left and its share has an entry free, counting every pick before the
    // cycle.
    function bit tag_read_at(int c, int q);
      arb_cycle s;
      int       used;
      int       picks;
      s = at(c);
      if (s == null || !s.tag_want[q]) return 1'b0;
      used  = s.tag_used[q];
      picks = 0;
      for (int g = c - PICK_LATENCY + 1; g < c; g++) begin
        arb_cycle p;
        p = at(g);
        if (p == null || p.pick != q) continue;
        picks++;
        if (p.pick_tag) used++;
      end
      return (used < s.tag_depth) && !s.clear[q] && (s.prod[q] != (s.cons[q] + picks) % 128);
    endfunction

    function bit counts_near(int c);
      for (int k = c - COUNT_SETTLE; k <= c + COUNT_SETTLE; k++) begin
        arb_cycle s;
        s = at(k);
        if (s == null && flushing && k > hist[$].cycle) return 1'b1;
        if (s != null && s.counts_fuzzy) return 1'b1;
      end
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Order of the arbiter
    // -------------------------------------------------------------------------
    // s is sure to go ahead of r when both are promoted
    function bit ahead_promoted(int s, int r);
      return (promo_hi[s] < promo_lo[r]) || ((promo_hi[s] == promo_lo[r]) && (s < r));
    endfunction

    // s is sure to go ahead of r when neither is promoted
    function bit ahead_level(int s, int r, int prio [NQ]);
      if (prio[s] != prio[r]) return prio[s] > prio[r];
      for (int p = 0; p < NQ; p++) begin
        if (rr_set[prio[r]][p] && ((s - p + NQ) % NQ) > ((r - p + NQ) % NQ)) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit can_win(int r, int elig [NQ], int prio [NQ]);
      bit as_promoted;
      bit as_level;
      if (elig[r] == 0) return 1'b0;
      as_promoted = (promoted[r] != 0);
      as_level    = (promoted[r] != 1);
      for (int s = 0; s < NQ; s++) begin
        if (s == r || elig[s] != 1) continue;
        if (promoted[s] == 1 && ahead_promoted(s, r)) as_promoted = 1'b0;
        if (promoted[s] == 1 || ahead_level(s, r, prio)) as_level = 1'b0;
      end
      return as_promoted || as_level;
    endfunction

    // -------------------------------------------------------------------------
    // One cycle
    // -------------------------------------------------------------------------
    function void evaluate(int c);
      arb_cycle s;
      int       adj_cons  [NQ];
      arb_cycle prev;
      arb_cycle serve;
      int       served;
      int       elig      [NQ];
      int       waiting   [NQ];
      int       normal    [NQ];
      int       base      [NQ];
      int       lock      [NQ];
      int       room      [NQ];
      int       tag_now   [NQ];
      bit       has_work  [NQ];
      int       hold;
      int       q;
      bit       fuzzy_counts;
      string    why;

      s = at(c);
      if (s == null) return;

      // picks that SQ_CONS does not show yet in this cycle
      foreach (adj_cons[r]) adj_cons[r] = 0;
      for (int g = c - PICK_LATENCY + 1; g < c; g++) begin
        arb_cycle p;
        p = at(g);
        if (p != null && p.pick >= 0) adj_cons[p.pick]++;
      end
      prev   = at(c - 1);
      serve  = at(c - SERVE_DELAY);
      served = (serve != null) ? serve.pick : -1;

      // tag-read hold, from the state of the cycle before
      hold = 0;
      for (int r = 0; r < NQ; r++) hold = t_or(hold, fuzzy(1, r, c - HOLD_DELAY, TAG_SETTLE));

      fuzzy_counts = counts_near(c);
      for (int r = 0; r < NQ; r++) begin
        bit has_desc;
        bit room_raw;
        int paused;
        has_desc = !s.clear[r] && (s.prod[r] != (s.cons[r] + adj_cons[r]) % 128);
        paused   = fuzzy(2, r, c, PAUSE_SETTLE);
        has_work[r] = has_desc && !s.paused[r];
        base[r]  = t_and(t_not(paused), t_bit(has_desc && (s.pend[r] < 2)));
        lock[r]  = fuzzy(0, r, c, LOCK_SETTLE);
        room_raw = s.is_dec[r] ? (s.pend_dec < 2 * s.online) : (s.pend_enc < 2);
        room[r]  = fuzzy_counts ? TX : t_bit(room_raw);
        tag_now[r] = fuzzy(1, r, c, TAG_SETTLE);
        normal[r]  = t_and(base[r], t_not(lock[r]));
        waiting[r] = t_or(normal[r], tag_now[r]);
        elig[r]    = t_or(t_and(hold, tag_now[r]), t_and(t_not(hold), t_and(normal[r], room[r])));
        if (group_q >= 0 && r != group_q) elig[r] = 0;
        if (GRANT_HOLD && prev != null && prev.pick >= 0 && r != group_q) elig[r] = 0;
      end

      // the pick
      q = s.pick;
      if (q >= 0 && !s.shown && !s.pick_tag && !(flushing && c > hist[$].cycle - PICK_LATENCY)) begin
        fail($sformatf("cycle %0d: queue %0d granted, and its SQ_CONS did not move", c, q));
      end
      if (q >= 0) begin
        int winners;
        string who;
        winners = 0;
        who     = "";
        for (int r = 0; r < NQ; r++) begin
          if (can_win(r, elig, s.prio)) begin
            winners++;
            who = {who, $sformatf(" %0d", r)};
          end
        end
        if (elig[q] == 0) begin
          why = (group_q >= 0 && q != group_q) ? $sformatf("a tag read of queue %0d is open", group_q) :
                (GRANT_HOLD && prev != null && prev.pick >= 0) ? "a grant of the cycle before holds the pick" :
                (s.pick_tag && hold == 0) ? "no tag read was due" :
                (s.pick_tag) ? "its tag read had no share with room" :
                (hold == 1) ? "a tag read of another queue was due" :
                (base[q] == 0) ? "it was paused, empty or at its two-job limit" :
                (lock[q] == 1) ? "its oldest job waited for a lock" : "its class had no room";
          fail($sformatf("cycle %0d: queue %0d fetched, but %s%s", c, q, why, state_text(s, elig)));
        end else if (!can_win(q, elig, s.prio)) begin
          fail($sformatf("cycle %0d: queue %0d fetched, the reference allows%s%s", c, q, who,
                         state_text(s, elig)));
        end else if (winners == 1) begin
          checks++;
          if (promoted[q] == 1) promoted_picks++;
          if (s.pick_tag) tag_picks++;
          for (int r = 0; r < NQ; r++) begin
            if (r == q || s.prio[r] < s.prio[q] || !has_work[r]) continue;
            if (s.pend[r] >= 2) held_queue_limit++;
            else if (normal[r] == 1 && room[r] == 0) held_class_room++;
            else if (lock[r] == 1) held_lock++;
            else if (normal[r] == 1 && hold == 1) held_tag_hold++;
          end
        end else begin
          unsure++;
        end
      end

      // round robin pointers, moved by a pick that was not promoted
      if (q >= 0) begin
        bit [NQ-1:0] next;
        next = NQ'(1) << ((q + 1) % NQ);
        if (promoted[q] == 0) rr_set[s.prio[q]] = next;
        else if (promoted[q] == TX) rr_set[s.prio[q]] = rr_set[s.prio[q]] | next;
      end

      // tag-read group
      if (q >= 0 && s.pick_tag) begin
        group_count = (group_q == q) ? group_count + 1 : 1;
        group_q     = q;
        if (group_count >= GROUP_MAX || (s.pick_idx % s.ring_size[q]) == s.ring_size[q] - 1) group_q = -1;
      end else begin
        group_q = -1;
      end

      // age and promotion
      for (int r = 0; r < NQ; r++) begin
        int exceeds;
        int promote;
        if (s.age_limit == 0 || age_hi[r] <= s.age_limit) exceeds = 0;
        else if (age_lo[r] > s.age_limit) exceeds = 1;
        else exceeds = TX;
        promote = t_and(waiting[r], t_or(promoted[r], exceeds));
        if (r == served) promote = 0;
        if (promote == 0) begin
          promo_lo[r] = NEVER;
          promo_hi[r] = NEVER;
        end else begin
          if (promoted[r] == 0) promo_lo[r] = c + 1;
          if (promote == 1 && promo_hi[r] == NEVER) promo_hi[r] = c + 1;
          if (promote == TX && promoted[r] == 1) promo_hi[r] = NEVER;
        end
        promoted[r] = promote;
        if (r == served || waiting[r] == 0) begin
          age_lo[r] = 0;
          age_hi[r] = 0;
        end else begin
          age_lo[r] = (waiting[r] == 1) ? age_lo[r] + 1 : 0;
          age_hi[r] = age_hi[r] + 1;
          if (age_lo[r] > 65535) age_lo[r] = 65535;
          if (age_hi[r] > 65535) age_hi[r] = 65535;
        end
      end
    endfunction

    function string state_text(arb_cycle s, int elig [NQ]);
      string text;
      text = "\n    queue eligible promoted prio age";
      for (int r = 0; r < NQ; r++) begin
        text = {text, $sformatf("\n    %5d %8s %8s %4d %0d..%0d", r, tv(elig[r]), tv(promoted[r]),
                                s.prio[r], age_lo[r], age_hi[r])};
      end
      return text;
    endfunction

    function string tv(int v);
      return (v == TX) ? "x" : $sformatf("%0d", v);
    endfunction
  endclass

endpackage
