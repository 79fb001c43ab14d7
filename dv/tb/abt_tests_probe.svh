// Address probes queued behind a fill of the same set

typedef class abt_tests;

class abt_tests_probe;
  localparam bit [63:0] BASE_VA = 64'h0000_0053_0000_0000;
  localparam int SLICE = 3;
  localparam int ROUNDS = 28;
  localparam int FLOOD = 10;
  localparam int AFTER = 4;

  static abt_item items[$];
  static int busy;
  static bit trace;

  static task automatic burst(abt_env env, int core, bit [63:0] va, int count);
    for (int i = 0; i < count; i++) begin
      abt_item it = abt_item::lookup(va + 64'(8 * i), 1'b0);
      items.push_back(it);
      env.put(core, it);
    end
    busy--;
  endtask

  static task automatic bursts(abt_env env, bit [63:0] va, int count);
    for (int c = 4; c < NCORE; c++) begin
      automatic int core = c;
      busy++;
      fork
        burst(env, core, va, count);
      join_none
    end
  endtask

  // Cores 0 and 2 miss on two pages of slice 3 in the same cycle, so the two
  // walks finish a cycle apart and the later fill queues behind the earlier
  // one. Core 1 remaps the later page and fences it by address in a cycle
  // swept around that walk's report, so its probe queues behind the fill.
  // Even rounds keep cores 4 to 7 looking the page up, so a lookup takes the
  // slot between the fill's read and write. Odd rounds leave the slice idle
  // while a sweep runs, so the scrubber takes it. Every lookup accepted after
  // the fence response must return the new page.
  static task automatic probe_behind_fill(abt_env env);
    abt_space s = env.gen.host_space(16'd91);
    abt_space spare = env.gen.host_space(16'd92);
    abt_item warm;
    int exact = 0;
    int tries = 0;
    int lag = 0;

    trace = $test$plusargs("PROBE_TRACE");
    for (int k = 0; k < 2 * ROUNDS + 1; k++)
      void'(env.gen.vs_map(s, BASE_VA + (64'(8 * k + SLICE) << 12), 0, env.gen.alloc_data(4096),
                           PTE_V | PTE_R | PTE_A));
    void'(env.gen.vs_map(spare, BASE_VA + (64'(SLICE) << 12), 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_A));
    for (int c = 0; c < NCORE; c++) begin
      env.use_space(c, c == 3 ? spare : s);
      env.cores[c].gap_pct = 0;
    end
    env.lookup(0, s.pages[2 * ROUNDS].va, 1'b0, warm);

    for (int round = 0; round < ROUNDS; round++) begin
      abt_page_t pages[2];
      abt_page_t late;
      abt_item first;
      abt_item second;
      abt_item fence;
      abt_outcome_t want;
      bit scrub_round = round % 2 == 1;
      int offset = (round / 2) % 9 - 1;
      int after = 0;
      longint start;
      longint beat;

      pages[0] = s.pages[2 * round];
      pages[1] = s.pages[2 * round + 1];
      if (scrub_round) env.lookup(3, spare.pages[0].va, 1'b0, warm);
      items.delete();
      foreach (pages[i]) env.mem.ar_time.delete(pages[i].leaf_pa);

      // two cold misses, one leaf read each
      first = abt_item::lookup(pages[0].va, 1'b0);
      second = abt_item::lookup(pages[1].va, 1'b0);
      items.push_back(first);
      items.push_back(second);
      start = env.now;
      env.put(0, first);
      env.put(2, second);
      while (!(env.mem.ar_time.exists(pages[0].leaf_pa) && env.mem.ar_time.exists(pages[1].leaf_pa)) &&
             env.now - start < 5000)
        env.tick();
      if (!(env.mem.ar_time.exists(pages[0].leaf_pa) && env.mem.ar_time.exists(pages[1].leaf_pa))) begin
        env.fail($sformatf("round %0d: leaf reads not seen", round));
        break;
      end
      late = env.mem.ar_time[pages[0].leaf_pa] > env.mem.ar_time[pages[1].leaf_pa] ? pages[0] : pages[1];
      beat = env.mem.ar_time[late.leaf_pa] + MEM_LATENCY;

      // An ASID fence on core 3 retires its tag, so a sweep runs through the window
      if (scrub_round) begin
        env.at(beat - 60);
        items.push_back(abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b0, 64'd0, 1'b1, spare.asid()));
        env.put(3, items[$]);
      end

      env.at(beat + offset - 1 - lag);
      abt_tests::os.remap(s, late);
      if (!scrub_round) bursts(env, late.va, FLOOD);

      // A fence may wait a cycle or two for the engine, so it is presented that much earlier
      env.at(beat + offset - lag);
      fence = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b1, late.va, 1'b1, s.asid());
      env.put(1, fence);
      env.wait_item(fence);
      tries++;
      if (fence.t_acc == beat + offset) exact++;
      else lag += int'(fence.t_acc - (beat + offset));
      if (lag < 0) lag = 0;

      bursts(env, late.va + 12'h400, AFTER);
      for (int i = 0; i < AFTER; i++) begin
        items.push_back(abt_item::lookup(late.va + 12'h800 + 12'(8 * i), 1'b0));
        env.put(0, items[$]);
      end
      while (busy != 0) env.tick();
      foreach (items[i]) env.wait_item(items[i]);

      want = abt_tests::predict(env, 0, s, late.va);
      if (trace) begin
        $display("round %0d: page %h beat %0d fence %0d..%0d want %h", round, late.va, beat, fence.t_acc, fence.t_rsp,
                 want.ppn);
        foreach (items[i])
          if (items[i].req.op == `ABT_OP_LOOKUP)
            $display("  %h accepted %0d answered %0d hit %0d ppn %h", items[i].req.addr, items[i].t_acc,
                     items[i].t_rsp, items[i].rsp.hit, items[i].rsp.ppn);
      end
      foreach (items[i]) begin
        abt_item it = items[i];
        if (it.req.op != `ABT_OP_LOOKUP || !it.accepted || it.t_acc <= fence.t_rsp ||
            it.req.addr[63:12] != late.va[63:12])
          continue;
        after++;
        if (it.rsp.kind != want.kind || it.rsp.kind == `ABT_RSP_XLATE && it.rsp.ppn != want.ppn)
          env.fail($sformatf("round %0d: lookup accepted in cycle %0d after the fence response (%0d) got ppn %h, expected %h",
                             round, it.t_acc, fence.t_rsp, it.rsp.ppn, want.ppn));
      end
      env.expect_true(after >= AFTER, $sformatf("round %0d: only %0d lookups accepted after the fence response", round,
                                                after));
    end

    env.figure("probe_behind_fill_exact_offsets", $sformatf("%0d of %0d", exact, tries));
    env.expect_true(exact * 4 >= tries * 3, $sformatf("only %0d of %0d fences landed on their cycle", exact, tries));
    env.drain();
  endtask
endclass
