// Testbench environment: agents, cycle loop, reset and helpers for the tests

class abt_env;
  virtual abt_tb_if vif;
  bit gstage_en;
  bit xlink_en;
  string name;

  abt_mem_image image;
  abt_ptgen gen;
  abt_model model;
  abt_reg_model regs;
  abt_core_agent cores[NCORE];
  abt_mem_model mem;
  abt_axil_driver axil;
  abt_remote remote;

  longint now;
  bit in_reset;
  bit check_outputs;
  int reset_left;
  longint reset_end;
  longint max_cycles;
  string failures[$];
  string figures[$];
  bit started;

  int resets;
  int seed;
  bit reg_trace;

  function new(virtual abt_tb_if vif, bit gstage_en, bit xlink_en, string name);
    this.vif = vif;
    this.gstage_en = gstage_en;
    this.xlink_en = xlink_en;
    this.name = name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    reg_trace = $test$plusargs("REG_TRACE");
    image = new();
    gen = new(image);
    model = new(image, gstage_en, xlink_en);
    regs = new(model);
    for (int c = 0; c < NCORE; c++) cores[c] = new(c, vif, model);
    mem = new(vif, image, model);
    axil = new(vif, model);
    remote = new(vif, model, regs);
    mem.trace = $test$plusargs("MEM_TRACE");
    remote.trace = $test$plusargs("LINK_TRACE");
  endfunction

  function void fail(string reason);
    failures.push_back(reason);
    $display("[%0d] FAIL: %s", now, reason);
  endfunction

  function void figure(string key, string value);
    figures.push_back($sformatf("FIGURE %s=%s", key, value));
  endfunction

  function void expect_true(bit condition, string reason);
    if (!condition) fail(reason);
  endfunction

  task start();
    vif.rst_n = 0;
    vif.probe_on = 0;
    in_reset = 1;
    reset_left = 8;
    check_outputs = 0;
    drive_all();
    started = 1;
    wait_reset_done();
  endtask

  // The cycle loop runs in its own initial process, so that a test's wait fork sees only its own children
  task run();
    void'($urandom(seed + 7));
    forever begin
      @(negedge vif.clk);
      now++;
      model.now = now;
      if (reset_left > 0) begin
        reset_left--;
        if (!in_reset) begin
          in_reset = 1;
          check_outputs = 0;
          enter_reset();
        end else begin
          check_outputs = 1;
        end
      end else if (in_reset) begin
        in_reset = 0;
        reset_end = now;
        model.reset();
        regs.reset();
      end
      vif.rst_n = !in_reset;
      drive_all();
      #1;
      sample_all();
      if (now % 256 == 0) model.check_bounds();
      if (abt_tb_error_count() != 0) begin
        fail($sformatf("assertion failed in the design (%0d errors, see the log)", abt_tb_error_count()));
        finish();
      end
      if (now > max_cycles) begin
        fail($sformatf("watchdog: %0d cycles, %s", max_cycles, busy_reason()));
        finish();
      end
    end
  endtask

  function void enter_reset();
    resets++;
    for (int c = 0; c < NCORE; c++) cores[c].reset();
    mem.reset();
    axil.reset();
    model.reset();
    regs.reset();
    remote.block_reset();
  endfunction

  function void drive_all();
    for (int c = 0; c < NCORE; c++) cores[c].drive(in_reset);
    mem.drive(in_reset, now);
    axil.drive(in_reset);
    if (xlink_en) begin
      remote.drive(in_reset, now);
    end else begin
      vif.rx_valid = 0;
      vif.rx_data = 0;
      vif.tx_ready = $urandom_range(1);
      vif.rx_ack_valid = 0;
      vif.rx_ack_tag = 0;
    end
  endfunction

  function void sample_all();
    abt_axil_txn wdone;
    abt_axil_txn rdone;
    abt_axil_txn wtaken;
    for (int c = 0; c < NCORE; c++) cores[c].sample(in_reset, now);
    mem.sample(in_reset, check_outputs, now);
    axil.sample(in_reset, check_outputs, now, wdone, rdone, wtaken);
    if (wtaken != null) begin
      wtaken.deq_at_start = model.global_dequeued;
      wtaken.expect_resp = regs.write(wtaken.addr, wtaken.data);
    end
    if (wdone != null) reg_write_seen(wdone);
    if (rdone != null) reg_read_seen(rdone);
    if (xlink_en) begin
      remote.sample(in_reset, check_outputs, now);
    end else if (!in_reset && (vif.tx_valid || vif.tx_ack_valid || vif.rx_ready)) begin
      model.error("link outputs active in a build without the link");
    end
    if (in_reset) begin
      if (check_outputs && (vif.rsp_valid != 0 || vif.inv_valid || vif.irq))
        model.error($sformatf("during reset: response valid %b, broadcast %b, irq %b", vif.rsp_valid, vif.inv_valid,
                              vif.irq));
      return;
    end
    if (vif.gq_fire) model.global_dequeue();
    if (vif.inv_valid) begin
      abt_cmd_t b;
      b.stage = vif.inv_stage;
      b.addr_en = vif.inv_addr_en;
      b.asid_en = vif.inv_asid_en;
      b.vmid_en = vif.inv_vmid_en;
      b.asid = vif.inv_asid;
      b.vmid = vif.inv_vmid;
      b.vpn = vif.inv_vpn;
      b.pages = vif.inv_pages;
      model.broadcast(b, vif.inv_mask);
    end
  endfunction

  function void reg_write_seen(abt_axil_txn t);
    int want = t.expect_resp;
    if (want < 0 && t.deq_at_start == model.global_dequeued) want = `ABT_AXI_RESP_SLVERR;
    if (want < 0) want = t.resp;
    regs.write_done(t.addr, t.resp);
    if (reg_trace) $display("[%0d] reg write %h = %h resp %0d", now, t.addr, t.data, t.resp);
    if (t.check && t.resp != want[1:0])
      model.error($sformatf("register write %h: response %0d, expected %0d", t.addr, t.resp, want));
  endfunction

  function void reg_read_seen(abt_axil_txn t);
    bit [31:0] value;
    bit [31:0] care;
    bit is_mapped = regs.read_expect(t.addr, value, care);
    if (reg_trace) $display("[%0d] reg read %h = %h resp %0d (model %h)", now, t.addr, t.data, t.resp, value);
    if (!t.check) return;
    if (!is_mapped) begin
      if (t.resp != `ABT_AXI_RESP_SLVERR || t.data != 0)
        model.error($sformatf("read of unmapped %h: resp %0d data %h", t.addr, t.resp, t.data));
      return;
    end
    if (t.resp != `ABT_AXI_RESP_OKAY) model.error($sformatf("register read %h: response %0d", t.addr, t.resp));
    if ((t.data & care) != (value & care))
      model.error($sformatf("register %h reads %h, expected %h (mask %h)", t.addr, t.data, value, care));
  endfunction

  // Helpers for tests

  task tick(int cycles = 1);
    repeat (cycles) @(posedge vif.clk);
  endtask

  task wait_reset_done();
    do tick(); while (in_reset || reset_left > 0);
  endtask

  task reset_block(int cycles = 4);
    reset_left = cycles;
    tick();
    wait_reset_done();
  endtask

  // Memory timing, and the miss bound that follows from it
  function void set_memory(int arready_pct, int extra_max, bit reorder, int error_permille = 0,
                           int latency = MEM_LATENCY);
    int longest = latency + extra_max + 32;
    mem.arready_pct = arready_pct;
    mem.latency = latency;
    mem.extra_max = extra_max;
    mem.reorder = reorder;
    mem.error_permille = error_permille;
    // A miss may wait for four walk generations, and each walk may restart four times
    model.walk_bound = 5 * 4 * 24 * (longest + 32);
  endfunction

  function int walk_limit();
    return 24 * (mem.latency + mem.extra_max + 32 + 32);
  endfunction

  task at(longint cycle);
    while (now < cycle - 1) tick();
  endtask

  task put(int core, abt_item it);
    cores[core].box.put(it);
  endtask

  task wait_item(abt_item it, int limit = 100000);
    longint start = now;
    while (!it.done && now - start < limit) tick();
    if (!it.done) fail($sformatf("request %s at %h never completed", it.req.op == `ABT_OP_FENCE ? "fence" : "lookup", it.req.addr));
  endtask

  task lookup(int core, bit [63:0] va, bit virt, output abt_item it);
    it = abt_item::lookup(va, virt);
    put(core, it);
    wait_item(it);
  endtask

  task ctxw(int core, bit [1:0] csr, bit [63:0] value);
    abt_item it = abt_item::ctxw(csr, value);
    put(core, it);
    wait_item(it);
  endtask

  task use_space(int core, abt_space s);
    if (s.virt) begin
      ctxw(core, `ABT_CSR_HGATP, s.hgatp);
      ctxw(core, `ABT_CSR_VSATP, s.vsatp);
    end else begin
      ctxw(core, `ABT_CSR_SATP, s.satp);
    end
  endtask

  task fence(int core, bit [1:0] kind, bit rs1_en, bit [63:0] rs1, bit rs2_en, bit [15:0] rs2, output abt_item it);
    it = abt_item::fence(kind, rs1_en, rs1, rs2_en, rs2);
    put(core, it);
    wait_item(it);
  endtask

  task reg_write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp, input bit check = 1);
    abt_axil_txn t = new();
    t.write = 1;
    t.addr = addr;
    t.data = data;
    t.check = check;
    t.t_start = now;
    axil.writes.push_back(t);
    while (!t.done) tick();
    resp = t.resp;
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp, input bit check = 1);
    abt_axil_txn t = new();
    t.write = 0;
    t.addr = addr;
    t.check = check;
    t.t_start = now;
    axil.reads.push_back(t);
    while (!t.done) tick();
    data = t.data;
    resp = t.resp;
  endtask

  // Stage and push one global command
  task global_cmd(abt_cmd_t c, output bit [1:0] resp);
    bit [1:0] r;
    reg_write(regs.REG_CMD_OP, {27'd0, c.vmid_en, c.asid_en, c.addr_en, c.stage}, r);
    reg_write(regs.REG_CMD_ASID, {16'd0, c.asid}, r);
    reg_write(regs.REG_CMD_VMID, {18'd0, c.vmid}, r);
    reg_write(regs.REG_CMD_ADDR_LO, {c.vpn[19:0], 12'd0}, r);
    reg_write(regs.REG_CMD_ADDR_HI, {14'd0, c.vpn[37:20]}, r);
    reg_write(regs.REG_CMD_PAGES, {16'd0, c.pages}, r);
    reg_write(regs.REG_CMD_PUSH, 32'd1, resp);
  endtask

  // The link restarts after every reset of either side; global commands wait for it
  task wait_link(int limit = 5000);
    longint start = now;
    if (!xlink_en) return;
    while (!(remote.phase == LINK_RUN && remote.block_run) && now - start < limit) tick();
    if (!(remote.phase == LINK_RUN && remote.block_run)) fail("link never synchronized");
  endtask


  function string busy_reason();
    for (int c = 0; c < NCORE; c++)
      if (cores[c].current != null || cores[c].outstanding() != 0 || cores[c].box.num() != 0)
        return $sformatf("core %0d has %0d outstanding%s", c, cores[c].outstanding(),
                         cores[c].current != null ? " and one waiting for ready" : "");
    if (model.global_wait.size() != 0) return $sformatf("%0d global commands not complete", model.global_wait.size());
    if (model.remote_wait.size() != 0) return $sformatf("%0d remote commands not broadcast", model.remote_wait.size());
    if (xlink_en && !remote.idle())
      return $sformatf("link not idle (phase %0d, block running %0d, %0d unacked, %0d owed)", remote.phase,
                       remote.block_run, remote.unacked.size(), remote.owed.size());
    if (axil.wr != null || axil.rd != null || axil.writes.size() != 0 || axil.reads.size() != 0)
      return "register access in flight";
    return "";
  endfunction

  function bit quiet();
    return busy_reason() == "";
  endfunction

  task drain(int limit = 300000);
    longint start = now;
    while (!quiet() && now - start < limit) tick();
    if (!quiet()) begin
      fail($sformatf("traffic did not drain in %0d cycles: %s", limit, busy_reason()));
    end
    tick(4);
  endtask

  task finish();
    string reason;
    foreach (figures[i]) $display("%s", figures[i]);
    if (model.errors != 0) failures.push_front($sformatf("%0d model errors, first: %s", model.errors, model.first_error));
    $display("summary: %0d responses, %0d hits, %0d misses, %0d faults, %0d broadcasts, %0d reads, max miss latency %0d",
             model.responses, model.hits, model.misses, model.fault_responses, model.broadcasts, mem.reads,
             model.max_miss_latency);
    if (failures.size() == 0) begin
      $display("TEST PASS %s", name);
      $finish;
    end else begin
      reason = failures[0];
      if (failures.size() > 1) reason = $sformatf("%s (and %0d more)", reason, failures.size() - 1);
      $display("TEST FAIL %s: %s", name, reason);
      abt_tb_exit(1);
    end
  endtask
endclass
