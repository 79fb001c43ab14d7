// Top-level tests, selected with +TEST=<name>

class abt_tests;
  static abt_os os;
  static bit stop;
  static int active;

  // Random request stream of one core
  static task automatic traffic(abt_env env, abt_world w, int core, int count, int fence_permille,
                                int switch_permille, bit virt_ok = 1, bit host_ok = 1, int wild_permille = 10);
    abt_space s = w.pick(virt_ok, host_ok);
    int resets = env.resets;
    env.use_space(core, s);
    for (int i = 0; i < count; i++) begin
      int pick = $urandom_range(999);
      if (env.resets != resets) begin
        resets = env.resets;
        env.tick($urandom_range(4));
        env.use_space(core, s);
      end
      if (pick < switch_permille) begin
        s = w.pick(virt_ok, host_ok);
        if (s.virt) begin
          env.put(core, abt_item::ctxw(`ABT_CSR_HGATP, s.hgatp));
          env.put(core, abt_item::ctxw(`ABT_CSR_VSATP, s.vsatp));
        end else begin
          env.put(core, abt_item::ctxw(`ABT_CSR_SATP, s.satp));
        end
      end else if (pick < switch_permille + fence_permille) begin
        env.put(core, random_fence(s));
      end else if (pick < switch_permille + fence_permille + wild_permille) begin
        bit [63:0] va = {$urandom, $urandom};
        if ($urandom_range(1)) va[63:47] = {17{va[47]}};
        env.put(core, abt_item::lookup(va, s.virt));
      end else begin
        env.put(core, abt_item::lookup(s.pick_va(), s.virt));
      end
    end
  endtask

  static function abt_item random_fence(abt_space s);
    bit rs1_en = $urandom_range(1);
    bit rs2_en = $urandom_range(1);
    bit [63:0] va = s.pick_va();
    if ($urandom_range(49) == 0) return abt_item::fence(2'd3, 1'b0, 64'd0, 1'b0, 16'd0);
    if (!s.virt) return abt_item::fence(`ABT_FENCE_SFENCE_VMA, rs1_en, va, rs2_en, s.asid());
    if ($urandom_range(2) != 0) return abt_item::fence(`ABT_FENCE_HFENCE_VVMA, rs1_en, va, rs2_en, s.asid());
    return abt_item::fence(`ABT_FENCE_HFENCE_GVMA, rs1_en, {14'd0, va[49:0]} >> 2, rs2_en, {2'b00, s.vmid()});
  endfunction

  static task automatic run_traffic(abt_env env, abt_world w, int count, int fence_permille, int switch_permille,
                                    bit virt_ok = 1, bit host_ok = 1, int cores = NCORE);
    for (int c = 0; c < cores; c++) begin
      automatic int core = c;
      fork
        traffic(env, w, core, count, fence_permille, switch_permille, virt_ok, host_ok);
      join_none
    end
    wait fork;
  endtask

  static task automatic lookups(abt_env env, int core, abt_space s, int count, ref abt_item items[$]);
    for (int i = 0; i < count; i++) begin
      abt_item it = abt_item::lookup(s.pick_va(), s.virt);
      items.push_back(it);
      env.put(core, it);
    end
    foreach (items[i]) env.wait_item(items[i]);
  endtask

  static task automatic look_all(abt_env env, int core, abt_space s, int per_page = 1);
    abt_item items[$];
    foreach (s.pages[i])
      for (int k = 0; k < per_page; k++) begin
        longint unsigned offset = {$urandom, $urandom} % (size_pages(s.pages[i].size) * 4096);
        abt_item it = abt_item::lookup(s.pages[i].va + offset, s.virt);
        items.push_back(it);
        env.put(core, it);
      end
    foreach (items[i]) env.wait_item(items[i]);
  endtask

  static function abt_world load_world(abt_env env, int pages);
    abt_world w = new(env, 2, env.gstage_en ? 2 : 0, 2, pages);
    return w;
  endfunction

  // Legal outcomes of a lookup the test is about to make
  static function abt_outcome_t predict(abt_env env, int core, abt_space s, bit [63:0] va);
    abt_lookup l = new();
    abt_outcome_t outs[$];
    l.va = va;
    l.ctx = s.ctx();
    l.t_acc = env.now;
    l.t_rsp = env.now;
    env.model.xlate.outcomes(l, outs);
    return outs[0];
  endfunction

  // Basic bring-up

  static task automatic smoke(abt_env env);
    abt_world w = new(env, 1, 1, 1, 24);
    abt_item first[$];
    abt_item again[$];
    int xlates = 0;
    env.use_space(0, w.host[0]);
    lookups(env, 0, w.host[0], 12, first);
    foreach (first[i]) begin
      abt_item it = abt_item::lookup(first[i].req.addr, 1'b0);
      again.push_back(it);
      env.put(0, it);
    end
    foreach (again[i]) env.wait_item(again[i]);
    foreach (first[i]) if (first[i].rsp.kind == `ABT_RSP_XLATE) xlates++;
    env.expect_true(xlates > 0, "no single-stage lookup translated");
    env.expect_true(env.model.hits > 0, "no single-stage lookup hit on a repeat");
    if (env.gstage_en) begin
      int hits_before = env.model.hits;
      first.delete();
      again.delete();
      xlates = 0;
      env.use_space(0, w.guest_spaces[0]);
      lookups(env, 0, w.guest_spaces[0], 12, first);
      foreach (first[i]) begin
        abt_item it = abt_item::lookup(first[i].req.addr, 1'b1);
        again.push_back(it);
        env.put(0, it);
      end
      foreach (again[i]) env.wait_item(again[i]);
      foreach (first[i]) if (first[i].rsp.kind == `ABT_RSP_XLATE) xlates++;
      env.expect_true(xlates > 0, "no two-stage lookup translated");
      env.expect_true(env.model.hits > hits_before, "no two-stage lookup hit on a repeat");
    end else begin
      abt_item it;
      env.use_space(0, w.guest_spaces[0]);
      env.lookup(0, w.guest_spaces[0].pick_va(), 1'b1, it);
      env.expect_true(it.rsp.kind == `ABT_RSP_FAULT && it.rsp.fault == `ABT_FAULT_ACCESS,
                      "V=1 lookup without the G stage is not an access fault");
      env.fence(0, `ABT_FENCE_HFENCE_VVMA, 1'b1, 64'h1000, 1'b0, 16'd0, it);
      env.fence(0, `ABT_FENCE_HFENCE_GVMA, 1'b0, 64'h0, 1'b1, 16'd1, it);
    end
    if (env.xlink_en) begin
      abt_cmd_t c = '0;
      c.stage = `ABT_STAGE_HOST;
      c.asid_en = 1;
      c.asid = 1;
      os.shootdown(c, VIA_REMOTE);
      os.shootdown(c, VIA_GLOBAL);
    end else begin
      abt_cmd_t c = '0;
      c.stage = `ABT_STAGE_HOST;
      os.shootdown(c, VIA_GLOBAL);
    end
    env.drain();
  endtask

  static task automatic random_mix(abt_env env, int hosts, int guests, int count, bit with_os, bit with_resets = 0);
    abt_world w = new(env, hosts, env.gstage_en ? guests : 0, 2, 48);
    env.set_memory(70, 40, 1, 2);
    fork
      run_traffic(env, w, count, 10, 20, env.gstage_en, 1);
      if (with_os) os.run(w, count / 20, 200);
      if (with_resets)
        for (int i = 0; i < 3; i++) begin
          env.tick(2000 + $urandom_range(3000));
          env.reset_block($urandom_range(6, 1));
        end
    join
    env.drain();
    env.figure($sformatf("%s_responses", env.name), $sformatf("%0d", env.model.responses));
    env.figure($sformatf("%s_legal_sets_with_choice", env.name), $sformatf("%0d", env.model.multi_outcome_sets));
  endtask

  // Every hit in exactly three cycles while walks and fences run
  static task automatic hit_latency(abt_env env);
    abt_world w = new(env, 2, env.gstage_en ? 2 : 0, 1, 16);
    env.set_memory(90, 20, 1);
    fork
      run_traffic(env, w, 600, 8, 4, env.gstage_en, 1);
      os.run(w, 20, 300);
    join
    env.drain();
    env.expect_true(env.model.hits > 500, $sformatf("only %0d hits", env.model.hits));
    env.figure("hit_latency_cycles", $sformatf("%0d", env.model.hit_latency_bad == 0 ? HIT_LATENCY : -1));
    env.figure("hit_latency_hits_measured", $sformatf("%0d", env.model.hits));
  endtask

  // Corner cases

  static task automatic two_vmids_one_gva(abt_env env);
    abt_guest g1 = env.gen.new_guest(14'd21);
    abt_guest g2 = env.gen.new_guest(14'd22);
    abt_space s1 = env.gen.guest_space(g1, 16'd5);
    abt_space s2 = env.gen.guest_space(g2, 16'd5);
    bit [63:0] va = 64'h0000_0040_1234_5000;
    abt_item a;
    abt_item b;
    int reads;
    int expected;
    void'(env.gen.vs_map(s1, va, 0, {6'd0, env.gen.pick_gpa(g1, `ABT_SIZE_4K)}, env.gen.vs_flags() | PTE_R | PTE_A));
    void'(env.gen.vs_map(s2, va, 0, {6'd0, env.gen.pick_gpa(g2, `ABT_SIZE_4K)}, env.gen.vs_flags() | PTE_R | PTE_A));
    env.cores[0].gap_pct = 0;
    env.cores[1].gap_pct = 0;
    env.use_space(0, s1);
    env.use_space(1, s2);
    env.lookup(0, va + 64'h1000_0000, 1'b1, a);
    env.lookup(1, va + 64'h1000_0000, 1'b1, b);
    expected = predict(env, 0, s1, va).reads + predict(env, 1, s2, va).reads;
    reads = env.mem.reads;
    a = abt_item::lookup(va + 12'h345, 1'b1);
    b = abt_item::lookup(va + 12'h678, 1'b1);
    env.put(0, a);
    env.put(1, b);
    env.wait_item(a);
    env.wait_item(b);
    env.expect_true(a.t_acc < b.t_rsp && b.t_acc < a.t_rsp, "the two misses were not outstanding together");
    env.expect_true(a.rsp.kind == `ABT_RSP_XLATE && b.rsp.kind == `ABT_RSP_XLATE, "a lookup did not translate");
    env.expect_true(a.rsp.ppn != b.rsp.ppn, "two VMIDs got one translation");
    env.expect_true(env.mem.reads - reads >= 2 && env.mem.reads - reads <= expected,
                    $sformatf("%0d reads for two separate walks, at most %0d", env.mem.reads - reads, expected));
    env.drain();
  endtask

  // G-stage fault while translating a VS-stage PTE address, at each level and for each cause
  static task automatic gstage_fault_on_vs_pte(abt_env env);
    abt_guest g = env.gen.new_guest(14'd31);
    for (int level = 3; level >= 0; level--)
      for (int cause = 0; cause < 4; cause++) begin
        abt_space s = env.gen.guest_space(g, 16'(level * 4 + cause + 1));
        bit [63:0] va = env.gen.random_va(0, 1'b0);
        bit [55:0] table_gpa = s.root;
        bit [55:0] word;
        bit [63:0] pte;
        abt_item it;
        abt_outcome_t want;
        void'(env.gen.vs_map(s, va, 0, {6'd0, env.gen.pick_gpa(g, `ABT_SIZE_4K)}, PTE_V | PTE_R | PTE_A));
        for (int l = 3; l > level; l--) begin
          bit [63:0] ptr = env.image.peek(env.gen.table_pa(s, table_gpa) + 8 * abt_ptgen::v_index(va, l));
          table_gpa = {ptr[53:10], 12'h000};
        end
        word = env.gen.g_pte_pa(g, table_gpa[49:0], 0, 1'b0);
        pte = env.image.peek(word);
        case (cause)
          0: pte[4] = 0;
          1: pte[1] = 0;
          2: pte[6] = 0;
          default: pte[0] = 0;
        endcase
        if (pte[2] && !pte[1]) pte[2] = 0;
        env.image.poke(word, pte);
        env.use_space(0, s);
        want = predict(env, 0, s, va);
        env.expect_true(want.kind == `ABT_RSP_FAULT && want.fault == `ABT_FAULT_GUEST && want.implicit &&
                        want.gpa == table_gpa + 8 * abt_ptgen::v_index(va, level),
                        $sformatf("testbench: level %0d cause %0d does not give an implicit guest fault", level, cause));
        env.lookup(0, va, 1'b1, it);
      end
    env.drain();
  endtask

  // One bad PTE per check and stage; the model gives the fault
  static function bit [63:0] bad_pte(int check, output int level, input bit [55:0] table_pa);
    bit [43:0] ppn = 44'h00_0123_4000;
    case (check)
      0: begin level = 1; return make_pte(ppn | 44'h1, PTE_V | PTE_R | PTE_A | PTE_U); end
      1: begin level = 2; return make_pte(ppn | 44'h200, PTE_V | PTE_R | PTE_A | PTE_U); end
      2: begin level = 3; return make_pte(ppn | 44'h4_0000, PTE_V | PTE_R | PTE_A | PTE_U); end
      3: begin level = 0; return PTE_N | make_pte({ppn[43:4], 4'b0100}, PTE_V | PTE_R | PTE_A | PTE_U); end
      4: begin level = 1; return PTE_N | make_pte({ppn[43:4], 4'b1000}, PTE_V | PTE_R | PTE_A | PTE_U); end
      5: begin level = 0; return make_pte(ppn, PTE_R | PTE_W | PTE_A | PTE_U); end
      6: begin level = 0; return make_pte(ppn, PTE_V | PTE_W | PTE_A | PTE_U); end
      7: begin level = 0; return make_pte(ppn, PTE_V | PTE_R | PTE_A | PTE_U) | (64'd1 << 54); end
      8: begin level = 0; return make_pte(ppn, PTE_V | PTE_R | PTE_A | PTE_U) | (64'd1 << 61); end
      9: begin level = 2; return make_pte(table_pa[55:12], PTE_V | PTE_A); end
      10: begin level = 1; return make_pte(table_pa[55:12], PTE_V | PTE_D); end
      11: begin level = 1; return make_pte(table_pa[55:12], PTE_V | PTE_U); end
      12: begin level = 2; return PTE_N | make_pte(table_pa[55:12], PTE_V); end
      13: begin level = 0; return make_pte(table_pa[55:12], PTE_V); end
      14: begin level = 0; return make_pte(ppn, PTE_V | PTE_R | PTE_A); end
      default: begin level = 0; return make_pte(ppn, PTE_V | PTE_R | PTE_A | PTE_U) | (64'd1 << 60); end
    endcase
  endfunction

  localparam int CHECKS = 16;

  static task automatic pte_checks(abt_env env);
    abt_space host = env.gen.host_space(16'd41);
    abt_space gbare = env.gen.guest_space_gbare(16'd42);
    abt_guest g = env.gen.new_guest(14'd43);
    abt_space guest = env.gen.guest_space(g, 16'd44);
    abt_space vsbare = env.gen.guest_space_vsbare(g);
    abt_space stages[$];
    abt_item it;
    stages.push_back(host);
    if (env.gstage_en) begin
      stages.push_back(gbare);
      stages.push_back(guest);
    end
    foreach (stages[k])
      for (int check = 0; check < CHECKS; check++) begin
        int level;
        bit [55:0] spare = env.gen.alloc_host(4096);
        bit [63:0] pte = bad_pte(check, level, spare);
        bit [63:0] va = {16'd0, 9'(check + 1), 39'd0} | 64'h0000_0000_1234_5000;
        abt_outcome_t want;
        if (check == 14) continue;
        void'(env.gen.vs_raw(stages[k], va, level, pte));
        env.use_space(0, stages[k]);
        want = predict(env, 0, stages[k], va);
        env.expect_true(want.kind == `ABT_RSP_FAULT && want.fault == `ABT_FAULT_PAGE,
                        $sformatf("testbench: check %0d in %s gives %s", check, stages[k].name, outcome_str(want)));
        env.lookup(0, va, stages[k].virt, it);
      end

    // G stage, through vsatp Bare lookups of fresh GPA windows
    if (env.gstage_en)
      for (int check = 0; check < CHECKS; check++) begin
        int level;
        bit [55:0] spare = env.gen.alloc_host(4096);
        bit [63:0] pte = bad_pte(check, level, spare);
        bit [49:0] gpa = {2'b00, 9'(check + 8), 39'd0} | 50'h1234_5000;
        abt_outcome_t want;
        void'(env.gen.g_raw(g, gpa, level, pte));
        env.use_space(0, vsbare);
        want = predict(env, 0, vsbare, {14'd0, gpa});
        env.expect_true(want.kind == `ABT_RSP_FAULT && want.fault == `ABT_FAULT_GUEST && !want.implicit,
                        $sformatf("testbench: G check %0d gives %s", check, outcome_str(want)));
        env.lookup(0, {14'd0, gpa}, 1'b1, it);
      end
    env.drain();
  endtask

  // Guest physical addresses with bits 55:50 set, under hgatp Sv48x4 and Bare
  static task automatic gpa_high_bits(abt_env env);
    abt_guest g = env.gen.new_guest(14'd45);
    abt_space guest = env.gen.guest_space(g, 16'd46);
    abt_space gbare = env.gen.guest_space_gbare(16'd47);
    abt_space high_root = env.gen.guest_space(g, 16'd48);
    abt_space vsbare = env.gen.guest_space_vsbare(g);
    abt_item it;
    bit [63:0] va_leaf = 64'h0000_0012_3456_7000;
    bit [63:0] va_table = 64'h0000_0022_3456_7000;
    bit [55:0] leaf_gpa = 56'ha4_0000_1234_5000;
    bit [55:0] table_gpa = 56'h10_0000_0000_0000;
    bit [55:0] root_gpa;
    abt_space both[2] = '{guest, gbare};
    if (!env.gstage_en) return;
    foreach (both[k]) begin
      abt_space s = both[k];
      void'(env.gen.vs_map(s, va_leaf, 0, leaf_gpa, PTE_V | PTE_R | PTE_A));
      void'(env.gen.vs_raw(s, va_table, 1, make_pte(table_gpa[55:12], PTE_V)));
      env.use_space(0, s);
      env.lookup(0, va_leaf + 12'h9a8, 1'b1, it);
      if (s == guest)
        env.expect_true(it.rsp.kind == `ABT_RSP_FAULT && it.rsp.fault == `ABT_FAULT_GUEST && !it.rsp.implicit &&
                        it.rsp.gpa == leaf_gpa, $sformatf("final GPA %h gives %s", leaf_gpa, rsp_str(it.rsp)));
      env.lookup(0, va_table, 1'b1, it);
      if (s == guest)
        env.expect_true(it.rsp.kind == `ABT_RSP_FAULT && it.rsp.fault == `ABT_FAULT_GUEST && it.rsp.implicit &&
                        it.rsp.gpa == table_gpa + 8 * abt_ptgen::v_index(va_table, 0),
                        $sformatf("PTE at GPA %h gives %s", table_gpa, rsp_str(it.rsp)));
    end
    high_root.vsatp[43:38] = 6'h21;
    root_gpa = {high_root.vsatp[43:0], 12'h000} + 8 * abt_ptgen::v_index(va_leaf, 3);
    env.use_space(0, high_root);
    env.lookup(0, va_leaf, 1'b1, it);
    env.expect_true(it.rsp.kind == `ABT_RSP_FAULT && it.rsp.fault == `ABT_FAULT_GUEST && it.rsp.implicit &&
                    it.rsp.gpa == root_gpa, $sformatf("root table PTE at GPA %h gives %s", root_gpa, rsp_str(it.rsp)));

    // vsatp Bare reports the page of VA[55:0], and the L1 keeps VA[63:56]
    env.use_space(0, vsbare);
    env.lookup(0, 64'h7b29_0000_0030_1abc, 1'b1, it);
    env.expect_true(it.rsp.kind == `ABT_RSP_FAULT && it.rsp.fault == `ABT_FAULT_GUEST && !it.rsp.implicit &&
                    it.rsp.gpa == 56'h29_0000_0030_1000, $sformatf("vsatp Bare VA above 2^50 gives %s", rsp_str(it.rsp)));
    env.drain();
  endtask

  static task automatic axi_error_each_stage(abt_env env);
    abt_space host = env.gen.host_space(16'd51);
    abt_guest g = env.gen.new_guest(14'd52);
    abt_space guest = env.gen.guest_space(g, 16'd53);
    abt_space fresh;
    abt_item it;
    abt_page_t p;
    bit [55:0] word;
    bit [63:0] va;
    bit [31:0] data;
    bit [1:0] resp;
    env.gen.populate(host, 8);
    env.gen.populate(guest, 8);

    // Leaf and non-leaf reads of a single-stage walk
    p = host.pages[0];
    env.image.poke(p.leaf_pa, env.image.peek(p.leaf_pa), 1'b1);
    env.use_space(0, host);
    env.lookup(0, p.va, 1'b0, it);
    env.expect_true(it.rsp.fault == `ABT_FAULT_ACCESS, "error on a leaf read is not an access fault");
    va = host.pages[1].va;
    word = env.gen.vs_pte_pa(host, va, 3, 1'b0);
    env.image.poke(word, env.image.peek(word), 1'b1);
    env.lookup(0, va, 1'b0, it);
    env.reg_read(env.regs.REG_AXI_ERR_RESP, data, resp);
    env.expect_true(data[31], "AXI_ERR_RESP not valid after an error");

    // VS-stage and G-stage reads of a two-stage walk
    if (env.gstage_en) begin
      env.use_space(1, guest);
      p = guest.pages[0];
      env.image.poke(p.leaf_pa, env.image.peek(p.leaf_pa), 1'b1);
      env.lookup(1, p.va, 1'b1, it);
      env.expect_true(it.rsp.fault == `ABT_FAULT_ACCESS, "error on a VS-stage read is not an access fault");
      fresh = env.gen.guest_space(g, 16'd54);
      env.gen.populate(fresh, 2);
      word = env.gen.g_pte_pa(g, fresh.root[49:0], 0, 1'b0);
      env.image.poke(word, env.image.peek(word), 1'b1);
      env.use_space(1, fresh);
      env.lookup(1, fresh.pages[0].va, 1'b1, it);
      env.expect_true(it.rsp.fault == `ABT_FAULT_ACCESS, "error on a G-stage read is not an access fault");
    end

    // An error beat for a walk that an invalidation restarted is dropped
    for (int i = 2; i < 8; i++) begin
      abt_item look;
      abt_item f;
      longint start;
      p = host.pages[i];
      env.mem.error_next = 1;
      look = abt_item::lookup(p.va, 1'b0);
      env.put(0, look);
      start = env.now;
      while (env.mem.error_next != 0 && env.now - start < 2000) env.tick();
      env.tick(20 + $urandom_range(100));
      f = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b0, 64'd0, 1'b1, host.asid());
      env.put(2, f);
      env.wait_item(look);
      env.wait_item(f);
      env.mem.error_next = 0;
    end
    env.drain();
  endtask

  // Sixteen walks busy, seven cores at their cap, one core must still be served
  static task automatic walk_slot_starvation(abt_env env);
    abt_space spaces[NCORE];
    longint worst = 0;
    int busy_max = 0;
    int bound;
    bit done = 0;
    env.set_memory(100, 0, 1);
    for (int c = 0; c < NCORE; c++) begin
      spaces[c] = env.gen.host_space(16'(60 + c));
      env.gen.populate(spaces[c], 160);
      env.use_space(c, spaces[c]);
    end
    bound = 5 * 4 * (MEM_LATENCY + 32);
    fork
      for (int c = 0; c < NCORE - 1; c++) begin
        automatic int core = c;
        fork
          foreach (spaces[core].pages[i]) env.put(core, abt_item::lookup(spaces[core].pages[i].va, 1'b0));
        join_none
      end
      begin
        env.tick(600);
        for (int i = 0; i < 30; i++) begin
          abt_item it;
          env.lookup(NCORE - 1, spaces[NCORE - 1].pages[i].va, 1'b0, it);
          if (it.t_rsp - it.t_acc > worst) worst = it.t_rsp - it.t_acc;
        end
        done = 1;
      end
      while (!done) begin
        bit [31:0] data;
        bit [1:0] resp;
        env.reg_read(env.regs.REG_TAG_STATUS, data, resp, 1'b0);
        if (int'(data[21:16]) > busy_max) busy_max = data[21:16];
      end
    join
    env.drain();
    env.figure("starved_core_worst_miss_cycles", $sformatf("%0d", worst));
    env.figure("busy_walk_contexts_max", $sformatf("%0d", busy_max));
    env.expect_true(busy_max == 16, $sformatf("only %0d walk contexts were ever busy", busy_max));
    env.expect_true(worst <= bound, $sformatf("core 7 waited %0d cycles for a miss, bound %0d", worst, bound));
  endtask

  // Core 7 finishes six walks and then misses a seventh time while cores 0 to 3 and 6 stream two-stage
  // lookups whose VS root GPA is above bit 49, so those walks fault at their first step without a memory
  // read and end at up to one a cycle. Cores 4 and 5 first take ten walks of one read each, so that
  // core 7's longer cold walks are handed out after them. The seventh miss must be answered within one
  // walk bound of its accept.
  static task automatic release_under_quick_walks(abt_env env);
    abt_space blocker = env.gen.host_space(16'd171);
    abt_space victim = env.gen.host_space(16'd172);
    abt_guest g;
    abt_space quick;
    abt_item first[$];
    abt_item blocked[$];
    abt_item last;
    bit [63:0] blocker_va = 64'h0000_0031_4000_0000;
    int victim_core = NCORE - 1;
    int bound = env.walk_limit();
    longint latency;
    if (!env.gstage_en) return;
    g = env.gen.new_guest(14'd173);
    quick = env.gen.guest_space(g, 16'd174);
    quick.vsatp[43:38] = 6'h21;
    for (int i = 0; i < 11; i++)
      void'(env.gen.vs_map(blocker, blocker_va + 64'(i) * 4096, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_A));
    for (int i = 0; i < 7; i++)
      void'(env.gen.vs_map(victim, 64'h0000_0020_0000_0000 + (64'(i) << 30), 0, env.gen.alloc_data(4096),
                           PTE_V | PTE_R | PTE_A));
    for (int c = 0; c < NCORE; c++) env.cores[c].gap_pct = 0;
    for (int c = 0; c < 4; c++) env.use_space(c, quick);
    env.use_space(6, quick);
    env.use_space(4, blocker);
    env.use_space(5, blocker);
    env.use_space(victim_core, victim);

    // warm the blocker table, then ten walks of one read each
    env.lookup(4, blocker_va, 1'b0, last);
    env.tick(20);
    for (int i = 1; i < 11; i++) begin
      abt_item it = abt_item::lookup(blocker_va + 64'(i) * 4096, 1'b0);
      blocked.push_back(it);
      env.put(i < 7 ? 4 : 5, it);
    end
    env.tick(30);

    // six cold walks of core 7, then the stream
    for (int i = 0; i < 6; i++) begin
      abt_item it = abt_item::lookup(64'h0000_0020_0000_0000 + (64'(i) << 30), 1'b0);
      first.push_back(it);
      env.put(victim_core, it);
    end
    env.tick(30);
    stop = 0;
    for (int c = 0; c < 7; c++) begin
      automatic int core = c;
      if (core == 4 || core == 5) continue;
      fork
        for (int i = 0; !stop; i++)
          env.put(core, abt_item::lookup(64'h0000_0040_0000_0000 + (64'(core) << 32) + (64'(i) << 12), 1'b1));
      join_none
    end
    foreach (first[i]) env.wait_item(first[i]);
    foreach (blocked[i]) env.wait_item(blocked[i]);
    env.tick(20);

    // the stream stops two walk bounds after the seventh miss at the latest
    last = abt_item::lookup(64'h0000_0020_0000_0000 + (64'(6) << 30), 1'b0);
    env.put(victim_core, last);
    for (int i = 0; i < 2 * bound && !last.done; i++) env.tick();
    stop = 1;
    env.wait_item(last, 4 * bound);
    wait fork;
    env.drain();

    latency = last.t_rsp - last.t_acc;
    env.figure("quick_walks_seventh_miss_cycles", $sformatf("%0d", latency));
    foreach (first[i])
      env.expect_true(first[i].rsp.kind == `ABT_RSP_XLATE && !first[i].rsp.hit, "core 7 lookup was not a walk");
    env.expect_true(latency <= bound, $sformatf("core %0d waited %0d cycles for its seventh miss, bound %0d",
                                                victim_core, latency, bound));
  endtask

  // An invalidation accepted around the cycle a leaf PTE returns: VS or single-stage leaf, and the
  // G-stage leaf of the final GPA
  static task automatic inval_on_leaf_return(abt_env env);
    abt_space host = env.gen.host_space(16'd71);
    abt_guest g = env.gen.new_guest(14'd72);
    abt_space guest = env.gen.guest_space(g, 16'd73);
    int exact = 0;
    int tries = 0;
    int lag = 0;
    env.cores[0].gap_pct = 0;
    env.cores[1].gap_pct = 0;
    for (int d = -8; d <= 8; d++) begin
      bit [63:0] va = 64'h0000_0031_0000_0000 + (64'(d + 8) << 21);
      bit [49:0] gpa = 50'h0002_0000_0000 + (50'(d + 8) << 12);
      void'(env.gen.vs_map(host, va, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_A));
      if (env.gstage_en) begin
        void'(env.gen.g_map(g, gpa, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_U | PTE_A));
        void'(env.gen.vs_map(guest, va, 0, {6'd0, gpa}, PTE_V | PTE_R | PTE_A));
      end
    end
    for (int pass = 0; pass < 3; pass++) begin
      abt_space s = pass == 0 ? host : guest;
      if (pass > 0 && !env.gstage_en) break;
      env.use_space(0, s);
      if (s.virt) env.ctxw(1, `ABT_CSR_HGATP, s.hgatp);
      for (int d = -8; d <= 8; d++) begin
        abt_page_t p = s.pages[d + 8];
        bit [49:0] gpa = 50'h0002_0000_0000 + (50'(d + 8) << 12);
        bit [55:0] word = pass == 2 ? env.gen.g_pte_pa(g, gpa, 0, 1'b0) : p.leaf_pa;
        abt_item look = abt_item::lookup(p.va + 12'h2a8, s.virt);
        abt_item again;
        abt_item f;
        longint start;
        longint beat;
        if (pass == 2) env.fence(1, 2'd3, 1'b0, 64'd0, 1'b0, 16'd0, f);
        start = env.now;
        env.mem.ar_time.delete(word);
        env.put(0, look);
        while (!env.mem.ar_time.exists(word) && !look.done && env.now - start < 20000) env.tick();
        if (!env.mem.ar_time.exists(word)) begin
          env.wait_item(look);
          continue;
        end
        beat = env.mem.ar_time[word] + MEM_LATENCY;
        env.at(beat + d - 1 - lag);
        if (pass == 2) begin
          bit [63:0] pte = env.image.peek(word);
          pte[53:10] = env.gen.alloc_data(4096) >> 12;
          os.edit(word, pte);
          f = abt_item::fence(`ABT_FENCE_HFENCE_GVMA, 1'b1, {14'd0, gpa} >> 2, 1'b1, {2'b00, g.vmid});
        end else begin
          os.remap(s, p);
          f = abt_item::fence(s.virt ? `ABT_FENCE_HFENCE_VVMA : `ABT_FENCE_SFENCE_VMA, 1'b1, p.va, 1'b1, s.asid());
        end
        // A fence may wait a cycle or two for the engine, so it is presented that much earlier
        env.at(beat + d - lag);
        env.put(1, f);
        env.wait_item(look);
        env.wait_item(f);
        tries++;
        if (f.t_acc == beat + d) exact++;
        else lag += int'(f.t_acc - (beat + d));
        if (lag < 0) lag = 0;
        again = abt_item::lookup(p.va, s.virt);
        env.put(0, again);
        env.wait_item(again);
      end
    end
    env.figure("inval_on_leaf_return_exact_offsets", $sformatf("%0d of %0d", exact, tries));
    env.expect_true(exact * 4 >= tries * 3, $sformatf("only %0d of %0d fences landed on their cycle", exact, tries));
    env.drain();
  endtask

  // More contexts than local tags, with retirements keeping the scrubber behind
  static task automatic tag_exhaustion(abt_env env);
    abt_space spaces[$];
    int free_min = 32;
    for (int i = 0; i < 40; i++) begin
      abt_space s = env.gen.host_space(16'(100 + i));
      env.gen.populate(s, 4);
      spaces.push_back(s);
    end
    stop = 0;
    fork
      while (!stop) begin
        bit [31:0] data;
        bit [1:0] resp;
        env.reg_read(env.regs.REG_TAG_STATUS, data, resp, 1'b0);
        if (int'(data[5:0]) < free_min) free_min = data[5:0];
      end
    join_none
    active = NCORE;
    for (int c = 0; c < NCORE; c++) begin
      automatic int core = c;
      fork
        begin
          for (int round = 0; round < 60; round++) begin
            abt_space s = spaces[$urandom_range(spaces.size() - 1)];
            env.put(core, abt_item::ctxw(`ABT_CSR_SATP, s.satp));
            for (int k = 0; k < 3; k++) env.put(core, abt_item::lookup(s.pick_va(), 1'b0));
            if (core == NCORE - 1 && round % 2 == 0)
              env.put(core, abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b0, 64'd0, 1'b1,
                                            spaces[$urandom_range(spaces.size() - 1)].asid()));
          end
          active--;
        end
      join_none
    end
    while (active != 0) env.tick(16);
    stop = 1;
    wait fork;
    env.drain();
    env.figure("tag_exhaustion_free_tags_min", $sformatf("%0d", free_min));
    env.expect_true(free_min == 0, $sformatf("free local tags never ran out (minimum %0d)", free_min));

    // Every core switching while the scrubber is behind, claim waits and their order
    abt_tests_tags::claims_in_order(env);
  endtask

  // A cold two-stage walk reads 4 x (4 + 1) + 4 PTEs
  static task automatic cold_nested_reads(abt_env env);
    abt_guest g;
    abt_space s;
    bit [63:0] va = 64'h0000_0055_6677_8000;
    abt_item it;
    int reads;
    abt_outcome_t want;
    if (!env.gstage_en) return;
    g = env.gen.new_guest(14'd81);
    s = env.gen.guest_space(g, 16'd82);
    void'(env.gen.vs_map(s, va, 0, 56'h1_8001_2000, PTE_V | PTE_R | PTE_A));
    env.use_space(0, s);
    want = predict(env, 0, s, va);
    env.expect_true(want.reads == 24, $sformatf("testbench: model walk makes %0d reads", want.reads));
    reads = env.mem.reads;
    env.lookup(0, va, 1'b1, it);
    env.figure("cold_nested_reads", $sformatf("%0d", env.mem.reads - reads));
    env.expect_true(env.mem.reads - reads == 24, $sformatf("cold two-stage walk made %0d reads", env.mem.reads - reads));
    env.drain();
  endtask

  // Warm walk caches: one read, response within 150 + 16 cycles of the accept
  static task automatic warm_nested_miss(abt_env env);
    abt_guest g;
    abt_space s;
    bit [63:0] va = 64'h0000_0066_7788_0000;
    abt_item it;
    int reads;
    longint latency;
    if (!env.gstage_en) return;
    g = env.gen.new_guest(14'd91);
    s = env.gen.guest_space(g, 16'd92);
    void'(env.gen.vs_map(s, va, 0, 56'h1_0040_0000, PTE_V | PTE_R | PTE_A));
    void'(env.gen.vs_map(s, va + 4096, 0, 56'h1_0040_1000, PTE_V | PTE_R | PTE_A));
    env.cores[0].gap_pct = 0;
    env.use_space(0, s);
    env.lookup(0, va, 1'b1, it);
    env.tick(20);
    reads = env.mem.reads;
    env.lookup(0, va + 4096 + 12'h123, 1'b1, it);
    latency = it.t_rsp - it.t_acc;
    env.figure("warm_nested_miss_cycles", $sformatf("%0d", latency));
    env.expect_true(it.rsp.kind == `ABT_RSP_XLATE && !it.rsp.hit, "warm nested lookup was not a walked translation");
    env.expect_true(env.mem.reads - reads == 1, $sformatf("warm nested miss made %0d reads", env.mem.reads - reads));
    env.expect_true(latency <= WARM_MISS_BOUND, $sformatf("warm nested miss took %0d cycles", latency));
    env.drain();
  endtask

  // Random command for the global queue or the link
  static function abt_cmd_t random_command(abt_world w);
    abt_space s = w.spaces[$urandom_range(w.spaces.size() - 1)];
    abt_cmd_t c = os.command_for(s, s.pick_va(), $urandom_range(2), $urandom_range(3) == 0 ? $urandom_range(20) : 0);
    if ($urandom_range(4) == 0 && s.virt) begin
      c = '0;
      c.stage = `ABT_STAGE_G;
      c.vmid_en = $urandom_range(1);
      c.vmid = s.vmid();
      c.addr_en = $urandom_range(1);
      c.vpn = 38'h1_8000 + $urandom_range(511);
    end
    if ($urandom_range(24) == 0) begin
      c = '0;
      c.stage = `ABT_STAGE_ALL;
    end
    return c;
  endfunction

  // Acknowledge bounds with every source busy, all cores looking up and all walks in flight
  static task automatic shootdown_bound_full_load(abt_env env);
    abt_world w = load_world(env, 64);
    stop = 0;
    env.max_cycles = 1000000;
    env.set_memory(100, 20, 1);
    watching = 1;
    fork
      watch_walks(env);
    join_none
    fork
      begin
        run_traffic(env, w, 160, 15, 10, env.gstage_en, 1);
        stop = 1;
      end
      while (!stop) begin
        bit [1:0] resp;
        env.global_cmd(random_command(w), resp);
        env.tick(50 + $urandom_range(150));
      end
      if (env.xlink_en)
        while (!stop) begin
          if (env.remote.commands.size() < 2) env.remote.send(random_command(w));
          env.tick(4);
        end
    join
    env.drain();
    env.figure("fence_ack_worst_cycles", $sformatf("%0d", env.model.max_fence_latency));
    env.figure("global_ack_worst_cycles", $sformatf("%0d", env.model.max_global_latency));
    env.figure("remote_ack_worst_cycles", $sformatf("%0d", env.model.max_remote_latency));
    env.figure("flush_ack_worst_cycles", $sformatf("%0d", env.model.max_flush_latency));
    env.figure("reads_in_flight_max", $sformatf("%0d", env.mem.max_inflight));
    env.expect_true(env.mem.max_inflight == 16, $sformatf("load reached only %0d walks in flight", env.mem.max_inflight));
    env.expect_true(env.model.global_local_done > 10, "too few global commands completed under load");
    watching = 0;
    full_walk_acks(env);
  endtask

  // Walks in flight in each cycle, read after the sampling of that cycle's handshakes
  static byte walks_at[longint];
  static bit watching;

  static task automatic watch_walks(abt_env env);
    while (watching) begin
      @(negedge env.vif.clk);
      #2;
      walks_at[env.now] = byte'($countones(env.vif.walking));
    end
  endtask

  // Worst acknowledge among the commands accepted with all sixteen walks in flight
  static function void full_walk_acks(abt_env env);
    int narrow = 0;
    int flush = 0;
    int narrow_worst = -1;
    int flush_worst = -1;
    foreach (env.model.xlate.log[i]) begin
      abt_sd_rec s = env.model.xlate.log[i];
      int latency = int'(s.t_ack - s.t_acc);
      if (!s.acked || !walks_at.exists(s.t_acc) || walks_at[s.t_acc] != `ABT_NCTX) continue;
      if (s.cmd.stage == `ABT_STAGE_ALL) begin
        flush++;
        if (latency > flush_worst) flush_worst = latency;
      end else begin
        narrow++;
        if (latency > narrow_worst) narrow_worst = latency;
      end
    end
    env.figure("commands_at_16_walks", $sformatf("%0d", narrow + flush));
    env.figure("ack_worst_cycles_at_16_walks", narrow != 0 ? $sformatf("%0d", narrow_worst) : "none");
    env.figure("flush_ack_worst_cycles_at_16_walks", flush != 0 ? $sformatf("%0d", flush_worst) : "none");
    env.expect_true(narrow + flush != 0, "no command was accepted with sixteen walks in flight");
    env.expect_true(narrow_worst <= BOUND_NARROW,
                    $sformatf("acknowledge after %0d cycles with sixteen walks in flight", narrow_worst));
    env.expect_true(flush_worst <= BOUND_FLUSH,
                    $sformatf("flush-all acknowledge after %0d cycles with sixteen walks in flight", flush_worst));
  endfunction

  // Flush-all landing on back-to-back lookups, with a context switch right after
  static task automatic flush_on_back_to_back_lookups(abt_env env);
    abt_space a = env.gen.host_space(16'd111);
    abt_space b = env.gen.host_space(16'd112);
    env.gen.populate(a, 24);
    env.gen.populate(b, 24);
    env.cores[0].gap_pct = 0;
    env.cores[1].gap_pct = 0;
    for (int d = 0; d < 12; d++) begin
      abt_item f = abt_item::fence(2'd3, 1'b0, 64'd0, 1'b0, 16'd0);
      env.use_space(0, a);
      look_all(env, 0, a);
      for (int i = 0; i < 24; i++) env.put(0, abt_item::lookup(a.pick_va(), 1'b0));
      env.tick(d);
      os.remap(a, a.pages[d]);
      env.put(1, f);
      env.wait_item(f);
      env.put(0, abt_item::ctxw(`ABT_CSR_SATP, b.satp));
      for (int i = 0; i < 8; i++) env.put(0, abt_item::lookup(b.pick_va(), 1'b0));
      env.put(0, abt_item::ctxw(`ABT_CSR_SATP, a.satp));
      look_all(env, 0, a);
    end
    env.drain();
  endtask

  // Tag resolve racing an ASID fence that retires the same context
  static task automatic resolve_during_retire(abt_env env);
    abt_space a = env.gen.host_space(16'd121);
    abt_space b = env.gen.host_space(16'd122);
    env.gen.populate(a, 16);
    env.gen.populate(b, 4);
    env.cores[0].gap_pct = 0;
    env.cores[1].gap_pct = 0;
    for (int d = 0; d < 16; d++) begin
      abt_page_t p = a.pages[d];
      abt_item f = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b0, 64'd0, 1'b1, a.asid());
      abt_item look = abt_item::lookup(p.va, 1'b0);
      env.use_space(0, a);
      look_all(env, 0, a);
      env.use_space(0, b);
      os.remap(a, p);
      env.tick(2);
      fork
        begin
          env.put(0, abt_item::ctxw(`ABT_CSR_SATP, a.satp));
          env.put(0, look);
        end
        begin
          env.tick(d / 2);
          env.put(1, f);
        end
      join
      env.wait_item(f);
      env.wait_item(look);
      look_all(env, 0, a);
    end
    env.drain();
  endtask

  // HFENCE.GVMA by GPA, by VMID and by all after G-stage remaps
  static task automatic gstage_remap_gvma(abt_env env);
    abt_guest g;
    abt_space s;
    if (!env.gstage_en) return;
    g = env.gen.new_guest(14'd131);
    s = env.gen.guest_space(g, 16'd132);
    env.gen.populate(s, 24);
    env.use_space(0, s);
    look_all(env, 0, s);
    for (int scope = SCOPE_PAGE; scope <= SCOPE_STAGE; scope++)
      for (int region = 0; region < g.data.size(); region += 140) begin
        os.g_move(g, region, VIA_FENCE, scope);
        look_all(env, 0, s);
      end
    for (int region = 0; region < 3; region++) begin
      os.g_move(g, region, VIA_GLOBAL, $urandom_range(2));
      look_all(env, 0, s);
    end
    env.drain();
  endtask

  // Guest superpages split over smaller G-stage pages, then VA invalidations
  static task automatic split_superpage_va_fence(abt_env env);
    abt_guest g;
    abt_space s;
    bit [63:0] va2m = 64'h0000_0077_0020_0000;
    bit [63:0] va64k = 64'h0000_0077_0041_0000;
    bit [63:0] va2m64 = 64'h0000_0077_0060_0000;
    if (!env.gstage_en) return;
    g = env.gen.new_guest(14'd141);
    s = env.gen.guest_space(g, 16'd142);
    void'(env.gen.vs_map(s, va2m, 1, 56'h1_8000_0000, PTE_V | PTE_R | PTE_A));
    void'(env.gen.vs_map(s, va64k, 0, 56'h1_8001_0000, PTE_V | PTE_R | PTE_A, 1'b1));
    void'(env.gen.vs_map(s, va2m64, 1, 56'h1_c000_0000, PTE_V | PTE_R | PTE_A));
    env.use_space(0, s);
    for (int round = 0; round < 9; round++) begin
      abt_page_t p = s.pages[round % 3];
      look_all(env, 0, s, 24);
      os.remap(s, p);
      env.tick(2);
      os.shootdown(os.command_for(s, p.va + 4096 * $urandom_range(15), SCOPE_PAGE), round / 3);
      look_all(env, 0, s, 24);
    end
    env.drain();
  endtask

  // vsatp Bare lookups of GPAs that differ only in bits 49:48
  static task automatic gpa_bits_49_48(abt_env env);
    abt_guest g;
    abt_space s;
    bit [49:0] base = 50'h0000_0123_4000;
    abt_item items[$];
    if (!env.gstage_en) return;
    g = env.gen.new_guest(14'd151);
    s = env.gen.guest_space_vsbare(g);
    for (int k = 0; k < 4; k++)
      void'(env.gen.g_map(g, base | (50'(k) << 48), 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_U | PTE_A));
    env.use_space(0, s);
    env.use_space(1, s);
    env.cores[0].gap_pct = 0;
    env.cores[1].gap_pct = 0;
    for (int round = 0; round < 3; round++)
      for (int k = 0; k < 4; k++) begin
        abt_item a = abt_item::lookup({14'd0, base | (50'(k) << 48)} + 12'h10, 1'b1);
        abt_item b = abt_item::lookup({14'd0, base | (50'(3 - k) << 48)} + 12'h20, 1'b1);
        items.push_back(a);
        items.push_back(b);
        env.put(0, a);
        env.put(1, b);
      end
    foreach (items[i]) env.wait_item(items[i]);
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < i; j++)
        env.expect_true(items[2 * i].rsp.ppn != items[2 * j].rsp.ppn, "GPAs differing in bits 49:48 share a page");
    env.drain();
  endtask

  // Fences covering one context in every cycle must not starve its walk
  static task automatic fence_storm_restart_limit(abt_env env);
    abt_guest g;
    abt_space s;
    abt_item look;
    int fences = 0;
    int bound;
    if (!env.gstage_en) return;
    g = env.gen.new_guest(14'd161);
    s = env.gen.guest_space(g, 16'd162);
    env.gen.populate(s, 8);
    env.use_space(0, s);
    for (int c = 1; c < 7; c++) begin
      env.ctxw(c, `ABT_CSR_HGATP, s.hgatp);
      env.cores[c].gap_pct = 0;
    end
    look = abt_item::lookup(s.pages[0].va, 1'b1);
    bound = 5 * env.walk_limit();
    stop = 0;
    fork
      begin
        env.put(0, look);
        env.wait_item(look, bound + 1000);
        stop = 1;
      end
      for (int c = 1; c < 7; c++) begin
        automatic int core = c;
        fork
          while (!stop) begin
            abt_item f = abt_item::fence(`ABT_FENCE_HFENCE_VVMA, 1'b0, 64'd0, 1'b1, s.asid());
            env.put(core, f);
            env.wait_item(f);
            fences++;
          end
        join_none
      end
    join
    wait fork;
    env.figure("fence_storm_miss_cycles", $sformatf("%0d", look.t_rsp - look.t_acc));
    env.figure("fence_storm_fences", $sformatf("%0d", fences));
    env.expect_true(look.done && look.t_rsp - look.t_acc <= bound,
                    $sformatf("miss under a fence storm took %0d cycles, bound %0d", look.t_rsp - look.t_acc, bound));
    env.drain();
  endtask

  // Several misses to one page from one core and from all cores make one walk
  static task automatic coalesce_same_page(abt_env env);
    abt_space s = env.gen.host_space(16'd171);
    int reads;
    abt_item items[$];
    abt_outcome_t want;
    env.gen.populate(s, 16);
    for (int c = 0; c < NCORE; c++) begin
      env.use_space(c, s);
      env.cores[c].gap_pct = 0;
    end
    for (int round = 0; round < 4; round++) begin
      abt_page_t p = s.pages[round];
      want = predict(env, 0, s, p.va);
      reads = env.mem.reads;
      items.delete();
      for (int c = 0; c < NCORE; c++)
        for (int k = 0; k < (round % 2 == 0 ? 1 : 4); k++) begin
          abt_item it = abt_item::lookup(p.va + 8 * k + 64 * c, 1'b0);
          items.push_back(it);
          env.put(c, it);
        end
      foreach (items[i]) env.wait_item(items[i]);
      env.expect_true(env.mem.reads - reads >= 1 && env.mem.reads - reads <= want.reads,
                      $sformatf("%0d coalesced misses made %0d reads, one cold walk makes %0d", items.size(),
                                env.mem.reads - reads, want.reads));
    end
    env.drain();
  endtask

  // Lookups to one slice and different sets in every cycle, from every core
  static task automatic same_slice_back_to_back(abt_env env);
    abt_space s = env.gen.host_space(16'd251);
    abt_item items[$];
    for (int set = 0; set < 64; set++)
      void'(env.gen.vs_map(s, 64'h0000_0042_0000_5000 + (64'(set) << 15), 0, env.gen.alloc_data(4096),
                           PTE_V | PTE_R | PTE_A));
    for (int c = 0; c < NCORE; c++) begin
      env.use_space(c, s);
      env.cores[c].gap_pct = 0;
    end
    look_all(env, 0, s);
    for (int round = 0; round < 4; round++)
      for (int c = 0; c < NCORE; c++)
        foreach (s.pages[i]) begin
          abt_item it = abt_item::lookup(s.pages[(i + 8 * c) % s.pages.size()].va + 12'(8 * c), 1'b0);
          items.push_back(it);
          env.put(c, it);
        end
    foreach (items[i]) env.wait_item(items[i]);
    env.expect_true(env.model.hits > 1500, $sformatf("only %0d hits on one slice", env.model.hits));
    env.drain();
  endtask

  // Lookups from other cores accepted in each cycle around a walk's fill and last answer: they attach
  // or hit, and no second walk starts
  static task automatic lookup_in_fill_cycle(abt_env env);
    abt_space s = env.gen.host_space(16'd252);
    for (int k = 0; k < 24; k++)
      void'(env.gen.vs_map(s, 64'h0000_0043_0000_0000 + (64'(k) << 21), 0, env.gen.alloc_data(4096),
                           PTE_V | PTE_R | PTE_A));
    for (int c = 0; c < NCORE; c++) begin
      env.use_space(c, s);
      env.cores[c].gap_pct = 0;
    end
    for (int k = 0; k < 24; k++) begin
      abt_page_t p = s.pages[k];
      abt_item first = abt_item::lookup(p.va, 1'b0);
      abt_item late[$];
      abt_outcome_t want = predict(env, 0, s, p.va);
      int reads = env.mem.reads;
      longint beat;
      longint start = env.now;
      env.mem.ar_time.delete(p.leaf_pa);
      env.mem.ar_count.delete(p.leaf_pa);
      env.put(0, first);
      while (!env.mem.ar_time.exists(p.leaf_pa) && env.now - start < 5000) env.tick();
      beat = env.mem.ar_time[p.leaf_pa] + MEM_LATENCY;
      for (int c = 1; c < NCORE; c++) begin
        abt_item it = abt_item::lookup(p.va + 12'(16 * c), 1'b0);
        late.push_back(it);
        env.at(beat + (k % 3) + c - 2);
        env.put(c, it);
      end
      env.wait_item(first);
      foreach (late[i]) env.wait_item(late[i]);
      env.expect_true(env.mem.ar_count[p.leaf_pa] == 1 && env.mem.reads - reads <= want.reads,
                      $sformatf("page %0d: leaf read %0d times, %0d reads in all", k, env.mem.ar_count[p.leaf_pa],
                                env.mem.reads - reads));
    end
    env.drain();
  endtask

  // Every row of the modes table, answered by the port
  static task automatic bare_combinations(abt_env env);
    abt_guest g = env.gen.new_guest(14'd181);
    abt_space host = env.gen.host_space(16'd182);
    abt_space guest = env.gen.guest_space(g, 16'd183);
    bit [63:0] vas[$] = '{64'h0000_0000_1234_5678, 64'h00ff_ffff_ffff_f000, 64'h0100_0000_0000_0000,
                          64'hffff_8000_0000_0000, 64'h0000_8000_0000_0000, 64'h0003_ffff_ffff_f000,
                          64'h0004_0000_0000_0000, 64'h8000_0000_0000_1000, 64'hffff_ffff_ffff_f123};
    abt_item it;
    env.cores[0].gap_pct = 0;
    for (int row = 0; row < 6; row++) begin
      case (row)
        0: env.ctxw(0, `ABT_CSR_SATP, 0);
        1: env.ctxw(0, `ABT_CSR_SATP, host.satp);
        2: begin
          env.ctxw(0, `ABT_CSR_VSATP, 0);
          env.ctxw(0, `ABT_CSR_HGATP, 0);
        end
        3: env.ctxw(0, `ABT_CSR_HGATP, g.hgatp);
        4: begin
          env.ctxw(0, `ABT_CSR_VSATP, guest.vsatp);
          env.ctxw(0, `ABT_CSR_HGATP, 0);
        end
        default: env.ctxw(0, `ABT_CSR_HGATP, g.hgatp);
      endcase
      foreach (vas[i]) env.put(0, abt_item::lookup(vas[i], row >= 2));
    end
    env.drain();
  endtask

  // Every page size in each stage
  static task automatic page_sizes(abt_env env);
    abt_guest g = env.gen.new_guest(14'd191);
    abt_space host = env.gen.host_space(16'd192);
    abt_space guest = env.gen.guest_space(g, 16'd193);
    abt_space vsbare = env.gen.guest_space_vsbare(g);
    for (int level = 0; level < 4; level++)
      for (int napot = 0; napot < (level == 0 ? 2 : 1); napot++)
        for (int k = 0; k < 2; k++) begin
          bit [63:0] va;
          do va = env.gen.random_va(level, napot); while (!env.gen.vs_map(host, va, level,
              env.gen.alloc_data(napot ? 65536 : 64'd1 << abt_ptgen::level_shift(level)), PTE_V | PTE_R | PTE_A, napot));
          if (env.gstage_en)
            do va = env.gen.random_va(level, napot); while (!env.gen.vs_map(guest, va, level,
                {6'd0, env.gen.pick_gpa(g, abt_ptgen::level_size(level, napot))}, PTE_V | PTE_R | PTE_A, napot));
        end
    env.use_space(0, host);
    look_all(env, 0, host, 3);
    if (env.gstage_en) begin
      env.use_space(1, guest);
      look_all(env, 1, guest, 3);
      env.use_space(2, vsbare);
      look_all(env, 2, vsbare, 2);
    end
    env.drain();
  endtask

  // Request op 3, fence kind 3 and context-write kind 3
  static task automatic reserved_encodings(abt_env env);
    abt_space s = env.gen.host_space(16'd201);
    abt_item it = new();
    bit [31:0] data;
    bit [1:0] resp;
    env.gen.populate(s, 8);
    env.use_space(0, s);
    look_all(env, 0, s);
    it.req = '0;
    it.req.op = 2'd3;
    it.req.addr = s.pick_va();
    env.put(0, it);
    env.wait_item(it);
    env.tick(20);
    env.fence(0, 2'd3, 1'b0, 64'd0, 1'b0, 16'd0, it);
    env.ctxw(0, 2'd3, s.satp);
    env.ctxw(0, `ABT_CSR_SATP, {4'd8, s.satp[59:0]});
    env.ctxw(0, `ABT_CSR_HGATP, {4'd10, s.satp[59:0]});
    look_all(env, 0, s);
    env.reg_read(env.regs.REG_CTXW_STATUS, data, resp);
    env.reg_read(env.regs.REG_IRQ_STATUS, data, resp);
    env.drain();
  endtask

  // Lookups right before and after context writes, and unsupported modes
  static task automatic ctxw_ordering(abt_env env);
    abt_space a = env.gen.host_space(16'd211);
    abt_space b = env.gen.host_space(16'd212);
    env.gen.populate(a, 12);
    env.gen.populate(b, 12);
    env.cores[3].gap_pct = 0;
    for (int round = 0; round < 20; round++) begin
      abt_space s = round % 2 ? a : b;
      abt_space other = round % 2 ? b : a;
      env.put(3, abt_item::lookup(other.pick_va(), 1'b0));
      env.put(3, abt_item::ctxw(`ABT_CSR_SATP, s.satp));
      env.put(3, abt_item::lookup(s.pick_va(), 1'b0));
      if (round % 5 == 0) env.put(3, abt_item::ctxw(`ABT_CSR_SATP, {4'd8 + 4'(round % 3), s.satp[59:0]}));
      env.put(3, abt_item::lookup(s.pick_va(), 1'b0));
    end
    env.drain();
  endtask

  // Reset tests

  static task automatic reset_in_traffic(abt_env env, int pulse);
    abt_world w = load_world(env, 48);
    env.set_memory(80, 20, 1);
    fork
      run_traffic(env, w, 500, 10, 20, env.gstage_en, 1);
      os.run(w, 20, 300);
      for (int i = 0; i < 4; i++) begin
        env.tick(1500 + $urandom_range(3000));
        env.reset_block(pulse > 0 ? pulse : $urandom_range(8, 1));
      end
    join
    env.drain();
    env.figure($sformatf("%s_resets", env.name), $sformatf("%0d", env.resets));
  endtask

  // A reset with nothing in flight, then every register and a lookup again
  static task automatic reset_idle(abt_env env);
    abt_space s = env.gen.host_space(16'd241);
    env.gen.populate(s, 8);
    env.use_space(0, s);
    look_all(env, 0, s);
    env.drain();
    env.reset_block(3);
    check_all_registers(env);
    env.use_space(0, s);
    look_all(env, 0, s);
    env.drain();
  endtask

  // A request on every port in the first cycle after reset
  static task automatic reset_first_cycle_access(abt_env env);
    abt_item look = abt_item::lookup(64'h0000_0000_1234_5678, 1'b0);
    abt_item write = abt_item::ctxw(`ABT_CSR_SATP, 64'h9000_0001_2345_6000);
    abt_item f = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b0, 64'd0, 1'b0, 16'd0);
    abt_axil_txn rd = new();
    abt_axil_txn wr = new();
    abt_cmd_t c = '0;
    for (int k = 0; k < 3; k++) env.cores[k].gap_pct = 0;
    env.axil.delay_max = 0;
    env.remote.tx_gap_pct = 0;
    env.wait_link();
    env.reset_left = 6;
    env.tick(2);
    env.put(0, look);
    env.put(1, write);
    env.put(2, f);
    rd.addr = env.regs.REG_ID;
    wr.write = 1;
    wr.addr = env.regs.REG_CMD_ASID;
    wr.data = 32'h1234;
    wr.deq_at_start = env.model.global_dequeued;
    env.axil.reads.push_back(rd);
    env.axil.writes.push_back(wr);
    if (env.xlink_en) begin
      c.stage = `ABT_STAGE_HOST;
      env.remote.send(c);
    end
    env.wait_reset_done();
    env.wait_item(look);
    env.wait_item(f);
    while (!rd.done || !wr.done) env.tick();
    env.expect_true(look.t_acc == env.reset_end, "lookup not accepted in the first cycle after reset");
    env.expect_true(write.t_acc == env.reset_end, "context write not accepted in the first cycle after reset");
    // A fence is handshaken when the engine starts it, two cycles after it is presented
    env.expect_true(f.t_acc == env.reset_end + 2, $sformatf("fence accepted %0d cycles after reset, expected 2",
                                                            f.t_acc - env.reset_end));
    env.expect_true(rd.t_addr == env.reset_end, "register read not accepted in the first cycle after reset");
    env.expect_true(wr.t_addr == env.reset_end, "register write not accepted in the first cycle after reset");
    if (env.xlink_en)
      env.expect_true(env.remote.first_flit_after_reset == env.reset_end, "inbound flit not accepted in the first cycle after reset");
    env.drain();
  endtask

  // The block resets alone while the remote cluster keeps sending
  static task automatic reset_block_only(abt_env env);
    abt_world w = load_world(env, 32);
    if (!env.xlink_en) return;
    fork
      run_traffic(env, w, 300, 5, 10, env.gstage_en, 1);
      for (int i = 0; i < 30; i++) begin
        env.remote.send(random_command(w));
        env.tick(40 + $urandom_range(80));
      end
      for (int i = 0; i < 10; i++) begin
        bit [1:0] resp;
        env.global_cmd(random_command(w), resp);
        env.tick($urandom_range(200));
      end
      for (int i = 0; i < 3; i++) begin
        env.tick(800 + $urandom_range(1500));
        env.reset_block($urandom_range(6, 1));
      end
    join
    env.drain();
    env.expect_true(env.remote.acked_count > 0, "no remote command acknowledged");
  endtask

  // Link traffic both ways at the outstanding limit, and a restart of the remote cluster
  static task automatic link_crossing(abt_env env, bit restart);
    abt_world w = load_world(env, 24);
    if (!env.xlink_en) return;
    env.remote.hold_acks = 1;
    fork
      run_traffic(env, w, 200, 5, 10, env.gstage_en, 1);
      for (int i = 0; i < 12; i++) env.remote.send(random_command(w));
      for (int i = 0; i < 10; i++) begin
        bit [1:0] resp;
        env.global_cmd(random_command(w), resp);
      end
      begin
        env.tick(600);
        env.remote.hold_acks = 0;
        if (restart)
          for (int i = 0; i < 3; i++) begin
            env.tick(200 + $urandom_range(400));
            while (env.remote.tx_busy) env.tick();
            env.remote.restart();
          end
      end
    join
    env.drain();
    env.figure($sformatf("%s_remote_acked", env.name), $sformatf("%0d", env.remote.acked_count));
  endtask

  // Registers

  static task automatic check_all_registers(abt_env env);
    bit [31:0] data;
    bit [1:0] resp;
    bit [11:0] unmapped[4] = '{12'h300, 12'h7fc, 12'hffc, 12'h0fc};
    for (int a = 0; a < 12'h060; a += 4) env.reg_read(12'(a), data, resp);
    for (int c = 0; c < NCORE; c++)
      for (int k = 0; k < 16; k++) env.reg_read(12'(12'h100 + 12'h40 * c + 4 * k), data, resp);
    foreach (unmapped[i]) env.reg_read(unmapped[i], data, resp);
  endtask

  static task automatic reg_reset_values(abt_env env);
    env.tick(4);
    check_all_registers(env);
    env.drain();
  endtask

  static task automatic reg_access_rules(abt_env env);
    bit [31:0] data;
    bit [1:0] resp;
    bit [11:0] rw[$] = '{12'h010, 12'h014, 12'h018, 12'h01c, 12'h020, 12'h024, 12'h044};
    bit [11:0] read_only[$] = '{12'h000, 12'h004, 12'h030, 12'h034, 12'h038, 12'h03c, 12'h048, 12'h04c, 12'h050,
                                12'h058, 12'h100, 12'h118, 12'h124, 12'h1e8};
    bit [11:0] unmapped[$] = '{12'h008, 12'h02c, 12'h060, 12'h130, 12'h13c, 12'h400, 12'hffc};
    for (int round = 0; round < 6; round++) begin
      env.axil.delay_max = round;
      env.axil.ready_pct = 100 - 15 * round;
      foreach (rw[i]) begin
        env.reg_write(rw[i] | 12'($urandom_range(3)), $urandom, resp);
        env.reg_read(rw[i] | 12'($urandom_range(3)), data, resp);
      end
      foreach (read_only[i]) env.reg_write(read_only[i], $urandom, resp);
      foreach (unmapped[i]) env.reg_write(unmapped[i], $urandom, resp);
      env.reg_read(12'h028, data, resp);
    end
    fork
      for (int i = 0; i < 20; i++) env.reg_write(rw[$urandom_range(rw.size() - 1)], $urandom, resp);
      begin
        bit [31:0] d;
        bit [1:0] r;
        for (int i = 0; i < 20; i++) env.reg_read(12'h000, d, r);
      end
    join
    check_all_registers(env);
    env.drain();
  endtask

  // Interrupt causes, W1C and the irq output
  static task automatic reg_w1c_irq(abt_env env);
    abt_space s = env.gen.host_space(16'd221);
    abt_item it;
    bit [31:0] data;
    bit [1:0] resp;
    abt_cmd_t c = '0;
    env.gen.populate(s, 4);
    env.image.poke(s.pages[0].leaf_pa, env.image.peek(s.pages[0].leaf_pa), 1'b1);
    env.use_space(0, s);
    env.lookup(0, 64'h0000_8000_0000_0000, 1'b0, it);
    env.lookup(0, s.pages[0].va, 1'b0, it);
    env.ctxw(0, `ABT_CSR_SATP, 64'h5000_0000_0000_0000);
    c.stage = `ABT_STAGE_HOST;
    os.shootdown(c, VIA_GLOBAL);
    env.tick(40);
    env.reg_read(env.regs.REG_IRQ_STATUS, data, resp);
    env.expect_true(data[4:0] == 5'b10111, $sformatf("IRQ_STATUS %h after four causes", data));
    for (int bit_index = 0; bit_index < 5; bit_index++) begin
      env.reg_write(env.regs.REG_IRQ_ENABLE, 32'd1 << bit_index, resp);
      env.tick(2);
      env.expect_true(env.vif.irq == env.regs.irq_status[bit_index], $sformatf("irq wrong with enable bit %0d", bit_index));
      env.reg_write(env.regs.REG_IRQ_STATUS, 32'd1 << bit_index, resp);
      env.tick(2);
      env.expect_true(env.vif.irq == 0, $sformatf("irq still high after clearing bit %0d", bit_index));
    end
    env.reg_write(env.regs.REG_CTXW_STATUS, 32'hff, resp);
    check_all_registers(env);
    env.drain();
  endtask

  // Fault records of every core
  static task automatic reg_fault_records(abt_env env);
    abt_guest g = env.gen.new_guest(14'd231);
    abt_space host = env.gen.host_space(16'd232);
    abt_space guest = env.gen.guest_space(g, 16'd233);
    bit [1:0] resp;
    env.gen.populate(host, 4);
    for (int c = 0; c < NCORE; c++) begin
      abt_item it;
      env.use_space(c, c % 2 && env.gstage_en ? guest : host);
      env.lookup(c, 64'h0000_8000_0000_0000 + 4096 * c, c % 2 && env.gstage_en, it);
      env.lookup(c, 64'h0000_0070_0000_0000 + 4096 * c, c % 2 && env.gstage_en, it);
      if (c % 2 && env.gstage_en) begin
        bit [63:0] va = 64'h0000_0071_0000_0000 + 4096 * c;
        void'(env.gen.vs_map(guest, va, 0, 56'h3_0000_0000 | (56'(c / 4) << 53), PTE_V | PTE_R | PTE_A));
        env.lookup(c, va, 1'b1, it);
      end
    end
    check_all_registers(env);
    for (int c = 0; c < NCORE; c += 3) env.reg_write(12'(12'h11c + 12'h40 * c), 0, resp);
    check_all_registers(env);
    env.drain();
  endtask

  // The C register header against the register map
  static task automatic reg_header(abt_env env);
    string names[$] = '{"ABT_ID", "ABT_CAP", "ABT_CMD_OP", "ABT_CMD_ASID", "ABT_CMD_VMID", "ABT_CMD_ADDR_LO",
                        "ABT_CMD_ADDR_HI", "ABT_CMD_PAGES", "ABT_CMD_PUSH", "ABT_QUEUE_STATUS", "ABT_PUSH_COUNT",
                        "ABT_DEQ_COUNT", "ABT_DONE_COUNT", "ABT_IRQ_STATUS", "ABT_IRQ_ENABLE", "ABT_LINK_STATUS",
                        "ABT_TAG_STATUS", "ABT_AXI_ERR_ADDR_LO", "ABT_AXI_ERR_ADDR_HI", "ABT_AXI_ERR_RESP",
                        "ABT_CTXW_STATUS"};
    int unsigned offsets[$] = '{'h000, 'h004, 'h010, 'h014, 'h018, 'h01c, 'h020, 'h024, 'h028, 'h030, 'h034, 'h038,
                                'h03c, 'h040, 'h044, 'h048, 'h04c, 'h050, 'h054, 'h058, 'h05c};
    string core_names[$] = '{"ABT_SATP_LO", "ABT_SATP_HI", "ABT_VSATP_LO", "ABT_VSATP_HI", "ABT_HGATP_LO",
                             "ABT_HGATP_HI", "ABT_FAULT_INFO", "ABT_FAULT_COUNT", "ABT_FAULT_VA_LO",
                             "ABT_FAULT_VA_HI", "ABT_FAULT_GPA_LO", "ABT_FAULT_GPA_HI"};
    string field_names[$] = '{"ABT_ID_VALUE", "ABT_CAP_GSTAGE_MASK", "ABT_CAP_XLINK_MASK", "ABT_CAP_CORES_MASK",
                              "ABT_CAP_CONTEXTS_MASK", "ABT_CAP_LTAGS_MASK", "ABT_CMD_OP_STAGE_MASK",
                              "ABT_CMD_OP_ADDR_EN_MASK", "ABT_CMD_OP_ASID_EN_MASK", "ABT_CMD_OP_VMID_EN_MASK",
                              "ABT_STAGE_HOST", "ABT_STAGE_VS", "ABT_STAGE_G", "ABT_STAGE_ALL", "ABT_CMD_ASID_MASK",
                              "ABT_CMD_VMID_MASK", "ABT_CMD_PAGES_MASK", "ABT_CMD_ADDR_LO_MASK",
                              "ABT_CMD_ADDR_HI_MASK", "ABT_QUEUE_DEPTH_MASK", "ABT_QUEUE_ENTRIES", "ABT_IRQ_DONE",
                              "ABT_IRQ_FAULT", "ABT_IRQ_AXI_ERR", "ABT_IRQ_OVERFLOW", "ABT_IRQ_CTXW",
                              "ABT_LINK_SYNCED_MASK", "ABT_LINK_TX_OUT_MASK", "ABT_TAG_FREE_MASK",
                              "ABT_TAG_BUSY_CTX_MASK", "ABT_AXI_ERR_ADDR_HI_MASK", "ABT_AXI_ERR_RESP_MASK",
                              "ABT_AXI_ERR_VALID_MASK", "ABT_CTXW_BAD_MASK", "ABT_FAULT_KIND_MASK",
                              "ABT_FAULT_IMPLICIT_MASK", "ABT_FAULT_VALID_MASK", "ABT_FAULT_PAGE", "ABT_FAULT_GUEST",
                              "ABT_FAULT_ACCESS", "ABT_FAULT_VA_LO_MASK", "ABT_FAULT_VA_HI_MASK",
                              "ABT_FAULT_GPA_HI_MASK"};
    int unsigned fields[$] = '{32'h4142_5401, 32'h1, 32'h2, 32'hf00, 32'h1f_0000, 32'hff00_0000, 32'h3, 32'h4, 32'h8,
                               32'h10, 0, 1, 2, 3, 32'hffff, 32'h3fff, 32'hffff, 32'hffff_f000, 32'h3_ffff, 32'hf, 8,
                               32'h1, 32'h2, 32'h4, 32'h8, 32'h10, 32'h1, 32'he, 32'h3f, 32'h3f_0000, 32'hff_ffff,
                               32'h3, 32'h8000_0000, 32'hff, 32'h3, 32'h10, 32'h100, 1, 2, 3, 32'hffff_f000,
                               32'h3_ffff, 32'hff_ffff};
    bit [31:0] data;
    bit [1:0] resp;
    int found;
    foreach (names[i]) begin
      int unsigned value = abt_hdr_value(names[i], 0, found);
      env.expect_true(found != 0 && value == offsets[i], $sformatf("header %s = %h, register map %h", names[i], value,
                                                               offsets[i]));
    end
    for (int c = 0; c < NCORE; c++)
      foreach (core_names[i]) begin
        int unsigned value = abt_hdr_value(core_names[i], c, found);
        env.expect_true(found != 0 && value == 32'h100 + 32'h40 * c + 4 * i,
                        $sformatf("header %s(%0d) = %h", core_names[i], c, value));
      end
    foreach (field_names[i]) begin
      int unsigned value = abt_hdr_value(field_names[i], 0, found);
      env.expect_true(found != 0 && value == fields[i], $sformatf("header %s = %h, register map %h", field_names[i],
                                                              value, fields[i]));
    end

    // The block answers at the header's offsets
    env.reg_read(12'(abt_hdr_value("ABT_ID", 0, found)), data, resp);
    env.expect_true(data == abt_hdr_value("ABT_ID_VALUE", 0, found), "ID read through the header offset");
    env.reg_read(12'(abt_hdr_value("ABT_CAP", 0, found)), data, resp);
    env.expect_true((data & abt_hdr_value("ABT_CAP_CONTEXTS_MASK", 0, found)) >> 16 == 16, "CAP contexts field");
    env.drain();
  endtask

  // Global commands under lookup load, completion order and interrupt
  static task automatic global_under_load(abt_env env);
    abt_world w = load_world(env, 48);
    bit [31:0] last_done = 0;
    bit [31:0] data;
    bit [1:0] resp;
    bit done = 0;
    env.set_memory(90, 20, 1);
    env.reg_write(env.regs.REG_IRQ_ENABLE, 32'h1, resp);
    fork
      begin
        run_traffic(env, w, 300, 5, 10, env.gstage_en, 1);
      end
      begin
        for (int i = 0; i < 40; i++) env.global_cmd(random_command(w), resp);
        done = 1;
      end
      while (!done) begin
        env.reg_read(env.regs.REG_DONE_COUNT, data, resp, 1'b0);
        env.expect_true(data >= last_done, "DONE_COUNT went backwards");
        last_done = data;
      end
    join
    env.drain();
    env.tick(40);
    env.expect_true(env.vif.irq, "no interrupt after global commands completed");
    check_all_registers(env);
    env.reg_write(env.regs.REG_IRQ_STATUS, 32'h1f, resp);
    env.tick(2);
    env.expect_true(!env.vif.irq, "interrupt stays high after clearing");
    env.figure($sformatf("%s_global_ack_worst_cycles", env.name), $sformatf("%0d", env.model.max_global_latency));
  endtask

  // A full global queue: pushes while the link holds the dequeue
  static task automatic global_queue_full(abt_env env);
    abt_cmd_t c = '0;
    bit [1:0] resp;
    bit [31:0] data;
    int rejected = 0;
    if (!env.xlink_en) return;
    env.wait_link();
    env.remote.hold_acks = 1;
    c.stage = `ABT_STAGE_HOST;
    c.asid_en = 1;
    env.global_cmd(c, resp);
    for (int i = 0; i < 13; i++) begin
      env.reg_write(env.regs.REG_CMD_PUSH, 0, resp);
      if (resp == `ABT_AXI_RESP_SLVERR) rejected++;
    end
    env.reg_read(env.regs.REG_QUEUE_STATUS, data, resp);
    env.expect_true(data == 8, $sformatf("QUEUE_STATUS %0d with the queue full", data));
    env.expect_true(rejected == 2, $sformatf("%0d pushes rejected, expected 2", rejected));
    env.reg_read(env.regs.REG_IRQ_STATUS, data, resp);
    env.remote.hold_acks = 0;
    env.drain();
    check_all_registers(env);
  endtask

  static task automatic run(abt_env env, string name);
    os = new(env);
    case (name)
      "smoke", "smoke_nog", "smoke_nolink", "smoke_min": smoke(env);
      "hit_latency": hit_latency(env);
      "random_single", "random_single_s2": random_mix(env, 4, 0, 400, 1);
      "random_nested", "random_nested_s2", "random_nested_s3": random_mix(env, 2, 2, 400, 1);
      "random_short_nog", "random_short_nolink", "random_short_min": random_mix(env, 2, 2, 150, 1);
      "random_resets": random_mix(env, 2, 2, 500, 1, 1);
      "two_vmids_one_gva": two_vmids_one_gva(env);
      "gstage_fault_on_vs_pte": gstage_fault_on_vs_pte(env);
      "pte_checks": pte_checks(env);
      "gpa_high_bits": gpa_high_bits(env);
      "axi_error_each_stage": axi_error_each_stage(env);
      "walk_slot_starvation": walk_slot_starvation(env);
      "release_under_quick_walks": release_under_quick_walks(env);
      "inval_on_leaf_return": inval_on_leaf_return(env);
      "tag_exhaustion": tag_exhaustion(env);
      "scrub_sweep_idle": abt_tests_tags::scrub_sweep(env, 1'b0);
      "scrub_sweep_urgent": abt_tests_tags::scrub_sweep(env, 1'b1);
      "tag_wait_slow_memory", "tag_wait_slow_memory_min": abt_tests_tags::tag_wait_slow_memory(env);
      "alloc_at_fence_start": abt_tests_window::alloc_at_fence_start(env);
      "cold_nested_reads": cold_nested_reads(env);
      "warm_nested_miss": warm_nested_miss(env);
      "shootdown_bound_full_load", "shootdown_bound_nolink": shootdown_bound_full_load(env);
      "flush_on_back_to_back_lookups": flush_on_back_to_back_lookups(env);
      "resolve_during_retire": resolve_during_retire(env);
      "gstage_remap_gvma": gstage_remap_gvma(env);
      "split_superpage_va_fence": split_superpage_va_fence(env);
      "gpa_bits_49_48": gpa_bits_49_48(env);
      "fence_storm_restart_limit": fence_storm_restart_limit(env);
      "coalesce_same_page": coalesce_same_page(env);
      "same_slice_back_to_back": same_slice_back_to_back(env);
      "lookup_in_fill_cycle": lookup_in_fill_cycle(env);
      "bare_combinations", "bare_combinations_nog": bare_combinations(env);
      "page_sizes": page_sizes(env);
      "reserved_encodings": reserved_encodings(env);
      "ctxw_ordering": ctxw_ordering(env);
      "reset_idle": reset_idle(env);
      "reset_in_traffic": reset_in_traffic(env, 0);
      "reset_one_cycle": reset_in_traffic(env, 1);
      "reset_first_cycle_access", "reset_first_cycle_access_nolink": reset_first_cycle_access(env);
      "reset_block_only": reset_block_only(env);
      "link_crossing": link_crossing(env, 0);
      "link_remote_reset": link_crossing(env, 1);
      "reg_reset_values", "reg_reset_values_nog", "reg_reset_values_nolink", "reg_reset_values_min":
      reg_reset_values(env);
      "reg_access_rules": reg_access_rules(env);
      "reg_w1c_irq", "reg_w1c_irq_nolink": reg_w1c_irq(env);
      "reg_fault_records": reg_fault_records(env);
      "reg_header": reg_header(env);
      "global_under_load", "global_under_load_nolink": global_under_load(env);
      "global_queue_full": global_queue_full(env);
      "attach_on_context_free": abt_tests_review::attach_on_context_free(env);
      "split_in_scope_cycle": abt_tests_review::split_in_scope_cycle(env);
      "response_slot_contention": abt_tests_review::response_slot_contention(env);
      "protected_walk_holdoff": abt_tests_review::protected_walk_holdoff(env);
      "reset_during_sync": abt_tests_review::reset_during_sync(env);
      "reset_outputs_low", "reset_outputs_low_nolink": abt_tests_review::reset_outputs_low(env);
      "reg_w1c_set_wins": abt_tests_review::reg_w1c_set_wins(env);
      "reg_done_count", "reg_done_count_nolink": abt_tests_review::reg_done_count(env);
      "reg_channel_order": abt_tests_review::reg_channel_order(env);
      "way_hits_every_slice": abt_tests_cov::way_hits_every_slice(env);
      "gstage_implicit_no_read": abt_tests_cov::gstage_implicit_no_read(env);
      "fault_count_clear_cycle": abt_tests_cov::fault_count_clear_cycle(env);
      "link_restart_corners": abt_tests_cov::link_restart_corners(env);
      "split_scope_cycle_sweep": abt_tests_cov::split_scope_cycle_sweep(env);
      "l1_broadcast_fields": abt_tests_mutants::l1_broadcast_fields(env);
      "fill_compare_backlog": abt_tests_mutants::fill_compare_backlog(env);
      "waiting_miss_after_asid_fence": abt_tests_gaps::waiting_miss_after_asid_fence(env);
      "link_ack_against_sync": abt_tests_gaps::link_ack_against_sync(env);
      "link_staggered_resets": abt_tests_gaps::link_staggered_resets(env);
      "hit_at_engine_start": abt_tests_start::hit_at_engine_start(env);
      "hit_at_engine_start_remote": abt_tests_start::hit_at_engine_start_remote(env);
      "hit_at_engine_start_stage": abt_tests_start::hit_at_engine_start_stage(env);
      "hit_at_engine_start_global": abt_tests_start::hit_at_engine_start_global(env);
      "random_remote_resets": abt_tests_start::random_remote_resets(env);
      "probe_behind_fill": abt_tests_probe::probe_behind_fill(env);
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
