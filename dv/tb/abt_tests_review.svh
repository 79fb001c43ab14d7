// Directed tests for plan review cases, response slots, link restart and register corners

typedef class abt_tests;

class abt_tests_review;
  static bit stop;
  static bit irq_seen[longint];
  static int flits_first_cycle;

  // Common helpers

  // Present a lookup or other request on a core in an exact cycle (the core must be idle)
  static task automatic present(abt_env env, int core, abt_item it, longint cycle);
    env.at(cycle);
    env.put(core, it);
  endtask

  static task automatic wait_address(abt_env env, bit [55:0] pa, int limit, output longint t_ar);
    longint start = env.now;
    while (!env.mem.ar_time.exists(pa) && env.now - start < limit) env.tick();
    t_ar = env.mem.ar_time.exists(pa) ? env.mem.ar_time[pa] : -1;
  endtask

  // irq as seen in every cycle, sampled after the environment has sampled that cycle
  static task automatic watch_irq(abt_env env);
    forever begin
      @(negedge env.vif.clk);
      #2;
      irq_seen[env.now] = env.vif.irq;
    end
  endtask

  static function longint irq_edge(longint from, bit level, longint limit);
    for (longint t = from; t < from + limit; t++) if (irq_seen.exists(t) && irq_seen[t] == level) return t;
    return -1;
  endfunction

  // Hand a write to the AXI4-Lite driver with fixed AW and W valid delays (1 = next cycle)
  static task automatic start_write(abt_env env, abt_axil_txn t, bit [11:0] addr, bit [31:0] data, int aw_wait,
                                    int w_wait, bit check = 1);
    while (env.axil.wr != null || env.axil.writes.size() != 0) env.tick();
    t.write = 1;
    t.addr = addr;
    t.data = data;
    t.check = check;
    t.t_start = env.now;
    env.axil.wr = t;
    env.axil.aw_done = 0;
    env.axil.w_done = 0;
    env.axil.aw_delay = aw_wait;
    env.axil.w_delay = w_wait;
  endtask

  static task automatic start_read(abt_env env, abt_axil_txn t, bit [11:0] addr, int ar_wait, bit check = 1);
    while (env.axil.rd != null || env.axil.reads.size() != 0) env.tick();
    t.write = 0;
    t.addr = addr;
    t.check = check;
    t.t_start = env.now;
    env.axil.rd = t;
    env.axil.ar_done = 0;
    env.axil.ar_delay = ar_wait;
  endtask

  static function abt_space same_tables(abt_space base, bit [15:0] asid);
    abt_space s = new();
    s.name = $sformatf("%s.asid%0d", base.name, asid);
    s.virt = base.virt;
    s.guest = base.guest;
    s.guest_tables = base.guest_tables;
    s.hgatp = base.hgatp;
    s.root = base.root;
    s.satp = base.virt ? 64'd0 : make_atp(`ABT_MODE_SV48, asid, base.root[55:12]);
    s.vsatp = base.virt ? make_atp(`ABT_MODE_SV48, asid, base.root[55:12]) : 64'd0;
    s.pages = base.pages;
    return s;
  endfunction

  // R1: misses from a third core swept over the last answering cycle of a walk, while four other
  // cores keep every walk context busy so that a freed context is handed on at once
  static task automatic attach_on_context_free(abt_env env);
    abt_space s = env.gen.host_space(16'd301);
    abt_space busy = env.gen.host_space(16'd302);
    int settle = 8;
    int attached = 0;
    int hit_late = 0;
    int rounds = 28;
    env.max_cycles = 1000000;
    env.set_memory(100, 0, 0);
    for (int k = 0; k < rounds; k++)
      void'(env.gen.vs_map(s, 64'h0000_0044_0000_0000 + (64'(k) << 22) + (64'h70 << 15) + (64'(k % 8) << 12), 0,
                           env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_A));
    for (int i = 0; i < 4096; i++)
      void'(env.gen.vs_map(busy, 64'h0000_0045_0000_0000 + (64'(i) << 12), 0, env.gen.alloc_data(4096),
                           PTE_V | PTE_R | PTE_A));
    for (int c = 0; c < NCORE; c++) begin
      env.use_space(c, c < 4 ? s : busy);
      env.cores[c].gap_pct = 0;
    end
    stop = 0;
    for (int c = 4; c < NCORE; c++) begin
      automatic int core = c;
      fork
        for (int i = 0; !stop; i++) env.put(core, abt_item::lookup(busy.pages[(core - 4) * 1024 + i % 1024].va, 1'b0));
      join_none
    end
    env.tick(400);

    for (int k = 0; k < rounds; k++) begin
      abt_page_t p = s.pages[k];
      int d = k % 14 - 6;
      abt_item first[$];
      abt_item late = abt_item::lookup(p.va + 12'h3c8, 1'b0);
      longint t_ar;
      longint beat;
      env.mem.ar_time.delete(p.leaf_pa);
      env.mem.ar_count.delete(p.leaf_pa);
      for (int c = 0; c < 3; c++) begin
        abt_item it = abt_item::lookup(p.va + 12'(16 * c), 1'b0);
        first.push_back(it);
        env.put(c, it);
      end
      wait_address(env, p.leaf_pa, 20000, t_ar);
      if (t_ar < 0) begin
        env.fail($sformatf("round %0d: the walk of %h never read its leaf", k, p.va));
        break;
      end
      beat = t_ar + MEM_LATENCY;
      // The late miss is compared in the miss table three cycles after its accept
      present(env, 3, late, beat + settle + d - 3);
      foreach (first[i]) env.wait_item(first[i]);
      env.wait_item(late);
      settle = int'(first[0].t_rsp - beat);
      if (late.rsp.hit) hit_late++;
      else attached++;
      env.expect_true(env.mem.ar_count[p.leaf_pa] == 1,
                      $sformatf("round %0d: leaf of %h read %0d times (late miss accepted %0d cycles after the beat)",
                                k, p.va, env.mem.ar_count[p.leaf_pa], late.t_acc - beat));
    end
    stop = 1;
    env.drain();
    env.figure("attach_on_context_free_late_attached", $sformatf("%0d", attached));
    env.figure("attach_on_context_free_late_hit", $sformatf("%0d", hit_late));
    env.figure("attach_on_context_free_reads_in_flight_max", $sformatf("%0d", env.mem.max_inflight));
    env.expect_true(attached > 0 && hit_late > 0,
                    $sformatf("late misses did not straddle the fill (%0d attached, %0d hit)", attached, hit_late));
    env.expect_true(env.mem.max_inflight == 16, $sformatf("only %0d walks were ever in flight", env.mem.max_inflight));
  endtask

  // R15: a VS-stage VA fence swept over the cycle in which the first walks of a split guest
  // superpage register their result
  static task automatic split_in_scope_cycle(abt_env env);
    abt_guest g;
    abt_space base;
    abt_space vsbare;
    bit [63:0] va = 64'h0000_0078_0020_0000;
    bit [49:0] targets[2] = '{50'h1_8000_0000, 50'h1_c000_0000};
    bit [55:0] leaf_pa;
    int current = 0;
    int exact = 0;
    int tries = 0;
    int lag = 0;
    int last_read = 0;
    if (!env.gstage_en) return;
    env.set_memory(100, 0, 0);
    g = env.gen.new_guest(14'd311);
    base = env.gen.guest_space(g, 16'd1);
    vsbare = env.gen.guest_space_vsbare(g);
    void'(env.gen.vs_map(base, va, 1, {6'd0, targets[0]}, PTE_V | PTE_R | PTE_A));
    leaf_pa = base.pages[0].leaf_pa;
    for (int c = 0; c < 5; c++) env.cores[c].gap_pct = 0;
    env.use_space(1, vsbare);
    env.ctxw(4, `ABT_CSR_HGATP, g.hgatp);

    for (int round = 0; round < 21; round++) begin
      int d = round % 21 - 6;
      abt_space s = same_tables(base, 16'(40 + round));
      int piece_a = (37 * round + 5) % 512;
      int piece_b = (piece_a + 129) % 512;
      int piece_f = (piece_a + 300) % 512;
      abt_item a = abt_item::lookup(va + 64'(piece_a) * 4096 + 12'h018, 1'b1);
      abt_item b = abt_item::lookup(va + 64'(piece_b) * 4096 + 12'h028, 1'b1);
      abt_item f;
      abt_item it;
      abt_item after[$];
      longint t_ar;
      longint beat;
      longint target;
      int pieces[7];
      bit [55:0] g_leaf = env.gen.g_pte_pa(g, targets[current] + 50'(piece_a) * 4096, 0, 1'b0);

      // G-stage leaves of both final GPAs warm, so the VS leaf is the last read of each walk
      env.lookup(1, {14'd0, targets[current] + 50'(piece_a) * 4096}, 1'b1, it);
      env.lookup(1, {14'd0, targets[current] + 50'(piece_b) * 4096}, 1'b1, it);
      env.use_space(0, s);
      env.use_space(2, s);
      env.mem.ar_time.delete(leaf_pa);
      env.put(0, a);
      env.put(2, b);
      env.mem.ar_time.delete(g_leaf);
      wait_address(env, leaf_pa, 20000, t_ar);
      if (t_ar < 0) begin
        env.fail($sformatf("round %0d: the split walk never read its VS leaf", round));
        break;
      end
      beat = t_ar + MEM_LATENCY;
      target = beat + d;
      env.at(target - 1 - lag);
      current = 1 - current;
      abt_tests::os.edit(leaf_pa, make_pte(44'(targets[current] >> 12), PTE_V | PTE_R | PTE_A));
      f = abt_item::fence(`ABT_FENCE_HFENCE_VVMA, 1'b1, va + 64'(piece_f) * 4096, 1'b1, s.asid());
      present(env, 4, f, target - lag);
      env.wait_item(f);
      env.wait_item(a);
      env.wait_item(b);
      if (!env.mem.ar_time.exists(g_leaf)) last_read++;
      tries++;
      if (f.t_acc == target) exact++;
      else lag += int'(f.t_acc - target);
      if (lag < 0) lag = 0;

      // Every piece looked up after the acknowledge must use the new leaf
      pieces = '{piece_a, piece_b, piece_f, (piece_a + 1) % 512, (piece_b + 16) % 512, 0, 511};
      foreach (pieces[i]) begin
        abt_item look = abt_item::lookup(va + 64'(pieces[i]) * 4096 + 12'h100, 1'b1);
        after.push_back(look);
        env.put(i % 2 == 0 ? 0 : 2, look);
      end
      foreach (after[i]) env.wait_item(after[i]);
      foreach (after[i])
        env.expect_true(after[i].t_acc > f.t_rsp, $sformatf("round %0d: check lookup accepted before the fence", round));
    end
    env.figure("split_in_scope_cycle_exact_offsets", $sformatf("%0d of %0d", exact, tries));
    env.figure("split_in_scope_cycle_vs_leaf_last_read", $sformatf("%0d of %0d", last_read, tries));
    env.expect_true(last_read * 4 >= tries * 3,
                    $sformatf("the VS leaf was the last read of the walk in only %0d of %0d rounds", last_read, tries));
    env.expect_true(exact * 4 >= tries * 3, $sformatf("only %0d of %0d fences landed on their cycle", exact, tries));
    env.drain();
  endtask

  // A fence response timed onto a walk answer of the same core, while that core issues a hit in
  // every cycle it can
  static task automatic response_slot_contention(abt_env env);
    abt_space s = env.gen.host_space(16'd321);
    abt_space other = env.gen.host_space(16'd322);
    abt_item specials[$];
    int settle = 8;
    int fence_latency = 12;
    int lag = 0;
    int close = 0;
    int fence_first = 0;
    int rounds = 24;
    int hits_before;
    env.set_memory(100, 0, 0);
    for (int i = 0; i < 16; i++)
      void'(env.gen.vs_map(s, 64'h0000_0046_0000_0000 + (64'(i) << 12), 0, env.gen.alloc_data(4096),
                           PTE_V | PTE_R | PTE_A));
    for (int k = 0; k < rounds; k++)
      void'(env.gen.vs_map(s, 64'h0000_0047_0000_0000 + (64'(k) << 22), 0, env.gen.alloc_data(4096),
                           PTE_V | PTE_R | PTE_A));
    env.cores[0].gap_pct = 0;
    env.cores[1].gap_pct = 0;
    env.use_space(0, s);
    env.use_space(1, s);
    for (int i = 0; i < 16; i++) begin
      abt_item it;
      env.lookup(0, s.pages[i].va, 1'b0, it);
    end
    hits_before = env.model.hits;

    // Core 0 keeps its request queue full of hits, with the test's own requests slipped in
    stop = 0;
    fork
      for (int i = 0; !stop; i++) begin
        if (specials.size() != 0) env.put(0, specials.pop_front());
        else env.put(0, abt_item::lookup(s.pages[i % 16].va + 12'(8 * (i % 64)), 1'b0));
      end
    join_none

    for (int k = 0; k < rounds; k++) begin
      abt_page_t p = s.pages[16 + k];
      int d = k % 8 - 3;
      abt_item miss = abt_item::lookup(p.va + 12'h040, 1'b0);
      abt_item twin = abt_item::lookup(p.va + 12'h080, 1'b0);
      abt_item f = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b1, other.pick_va() | 64'h0000_0049_0000_0000, 1'b1,
                                   16'h7777);
      longint t_ar;
      longint target;
      specials.push_back(miss);
      env.put(1, twin);
      wait_address(env, p.leaf_pa, 20000, t_ar);
      if (t_ar < 0) begin
        env.fail($sformatf("round %0d: the walk never read its leaf", k));
        break;
      end
      // Aim the fence response at the walk answer plus d
      target = t_ar + MEM_LATENCY + settle + d;
      env.at(target - fence_latency - lag);
      specials.push_back(f);
      env.wait_item(f);
      env.wait_item(miss);
      env.wait_item(twin);
      settle = int'(miss.t_rsp - t_ar - MEM_LATENCY);
      fence_latency = int'(f.t_rsp - f.t_acc);
      lag += int'(f.t_rsp - target);
      if (lag < 0) lag = 0;
      if (f.t_rsp - miss.t_rsp <= 2 && miss.t_rsp - f.t_rsp <= 2) close++;
      if (f.t_rsp < miss.t_rsp && miss.t_rsp - f.t_rsp <= 2) fence_first++;
      env.expect_true(miss.rsp.kind == `ABT_RSP_XLATE && !miss.rsp.hit, $sformatf("round %0d: miss answered %s", k,
                                                                              rsp_str(miss.rsp)));
    end
    stop = 1;
    env.drain();
    env.figure("response_slot_fence_near_walk_answer", $sformatf("%0d of %0d", close, rounds));
    env.figure("response_slot_fence_just_before_walk_answer", $sformatf("%0d", fence_first));
    env.figure("response_slot_hits", $sformatf("%0d", env.model.hits - hits_before));
    env.expect_true(close >= rounds / 4, $sformatf("fence response near the walk answer in only %0d rounds", close));
    env.expect_true(env.model.hits - hits_before > 500, "too few hits while walk and fence responses waited");
  endtask

  // Four covering fences restart a walk; the fifth covering command, sent by each source in turn,
  // is not accepted until the walk has answered
  static task automatic protected_walk_holdoff(abt_env env);
    abt_space s = env.gen.host_space(16'd331);
    bit [63:0] fence_va = 64'h0000_0050_0000_0000;
    env.set_memory(100, 0, 0);
    void'(env.gen.vs_map(s, fence_va, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_A));
    for (int via = 0; via < 3; via++)
      void'(env.gen.vs_map(s, 64'h0000_0051_0000_0000 + (64'(via) << 39), 0, env.gen.alloc_data(4096),
                           PTE_V | PTE_R | PTE_A));
    for (int c = 0; c < 3; c++) begin
      env.use_space(c, s);
      env.cores[c].gap_pct = 0;
    end
    if (env.xlink_en) env.wait_link();

    for (int via = VIA_FENCE; via <= VIA_REMOTE; via++) begin
      abt_page_t p = s.pages[1 + via];
      abt_item look = abt_item::lookup(p.va + 12'h230, 1'b0);
      abt_cmd_t c = '0;
      abt_item fifth;
      abt_sd_rec rec;
      longint presented;
      longint accepted = -1;
      int reads = env.mem.reads;
      int log_size;
      if (via == VIA_REMOTE && !env.xlink_en) break;
      c.stage = `ABT_STAGE_HOST;
      c.addr_en = 1;
      c.asid_en = 1;
      c.asid = s.asid();
      c.vpn = fence_va[49:12];
      env.put(0, look);
      env.tick(30);
      for (int n = 0; n < 4; n++) begin
        abt_item f;
        env.fence(1, `ABT_FENCE_SFENCE_VMA, 1'b1, fence_va, 1'b1, s.asid(), f);
        env.tick(25);
      end
      env.expect_true(!look.done, $sformatf("source %0d: the walk answered before its fourth restart", via));

      // The fifth covering command
      log_size = env.model.xlate.log.size();
      presented = env.now;
      case (via)
        VIA_FENCE: begin
          fifth = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b1, fence_va, 1'b1, s.asid());
          env.put(2, fifth);
        end
        VIA_GLOBAL: begin
          bit [1:0] resp;
          env.global_cmd(c, resp);
          presented = env.now;
        end
        default: env.remote.send(c);
      endcase
      env.wait_item(look);
      for (int i = 0; i < 600 && accepted < 0; i++) begin
        for (int k = log_size; k < env.model.xlate.log.size(); k++) begin
          rec = env.model.xlate.log[k];
          if (rec.source == via && (via != VIA_GLOBAL || rec.dequeued)) accepted = rec.t_acc;
        end
        if (accepted < 0) env.tick();
      end
      env.figure($sformatf("protected_walk_holdoff_source%0d_wait_cycles", via), $sformatf("%0d", accepted - presented));
      env.figure($sformatf("protected_walk_holdoff_source%0d_walk_reads", via), $sformatf("%0d", env.mem.reads - reads));
      env.expect_true(accepted >= 0, $sformatf("source %0d: the fifth command was never accepted", via));
      env.expect_true(look.rsp.kind == `ABT_RSP_XLATE, $sformatf("source %0d: protected miss answered %s", via,
                                                              rsp_str(look.rsp)));
      // The walk answers inside the block a few cycles before its response is valid at the port
      env.expect_true(accepted >= look.t_rsp - 4,
                      $sformatf("source %0d: covering command accepted at %0d, the protected walk answered at %0d",
                                via, accepted, look.t_rsp));
      env.expect_true(look.t_rsp > presented + 5,
                      $sformatf("source %0d: the walk answered %0d cycles after the fifth command was sent", via,
                                look.t_rsp - presented));
      env.drain();
    end
    env.drain();
  endtask

  // Link restart with resets of the block and of the remote cluster during the SYNC exchange, and
  // an access on every port in the first cycle after each block reset
  static task automatic first_cycle_reset(abt_env env, int cycles, bit remote_too = 0);
    abt_item look = abt_item::lookup(64'h0000_0000_2345_6789, 1'b0);
    abt_item write = abt_item::ctxw(`ABT_CSR_VSATP, 64'h0);
    abt_axil_txn rd = new();
    abt_axil_txn wr = new();
    bit flit_waiting;
    env.reset_left = cycles;
    env.tick(1);
    if (remote_too) env.remote.restart();
    env.put(5, look);
    env.put(6, write);
    rd.addr = env.regs.REG_ID;
    wr.write = 1;
    wr.addr = env.regs.REG_CMD_VMID;
    wr.data = 32'h0123;
    env.axil.reads.push_back(rd);
    env.axil.writes.push_back(wr);
    while (env.reset_left > 1) env.tick();
    flit_waiting = env.remote.tx_busy;
    env.wait_reset_done();
    env.wait_item(look);
    while (!rd.done || !wr.done) env.tick();
    env.expect_true(look.t_acc == env.reset_end, "lookup not accepted in the first cycle after reset");
    env.expect_true(look.rsp.hit && look.rsp.ppn == 44'h2_3456 && look.t_rsp == env.reset_end + 3,
                    "first lookup after reset not answered locally in three cycles");
    env.expect_true(write.t_acc == env.reset_end, "context write not accepted in the first cycle after reset");
    env.expect_true(rd.t_addr == env.reset_end && rd.data == env.regs.ID_VALUE,
                    "register read in the first cycle after reset");
    env.expect_true(wr.t_addr == env.reset_end, "register write not accepted in the first cycle after reset");
    if (flit_waiting) flits_first_cycle++;
    if (flit_waiting)
      env.expect_true(env.remote.first_flit_after_reset == env.reset_end,
                      "inbound flit not taken in the first cycle after reset");
  endtask

  static task automatic wait_block_sync(abt_env env);
    longint start = env.now;
    while (!env.remote.block_sync_seen && env.now - start < 3000) env.tick();
    if (!env.remote.block_sync_seen) env.fail("the block never sent SYNC after its reset");
  endtask

  static task automatic reset_during_sync(abt_env env);
    abt_world w = abt_tests::load_world(env, 16);
    int sent = 0;
    if (!env.xlink_en) return;
    for (int c = 5; c < 7; c++) env.cores[c].gap_pct = 0;
    env.axil.delay_max = 0;
    env.remote.tx_gap_pct = 0;
    env.wait_link();
    stop = 0;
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

    // Block reset mid-traffic, then again k cycles after its SYNC went out
    for (int k = 0; k < 6; k++) begin
      env.tick(200 + $urandom_range(200));
      first_cycle_reset(env, 1 + k % 3);
      wait_block_sync(env);
      env.tick(k == 5 ? 8 : k);
      first_cycle_reset(env, 2 + k % 4);
      env.wait_link();
    end

    // The remote cluster resets while the block waits for SYNC_ACK
    for (int k = 0; k < 3; k++) begin
      env.tick(300);
      first_cycle_reset(env, 3);
      wait_block_sync(env);
      env.tick(k);
      env.remote.restart();
      env.wait_link(4000);
    end

    // Both sides reset together, and the block resets again while it drains
    first_cycle_reset(env, 4, 1);
    env.tick(500);
    first_cycle_reset(env, 2);
    env.wait_link(4000);

    // The remote cluster resets with commands outstanding both ways
    env.remote.hold_acks = 1;
    for (int k = 0; k < 3; k++) begin
      bit [1:0] resp;
      env.global_cmd(abt_tests::random_command(w), resp);
    end
    env.tick(100);
    env.remote.restart();
    env.remote.hold_acks = 0;
    env.wait_link(4000);
    env.tick(2000);
    stop = 1;
    env.wait_link(4000);
    env.drain();
    env.figure("reset_during_sync_resets", $sformatf("%0d", env.resets));
    env.figure("reset_during_sync_remote_commands_sent", $sformatf("%0d", sent));
    env.figure("reset_during_sync_remote_commands_acked", $sformatf("%0d", env.remote.acked_count));
    env.figure("reset_during_sync_remote_restarts", $sformatf("%0d", env.remote.restarts));
    env.figure("reset_during_sync_flits_in_first_cycle", $sformatf("%0d", flits_first_cycle));
    env.expect_true(env.remote.acked_count > 20, $sformatf("only %0d remote commands acknowledged",
                                                        env.remote.acked_count));
    abt_tests::check_all_registers(env);
  endtask

  // Every ready and valid output held low through resets of one to ten cycles under traffic
  static task automatic reset_outputs_low(abt_env env);
    abt_world w = abt_tests::load_world(env, 24);
    int checked = 0;
    string bad = "";
    env.set_memory(80, 20, 1);
    stop = 0;
    fork
      forever begin
        @(negedge env.vif.clk);
        #2;
        if (!env.vif.rst_n) begin
          checked++;
          if (env.vif.req_ready != 0 || env.vif.awready || env.vif.wready || env.vif.lar_ready || env.vif.rx_ready ||
              env.vif.rready)
            bad = $sformatf("ready high in reset at %0d: core %b aw %b w %b ar %b link %b r %b", env.now,
                            env.vif.req_ready, env.vif.awready, env.vif.wready, env.vif.lar_ready, env.vif.rx_ready,
                            env.vif.rready);
          // Valid outputs are flops, so they are checked from the first reset edge on
          if (env.check_outputs && (env.vif.rsp_valid != 0 || env.vif.inv_valid || env.vif.arvalid ||
                                    env.vif.bvalid || env.vif.lr_valid || env.vif.tx_valid ||
                                    env.vif.tx_ack_valid || env.vif.irq))
            bad = $sformatf("valid high in reset at %0d: rsp %b inv %b ar %b b %b r %b link %b ack %b irq %b",
                            env.now, env.vif.rsp_valid, env.vif.inv_valid, env.vif.arvalid, env.vif.bvalid,
                            env.vif.lr_valid, env.vif.tx_valid, env.vif.tx_ack_valid, env.vif.irq);
        end
      end
    join_none
    // Core 7 is left to the OS agent, whose fences rewrite that core's hgatp
    fork
      abt_tests::run_traffic(env, w, 400, 10, 20, env.gstage_en, 1, NCORE - 1);
      abt_tests::os.run(w, 15, 300);
      for (int i = 0; i < 8; i++) begin
        env.tick(600 + $urandom_range(1500));
        env.reset_block(1 + i % 10 + (i == 7 ? 20 : 0));
      end
    join
    env.drain();
    env.figure("reset_outputs_low_cycles_checked", $sformatf("%0d", checked));
    env.expect_true(bad == "", bad);
    env.expect_true(checked >= 50, $sformatf("only %0d reset cycles checked", checked));
  endtask

  // W1C clear of IRQ_STATUS and CTXW_STATUS in the cycles around a new event
  static task automatic w1c_trial(abt_env env, bit [11:0] reg_addr, int bit_index, abt_item trigger, int set_delay,
                                  int clear_delay, int delta, output int actual, output bit seen);
    abt_axil_txn t = new();
    bit [31:0] data;
    bit [1:0] resp;
    abt_item it;
    longint start;
    it = copy_event(trigger);
    env.put(0, it);
    env.wait_item(it);
    env.tick(8);
    start = env.now + 10;
    fork
      begin
        env.at(start);
        start_write(env, t, reg_addr, 32'd1 << bit_index, 1, 1);
      end
      begin
        abt_item e = copy_event(trigger);
        present(env, 0, e, start + clear_delay + delta - set_delay);
        env.wait_item(e);
        trigger = e;
      end
    join
    while (!t.done) env.tick();
    env.tick(8);
    actual = int'((trigger.t_acc + set_delay) - (t.t_addr + clear_delay));
    env.reg_read(reg_addr, data, resp, 1'b0);
    seen = data[bit_index];
    env.reg_write(env.regs.REG_IRQ_STATUS, 32'h1f, resp);
    env.reg_write(env.regs.REG_CTXW_STATUS, 32'hff, resp);
  endtask

  static function abt_item copy_event(abt_item trigger);
    if (trigger.req.op == `ABT_OP_LOOKUP) return abt_item::lookup(trigger.req.addr, 1'b0);
    return abt_item::ctxw(trigger.req.kind, trigger.req.addr);
  endfunction

  static task automatic reg_w1c_set_wins(abt_env env);
    abt_space s = env.gen.host_space(16'd341);
    abt_item causes[2];
    int cause_bits[2] = '{4, 1};
    bit [1:0] resp;
    env.axil.delay_max = 0;
    env.axil.ready_pct = 100;
    env.cores[0].gap_pct = 0;
    env.use_space(0, s);
    causes[0] = abt_item::ctxw(`ABT_CSR_SATP, {4'd8, s.satp[59:0]});
    causes[1] = abt_item::lookup(64'h0000_8000_0000_0000, 1'b0);
    fork
      watch_irq(env);
    join_none
    env.reg_write(env.regs.REG_IRQ_STATUS, 32'h1f, resp);
    foreach (causes[k]) begin
      int set_delay;
      int clear_delay;
      longint edge_at;
      abt_item e;
      abt_axil_txn t = new();
      int outcome[int];
      env.reg_write(env.regs.REG_IRQ_ENABLE, 32'd1 << cause_bits[k], resp);
      env.tick(4);

      // Cycle in which the event sets the bit, from the rise of irq one cycle later
      e = copy_event(causes[k]);
      present(env, 0, e, env.now + 3);
      env.wait_item(e);
      env.tick(8);
      edge_at = irq_edge(e.t_acc, 1'b1, 20);
      set_delay = int'(edge_at - 1 - e.t_acc);

      // Cycle in which a clearing write takes effect, from the fall of irq
      env.at(env.now + 2);
      start_write(env, t, env.regs.REG_IRQ_STATUS, 32'd1 << cause_bits[k], 1, 1);
      while (!t.done) env.tick();
      env.tick(4);
      edge_at = irq_edge(t.t_addr, 1'b0, 20);
      clear_delay = int'(edge_at - 1 - t.t_addr);
      env.figure($sformatf("w1c_bit%0d_set_delay", cause_bits[k]), $sformatf("%0d", set_delay));
      env.figure($sformatf("w1c_bit%0d_clear_delay", cause_bits[k]), $sformatf("%0d", clear_delay));
      if (set_delay < 0 || clear_delay < 0) begin
        env.fail($sformatf("IRQ_STATUS[%0d]: irq never showed the event or the clear", cause_bits[k]));
        continue;
      end

      // Event before, in and after the clearing cycle: the bit is set exactly when the event is not earlier
      for (int delta = -3; delta <= 3; delta++) begin
        int actual;
        bit seen;
        w1c_trial(env, env.regs.REG_IRQ_STATUS, cause_bits[k], causes[k], set_delay, clear_delay, delta, actual, seen);
        outcome[actual] = seen;
        env.expect_true(seen == (actual >= 0),
                        $sformatf("IRQ_STATUS[%0d] reads %0d with the event %0d cycles after the clearing cycle",
                                  cause_bits[k], seen, actual));
      end
      env.expect_true(outcome.exists(0), $sformatf("IRQ_STATUS[%0d]: no trial met the clearing cycle", cause_bits[k]));
      begin
        string line = "";
        foreach (outcome[i]) line = {line, $sformatf(" %0d:%0d", i, outcome[i])};
        env.figure($sformatf("w1c_bit%0d_offset_to_bit", cause_bits[k]), line);
      end

      // CTXW_STATUS has no irq to time it by, so its set and clear are taken as those of IRQ_STATUS[4]
      if (cause_bits[k] == 4) begin
        bit last = 0;
        for (int delta = -3; delta <= 3; delta++) begin
          int actual;
          bit seen;
          w1c_trial(env, env.regs.REG_CTXW_STATUS, 0, causes[k], set_delay, clear_delay, delta, actual, seen);
          env.expect_true(!(last && !seen), "CTXW_STATUS[0]: a later event left the bit clear");
          if (actual <= -2 || actual >= 1)
            env.expect_true(seen == (actual >= 0),
                            $sformatf("CTXW_STATUS[0] reads %0d with the event %0d cycles after the clearing cycle",
                                      seen, actual));
          last = seen;
        end
      end
    end
    env.reg_write(env.regs.REG_IRQ_ENABLE, 32'd0, resp);
    env.drain();
    abt_tests::check_all_registers(env);
  endtask

  // DONE_COUNT with early and late remote acknowledges and across a restart of the remote cluster
  static task automatic push_commands(abt_env env, int count, ref int pushed);
    for (int i = 0; i < count; i++) begin
      abt_cmd_t c = '0;
      bit [1:0] resp;
      c.stage = `ABT_STAGE_HOST;
      c.asid_en = 1;
      c.asid = 16'(900 + pushed);
      env.global_cmd(c, resp);
      env.expect_true(resp == `ABT_AXI_RESP_OKAY, "push refused");
      pushed++;
    end
  endtask

  static task automatic wait_local_done(abt_env env, int count);
    longint start = env.now;
    while (env.model.global_local_done < count && env.now - start < 5000) env.tick();
    env.expect_true(env.model.global_local_done >= count, $sformatf("only %0d of %0d global commands done locally",
                                                                 env.model.global_local_done, count));
  endtask

  static task automatic reg_done_count(abt_env env);
    int pushed = 0;
    bit [31:0] data;
    bit [1:0] resp;
    bit [31:0] last = 0;
    int polls = 0;
    int steps_seen = 0;
    env.reg_write(env.regs.REG_IRQ_ENABLE, 32'h1, resp);
    env.wait_link();
    stop = 0;
    fork
      while (!stop) begin
        bit [31:0] value;
        bit [1:0] r;
        abt_axil_txn t = new();
        t.addr = env.regs.REG_DONE_COUNT;
        t.check = 0;
        env.axil.reads.push_back(t);
        while (!t.done) env.tick();
        if (t.aborted) continue;
        value = t.data;
        polls++;
        if (value < last) env.fail($sformatf("DONE_COUNT went back from %0d to %0d", last, value));
        if (value > last) steps_seen++;
        if (value > env.regs.done_count())
          env.fail($sformatf("DONE_COUNT %0d ahead of the completed commands (%0d)", value, env.regs.done_count()));
        last = value;
      end
    join_none

    // Remote acknowledges early, then one command at a time with the status bit
    env.remote.ack_delay_max = 0;
    push_commands(env, 6, pushed);
    wait_local_done(env, pushed);
    env.tick(40);
    env.reg_read(env.regs.REG_DONE_COUNT, data, resp);
    for (int i = 0; i < 3; i++) begin
      env.reg_write(env.regs.REG_IRQ_STATUS, 32'h1, resp);
      env.reg_read(env.regs.REG_IRQ_STATUS, data, resp);
      push_commands(env, 1, pushed);
      wait_local_done(env, pushed);
      env.tick(40);
      env.reg_read(env.regs.REG_DONE_COUNT, data, resp);
      env.expect_true(data == pushed, $sformatf("DONE_COUNT %0d after %0d commands", data, pushed));
      env.reg_read(env.regs.REG_IRQ_STATUS, data, resp);
      env.expect_true(data[0], "IRQ_STATUS[0] not set by a completion");
    end

    // Acknowledges held: local completion alone does not count
    if (env.xlink_en) begin
      int held_from = pushed;
      env.remote.hold_acks = 1;
      env.remote.ack_delay_max = 16;
      env.reg_write(env.regs.REG_IRQ_STATUS, 32'h1, resp);
      push_commands(env, 4, pushed);
      wait_local_done(env, pushed);
      env.tick(60);
      env.reg_read(env.regs.REG_DONE_COUNT, data, resp);
      env.expect_true(data == held_from, $sformatf("DONE_COUNT %0d with acknowledges held, expected %0d", data, held_from));
      env.reg_read(env.regs.REG_IRQ_STATUS, data, resp);
      env.remote.hold_acks = 0;
      env.tick(200);
      env.reg_read(env.regs.REG_DONE_COUNT, data, resp);
      env.expect_true(data == pushed, $sformatf("DONE_COUNT %0d after release, expected %0d", data, pushed));

      // The remote cluster restarts with our commands unacknowledged; each must count once
      env.remote.hold_acks = 1;
      push_commands(env, 3, pushed);
      wait_local_done(env, pushed);
      env.tick(20);
      env.remote.restart();
      env.remote.hold_acks = 0;
      env.wait_link(4000);
      env.tick(400);
      env.reg_read(env.regs.REG_DONE_COUNT, data, resp);
      env.expect_true(data == pushed, $sformatf("DONE_COUNT %0d after the remote restart, expected %0d", data, pushed));
    end

    // A burst that fills the queue
    push_commands(env, 8, pushed);
    wait_local_done(env, pushed);
    env.tick(200);
    stop = 1;
    env.drain();
    env.reg_read(env.regs.REG_DONE_COUNT, data, resp);
    env.expect_true(data == pushed, $sformatf("DONE_COUNT %0d at the end, expected %0d", data, pushed));
    env.reg_read(env.regs.REG_PUSH_COUNT, data, resp);
    env.figure($sformatf("%s_polls", env.name), $sformatf("%0d", polls));
    env.figure($sformatf("%s_steps_seen", env.name), $sformatf("%0d", steps_seen));
    abt_tests::check_all_registers(env);
  endtask

  // AXI4-Lite with AW before W, W before AW and both together, B and R backpressure, and a read
  // in flight with every write
  static task automatic reg_channel_order(abt_env env);
    bit [11:0] targets[5] = '{12'h014, 12'h018, 12'h024, 12'h01c, 12'h044};
    bit [31:0] masks[5] = '{32'hffff, 32'h3fff, 32'hffff, 32'hffff_f000, 32'h1f};
    bit [31:0] shadow[5];
    int waits[6][2] = '{'{1, 1}, '{1, 2}, '{1, 5}, '{2, 1}, '{5, 1}, '{3, 3}};
    int order[3];
    int n = 0;
    bit [31:0] data;
    bit [1:0] resp;
    foreach (targets[i]) begin
      env.reg_read(targets[i], data, resp);
      shadow[i] = data;
    end
    for (int round = 0; round < 72; round++) begin
      int pick = round % 5;
      int other = (round + 2) % 5;
      int shape = round % 6;
      int hold = (round / 6) % 3 * 4;
      bit same = round % 4 == 3;
      bit [31:0] value = $urandom & masks[pick];
      abt_axil_txn wr = new();
      abt_axil_txn rd = new();
      longint aw_t = -1;
      longint w_t = -1;
      int read_reg = same ? pick : other;
      env.axil.ready_pct = hold == 0 ? 100 : 0;
      fork
        start_write(env, wr, targets[pick], value, waits[shape][0], waits[shape][1]);
        start_read(env, rd, targets[read_reg], 1 + round % 5, !same);
      join
      for (int t = 0; !(wr.done && rd.done) && t < 200; t++) begin
        env.tick();
        if (t == hold) env.axil.ready_pct = 100;
        if (env.axil.wr == wr && env.axil.aw_done && aw_t < 0) aw_t = env.now;
        if (env.axil.wr == wr && env.axil.w_done && w_t < 0) w_t = env.now;
      end
      env.axil.ready_pct = 100;
      if (!wr.done || !rd.done) begin
        env.fail($sformatf("round %0d: register access never completed", round));
        break;
      end
      if (aw_t >= 0 && w_t >= 0) order[aw_t < w_t ? 0 : aw_t > w_t ? 2 : 1]++;
      env.expect_true(wr.resp == `ABT_AXI_RESP_OKAY, $sformatf("round %0d: write answered %0d", round, wr.resp));
      if (same)
        env.expect_true((rd.data & masks[pick]) == shadow[pick] || (rd.data & masks[pick]) == value,
                        $sformatf("round %0d: read during a write of %h returned %h, neither %h nor %h", round,
                                  targets[pick], rd.data, shadow[pick], value));
      shadow[pick] = value;
      env.reg_read(targets[pick], data, resp);
      n++;
    end
    env.axil.ready_pct = 70;
    env.figure("reg_channel_order_aw_first", $sformatf("%0d", order[0]));
    env.figure("reg_channel_order_together", $sformatf("%0d", order[1]));
    env.figure("reg_channel_order_w_first", $sformatf("%0d", order[2]));
    env.expect_true(n == 72, $sformatf("only %0d of 72 rounds ran", n));
    abt_tests::check_all_registers(env);
    env.drain();
  endtask
endclass
