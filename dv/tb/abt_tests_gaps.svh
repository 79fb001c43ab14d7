// Directed tests for review case R6 and the link cases of the formal models

class abt_tests_gaps;
  static bit stop;
  static int sent;

  // A fresh 4 KiB frame for a leaf of a space, guest physical for guest tables
  static function bit [55:0] frame(abt_env env, abt_space s);
    if (s.virt && s.guest_tables) return {6'd0, env.gen.pick_gpa(s.guest, `ABT_SIZE_4K)};
    return env.gen.alloc_data(4096);
  endfunction

  static function bit [63:0] leaf(bit [55:0] target);
    return make_pte(target[55:12], PTE_V | PTE_R | PTE_A);
  endfunction

  static task automatic wait_walks(abt_env env, int count, int limit);
    longint start = env.now;
    while ($countones(env.vif.walking) < count && env.now - start < limit) env.tick();
  endtask

  // A miss waits behind its core's walk cap while the leaf table of its
  // region is replaced and an ASID fence retires its tag. When it walks after
  // the acknowledge, the walk must not use the walk-cache entries of the
  // retired tag, which still point to the old table.
  static task automatic waiting_miss_after_asid_fence(abt_env env);
    abt_os os = new(env);
    env.set_memory(100, 0, 0);
    for (int c = 0; c < 3; c++) env.cores[c].gap_pct = 0;

    for (int round = 0; round < (env.gstage_en ? 2 : 1); round++) begin
      abt_space s;
      bit [63:0] va_warm = 64'h0000_0068_0000_0000;
      bit [63:0] va_wait = va_warm + 64'h1000;
      bit [55:0] old_leaf;
      bit [55:0] level1_pa;
      bit [55:0] table_addr;
      bit [55:0] table_base;
      bit [55:0] target;
      bit [55:0] spare;
      bit [1:0] kind;
      abt_item warm;
      abt_item waiting;
      abt_item fence;
      abt_item later;
      abt_outcome_t want;
      longint start;

      // Two pages in one leaf table, and six cold pages under other roots
      if (round == 0) s = env.gen.host_space(16'd431);
      else s = env.gen.guest_space(env.gen.new_guest(14'd43), 16'd432);
      void'(env.gen.vs_map(s, va_warm, 0, frame(env, s), PTE_V | PTE_R | PTE_A));
      void'(env.gen.vs_map(s, va_wait, 0, frame(env, s), PTE_V | PTE_R | PTE_A));
      for (int k = 0; k < 6; k++) void'(env.gen.vs_map(s, 64'(k + 1) << 39, 0, frame(env, s), PTE_V | PTE_R | PTE_A));
      for (int c = 0; c < 3; c++) env.use_space(c, s);

      // Walk caches warm on the shared tables
      env.lookup(0, va_warm, s.virt, warm);
      old_leaf = env.gen.vs_pte_pa(s, va_wait, 0, 1'b0);
      level1_pa = env.gen.vs_pte_pa(s, va_wait, 1, 1'b0);

      // Core 0 at its cap, then its miss to the warm region waits
      for (int k = 0; k < 6; k++) env.put(0, abt_item::lookup((64'(k + 1) << 39) + 64'h88, s.virt));
      wait_walks(env, 6, 300);
      env.expect_true($countones(env.vif.walking) == 6,
                      $sformatf("round %0d: core 0 reached %0d walks, not its cap", round, $countones(env.vif.walking)));
      waiting = abt_item::lookup(va_wait + 64'h468, s.virt);
      env.put(0, waiting);
      start = env.now;
      while (!waiting.accepted && env.now - start < 100) env.tick();
      env.tick(12);
      env.expect_true(waiting.accepted && !waiting.done && $countones(env.vif.walking) == 6,
                      $sformatf("round %0d: the miss did not wait behind the cap", round));

      // New leaf table for the region, and the old one reused for other data
      table_addr = env.gen.new_table(s);
      table_base = env.gen.table_pa(s, table_addr);
      target = frame(env, s);
      os.edit(table_base + 8 * abt_ptgen::v_index(va_wait, 0), leaf(target));
      spare = frame(env, s);
      os.edit(table_base + 8 * abt_ptgen::v_index(va_warm, 0), leaf(spare));
      os.edit(level1_pa, make_pte(table_addr[55:12], PTE_V));
      spare = frame(env, s);
      os.edit(old_leaf, leaf(spare));
      env.tick(2);

      // ASID fence from another core
      kind = s.virt ? `ABT_FENCE_HFENCE_VVMA : `ABT_FENCE_SFENCE_VMA;
      env.fence(1, kind, 1'b0, 64'd0, 1'b1, s.asid(), fence);
      env.wait_item(waiting);
      want = abt_tests::predict(env, 0, s, va_wait);
      env.figure($sformatf("waiting_miss_round%0d_after_ack_cycles", round), $sformatf("%0d", waiting.t_rsp - fence.t_rsp));
      env.expect_true(waiting.t_rsp > fence.t_rsp,
                      $sformatf("round %0d: the waiting miss answered before the fence acknowledge", round));
      env.expect_true(waiting.rsp.kind == `ABT_RSP_XLATE && waiting.rsp.ppn == want.ppn,
                      $sformatf("round %0d: waiting miss got %s, new leaf gives ppn %h", round, rsp_str(waiting.rsp),
                                want.ppn));
      env.expect_true(!env.mem.ar_count.exists(old_leaf),
                      $sformatf("round %0d: a walk read the replaced leaf table at %h", round, old_leaf));

      // After the acknowledge every core sees the new table
      env.lookup(2, va_wait + 64'h10, s.virt, later);
      env.expect_true(later.rsp.kind == `ABT_RSP_XLATE && later.rsp.ppn == want.ppn,
                      $sformatf("round %0d: lookup after the acknowledge got %s", round, rsp_str(later.rsp)));
      env.lookup(2, va_warm + 64'h10, s.virt, later);
      env.drain();
    end
  endtask

  // The remote cluster acknowledges one of two commands and resets one to
  // four cycles later, with both flit directions slowed and the acknowledge
  // wire at full speed. The acknowledged command must
  // retire before the remote SYNC, and only the other one is sent again.
  static task automatic link_ack_against_sync(abt_env env);
    abt_cmd_t c = '0;
    int resent_max = 0;
    if (!env.xlink_en) return;
    c.stage = `ABT_STAGE_HOST;
    c.asid_en = 1;
    env.wait_link();
    env.remote.tx_gap_pct = 90;
    env.remote.ready_pct = 10;

    for (int trial = 0; trial < 8; trial++) begin
      bit [1:0] resp;
      int acked;
      int received;
      longint start;
      env.remote.hold_acks = 1;
      acked = env.regs.global_acked;
      for (int i = 0; i < 2; i++) begin
        c.asid = 16'(500 + 2 * trial + i);
        env.global_cmd(c, resp);
      end
      abt_tests_cov::wait_owed(env, 2);

      // One acknowledge out, then the reset
      env.tick(20);
      env.remote.hold_acks = 0;
      env.tick();
      env.remote.hold_acks = 1;
      env.tick(trial % 4);
      received = env.remote.received;
      env.remote.restart();
      env.remote.hold_acks = 0;
      env.wait_link(6000);

      // The other command comes again after SYNC_ACK and is acknowledged
      start = env.now;
      while (env.regs.global_acked < acked + 2 && env.now - start < 4000) env.tick();
      env.tick(200);
      env.drain();
      env.expect_true(env.regs.global_acked == acked + 2,
                      $sformatf("trial %0d: %0d of 2 commands acknowledged by the remote cluster", trial,
                                env.regs.global_acked - acked));
      env.expect_true(env.remote.received - received == 1,
                      $sformatf("trial %0d: %0d commands sent again after the remote reset, expected 1", trial,
                                env.remote.received - received));
      if (env.remote.received - received > resent_max) resent_max = env.remote.received - received;
    end
    env.figure("link_ack_against_sync_resent_max", $sformatf("%0d", resent_max));
    abt_tests::check_all_registers(env);
  endtask

  // One side resets, then the other 20 to 900 cycles later, so that the
  // first SYNC lands in the other side's drain. Traffic runs throughout.
  static task automatic link_staggered_resets(abt_env env);
    abt_world w = abt_tests::load_world(env, 16);
    int gaps[] = '{20, 60, 150, 300, 500, 700, 900};
    longint sync_worst = 0;
    if (!env.xlink_en) return;
    stop = 0;
    sent = 0;
    env.wait_link();
    for (int c = 0; c < 4; c++) begin
      automatic int core = c;
      fork
        while (!stop) abt_tests::traffic(env, w, core, 40, 5, 10, env.gstage_en, 1);
      join_none
    end
    fork
      while (!stop) begin
        if (env.remote.commands.size() < 2) begin
          env.remote.send(abt_tests::random_command(w));
          sent++;
        end
        env.tick(20 + $urandom_range(40));
      end
    join_none

    for (int order = 0; order < 2; order++) begin
      foreach (gaps[i]) begin
        longint last;
        bit [1:0] resp;
        env.tick(200 + $urandom_range(200));
        env.global_cmd(abt_tests::random_command(w), resp);
        if (order == 0) begin
          env.reset_block(2 + i % 3);
          env.tick(gaps[i]);
          while (env.remote.tx_busy) env.tick();
          env.remote.restart();
        end else begin
          while (env.remote.tx_busy) env.tick();
          env.remote.restart();
          env.tick(gaps[i]);
          env.reset_block(2 + i % 3);
        end
        last = env.now;
        env.wait_link(6000);
        if (env.now - last > sync_worst) sync_worst = env.now - last;
      end
    end
    env.tick(1000);
    stop = 1;
    env.wait_link(6000);
    env.drain();
    env.figure("link_staggered_sync_worst_cycles", $sformatf("%0d", sync_worst));
    env.figure("link_staggered_remote_commands_sent", $sformatf("%0d", sent));
    env.figure("link_staggered_remote_commands_acked", $sformatf("%0d", env.remote.acked_count));
    env.expect_true(env.remote.acked_count > 20, $sformatf("only %0d remote commands acknowledged",
                                                        env.remote.acked_count));
    abt_tests::check_all_registers(env);
  endtask
endclass
