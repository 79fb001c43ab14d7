// Lookups around the start of an invalidation, and resets of the remote cluster

class abt_tests_start;
  localparam bit [63:0] PAGE_VA = 64'h0000_0052_3456_7000;
  localparam bit [15:0] ASID = 16'h01d1;
  localparam bit [15:0] GUEST_ASID = 16'h01d2;
  localparam bit [13:0] GUEST_VMID = 14'h01d3;
  localparam bit [49:0] GPA_A = 50'h0003_0000_0000;
  localparam bit [49:0] GPA_B = 50'h0003_0000_1000;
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
    GLOBAL_VA,
    REMOTE_VA,
    REMOTE_ASID,
    REMOTE_VMID,
    REMOTE_VS_VA,
    REMOTE_G_GPA,
    VS_FENCE,
    G_FENCE,
    GLOBAL_RANGE,
    GLOBAL_RANGE_LAST,
    GLOBAL_RANGE_LONG,
    GLOBAL_ASID,
    GLOBAL_VMID,
    GLOBAL_G_VMID,
    GLOBAL_ALL,
    LOCAL_ALL
  } kind_e;

  static abt_space host;
  static abt_space guest;
  static abt_guest guest_vm;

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
      GLOBAL_VA: return "global_va";
      REMOTE_VA: return "remote_va";
      REMOTE_ASID: return "remote_asid";
      REMOTE_VMID: return "remote_vmid";
      REMOTE_VS_VA: return "remote_vs_va";
      REMOTE_G_GPA: return "remote_g_gpa";
      VS_FENCE: return "vs_fence";
      G_FENCE: return "g_fence";
      GLOBAL_RANGE: return "global_range";
      GLOBAL_RANGE_LAST: return "global_range_last";
      GLOBAL_RANGE_LONG: return "global_range_long";
      GLOBAL_ASID: return "global_asid";
      GLOBAL_VMID: return "global_vmid";
      GLOBAL_G_VMID: return "global_g_vmid";
      GLOBAL_ALL: return "global_all";
      default: return "local_all";
    endcase
  endfunction

  static function bit is_remote(kind_e kind);
    return kind == REMOTE_VA || kind == REMOTE_ASID || kind == REMOTE_VMID || kind == REMOTE_VS_VA ||
        kind == REMOTE_G_GPA;
  endfunction

  static function bit is_guest(kind_e kind);
    return kind == REMOTE_VMID || kind == REMOTE_VS_VA || kind == REMOTE_G_GPA || kind == VS_FENCE ||
        kind == G_FENCE || kind == GLOBAL_VMID || kind == GLOBAL_G_VMID;
  endfunction

  static function bit is_g_stage(kind_e kind);
    return kind == REMOTE_G_GPA || kind == G_FENCE || kind == GLOBAL_G_VMID;
  endfunction

  // Command staged for the global queue. The ranges hold the page as their
  // third page of four, as the last of eight (the longest range that is
  // probed) and as the tenth of sixteen (a range that retires).
  static function abt_cmd_t global_command(kind_e kind);
    abt_cmd_t c = '0;
    bit [37:0] page = PAGE_VA[49:12];
    case (kind)
      GLOBAL_VA, GLOBAL_RANGE, GLOBAL_RANGE_LAST, GLOBAL_RANGE_LONG: begin
        c.stage = `ABT_STAGE_HOST;
        c.addr_en = 1;
        c.asid_en = 1;
        c.asid = ASID;
        c.vpn = page;
        if (kind == GLOBAL_RANGE) begin
          c.vpn = page - 2;
          c.pages = 3;
        end
        if (kind == GLOBAL_RANGE_LAST) begin
          c.vpn = page - 7;
          c.pages = 7;
        end
        if (kind == GLOBAL_RANGE_LONG) begin
          c.vpn = page - 9;
          c.pages = 15;
        end
      end
      GLOBAL_ASID: begin
        c.stage = `ABT_STAGE_HOST;
        c.asid_en = 1;
        c.asid = ASID;
      end
      GLOBAL_VMID: begin
        c.stage = `ABT_STAGE_VS;
        c.vmid_en = 1;
        c.vmid = GUEST_VMID;
      end
      GLOBAL_G_VMID: begin
        c.stage = `ABT_STAGE_G;
        c.vmid_en = 1;
        c.vmid = GUEST_VMID;
      end
      default: c.stage = `ABT_STAGE_ALL;
    endcase
    return c;
  endfunction

  // Staged once per sweep, since a push leaves the staging registers as they are
  static task automatic stage_global(abt_env env, kind_e kind);
    abt_cmd_t c = global_command(kind);
    bit [1:0] resp;
    env.reg_write(env.regs.REG_CMD_OP, {27'd0, c.vmid_en, c.asid_en, c.addr_en, c.stage}, resp);
    env.reg_write(env.regs.REG_CMD_ASID, {16'd0, c.asid}, resp);
    env.reg_write(env.regs.REG_CMD_VMID, {18'd0, c.vmid}, resp);
    env.reg_write(env.regs.REG_CMD_ADDR_LO, {c.vpn[19:0], 12'd0}, resp);
    env.reg_write(env.regs.REG_CMD_ADDR_HI, {14'd0, c.vpn[37:20]}, resp);
    env.reg_write(env.regs.REG_CMD_PAGES, {16'd0, c.pages}, resp);
  endtask

  // Command as the remote cluster sends it
  static function abt_cmd_t remote_command(kind_e kind, bit [49:0] gpa);
    abt_cmd_t c = '0;
    case (kind)
      REMOTE_VA: begin
        c.stage = `ABT_STAGE_HOST;
        c.addr_en = 1;
        c.asid_en = 1;
        c.asid = ASID;
        c.vpn = PAGE_VA[49:12];
      end
      REMOTE_ASID: begin
        c.stage = `ABT_STAGE_HOST;
        c.asid_en = 1;
        c.asid = ASID;
      end
      REMOTE_VMID: begin
        c.stage = `ABT_STAGE_VS;
        c.vmid_en = 1;
        c.vmid = GUEST_VMID;
      end
      REMOTE_VS_VA: begin
        c.stage = `ABT_STAGE_VS;
        c.addr_en = 1;
        c.asid_en = 1;
        c.vmid_en = 1;
        c.asid = GUEST_ASID;
        c.vmid = GUEST_VMID;
        c.vpn = PAGE_VA[49:12];
      end
      default: begin
        c.stage = `ABT_STAGE_G;
        c.addr_en = 1;
        c.vmid_en = 1;
        c.vmid = GUEST_VMID;
        c.vpn = gpa[49:12];
      end
    endcase
    return c;
  endfunction

  // Latest global command pushed
  static function abt_sd_rec last_global(abt_env env);
    for (int i = env.model.xlate.log.size() - 1; i >= 0; i--)
      if (env.model.xlate.log[i].source == SRC_GLOBAL) return env.model.xlate.log[i];
    return null;
  endfunction

  // First remote command started since the log had this many records
  static function abt_sd_rec remote_since(abt_env env, int mark);
    for (int i = mark; i < env.model.xlate.log.size(); i++)
      if (env.model.xlate.log[i].source == SRC_REMOTE) return env.model.xlate.log[i];
    return null;
  endfunction

  // Guest-physical page that the guest leaf points to now
  static function bit [49:0] guest_gpa(abt_env env);
    bit [63:0] pte = env.image.peek(guest.pages[0].leaf_pa);
    return {pte[47:10], 12'h000};
  endfunction

  // Host page, and with the guest a guest page whose leaf points to one of
  // two guest pages, each with its own 4 KiB G-stage leaf
  static task automatic setup(abt_env env, bit with_guest);
    host = env.gen.host_space(ASID, "start host");
    void'(env.gen.vs_map(host, PAGE_VA, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_W | PTE_A | PTE_D));
    env.ctxw(PROBE_CORE, `ABT_CSR_SATP, host.satp);
    env.ctxw(OTHER_CORE, `ABT_CSR_SATP, host.satp);
    if (!with_guest) return;

    guest_vm = env.gen.new_guest(GUEST_VMID);
    guest = env.gen.guest_space(guest_vm, GUEST_ASID, "start guest");
    void'(env.gen.g_map(guest_vm, GPA_A, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D));
    void'(env.gen.g_map(guest_vm, GPA_B, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D));
    void'(env.gen.vs_map(guest, PAGE_VA, 0, {6'd0, GPA_A}, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D));
    env.ctxw(FENCE_CORE, `ABT_CSR_HGATP, guest.hgatp);
    env.ctxw(PROBE_CORE, `ABT_CSR_HGATP, guest.hgatp);
    env.ctxw(PROBE_CORE, `ABT_CSR_VSATP, guest.vsatp);
    env.ctxw(OTHER_CORE, `ABT_CSR_HGATP, guest.hgatp);
    env.ctxw(OTHER_CORE, `ABT_CSR_VSATP, guest.vsatp);
  endtask

  // Page change that the command of the round covers
  static task automatic change_page(abt_env env, abt_os os, kind_e kind);
    bit [55:0] word;
    bit [63:0] pte;
    if (!is_guest(kind)) begin
      os.remap(host, host.pages[0]);
    end else if (is_g_stage(kind)) begin
      word = env.gen.g_pte_pa(guest_vm, guest_gpa(env), 0, 1'b0);
      pte = env.image.peek(word);
      pte[53:10] = env.gen.alloc_data(4096) >> 12;
      os.edit(word, pte);
    end else begin
      word = guest.pages[0].leaf_pa;
      pte = env.image.peek(word);
      pte[53:10] = 44'(guest_gpa(env) == GPA_A ? GPA_B[49:12] : GPA_A[49:12]);
      os.edit(word, pte);
    end
  endtask

  // Warm the page on the probe core until a lookup of it hits
  static task automatic warm(abt_env env, bit virt);
    for (int i = 0; i < 4; i++) begin
      abt_item it = abt_item::lookup(PAGE_VA + 12'h100 + 8 * i, virt);
      env.put(PROBE_CORE, it);
      env.wait_item(it);
      if (it.rsp.hit && it.rsp.kind == `ABT_RSP_XLATE) return;
    end
    env.fail("the page never hit after its walk, so the round cannot run");
  endtask

  // One command with the probe lookup presented delay cycles after it.
  // Offsets are counted from the command's start. A response after the L1
  // broadcast of a remote command, which comes no later than its link
  // acknowledge, must not use the old page, so for those the broadcast is
  // the deadline of a hit.
  static task automatic round(abt_env env, abt_os os, kind_e kind, int delay, output int presented, output int offset,
                              output bit hit, output int deadline);
    bit virt = is_guest(kind);
    abt_item probe = abt_item::lookup(PAGE_VA + 12'h2c8, virt);
    abt_item after_probe = abt_item::lookup(PAGE_VA + 12'h5f0, virt);
    abt_item after_other = abt_item::lookup(PAGE_VA + 12'h9a8, virt);
    abt_item checks[$];
    abt_item f = null;
    abt_sd_rec rec = null;
    string ack_name = is_remote(kind) ? "L1 broadcast" : "acknowledge";
    int mark;
    longint base;
    longint t_start;
    longint t_ack;
    longint t_last;
    longint limit;

    warm(env, virt);
    change_page(env, os, kind);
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
      VS_FENCE: f = abt_item::fence(`ABT_FENCE_HFENCE_VVMA, 1'b1, PAGE_VA, 1'b1, GUEST_ASID);
      G_FENCE:
      f = abt_item::fence(`ABT_FENCE_HFENCE_GVMA, 1'b1, {14'd0, guest_gpa(env)} >> 2, 1'b1, {2'b00, GUEST_VMID});
      LOCAL_ALL: f = abt_item::fence(2'd3, 1'b0, 64'd0, 1'b0, 16'd0);
      default: ;
    endcase

    mark = env.model.xlate.log.size();
    base = env.now + 16;
    fork
      begin
        bit [1:0] resp;
        env.at(base);
        if (f != null) env.put(FENCE_CORE, f);
        else if (is_remote(kind)) env.remote.send(remote_command(kind, guest_gpa(env)));
        else env.reg_write(env.regs.REG_CMD_PUSH, 32'd1, resp);
      end
      begin
        env.at(base + delay);
        env.put(PROBE_CORE, probe);
      end
    join

    // Acknowledge: the fence response, the broadcast of the global command,
    // or the link acknowledge of the remote one
    if (f != null) begin
      env.wait_item(f);
      t_start = f.t_acc;
      t_ack = f.t_rsp;
      t_last = t_ack;
    end else begin
      rec = is_remote(kind) ? remote_since(env, mark) : last_global(env);
      limit = env.now + 2000;
      while ((rec == null || !rec.acked) && env.now < limit) begin
        env.tick();
        if (rec == null && is_remote(kind)) rec = remote_since(env, mark);
      end
      if (rec == null || !rec.acked) begin
        env.fail($sformatf("%s command never completed", is_remote(kind) ? "remote" : "global"));
        env.vif.probe_on = 0;
        presented = 0;
        offset = 0;
        hit = 0;
        deadline = 0;
        return;
      end
      t_start = rec.t_acc;
      t_ack = rec.t_ack;
      t_last = t_ack;
      if (is_remote(kind)) begin
        t_last = rec.t_bcast;
        if (rec.t_bcast < t_start || rec.t_bcast > t_ack)
          env.fail($sformatf("%s: L1 broadcast at %0d, outside the start at %0d and the acknowledge at %0d",
                             kind_name(kind), rec.t_bcast, t_start, t_ack));
      end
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
    deadline = int'(t_last - t_start);
    if (probe.rsp.hit && probe.t_rsp > t_last)
      env.fail($sformatf("%s: hit of a lookup accepted at offset %0d answered %0d cycles after the %s",
                         kind_name(kind), offset, probe.t_rsp - t_last, ack_name));
    if (probe.rsp.hit && probe.t_acc > t_last)
      env.fail($sformatf("%s: lookup accepted after the %s hit", kind_name(kind), ack_name));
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

  // Every offset for one command kind. The presentation moves by the error
  // of the last round. A lookup presented at an offset may be held there
  // with ready low (a probe has the slot, or the tag is being resolved
  // again), and such offsets are reported as held.
  static task automatic sweep(abt_env env, abt_os os, kind_e kind, inout string missing);
    int lead = 2;
    string hits = "";
    string misses = "";
    string held = "";
    for (int target = OFFSET_FIRST; target <= OFFSET_LAST; target++) begin
      bit done;
      done = 0;
      for (int t = 0; t < TRIES && !done; t++) begin
        int delay;
        int presented;
        int offset;
        bit hit;
        int deadline;
        delay = target + lead;
        if (delay < -12) delay = -12;
        if (delay > 12) delay = 12;
        round(env, os, kind, delay, presented, offset, hit, deadline);
        if (trace)
          $display("[%0d] %s target %0d: presented %0d, accepted %0d, hit %0d, last answer %0d", env.now,
                   kind_name(kind), target, presented, offset, hit, deadline);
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
  endtask

  // A lookup to a covered page presented at every offset from three cycles
  // before to three after the start of a VA fence, an ASID fence and a global
  // command by VA, all from another core
  static task automatic hit_at_engine_start(abt_env env);
    abt_os os = new(env);
    string missing = "";

    trace = $test$plusargs("START_TRACE");
    foreach (env.cores[i]) env.cores[i].gap_pct = 0;
    env.axil.delay_max = 0;
    setup(env, 1'b0);
    env.wait_link();
    stage_global(env, GLOBAL_VA);

    sweep(env, os, VA_FENCE, missing);
    sweep(env, os, ASID_FENCE, missing);
    sweep(env, os, GLOBAL_VA, missing);

    if (missing != "") env.fail($sformatf("lookup never presented at offsets:%s", missing));
    env.drain();
  endtask

  // The same sweep for commands from the remote cluster: a host page by VA
  // and ASID, a host ASID, a guest VMID at the VS stage, a guest page by VA,
  // ASID and VMID, and its guest-physical page by GPA and VMID. The remote
  // cluster sends without gaps, so that the start moves little from round
  // to round.
  static task automatic hit_at_engine_start_remote(abt_env env);
    abt_os os = new(env);
    string missing = "";

    trace = $test$plusargs("START_TRACE");
    if (!env.xlink_en || !env.gstage_en) begin
      env.fail("the test needs the link and the G stage");
      return;
    end
    foreach (env.cores[i]) env.cores[i].gap_pct = 0;
    env.remote.tx_gap_pct = 0;
    setup(env, 1'b1);
    env.wait_link();

    sweep(env, os, REMOTE_VA, missing);
    sweep(env, os, REMOTE_ASID, missing);
    sweep(env, os, REMOTE_VMID, missing);
    sweep(env, os, REMOTE_VS_VA, missing);
    sweep(env, os, REMOTE_G_GPA, missing);

    if (missing != "") env.fail($sformatf("lookup never presented at offsets:%s", missing));
    env.drain();
  endtask

  // The same sweep for an HFENCE.VVMA by guest VA and ASID, whose VMID comes
  // from the fencing core's hgatp, and an HFENCE.GVMA by GPA and VMID, each
  // covering a guest page on the probe core
  static task automatic hit_at_engine_start_stage(abt_env env);
    abt_os os = new(env);
    string missing = "";

    trace = $test$plusargs("START_TRACE");
    if (!env.gstage_en) begin
      env.fail("the test needs the G stage");
      return;
    end
    foreach (env.cores[i]) env.cores[i].gap_pct = 0;
    setup(env, 1'b1);

    sweep(env, os, VS_FENCE, missing);
    sweep(env, os, G_FENCE, missing);

    if (missing != "") env.fail($sformatf("lookup never presented at offsets:%s", missing));
    env.drain();
  endtask

  // The same sweep for global commands by host VA range (four pages, eight
  // pages ending at the page, sixteen pages), by host ASID, by guest VMID at
  // the VS stage and at the G stage, and flush-all, and for a flush-all
  // fence from core 0 (fence kind 3)
  static task automatic hit_at_engine_start_global(abt_env env);
    abt_os os = new(env);
    string missing = "";
    kind_e globals[$] = '{GLOBAL_RANGE, GLOBAL_RANGE_LAST, GLOBAL_RANGE_LONG, GLOBAL_ASID, GLOBAL_VMID, GLOBAL_G_VMID,
                          GLOBAL_ALL};

    trace = $test$plusargs("START_TRACE");
    if (!env.gstage_en) begin
      env.fail("the test needs the G stage");
      return;
    end
    foreach (env.cores[i]) env.cores[i].gap_pct = 0;
    env.axil.delay_max = 0;
    setup(env, 1'b1);
    env.wait_link();

    foreach (globals[i]) begin
      stage_global(env, globals[i]);
      sweep(env, os, globals[i], missing);
    end
    sweep(env, os, LOCAL_ALL, missing);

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
