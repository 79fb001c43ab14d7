// Lookups around the start of an invalidation, and resets of the remote cluster

class abt_tests_start;
  localparam bit [63:0] PAGE_VA = 64'h0000_0052_3456_7000;
  localparam bit [15:0] ASID = 16'h01d1;
  localparam int OFFSET_FIRST = -3;
  localparam int OFFSET_LAST = 3;
  localparam int TRIES = 8;
  localparam int FENCE_CORE = 0;
  localparam int PROBE_CORE = 2;
  localparam int OTHER_CORE = 3;
  localparam bit [2:0] PROBE_ID = 3'd5;
  localparam bit [2:0] AFTER_ID = 3'd6;

  typedef enum {
    VA_FENCE,
    ASID_FENCE,
    GLOBAL_VA
  } kind_e;

  static bit stop;
  static bit pause_remote;
  static bit push_now;
  static bit trace;

  static function string list(string items);
    return items == "" ? "none" : items.substr(1, items.len() - 1);
  endfunction

  static function string kind_name(kind_e kind);
    case (kind)
      VA_FENCE: return "va_fence";
      ASID_FENCE: return "asid_fence";
      default: return "global_va";
    endcase
  endfunction

  // Latest global command pushed
  static function abt_sd_rec last_global(abt_env env);
    for (int i = env.model.xlate.log.size() - 1; i >= 0; i--)
      if (env.model.xlate.log[i].source == SRC_GLOBAL) return env.model.xlate.log[i];
    return null;
  endfunction

  // Warm the page on the probe core until a lookup of it hits
  static task automatic warm(abt_env env);
    for (int i = 0; i < 4; i++) begin
      abt_item it = abt_item::lookup(PAGE_VA + 12'h100 + 8 * i, 1'b0);
      env.put(PROBE_CORE, it);
      env.wait_item(it);
      if (it.rsp.hit && it.rsp.kind == `ABT_RSP_XLATE) return;
    end
    env.fail("the page never hit after its walk, so the round cannot run");
  endtask

  // One command with the probe lookup presented delay cycles after it.
  // Offsets are counted from the command's start.
  static task automatic round(abt_env env, abt_os os, abt_space s, kind_e kind, int delay, output int presented,
                              output int offset, output bit hit);
    abt_item probe = abt_item::lookup(PAGE_VA + 12'h2c8, 1'b0);
    abt_item after_probe = abt_item::lookup(PAGE_VA + 12'h5f0, 1'b0);
    abt_item after_other = abt_item::lookup(PAGE_VA + 12'h9a8, 1'b0);
    abt_item checks[$];
    abt_item f = null;
    abt_sd_rec rec = null;
    longint base;
    longint t_start;
    longint t_ack;
    longint limit;

    warm(env);
    os.remap(s, s.pages[0]);
    env.tick(2);

    probe.pick_id = 0;
    probe.req.id = PROBE_ID;
    after_probe.pick_id = 0;
    after_probe.req.id = AFTER_ID;
    env.vif.probe_core = 3'(PROBE_CORE);
    env.vif.probe_id = PROBE_ID;
    env.vif.probe_on = 1;

    case (kind)
      VA_FENCE: f = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b1, PAGE_VA, 1'b1, ASID);
      ASID_FENCE: f = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b0, 64'd0, 1'b1, ASID);
      default: ;
    endcase

    base = env.now + 16;
    fork
      begin
        bit [1:0] resp;
        env.at(base);
        if (f != null) env.put(FENCE_CORE, f);
        else env.reg_write(env.regs.REG_CMD_PUSH, 32'd1, resp);
      end
      begin
        env.at(base + delay);
        env.put(PROBE_CORE, probe);
      end
    join

    // Acknowledge: the fence response, or the broadcast of the global command
    if (f != null) begin
      env.wait_item(f);
      t_start = f.t_acc;
      t_ack = f.t_rsp;
    end else begin
      rec = last_global(env);
      limit = env.now + 2000;
      while (rec != null && !rec.acked && env.now < limit) env.tick();
      if (rec == null || !rec.acked) begin
        env.fail("global command never completed");
        env.vif.probe_on = 0;
        presented = 0;
        offset = 0;
        hit = 0;
        return;
      end
      t_start = rec.t_acc;
      t_ack = rec.t_ack;
    end

    // Lookups accepted after the acknowledge, on the probe core and another core
    env.put(PROBE_CORE, after_probe);
    env.put(OTHER_CORE, after_other);
    env.wait_item(probe);
    env.wait_item(after_probe);
    env.wait_item(after_other);
    env.vif.probe_on = 0;

    presented = int'(probe.t_present - t_start);
    offset = int'(probe.t_acc - t_start);
    hit = probe.rsp.hit;
    if (probe.rsp.hit && probe.t_rsp > t_ack)
      env.fail($sformatf("%s: hit of a lookup accepted at offset %0d answered %0d cycles after the acknowledge",
                         kind_name(kind), offset, probe.t_rsp - t_ack));
    if (probe.rsp.hit && probe.t_acc > t_ack)
      env.fail($sformatf("%s: lookup accepted after the acknowledge hit", kind_name(kind)));
    checks.push_back(after_probe);
    checks.push_back(after_other);
    foreach (checks[i]) begin
      abt_item it = checks[i];
      if (it.t_acc <= t_ack)
        env.fail($sformatf("%s: check lookup accepted at %0d, not after the acknowledge at %0d", kind_name(kind),
                           it.t_acc, t_ack));
      else if (it.rsp.hit)
        env.fail($sformatf("%s: lookup accepted %0d cycles after the acknowledge hit the covered page",
                           kind_name(kind), it.t_acc - t_ack));
    end
  endtask

  // A lookup to a covered page presented at every offset from three cycles
  // before to three after the start of a VA fence, an ASID fence and a global
  // command by VA, all from another core. The presentation moves by the error
  // of the last round. A lookup presented at an offset may be held there with
  // ready low (a probe has the slot, or the tag is being resolved again), and
  // such offsets are reported as held.
  static task automatic hit_at_engine_start(abt_env env);
    abt_os os = new(env);
    abt_space s = env.gen.host_space(ASID, "start host");
    abt_cmd_t c = '0;
    bit [1:0] resp;
    string missing = "";

    trace = $test$plusargs("START_TRACE");
    foreach (env.cores[i]) env.cores[i].gap_pct = 0;
    env.axil.delay_max = 0;
    void'(env.gen.vs_map(s, PAGE_VA, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_W | PTE_A | PTE_D));
    env.ctxw(PROBE_CORE, `ABT_CSR_SATP, s.satp);
    env.ctxw(OTHER_CORE, `ABT_CSR_SATP, s.satp);

    // Staged once, since a push leaves the staging registers as they are
    c.stage = `ABT_STAGE_HOST;
    c.addr_en = 1;
    c.asid_en = 1;
    c.asid = ASID;
    c.vpn = PAGE_VA[49:12];
    env.wait_link();
    env.reg_write(env.regs.REG_CMD_OP, {27'd0, c.vmid_en, c.asid_en, c.addr_en, c.stage}, resp);
    env.reg_write(env.regs.REG_CMD_ASID, {16'd0, c.asid}, resp);
    env.reg_write(env.regs.REG_CMD_VMID, 32'd0, resp);
    env.reg_write(env.regs.REG_CMD_ADDR_LO, {c.vpn[19:0], 12'd0}, resp);
    env.reg_write(env.regs.REG_CMD_ADDR_HI, {14'd0, c.vpn[37:20]}, resp);
    env.reg_write(env.regs.REG_CMD_PAGES, 32'd0, resp);

    for (int k = 0; k < 3; k++) begin
      kind_e kind;
      int lead;
      string hits;
      string misses;
      string held;
      kind = kind_e'(k);
      lead = 2;
      hits = "";
      misses = "";
      held = "";
      for (int target = OFFSET_FIRST; target <= OFFSET_LAST; target++) begin
        bit done;
        done = 0;
        for (int t = 0; t < TRIES && !done; t++) begin
          int delay;
          int presented;
          int offset;
          bit hit;
          delay = target + lead;
          if (delay < -12) delay = -12;
          if (delay > 12) delay = 12;
          round(env, os, s, kind, delay, presented, offset, hit);
          if (trace)
            $display("[%0d] %s target %0d: presented %0d, accepted %0d, hit %0d", env.now, kind_name(kind), target,
                     presented, offset, hit);
          lead = delay - presented;
          done = 1;
          if (offset == target && hit) hits = {hits, $sformatf(" %0d", target)};
          else if (offset == target) misses = {misses, $sformatf(" %0d", target)};
          else if (presented == target) held = {held, $sformatf(" %0d", target)};
          else done = 0;
        end
        if (!done) missing = {missing, $sformatf(" %s %0d", kind_name(kind), target)};
      end
      env.figure($sformatf("start_offsets_hit_%s", kind_name(kind)), list(hits));
      env.figure($sformatf("start_offsets_miss_%s", kind_name(kind)), list(misses));
      env.figure($sformatf("start_offsets_held_%s", kind_name(kind)), list(held));
    end

    if (missing != "") env.fail($sformatf("lookup never presented at offsets:%s", missing));
    env.drain();
  endtask

  // Bring the link to a state with commands outstanding both ways and a
  // block flit waiting for our ready. The remote cluster holds its
  // acknowledges and its ready, which its random timing allows, and then
  // sends one command and waits for the block to take it.
  static task automatic prepare_reset(abt_env env, abt_world w, int limit, output bit found);
    longint start = env.now;
    found = 0;
    pause_remote = 1;
    env.remote.hold_acks = 1;
    push_now = 1;
    while (env.remote.block_outstanding == 0 && env.now - start < limit) env.tick();
    env.remote.ready_pct = 0;
    push_now = 1;
    while (!(env.remote.offer_waiting && env.remote.commands.size() == 0 && env.remote.unacked.size() == 0 &&
             !env.remote.tx_busy) && env.now - start < limit)
      env.tick();
    env.remote.send(abt_tests::random_command(w));
    while (!(env.model.remote_ack_wait.size() != 0 && !env.remote.tx_busy) && env.now - start < limit) env.tick();
    found = env.remote.block_outstanding != 0 && env.remote.offer_waiting && env.model.remote_ack_wait.size() != 0 &&
        !env.remote.tx_busy;
  endtask

  // Random traffic with global and remote commands, and three resets of the
  // remote cluster while commands are outstanding both ways
  static task automatic random_remote_resets(abt_env env);
    abt_world w = abt_tests::load_world(env, 48);
    int resets = 0;
    int in_traffic = 0;
    // Three resets with random nested traffic run past 500,000 cycles
    env.max_cycles = 1000000;
    if (!env.xlink_en) begin
      env.fail("the test needs the link");
      return;
    end
    env.set_memory(70, 40, 1, 2);
    stop = 0;
    pause_remote = 0;
    push_now = 0;
    env.wait_link();
    fork
      begin
        abt_tests::run_traffic(env, w, 400, 10, 20, env.gstage_en, 1);
        stop = 1;
      end
      // Page moves through fences and the link, because the global loop
      // below owns the staging registers
      abt_tests::os.run(w, 15, 300, (1 << VIA_FENCE) | (1 << VIA_REMOTE));
      // Commands stay rare, because each one restarts the walks it covers
      // and a cold two-stage walk takes thousands of cycles
      while (!stop) begin
        if (!pause_remote && env.remote.commands.size() < 2) env.remote.send(abt_tests::random_command(w));
        env.tick(4000 + $urandom_range(4000));
      end
      while (!stop) begin
        bit [1:0] resp;
        int gap;
        gap = 4000 + $urandom_range(4000);
        for (int t = 0; t < gap && !stop && !push_now; t++) env.tick();
        push_now = 0;
        if (!stop && env.model.global_wait.size() < 4) env.global_cmd(abt_tests::random_command(w), resp);
      end
      for (int i = 0; i < 3; i++) begin
        bit found;
        env.tick(1500 + $urandom_range(1500));
        prepare_reset(env, w, 6000, found);
        if (!found) env.fail("no cycle with commands outstanding both ways and a block flit waiting");
        if (!stop) in_traffic++;
        env.remote.begin_reset($urandom_range(8, 1));
        env.remote.hold_acks = 0;
        env.remote.ready_pct = 70;
        pause_remote = 0;
        resets++;
        env.wait_link(6000);
      end
    join
    env.drain();

    env.figure("random_remote_resets_cycles", $sformatf("%0d", env.now));
    env.figure("random_remote_resets", $sformatf("%0d", resets));
    env.figure("random_remote_resets_in_traffic", $sformatf("%0d", in_traffic));
    env.figure("random_remote_resets_first_cycle_takes", $sformatf("%0d", env.remote.first_cycle_takes));
    env.figure("random_remote_resets_resent", $sformatf("%0d", env.remote.resent));
    env.figure("random_remote_resets_remote_acked", $sformatf("%0d", env.remote.acked_count));
    env.expect_true(in_traffic == 3, $sformatf("only %0d of 3 remote resets landed in traffic", in_traffic));
    env.expect_true(env.remote.first_cycle_offers == resets,
                    $sformatf("the block held its flit across %0d of %0d remote resets", env.remote.first_cycle_offers,
                              resets));
    env.expect_true(env.remote.first_cycle_takes == resets,
                    $sformatf("a flit was taken in the first cycle after %0d of %0d remote resets",
                              env.remote.first_cycle_takes, resets));
    env.expect_true(env.remote.resent != 0, "no command was sent again after a remote reset");
    env.expect_true(env.remote.acked_count != 0, "no remote command acknowledged");
    abt_tests::check_all_registers(env);
  endtask
endclass
