// Directed tests for coverage holes

class abt_tests_cov;

  static function abt_outcome_t predict(abt_env env, abt_space s, bit [63:0] va);
    abt_lookup l = new();
    abt_outcome_t outs[$];
    l.va = va;
    l.ctx = s.ctx();
    l.t_acc = env.now;
    l.t_rsp = env.now;
    env.model.xlate.outcomes(l, outs);
    return outs[0];
  endfunction

  // Eight pages in one set of every slice, looked up twice, so that the
  // second round hits every way
  static task automatic way_hits_every_slice(abt_env env);
    abt_space s = env.gen.host_space(16'd301);
    bit [63:0] vas[8][8];
    int misses[8];
    int hits[8];

    for (int slice = 0; slice < 8; slice++)
      for (int way = 0; way < 8; way++) begin
        vas[slice][way] = 64'h0000_0010_0000_0000 | (64'(way + 1) << 22) | (64'(slice + 40) << 15) |
            (64'(slice) << 12);
        void'(env.gen.vs_map(s, vas[slice][way], 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_A));
      end

    // Fill one way at a time, each core in its own slice
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < NCORE; c++) begin
        automatic int core = c;
        if (round == 0) env.use_space(core, s);
        env.cores[core].gap_pct = 0;
        fork
          for (int way = 0; way < 8; way++) begin
            abt_item it;
            env.lookup(core, vas[core][way] + 12'(8 * way), 1'b0, it);
            if (it.rsp.kind == `ABT_RSP_XLATE && it.rsp.hit) hits[core]++;
            else misses[core]++;
          end
        join_none
      end
      wait fork;
    end

    // A set of eight ways holds all eight pages, so none is evicted
    for (int c = 0; c < NCORE; c++)
      env.expect_true(hits[c] == 8 && misses[c] == 8,
                      $sformatf("slice %0d: %0d hits and %0d misses over two rounds of eight pages", c, hits[c],
                                misses[c]));
    env.drain();
  endtask

  // G-stage leaf with X set and R clear over a VS-stage table: an implicit
  // guest-page fault
  static task automatic gstage_implicit_no_read(abt_env env);
    abt_guest g;
    abt_space s;
    bit [63:0] va = 64'h0000_0012_0040_3000;
    abt_item it;
    abt_outcome_t want;
    if (!env.gstage_en) return;
    g = env.gen.new_guest(14'd304);
    s = new();
    s.virt = 1;
    s.guest = g;
    s.guest_tables = 1;
    s.hgatp = g.hgatp;
    s.root = {6'd0, env.gen.guest_table(g, PTE_V | PTE_X | PTE_U | PTE_A)};
    s.vsatp = make_atp(`ABT_MODE_SV48, 16'd305, s.root[55:12]);
    void'(env.gen.vs_map(s, va, 0, {6'd0, env.gen.pick_gpa(g, `ABT_SIZE_4K)}, PTE_V | PTE_R | PTE_A));
    env.use_space(0, s);
    want = predict(env, s, va);
    env.expect_true(want.kind == `ABT_RSP_FAULT && want.fault == `ABT_FAULT_GUEST && want.implicit &&
                    want.gpa == s.root[49:0] + 8 * abt_ptgen::v_index(va, 3),
                    $sformatf("testbench: model gives %s", outcome_str(want)));
    env.lookup(0, va, 1'b1, it);
    env.expect_true(it.rsp.kind == `ABT_RSP_FAULT && it.rsp.fault == `ABT_FAULT_GUEST && it.rsp.implicit,
                    $sformatf("got %s", rsp_str(it.rsp)));
    env.drain();
  endtask

  // Local faults swept over the cycles around a write that clears
  // FAULT_COUNT. A fault before the write's handshake is cleared, one after
  // its B response is counted, and one in between may go either way.
  static task automatic fault_count_clear_cycle(abt_env env);
    abt_space s = env.gen.host_space(16'd306);
    bit [11:0] count_addr = 12'h11c;
    bit [11:0] info_addr = 12'h118;
    bit [63:0] bad_va = 64'h0000_8000_0000_0000;
    bit [31:0] count;
    bit [31:0] info;
    bit [1:0] resp;
    env.cores[0].gap_pct = 0;
    env.axil.delay_max = 0;
    env.axil.ready_pct = 100;
    env.use_space(0, s);

    for (int round = 0; round < 24; round++) begin
      int offset = round % 12 - 5;
      abt_axil_txn write = new();
      abt_item earlier;
      abt_item look = abt_item::lookup(bad_va + 64'(round) * 4096, 1'b0);
      int low;
      int high;
      env.lookup(0, bad_va, 1'b0, earlier);
      env.tick(4);
      write.write = 1;
      write.addr = count_addr;
      write.data = $urandom;
      write.t_start = env.now;
      if (offset < 0) begin
        env.put(0, look);
        env.tick(-offset);
        env.axil.writes.push_back(write);
      end else begin
        env.axil.writes.push_back(write);
        env.tick(offset);
        env.put(0, look);
      end
      env.wait_item(look);
      while (!write.done) env.tick();

      low = look.t_rsp > write.t_done ? 1 : 0;
      high = look.t_rsp >= write.t_addr ? 1 : 0;
      env.reg_read(count_addr, count, resp, 1'b0);
      env.reg_read(info_addr, info, resp, 1'b0);
      env.expect_true(look.rsp.kind == `ABT_RSP_FAULT && count >= low && count <= high && info[8] == (count != 0),
                      $sformatf("fault at %0d, clear handshake %0d, B at %0d: FAULT_COUNT %0d, FAULT_INFO %h",
                                look.t_rsp, write.t_addr, write.t_done, count, info));
    end

    // A clear with no fault near it, then the model's values again
    env.tick(8);
    env.reg_write(count_addr, 0, resp);
    env.reg_read(count_addr, count, resp);
    env.reg_read(info_addr, info, resp);
    env.drain();
  endtask

  // Wait until the remote cluster owes the block a number of acknowledges
  static task automatic wait_owed(abt_env env, int count);
    longint start = env.now;
    while (env.remote.owed.size() < count && env.now - start < 5000) env.tick();
    if (env.remote.owed.size() < count)
      env.fail($sformatf("the remote cluster received %0d of %0d commands", env.remote.owed.size(), count));
  endtask

  // Link restarts with our commands unacknowledged, with acknowledges in
  // flight across a block reset, and with half a remote command received
  static task automatic link_restart_corners(abt_env env);
    abt_os os = new(env);
    abt_cmd_t c = '0;
    bit [1:0] resp;
    longint start;
    if (!env.xlink_en) return;
    c.stage = `ABT_STAGE_HOST;
    c.asid_en = 1;
    env.wait_link();

    // The remote cluster restarts owing three acknowledges, so the block
    // sends those commands again after SYNC_ACK
    env.remote.hold_acks = 1;
    for (int i = 0; i < 3; i++) begin
      c.asid = 16'(311 + i);
      env.global_cmd(c, resp);
    end
    wait_owed(env, 3);
    env.remote.restart();
    env.remote.hold_acks = 0;
    env.drain();
    env.expect_true(env.model.global_local_done == env.model.global_pushed,
                    "global commands sent before the remote restart did not complete");

    // The block resets while the remote cluster still owes acknowledges,
    // which then reach the block while it drains
    env.remote.hold_acks = 1;
    for (int i = 0; i < 2; i++) begin
      c.asid = 16'(321 + i);
      env.global_cmd(c, resp);
    end
    wait_owed(env, 2);
    env.reset_block(2);
    env.remote.hold_acks = 0;
    env.wait_link();

    // The remote cluster resets between the header and the address flit of
    // its own command
    env.remote.tx_gap_pct = 0;
    c.asid = 16'd331;
    env.remote.send(c);
    start = env.now;
    while (!env.remote.hdr_out && env.now - start < 5000) env.tick();
    env.expect_true(env.remote.hdr_out, "the block never took the header flit");
    env.remote.restart();
    env.wait_link();

    // The link carries commands both ways again
    c.asid = 16'd332;
    os.shootdown(c, VIA_REMOTE);
    c.asid = 16'd333;
    os.shootdown(c, VIA_GLOBAL);
    env.drain();
    env.expect_true(env.remote.restarts >= 2, $sformatf("%0d remote restarts", env.remote.restarts));
  endtask

  // A VS-stage VA fence whose scope cycle is swept across the cycle in which
  // a split walk hands over its result, with the VS leaf moved just before
  // the fence. The sweep is timed from the walk's response, measured in a
  // first round.
  static task automatic split_scope_cycle_sweep(abt_env env);
    abt_os os = new(env);
    abt_guest g;
    abt_space s;
    bit [63:0] va = 64'h0000_0079_0020_0000;
    bit [49:0] targets[2] = '{50'h0002_0000_0000, 50'h0002_0020_0000};
    bit [55:0] leaf;
    bit [7:0] flags = PTE_V | PTE_R | PTE_A;
    int answer = -1;
    int lag = 0;
    if (!env.gstage_en) return;
    g = env.gen.new_guest(14'd307);
    s = env.gen.guest_space(g, 16'd308);
    for (int t = 0; t < 2; t++)
      for (int i = 0; i < 48; i++)
        void'(env.gen.g_map(g, targets[t] + 50'(i) * 4096, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_U | PTE_A));
    void'(env.gen.vs_map(s, va, 1, {6'd0, targets[0]}, flags));
    leaf = s.pages[0].leaf_pa;
    env.cores[0].gap_pct = 0;
    env.cores[1].gap_pct = 0;
    env.use_space(0, s);
    env.ctxw(1, `ABT_CSR_HGATP, s.hgatp);

    for (int round = 0; round < 48; round++) begin
      int d = round % 16 - 12;
      int now_target = round % 2;
      bit [63:0] piece = va + 64'(round) * 4096;
      bit [55:0] word = env.gen.g_pte_pa(g, targets[now_target] + 50'(round) * 4096, 0, 1'b0);
      abt_item look = abt_item::lookup(piece + 12'h1a8, 1'b1);
      abt_item again;
      abt_item f;
      longint start;
      longint beat;

      // A context-wide fence first, so the context holds no split flag
      env.fence(1, `ABT_FENCE_HFENCE_VVMA, 1'b0, 64'd0, 1'b1, s.asid(), f);
      start = env.now;
      env.mem.ar_time.delete(word);
      env.put(0, look);
      while (!env.mem.ar_time.exists(word) && !look.done && env.now - start < 20000) env.tick();
      if (!env.mem.ar_time.exists(word)) begin
        env.fail($sformatf("round %0d: the walk never read the G-stage leaf of its piece", round));
        env.wait_item(look);
        continue;
      end
      beat = env.mem.ar_time[word] + MEM_LATENCY;

      // The first round only measures the walk's answer time
      if (answer < 0) begin
        env.wait_item(look);
        answer = int'(look.t_rsp - beat);
        os.edit(leaf, make_pte({6'd0, targets[(round + 1) % 2]} >> 12, flags));
        env.fence(1, `ABT_FENCE_HFENCE_VVMA, 1'b1, piece, 1'b1, s.asid(), f);
        continue;
      end

      env.at(beat + answer + d - 1 - lag);
      os.edit(leaf, make_pte({6'd0, targets[(round + 1) % 2]} >> 12, flags));
      f = abt_item::fence(`ABT_FENCE_HFENCE_VVMA, 1'b1, piece, 1'b1, s.asid());
      env.at(beat + answer + d - lag);
      env.put(1, f);
      env.wait_item(look);
      env.wait_item(f);
      if (f.t_acc > beat + answer + d) lag += int'(f.t_acc - (beat + answer + d));
      if (lag > 4) lag = 4;

      // The piece looked up after the acknowledge uses the moved leaf
      again = abt_item::lookup(piece + 12'h2b0, 1'b1);
      env.put(0, again);
      env.wait_item(again);
      env.expect_true(again.rsp.kind == `ABT_RSP_XLATE &&
                      again.rsp.gppn == 38'(targets[(round + 1) % 2] >> 12) + 38'(round),
                      $sformatf("round %0d: piece after the fence has guest page %h", round, again.rsp.gppn));
    end
    env.figure("split_scope_sweep_answer_after_last_read", $sformatf("%0d", answer));
    env.drain();
  endtask
endclass
