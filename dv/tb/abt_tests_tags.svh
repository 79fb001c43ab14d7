// Local tag waits and scrubber sweeps as the core ports see them

typedef class abt_tests;

class abt_tests_tags;
  // Sweep times of the interface specification (Scrubber sweeps)
  localparam int SWEEP_SETS = 128;
  localparam int SWEEP_IDLE_CYCLES = 130;
  localparam int SWEEP_URGENT_CYCLES = 258;

  // Tag wait under full load (interface specification, Local tag waits), from the first cycle a
  // lookup is presented without a tag to its handshake. It is two urgent sweeps and the cycles
  // to retire a tag and hand out the freed ones, and a fill or probe slot in a sweep adds one.
  localparam int TAG_WAIT_CYCLES = 600;
  localparam int TAG_HANDOFF_CYCLES = TAG_WAIT_CYCLES - 2 * SWEEP_URGENT_CYCLES;

  // Slack of the port-level order check. A port starts its claim within one round of the
  // resolver after it presents the lookup, and a lookup answered its tag can still wait for its
  // slice, which a scrub or another core may hold.
  localparam int CLAIM_SLACK = 8;
  localparam int ACCEPT_SLACK = 16;

  // A first lookup that waits this long waited for a tag to come back
  localparam int STALL_MIN = 32;

  // Long enough for any sweep of the idle block to end
  localparam int SETTLE_CYCLES = 1200;

  localparam bit [63:0] SHARED_VA = 64'h0000_0041_0000_0000;
  localparam bit [63:0] LOAD_VA = 64'h0000_0042_0000_0000;
  localparam bit [7:0] PAGE_FLAGS = PTE_V | PTE_R | PTE_W | PTE_A | PTE_D | PTE_U;

  static int next_asid = 'h1000;
  static bit stop;
  static bit load_on;
  static bit watching;
  static longint load_cycles;
  static longint load_valid;

  typedef struct {
    int core;
    abt_item look;
    abt_space space;
  } claim_t;

  static function bit [63:0] slice_va(bit [63:0] base, int slice, int set);
    return base | (64'(set) << 15) | (64'(slice) << 12);
  endfunction

  // Every context maps the same eight pages (one per slice) to frames of its own, so an entry left
  // under a reused tag would answer with another context's frame
  static function abt_space shared_space(abt_env env);
    abt_space s = env.gen.host_space(16'(next_asid), $sformatf("ctx%0h", next_asid));
    next_asid++;
    for (int slice = 0; slice < 8; slice++)
      void'(env.gen.vs_map(s, slice_va(SHARED_VA, slice, 0), 0, env.gen.alloc_data(4096), PAGE_FLAGS));
    return s;
  endfunction

  static task automatic free_tags(abt_env env, output int count);
    bit [31:0] data;
    bit [1:0] resp;
    env.reg_read(env.regs.REG_TAG_STATUS, data, resp, 1'b0);
    count = data[5:0];
  endtask

  // Resolve fresh contexts on one core until no tag is FREE once every sweep has ended
  static task automatic fill_tags(abt_env env, int core, ref abt_space resident[$]);
    for (int pass = 0; pass < 4; pass++) begin
      abt_item items[$];
      int free;
      env.tick(SETTLE_CYCLES);
      free_tags(env, free);
      if (free == 0) return;
      repeat (free) begin
        abt_space s = shared_space(env);
        abt_item it = abt_item::lookup(slice_va(SHARED_VA, $urandom_range(7), 0), 1'b0);
        env.put(core, abt_item::ctxw(`ABT_CSR_SATP, s.satp));
        env.put(core, it);
        items.push_back(it);
        resident.push_back(s);
      end
      foreach (items[i]) env.wait_item(items[i]);
    end
    env.fail("local tags could not all be put in use");
  endtask

  // One lookup per cycle from a core to its own slice while the load is on
  static task automatic loader(abt_env env, int core);
    while (!stop) begin
      if (load_on) env.put(core, abt_item::lookup(slice_va(LOAD_VA, core, $urandom_range(7)) + $urandom_range(4095), 1'b0));
      else env.tick();
    end
  endtask

  static task automatic watch_load(abt_env env);
    while (!stop) begin
      @(negedge env.vif.clk);
      #2;
      if (watching)
        for (int c = 1; c < NCORE; c++) begin
          load_cycles++;
          if (env.vif.req_valid[c]) load_valid++;
        end
    end
  endtask

  // A core switches to a new context while all 32 tags are in use, after an ASID fence has
  // retired one of them or with the port evicting one itself. Measures the wait of its lookup.
  static task automatic scrub_sweep(abt_env env, bit loaded);
    localparam int ROUNDS = 8;
    abt_space load = env.gen.host_space(16'h0fff, "load");
    abt_space resident[$];
    abt_item warm[$];
    string mode = loaded ? "urgent" : "idle";
    longint wait_max = 0;
    longint wait_min = -1;
    longint retire_max = 0;
    int valid_pct_min = 100;
    // No claim is ahead, and the tag that comes back is in the first sweep that ends
    int bound = (loaded ? SWEEP_URGENT_CYCLES : SWEEP_IDLE_CYCLES) + TAG_HANDOFF_CYCLES;

    foreach (env.cores[c]) env.cores[c].gap_pct = 0;
    for (int slice = 1; slice < NCORE; slice++)
      for (int set = 0; set < 8; set++)
        void'(env.gen.vs_map(load, slice_va(LOAD_VA, slice, set), 0, env.gen.alloc_data(4096), PAGE_FLAGS));
    for (int c = 1; c < NCORE; c++) begin
      env.use_space(c, load);
      for (int set = 0; set < 8; set++) begin
        abt_item it = abt_item::lookup(slice_va(LOAD_VA, c, set), 1'b0);
        warm.push_back(it);
        env.put(c, it);
      end
    end
    foreach (warm[i]) env.wait_item(warm[i]);

    stop = 0;
    load_on = 0;
    watching = 0;
    fork
      watch_load(env);
    join_none
    if (loaded)
      for (int c = 1; c < NCORE; c++) begin
        automatic int core = c;
        fork
          loader(env, core);
        join_none
      end

    for (int round = 0; round < ROUNDS; round++) begin
      bit by_fence = round % 2 == 0;
      abt_space next = shared_space(env);
      abt_item f = null;
      abt_item look = abt_item::lookup(slice_va(SHARED_VA, round % 8, 0) + 12'h5a8, 1'b0);
      longint start;
      longint wait_cycles;

      load_on = 0;
      fill_tags(env, 0, resident);
      if (loaded) begin
        load_on = 1;
        env.tick(64);
      end
      load_cycles = 0;
      load_valid = 0;
      watching = 1;
      if (by_fence) begin
        f = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b0, 64'd0, 1'b1, resident[resident.size() - 2].asid());
        env.put(0, f);
      end
      env.put(0, abt_item::ctxw(`ABT_CSR_SATP, next.satp));
      env.put(0, look);
      start = env.now;
      while (!look.accepted && env.now - start < 20000) env.tick();
      watching = 0;
      if (!look.accepted) begin
        env.fail($sformatf("%s round %0d: lookup in a new context never accepted", mode, round));
        break;
      end
      resident.push_back(next);

      wait_cycles = look.t_acc - look.t_present;
      if (wait_cycles > wait_max) wait_max = wait_cycles;
      if (wait_min < 0 || wait_cycles < wait_min) wait_min = wait_cycles;
      if (by_fence && look.t_acc - f.t_acc > retire_max) retire_max = look.t_acc - f.t_acc;
      $display("[%0d] %s round %0d (%s): lookup presented %0d, accepted %0d, waited %0d%s", env.now, mode, round,
               by_fence ? "after an ASID fence" : "port evicts", look.t_present, look.t_acc, wait_cycles,
               by_fence ? $sformatf(", %0d after the fence accept", look.t_acc - f.t_acc) : "");

      // No sweep reads its 128 sets in fewer cycles, and the tag comes back only after one
      if (by_fence)
        env.expect_true(look.t_acc - f.t_acc >= SWEEP_SETS,
                        $sformatf("%s round %0d: lookup accepted %0d cycles after the fence that freed its tag", mode,
                                  round, look.t_acc - f.t_acc));
      else
        env.expect_true(wait_cycles >= SWEEP_SETS,
                        $sformatf("%s round %0d: new context got a tag after %0d cycles, shorter than a sweep", mode,
                                  round, wait_cycles));
      env.expect_true(wait_cycles <= bound,
                      $sformatf("%s round %0d: lookup waited %0d cycles for a tag, bound %0d (one sweep and the hand-off)", mode, round,
                                wait_cycles, bound));
      if (loaded) begin
        int pct = load_cycles == 0 ? 0 : int'(load_valid * 100 / load_cycles);
        if (pct < valid_pct_min) valid_pct_min = pct;
      end
      env.wait_item(look);
    end

    stop = 1;
    load_on = 0;
    wait fork;
    env.drain();
    env.figure($sformatf("scrub_sweep_wait_max_%s", mode), $sformatf("%0d", wait_max));
    env.figure($sformatf("scrub_sweep_wait_min_%s", mode), $sformatf("%0d", wait_min));
    env.figure($sformatf("scrub_sweep_fence_to_accept_max_%s", mode), $sformatf("%0d", retire_max));
    if (loaded) begin
      env.figure("scrub_sweep_load_valid_pct_min", $sformatf("%0d", valid_pct_min));
      env.expect_true(valid_pct_min >= 95,
                      $sformatf("the other cores presented lookups in only %0d%% of the cycles", valid_pct_min));
    end
  endtask

  // Every local tag is held by a miss on slow memory when a new context arrives. The port must
  // retire a held tag, and that tag comes back only when its miss is answered, so the wait is the
  // holder's walk and then the tag wait bound.
  static task automatic tag_wait_slow_memory(abt_env env);
    localparam int LATENCY = 2500;
    localparam int CONTEXTS_PER_CORE = 4;
    localparam int HOLD_CYCLES = 200;
    localparam bit [11:0] OFFSET = 12'h3c8;
    abt_space spaces[$];
    abt_item looks[$];
    int cores[$];
    abt_item candidates[$];
    abt_space next;
    abt_item look;
    int free;
    int early = 0;
    int fills;
    longint start;
    longint first_answer = -1;
    longint last_answer = -1;
    longint wait_cycles;
    longint held_cycles;
    longint bound;
    longint answer_max = 0;
    // 32 misses share sixteen walk contexts, so a miss may wait for a whole walk before its own
    longint answer_limit;

    env.set_memory(100, 0, 0, 0, LATENCY);
    answer_limit = 2 * env.walk_limit();
    foreach (env.cores[c]) env.cores[c].gap_pct = 0;

    // Four fresh contexts per core, each left with one outstanding miss
    for (int c = 0; c < NCORE; c++)
      for (int j = 0; j < CONTEXTS_PER_CORE; j++) begin
        abt_space s = shared_space(env);
        abt_item it = abt_item::lookup(slice_va(SHARED_VA, (c * CONTEXTS_PER_CORE + j) % 8, 0) + OFFSET, 1'b0);
        env.put(c, abt_item::ctxw(`ABT_CSR_SATP, s.satp));
        env.put(c, it);
        start = env.now;
        while (!it.accepted && env.now - start < 1000) env.tick();
        env.expect_true(it.accepted, $sformatf("core %0d: lookup in context %0d not accepted with tags FREE", c, j));
        spaces.push_back(s);
        looks.push_back(it);
        cores.push_back(c);
      end

    start = env.now;
    free_tags(env, free);
    while (env.now < start + HOLD_CYCLES) env.tick();
    foreach (looks[i]) if (looks[i].done) early++;
    env.expect_true(free == 0, $sformatf("%0d local tags FREE with 32 contexts in use", free));
    env.expect_true(early == 0, $sformatf("testbench: %0d misses answered before the new context", early));

    // Core 0 switches, so its four contexts and the older three of every other core are unused
    foreach (looks[i])
      if (cores[i] == 0 || i % CONTEXTS_PER_CORE != CONTEXTS_PER_CORE - 1) candidates.push_back(looks[i]);

    next = shared_space(env);
    look = abt_item::lookup(slice_va(SHARED_VA, 0, 0) + OFFSET, 1'b0);
    $display("[%0d] all 32 tags held by misses, core 0 switches to a 33rd context", env.now);
    env.put(0, abt_item::ctxw(`ABT_CSR_SATP, next.satp));
    env.put(0, look);
    start = env.now;
    while (!look.accepted && env.now - start < answer_limit + TAG_WAIT_CYCLES + looks.size()) env.tick();
    spaces.push_back(next);
    looks.push_back(look);
    cores.push_back(0);
    foreach (looks[i]) env.wait_item(looks[i], int'(answer_limit));
    env.drain();

    // One answer each, as the model predicts
    foreach (looks[i]) begin
      abt_item it = looks[i];
      abt_outcome_t want = abt_tests::predict(env, cores[i], spaces[i], it.req.addr);
      if (!it.done || it.dropped) continue;
      env.expect_true(!it.rsp.hit && abt_xlate::fits(want, it.rsp),
                      $sformatf("core %0d va %h: got %s, expected a miss answered with %s", cores[i], it.req.addr,
                                rsp_str(it.rsp), outcome_str(want)));
      if (i < looks.size() - 1 && it.t_rsp - it.t_acc > answer_max) answer_max = it.t_rsp - it.t_acc;
    end
    env.expect_true(env.model.responses == looks.size(),
                    $sformatf("%0d responses to %0d lookups", env.model.responses, looks.size()));
    env.expect_true(answer_max <= answer_limit,
                    $sformatf("a miss answered %0d cycles after its accept, bound %0d", answer_max, answer_limit));
    if (!look.accepted) begin
      env.fail($sformatf("lookup in the 33rd context not accepted in %0d cycles", env.now - look.t_present));
      return;
    end

    // The retired tag is one of the unused ones, so its holder is answered within their answers
    foreach (candidates[i]) begin
      if (!candidates[i].done) continue;
      if (first_answer < 0 || candidates[i].t_rsp < first_answer) first_answer = candidates[i].t_rsp;
      if (candidates[i].t_rsp > last_answer) last_answer = candidates[i].t_rsp;
    end
    wait_cycles = look.t_acc - look.t_present;
    held_cycles = last_answer > look.t_present ? last_answer - look.t_present : 0;
    fills = fills_in(looks, look.t_present, look.t_acc);
    bound = held_cycles + TAG_WAIT_CYCLES + fills;
    $display("[%0d] lookup presented %0d, accepted %0d, waited %0d; unused holders answered from %0d to %0d", env.now,
             look.t_present, look.t_acc, wait_cycles, first_answer, last_answer);

    env.expect_true(look.t_acc > first_answer,
                    $sformatf("lookup accepted at %0d, before any miss holding a tag was answered (first at %0d)",
                              look.t_acc, first_answer));
    env.expect_true(wait_cycles >= SWEEP_SETS,
                    $sformatf("new context got a tag after %0d cycles, shorter than a sweep", wait_cycles));
    env.expect_true(wait_cycles <= bound,
                    $sformatf("lookup waited %0d cycles for a tag, bound %0d = %0d to the last answer + %0d + %0d fills",
                              wait_cycles, bound, held_cycles, TAG_WAIT_CYCLES, fills));
    env.figure($sformatf("%s_wait_cycles", env.name), $sformatf("%0d", wait_cycles));
    env.figure($sformatf("%s_wait_bound_cycles", env.name), $sformatf("%0d", bound));
    env.figure($sformatf("%s_first_holder_answer_cycles", env.name), $sformatf("%0d", first_answer - look.t_present));
    env.figure($sformatf("%s_last_holder_answer_cycles", env.name), $sformatf("%0d", last_answer - look.t_present));
    env.figure($sformatf("%s_miss_answer_max_cycles", env.name), $sformatf("%0d", answer_max));
  endtask

  // Walk answers of one slice in a window, so at most the fills that slice took then
  static function int fills_in(abt_item looks[$], longint from, longint to);
    int per_slice[8];
    bit seen[string];
    int most = 0;
    foreach (looks[i]) begin
      abt_item it = looks[i];
      string key;
      if (!it.done || it.dropped || it.rsp.hit || it.rsp.kind != `ABT_RSP_XLATE) continue;
      if (it.t_rsp < from || it.t_rsp > to + 8) continue;
      key = $sformatf("%h/%h", it.req.addr[63:12], it.t_rsp);
      if (seen.exists(key)) continue;
      seen[key] = 1;
      per_slice[it.req.addr[14:12]]++;
    end
    foreach (per_slice[k]) if (per_slice[k] > most) most = per_slice[k];
    return most;
  endfunction

  // Staggered switches after a settled, full map. The first claim gets the tag of the sweep its
  // own retirement starts, and every later claim retired its tag after that sweep began, so it
  // must wait for the next one. Cores that have not switched yet keep their slices busy.
  static task automatic staggered_claims(abt_env env, ref claim_t firsts[$], ref abt_item looks[$]);
    localparam int ROUNDS = 6;
    abt_space load = env.gen.host_space(16'h0ffe, "stagger");
    abt_space resident[$];
    int late = 0;
    for (int slice = 0; slice < NCORE; slice++)
      for (int set = 0; set < 8; set++)
        void'(env.gen.vs_map(load, slice_va(LOAD_VA, slice, set), 0, env.gen.alloc_data(4096), PAGE_FLAGS));

    for (int round = 0; round < ROUNDS; round++) begin
      int order[$];
      int spacing = 12 + 8 * (round % 4);
      longint t0;
      claim_t round_claims[NCORE];
      abt_item warm[$];

      for (int c = 1; c < NCORE; c++) env.use_space(c, load);
      fill_tags(env, 0, resident);
      env.use_space(0, load);
      for (int c = 0; c < NCORE; c++)
        for (int set = 0; set < 8; set++) begin
          abt_item it = abt_item::lookup(slice_va(LOAD_VA, c, set), 1'b0);
          warm.push_back(it);
          env.put(c, it);
        end
      foreach (warm[i]) env.wait_item(warm[i]);

      for (int c = 0; c < NCORE; c++) order.push_back(c);
      order.shuffle();
      t0 = env.now + 16;
      for (int i = 0; i < NCORE; i++) begin
        automatic int core = order[i];
        automatic longint switch_at = t0 + i * spacing;
        automatic int rank = i;
        fork
          begin
            abt_space next = shared_space(env);
            abt_item look = abt_item::lookup(slice_va(SHARED_VA, core, 0) + $urandom_range(4095), 1'b0);
            while (env.now < switch_at)
              env.put(core, abt_item::lookup(slice_va(LOAD_VA, core, $urandom_range(7)) + $urandom_range(4095), 1'b0));
            env.put(core, abt_item::ctxw(`ABT_CSR_SATP, next.satp));
            env.put(core, look);
            round_claims[rank].core = core;
            round_claims[rank].space = next;
            round_claims[rank].look = look;
            env.wait_item(look);
          end
        join_none
      end
      wait fork;

      for (int i = 0; i < NCORE; i++) begin
        abt_item first = round_claims[0].look;
        abt_item it = round_claims[i].look;
        firsts.push_back(round_claims[i]);
        looks.push_back(it);
        $display("[%0d] staggered round %0d, claim %0d on core %0d: presented %0d, accepted %0d, waited %0d", env.now,
                 round, i, round_claims[i].core, it.t_present, it.t_acc, it.t_acc - it.t_present);
        // Its retirement missed the first sweep, so it is answered after a second one
        if (i > 0 && it.t_present - first.t_present > 2 * CLAIM_SLACK) begin
          late++;
          env.expect_true(it.t_acc - first.t_acc >= SWEEP_SETS - ACCEPT_SLACK,
                          $sformatf("staggered round %0d: claim %0d accepted %0d cycles after the first, within one sweep",
                                    round, i, it.t_acc - first.t_acc));
        end
      end
    end
    env.figure("tag_claims_staggered_second_sweep", $sformatf("%0d", late));
  endtask

  // All eight cores switch between three times as many contexts as there are tags, while ASID
  // commands retire contexts that no core uses. A core waits for the answers of one context before
  // it switches again, so a retired tag has no holder but the waiting ports, as the bound assumes.
  static task automatic claims_in_order(abt_env env);
    localparam int POOL = 96;
    localparam int ROUNDS = 40;
    abt_space pool[$];
    int busy[POOL];
    bit locked[POOL];
    claim_t firsts[$];
    abt_item looks[$];
    int active;
    int commands = 0;
    int free_min = 32;
    longint wait_max = 0;
    longint allowance_max = 0;
    int stalled = 0;
    int over_bound = 0;
    int pairs = 0;
    int out_of_order = 0;
    int overlap_max = 0;

    for (int i = 0; i < POOL; i++) pool.push_back(shared_space(env));
    foreach (env.cores[c]) env.cores[c].gap_pct = 0;
    env.wait_link();
    stop = 0;
    active = NCORE;
    fork
      while (!stop) begin
        int free;
        free_tags(env, free);
        if (free < free_min) free_min = free;
      end
      while (!stop) begin
        abt_cmd_t c = '0;
        int pick = $urandom_range(POOL - 1);
        env.tick(300 + $urandom_range(500));
        if (stop) break;
        for (int k = 0; k < POOL && (busy[pick] != 0 || locked[pick]); k++) pick = (pick + 1) % POOL;
        if (busy[pick] != 0 || locked[pick]) continue;
        locked[pick] = 1;
        c.stage = `ABT_STAGE_HOST;
        c.asid_en = 1;
        c.asid = pool[pick].asid();
        abt_tests::os.shootdown(c, VIA_GLOBAL);
        commands++;
        locked[pick] = 0;
      end
    join_none
    for (int c = 0; c < NCORE; c++) begin
      automatic int core = c;
      fork
        begin
          int current = -1;
          for (int round = 0; round < ROUNDS; round++) begin
            int pick;
            abt_item switch_item;
            abt_item round_items[$];
            claim_t first;
            do pick = $urandom_range(POOL - 1); while (pick == current || locked[pick]);
            busy[pick]++;
            switch_item = abt_item::ctxw(`ABT_CSR_SATP, pool[pick].satp);
            first.core = core;
            first.space = pool[pick];
            first.look = abt_item::lookup(slice_va(SHARED_VA, $urandom_range(7), 0) + $urandom_range(4095), 1'b0);
            env.put(core, switch_item);
            env.put(core, first.look);
            round_items.push_back(first.look);
            repeat ($urandom_range(2)) begin
              abt_item it = abt_item::lookup(slice_va(SHARED_VA, $urandom_range(7), 0) + $urandom_range(4095), 1'b0);
              round_items.push_back(it);
              env.put(core, it);
            end
            firsts.push_back(first);
            env.wait_item(switch_item);
            if (current >= 0) busy[current]--;
            current = pick;
            foreach (round_items[i]) begin
              env.wait_item(round_items[i]);
              looks.push_back(round_items[i]);
            end
          end
          active--;
        end
      join_none
    end
    while (active != 0) env.tick(16);
    stop = 1;
    wait fork;
    env.drain();
    staggered_claims(env, firsts, looks);
    env.drain();

    // Every wait against the bound, with a cycle for each fill its slice took meanwhile
    foreach (firsts[i]) begin
      abt_item it = firsts[i].look;
      longint wait_cycles = it.t_acc - it.t_present;
      int allowance;
      if (!it.accepted || it.dropped) begin
        env.fail($sformatf("core %0d: first lookup in a new context never accepted", firsts[i].core));
        continue;
      end
      allowance = fills_in(looks, it.t_present, it.t_acc);
      if (wait_cycles >= STALL_MIN) stalled++;
      if (wait_cycles > wait_max) wait_max = wait_cycles;
      if (allowance > allowance_max) allowance_max = allowance;
      if (wait_cycles > TAG_WAIT_CYCLES + allowance) begin
        over_bound++;
        if (over_bound <= 4)
          env.fail($sformatf("core %0d waited %0d cycles for a tag (presented %0d), bound %0d + %0d fills", firsts[i].core,
                             wait_cycles, it.t_present, TAG_WAIT_CYCLES, allowance));
      end
    end

    // Oldest claim first, as seen in the accepts of the waiting lookups
    foreach (firsts[i]) begin
      abt_item a = firsts[i].look;
      int overlap = 1;
      if (!a.accepted || a.t_acc - a.t_present < STALL_MIN) continue;
      foreach (firsts[j]) begin
        abt_item b = firsts[j].look;
        if (j == i || !b.accepted || b.t_acc - b.t_present < STALL_MIN) continue;
        if (b.t_present <= a.t_present && b.t_acc > a.t_present) overlap++;
        if (firsts[j].core == firsts[i].core) continue;
        if (a.t_present + CLAIM_SLACK < b.t_present && b.t_present < a.t_acc) begin
          pairs++;
          if (b.t_acc + ACCEPT_SLACK < a.t_acc) begin
            out_of_order++;
            if (out_of_order <= 4)
              env.fail($sformatf("core %0d waited from %0d to %0d, core %0d from %0d to %0d: younger claim served first",
                                 firsts[i].core, a.t_present, a.t_acc, firsts[j].core, b.t_present, b.t_acc));
          end
        end
      end
      if (overlap > overlap_max) overlap_max = overlap;
    end

    env.figure("tag_claims_first_lookups", $sformatf("%0d", firsts.size()));
    env.figure("tag_claims_stalled", $sformatf("%0d", stalled));
    env.figure("tag_claims_waiting_together_max", $sformatf("%0d", overlap_max));
    env.figure("tag_claims_wait_max", $sformatf("%0d", wait_max));
    env.figure("tag_claims_fill_allowance_max", $sformatf("%0d", allowance_max));
    env.figure("tag_claims_over_bound", $sformatf("%0d", over_bound));
    env.figure("tag_claims_order_pairs", $sformatf("%0d", pairs));
    env.figure("tag_claims_out_of_order", $sformatf("%0d", out_of_order));
    env.figure("tag_claims_asid_commands", $sformatf("%0d", commands));
    env.figure("tag_claims_free_tags_min", $sformatf("%0d", free_min));
    env.expect_true(free_min == 0, $sformatf("free local tags never ran out with every core switching (minimum %0d)",
                                             free_min));
    env.expect_true(stalled >= 40, $sformatf("only %0d lookups waited for a tag", stalled));
    env.expect_true(overlap_max >= 4, $sformatf("at most %0d claims waited together", overlap_max));
    env.expect_true(pairs >= 100, $sformatf("only %0d pairs of claims to order", pairs));
  endtask
endclass
