// Directed tests for faults that the other tests let through

typedef class abt_tests;

class abt_tests_mutants;
  static abt_cmd_t seen[$];
  static bit watching;

  static task automatic watch_broadcasts(abt_env env);
    while (watching) begin
      @(negedge env.vif.clk);
      #2;
      if (!env.in_reset && env.vif.inv_valid) begin
        abt_cmd_t b = '0;
        b.stage = env.vif.inv_stage;
        b.addr_en = env.vif.inv_addr_en;
        b.asid_en = env.vif.inv_asid_en;
        b.vmid_en = env.vif.inv_vmid_en;
        b.asid = env.vif.inv_asid;
        b.vmid = env.vif.inv_vmid;
        b.vpn = env.vif.inv_vpn;
        b.pages = env.vif.inv_pages;
        seen.push_back(b);
      end
    end
  endtask

  // Global and remote commands by address, one at a time. A VS-stage broadcast carries addr_en, vpn and pages
  // zero and a HOST one carries the fields as sent.
  static task automatic l1_broadcast_fields(abt_env env);
    abt_cmd_t sent[$];
    env.wait_link();
    watching = 1;
    fork
      watch_broadcasts(env);
    join_none
    for (int i = 0; i < 24; i++) begin
      abt_cmd_t c = '0;
      c.stage = i % 3 == 0 ? `ABT_STAGE_HOST : `ABT_STAGE_VS;
      c.addr_en = 1;
      c.asid_en = $urandom_range(1);
      c.vmid_en = c.stage == `ABT_STAGE_VS && $urandom_range(1);
      c.asid = $urandom;
      c.vmid = $urandom;
      c.vpn = {$urandom, $urandom};
      c.pages = i % 2 ? $urandom_range(7) : $urandom;
      sent.push_back(c);
      abt_tests::os.shootdown(c, i % 4 == 3 ? VIA_REMOTE : VIA_GLOBAL);
    end
    env.drain();
    watching = 0;
    env.tick(2);

    env.expect_true(seen.size() == sent.size(), $sformatf("%0d broadcasts for %0d commands", seen.size(), sent.size()));
    for (int i = 0; i < seen.size() && i < sent.size(); i++) begin
      abt_cmd_t want = sent[i];
      abt_cmd_t got = seen[i];
      if (want.stage == `ABT_STAGE_VS) begin
        want.addr_en = 0;
        want.vpn = 0;
        want.pages = 0;
      end
      if (!want.asid_en) got.asid = want.asid;
      if (!want.vmid_en) got.vmid = want.vmid;
      env.expect_true(got == want, $sformatf("broadcast %s for command %s", cmd_str(seen[i]), cmd_str(sent[i])));
    end
  endtask

  // Misses to one page queued behind a compare backlog while its walk fills. They attach, so the leaf is read
  // once. In odd rounds core 0 remaps the page and fences it while they wait, and its own lookup after the
  // fence must see the new page. The backlog comes from cores 1 to 7, each with seven misses to a page of
  // its own slice, so only eight walks run and the one after the fence never waits for a context.
  static task automatic fill_compare_backlog(abt_env env);
    abt_space s = env.gen.host_space(16'd271);
    bit [63:0] base = 64'h0000_0044_0000_0000;
    abt_item warm[$];
    env.set_memory(100, 0, 0);

    // Round r uses page 8r as the target (slice 0) and page 8r + c for core c (slice c)
    for (int k = 0; k < 17 * NCORE; k++)
      void'(env.gen.vs_map(s, base + (64'(k) << 12), 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_A));
    for (int c = 0; c < NCORE; c++) begin
      env.use_space(c, s);
      env.cores[c].gap_pct = 0;
    end

    // Every core resolves its tag first, so that tag resolution does not spread the bursts out
    for (int c = 0; c < NCORE; c++) begin
      warm.push_back(abt_item::lookup(s.pages[16 * NCORE + c].va, 1'b0));
      env.put(c, warm[$]);
    end
    foreach (warm[i]) env.wait_item(warm[i]);

    for (int round = 0; round < 16; round++) begin
      abt_page_t target = s.pages[round * NCORE];
      abt_item first = abt_item::lookup(target.va, 1'b0);
      abt_item items[$];
      longint beat;
      longint start = env.now;
      env.put(0, first);
      while (!env.mem.ar_time.exists(target.leaf_pa) && env.now - start < 5000) env.tick();
      beat = env.mem.ar_time[target.leaf_pa] + MEM_LATENCY;

      env.at(beat - 12 + 4 * (round / 2));
      for (int c = 1; c < NCORE; c++) begin
        for (int j = 0; j < 7; j++) begin
          abt_item it = abt_item::lookup(s.pages[round * NCORE + c].va + 12'(64 * j), 1'b0);
          items.push_back(it);
          env.put(c, it);
        end
        items.push_back(abt_item::lookup(target.va + 12'(16 * c), 1'b0));
        env.put(c, items[$]);
      end

      if (round % 2 == 1) begin
        abt_item fence;
        abt_item after = abt_item::lookup(target.va + 12'h8, 1'b0);
        env.wait_item(first);
        abt_tests::os.remap(s, target);
        env.fence(0, `ABT_FENCE_SFENCE_VMA, 1'b1, target.va, 1'b0, 16'd0, fence);
        env.put(0, after);
        items.push_back(after);
      end
      env.wait_item(first);
      foreach (items[i]) env.wait_item(items[i]);
      if (round % 2 == 0)
        env.expect_true(env.mem.ar_count[target.leaf_pa] == 1,
                        $sformatf("round %0d: target leaf read %0d times", round, env.mem.ar_count[target.leaf_pa]));
    end
    env.drain();
  endtask
endclass
