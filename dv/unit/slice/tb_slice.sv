// Slice unit testbench
`include "abt_defs.vh"

module tb_slice #(
    parameter SLICE_ID = 5,
    parameter SEED = 1
);
  import slice_model_pkg::*;
  import "DPI-C" function void exit(input int code);

  localparam int NLTAG = 32;
  localparam int NSET = 128;
  localparam longint CYCLE_LIMIT = 400000;
  localparam longint OP_LIMIT = 400;
`ifdef ABT_FAKERAM
  localparam string NAME = "slice-fakeram";
`else
  localparam string NAME = "slice";
`endif

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic rst_n;
  logic lk_valid;
  logic [2:0] lk_core;
  logic [2:0] lk_id;
  logic [37:0] lk_vpn;
  logic [4:0] lk_ltag;
  logic mnt_req;
  logic mnt_grant;
  logic scr_grant;
  logic [6:0] scr_set;
  logic [31:0] scr_mask;
  logic scr_done;
  logic res_valid;
  logic [2:0] res_core;
  logic [2:0] res_id;
  logic res_hit;
  logic [37:0] res_vpn;
  logic [4:0] res_ltag;
  logic [97:0] res_xlate;
  logic fill_valid;
  logic fill_ready;
  logic [3:0] fill_ctx;
  logic [4:0] fill_ltag;
  logic [37:0] fill_vpn;
  logic [97:0] fill_xlate;
  logic fill_done;
  logic [3:0] fill_done_ctx;
  logic prb_valid;
  logic prb_ready;
  logic [31:0] prb_mask;
  logic [37:0] prb_vpn;
  logic [2:0] prb_pages;
  logic prb_done;
  logic [31:0] ret_mask;
  logic flush_all;
  logic [31:0] ltag_active;
  logic [31:0] hold_mask;

  abt_slice #(
      .SLICE_ID(SLICE_ID)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(lk_valid),
      .lk_core(lk_core),
      .lk_id(lk_id),
      .lk_vpn(lk_vpn),
      .lk_ltag(lk_ltag),
      .mnt_req(mnt_req),
      .mnt_grant(mnt_grant),
      .scr_grant(scr_grant),
      .scr_set(scr_set),
      .scr_mask(scr_mask),
      .scr_done(scr_done),
      .res_valid(res_valid),
      .res_core(res_core),
      .res_id(res_id),
      .res_hit(res_hit),
      .res_vpn(res_vpn),
      .res_ltag(res_ltag),
      .res_xlate(res_xlate),
      .fill_valid(fill_valid),
      .fill_ready(fill_ready),
      .fill_ctx(fill_ctx),
      .fill_ltag(fill_ltag),
      .fill_vpn(fill_vpn),
      .fill_xlate(fill_xlate),
      .fill_done(fill_done),
      .fill_done_ctx(fill_done_ctx),
      .prb_valid(prb_valid),
      .prb_ready(prb_ready),
      .prb_mask(prb_mask),
      .prb_vpn(prb_vpn),
      .prb_pages(prb_pages),
      .prb_done(prb_done),
      .ret_mask(ret_mask),
      .flush_all(flush_all),
      .ltag_active(ltag_active),
      .hold_mask(hold_mask)
  );

  // Stimulus records
  class lookup_rec;
    longint accepted;
    bit [2:0] core;
    bit [2:0] id;
    vpn_t vpn;
    bit [4:0] ltag;
  endclass

  class fill_req;
    bit [4:0] ltag;
    vpn_t vpn;
    xlate_t xlate;
  endclass

  class probe_req;
    bit [31:0] mask;
    vpn_t vpn;
    bit [2:0] pages;
  endclass

  // Traffic knobs, per mille per cycle
  typedef struct {
    int lookup;
    int fill;
    int superpage;
    int probe;
    int retire;
    int allocate;
    int flush;
    int stray_scrub;
    int urgent;
    int withhold;
    int any_tag;
  } knobs_t;

  slice_model model;
  knobs_t knobs;
  longint cycle;
  string failures[$];

  lookup_rec pipe[$];
  lookup_rec recent[$];
  fill_req fill_todo[$];
  probe_req probe_todo[$];
  lookup_rec lookup_todo[$];
  probe_req probe_shown;
  bit [3:0] next_ctx;

  // Address pools
  bit [27:0] tag_pool[$];
  bit [6:0] set_pool[$];

  // Local tag life cycle as the map would run it
  typedef enum int {
    TAG_FREE,
    TAG_ACTIVE,
    TAG_RETIRED
  } tag_state_t;
  tag_state_t tag_state[NLTAG];
  bit tag_swept[NLTAG];
  bit sweep_on;
  bit [31:0] sweep_mask;
  int sweep_next;
  int sweep_left;
  bit scrub_is_sweep[$];
  bit urgent_turn;
  int forced_set;

  // Coverage of the named cases
  int cov_back_to_back;
  int cov_fill_set_read;
  int cov_scrub_race;
  int cov_dup_fill;
  int cov_reset_first;
  int cov_fill_probe_same;
  int cov_withheld;
  int cov_fill_blocked;
  int cov_probe_blocked;
  longint last_lookup_cycle;
  bit [6:0] last_lookup_set;
  longint last_probe_offer;
  int ret_request;
  bit [31:0] race_mask;
  bit granted_last;

  // Directed scrub slots: one between a fill's compare and its write, and one
  // in the cycle a probe is accepted
  int between_hold;
  int between_delay;
  int between_own;
  int between_left;
  bit [6:0] between_set;
  bit [31:0] between_mask;
  longint between_scrub_at;
  int behind_set;
  bit [31:0] behind_mask;
  longint last_sweep_grant;
  bit [6:0] last_sweep_set;
  int cov_scrub_consecutive;
  int cov_between_same;
  int cov_between_before;
  int cov_between_dropped;
  int cov_probe_behind;

  // Planned slots between the read and write of a fill, with a probe of the
  // same page queued behind it (0 is a lookup of the page, 1 a scrub of its set)
  int pbf_set;
  bit pbf_hold;
  int pbf_plan[$];
  vpn_t pbf_vpn;
  bit [4:0] pbf_ltag;
  bit [31:0] pbf_mask;
  longint pbf_served_at;
  longint pbf_done_at;
  int cov_pbf_lookup;
  int cov_pbf_scrub;
  int cov_pbf_after;

  function automatic void fail(string why);
    if (failures.size() < 20) $display("[%0d] error: %s", cycle, why);
    failures.push_back(why);
  endfunction

  function automatic void finish();
    if (failures.size() == 0) begin
      $display("TEST PASS %s", NAME);
      $finish;
    end else begin
      $display("TEST FAIL %s: %s%s", NAME, failures[0], failures.size() > 1 ? $sformatf
               (" (and %0d more)", failures.size() - 1) : "");
      exit(1);
    end
  endfunction

  // Random values
  function automatic bit chance(int per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  function automatic vpn_t pool_vpn();
    bit [27:0] tag = tag_pool[$urandom_range(tag_pool.size()-1, 0)];
    bit [ 6:0] set = set_pool[$urandom_range(set_pool.size()-1, 0)];
    return {tag, set, 3'(SLICE_ID)};
  endfunction

  function automatic xlate_t random_xlate(bit [2:0] size);
    xlate_t x;
    x = 98'({$urandom(), $urandom(), $urandom(), $urandom()});
    x[46:44] = size;
    return x;
  endfunction

  function automatic bit [2:0] random_super_size();
    return 3'($urandom_range(4, 1));
  endfunction

  function automatic int pick_tag(tag_state_t state);
    int found[$];
    for (int t = 0; t < NLTAG; t++) if (tag_state[t] == state) found.push_back(t);
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1, 0)];
  endfunction

  function automatic bit [4:0] op_tag();
    int t = pick_tag(TAG_ACTIVE);
    if (t < 0 || chance(knobs.any_tag)) t = $urandom_range(NLTAG - 1, 0);
    return 5'(t);
  endfunction

  function automatic void set_pools(int tags, int sets);
    tag_pool.delete();
    set_pool.delete();
    for (int i = 0; i < tags; i++) tag_pool.push_back(28'($urandom()));
    for (int i = 0; i < sets; i++) set_pool.push_back(7'($urandom()));
  endfunction

  // Recent fills, so that random lookups find entries
  function automatic void remember(fill_req f);
    lookup_rec l = new();
    int n = offset_bits(f.xlate[46:44]);
    l.vpn = f.vpn;
    for (int b = 3; b < n; b++) l.vpn[b] = 1'($urandom_range(1, 0));
    l.ltag = f.ltag;
    recent.push_back(l);
    if (recent.size() > 48) void'(recent.pop_front());
  endfunction

  function automatic bit [4:0] recent_tag(vpn_t vpn);
    foreach (recent[i]) if (recent[i].vpn == vpn) return recent[i].ltag;
    return op_tag();
  endfunction

  // Requests from directed phases
  function automatic void push_fill(bit [4:0] ltag, vpn_t vpn, xlate_t x);
    fill_req f = new();
    f.ltag  = ltag;
    f.vpn   = vpn;
    f.xlate = x;
    fill_todo.push_back(f);
  endfunction

  function automatic void push_lookup(vpn_t vpn, bit [4:0] ltag);
    lookup_rec l = new();
    l.vpn  = vpn;
    l.ltag = ltag;
    lookup_todo.push_back(l);
  endfunction

  function automatic void push_probe(bit [31:0] mask, vpn_t vpn, bit [2:0] pages);
    probe_req p = new();
    p.mask  = mask;
    p.vpn   = vpn;
    p.pages = pages;
    probe_todo.push_back(p);
  endfunction

  // Tag events
  function automatic void retire_tag(int t);
    ret_mask[t]  = 1'b1;
    tag_state[t] = TAG_RETIRED;
    tag_swept[t] = 1'b0;
    model.set_tag(t, 1'b0, cycle);
  endfunction

  function automatic void activate_tag(int t);
    tag_state[t] = TAG_ACTIVE;
    model.set_tag(t, 1'b1, cycle);
  endfunction

  function automatic void tags_restart(int active);
    for (int t = 0; t < NLTAG; t++) begin
      tag_state[t] = TAG_FREE;
      tag_swept[t] = 1'b0;
      model.set_tag(t, 1'b0, cycle);
    end
    for (int t = 0; t < active; t++) activate_tag(t);
    sweep_on = 1'b0;
    scrub_is_sweep.delete();
  endfunction

  function automatic bit [31:0] active_bits();
    bit [31:0] bits = '0;
    for (int t = 0; t < NLTAG; t++) bits[t] = tag_state[t] == TAG_ACTIVE;
    return bits;
  endfunction

  // Outputs of this cycle
  function automatic void observe();
    string err;

    if (pipe.size() != 0 && pipe[0].accepted == cycle - 2) begin
      lookup_rec l = pipe.pop_front();
      if (!res_valid) begin
        fail($sformatf("no result for the lookup accepted at %0d", l.accepted));
      end else begin
        if (res_core != l.core || res_id != l.id || res_vpn != l.vpn || res_ltag != l.ltag)
          fail($sformatf("result fields of the lookup at %0d do not match it", l.accepted));
        err = model.check_lookup(l.accepted, l.vpn, l.ltag, res_hit, res_xlate);
        if (err != "") fail(err);
        if (pbf_done_at >= 0 && l.accepted >= pbf_done_at && l.vpn == pbf_vpn && l.ltag == pbf_ltag) begin
          cov_pbf_after++;
          if (res_hit)
            fail($sformatf("lookup at %0d hit after prb_done at %0d", l.accepted, pbf_done_at));
        end
      end
    end else if (res_valid) begin
      fail("result without a lookup");
    end

    if (fill_done) begin
      err = model.fill_done(cycle, fill_done_ctx);
      if (err != "") fail(err);
    end
    if (prb_done) begin
      err = model.probe_done(cycle);
      if (err != "") fail(err);
      if (pbf_set >= 0 && pbf_done_at < 0) pbf_done_at = cycle;
    end
    if (scr_done) begin
      err = model.scrub_done(cycle);
      if (err != "") fail(err);
      if (scrub_is_sweep.size() == 0) begin
        fail("scr_done without a scrub");
      end else if (scrub_is_sweep.pop_front() && sweep_on) begin
        sweep_left--;
        if (sweep_left == 0) begin
          for (int t = 0; t < NLTAG; t++) if (sweep_mask[t]) tag_swept[t] = 1'b1;
          sweep_on = 1'b0;
        end
      end
    end

    // holders
    foreach (pipe[i]) begin
      if (pipe[i].accepted < cycle && !hold_mask[pipe[i].ltag])
        fail($sformatf("tag %0d of a lookup in flight not held", pipe[i].ltag));
    end
    foreach (model.fills[i]) begin
      if (model.fills[i].accepted < cycle && !hold_mask[model.fills[i].ltag])
        fail($sformatf("tag %0d of a queued fill not held", model.fills[i].ltag));
    end

    // progress
    if (model.fills.size() != 0 && cycle - model.fills[0].accepted > OP_LIMIT)
      fail("fill not done within the cycle limit");
    if (model.probes.size() != 0 && cycle - model.probes[0].accepted > OP_LIMIT)
      fail("probe not done within the cycle limit");
    if (probe_shown != null && cycle - last_probe_offer > OP_LIMIT)
      fail("probe not accepted within the cycle limit");

    // a retired tag that has been swept and has no holder is free again
    for (int t = 0; t < NLTAG; t++) begin
      if (tag_state[t] == TAG_RETIRED && tag_swept[t] && !hold_mask[t]) tag_state[t] = TAG_FREE;
    end

    if (cycle % 64 == 0) model.prune(cycle);
  endfunction

  // Inputs of this cycle
  function automatic void drive();
    bit slot_free;
    bit do_scrub = 1'b0;
    bit do_lookup = 1'b0;
    bit sweep_scrub = 1'b0;
    bit planned_lookup = 1'b0;
    bit planned_slot;
    bit withhold;
    int directed_set = -1;
    bit [31:0] directed_mask = '0;
    int t;

    lk_valid   = 1'b0;
    mnt_grant  = 1'b0;
    scr_grant  = 1'b0;
    fill_valid = 1'b0;
    ret_mask   = '0;
    flush_all  = 1'b0;

    // tag events first, so that a same-cycle fill sees the new state
    if (between_hold >= 0 && between_left < 0 && dut.fill_read && dut.maint_set == between_set)
    begin
      between_left = 0;
      if (between_own >= 0) retire_tag(between_own);
    end
    if (chance(knobs.flush)) begin
      flush_all = 1'b1;
      for (t = 0; t < NLTAG; t++) begin
        if (tag_state[t] == TAG_ACTIVE) retire_tag(t);
        if (tag_state[t] == TAG_RETIRED) tag_swept[t] = 1'b1;
      end
      model.flush(cycle);
    end else if (ret_request >= 0) begin
      retire_tag(ret_request);
      ret_request = -1;
    end else if (chance(knobs.retire)) begin
      t = pick_tag(TAG_ACTIVE);
      if (t >= 0) retire_tag(t);
    end
    if (ret_mask != '0) model.retire(cycle, ret_mask);
    if (chance(knobs.allocate)) begin
      t = pick_tag(TAG_FREE);
      if (t >= 0) activate_tag(t);
    end
    ltag_active = active_bits();

    // start a sweep over the retired tags
    if (!sweep_on) begin
      sweep_mask = '0;
      for (t = 0; t < NLTAG; t++) sweep_mask[t] = tag_state[t] == TAG_RETIRED && !tag_swept[t];
      if (sweep_mask != '0) begin
        sweep_on   = 1'b1;
        sweep_next = 0;
        sweep_left = NSET;
      end
    end

    // The queue must leave the slot of a fill's read cycle to lookups and scrubs
    planned_slot = pbf_set >= 0 && !pbf_hold && dut.fill_read && dut.maint_set == 7'(pbf_set);
    if (planned_slot && mnt_req) fail("maintenance request between a fill's read and write");

    // slot
    withhold = pbf_hold || (pbf_set >= 0 && cycle == pbf_served_at + 1 && pbf_plan.size() != 0);
    if (between_left >= 1 && between_left <= between_hold) withhold = 1'b1;
    if (mnt_req && (chance(knobs.withhold) || withhold)) cov_withheld++;
    else mnt_grant = mnt_req;
    slot_free = !mnt_grant;

    if (slot_free) begin
      if (planned_slot && pbf_plan.size() != 0) begin
        pbf_served_at = cycle;
        if (pbf_plan.pop_front() == 0) begin
          do_lookup = 1'b1;
          planned_lookup = 1'b1;
          cov_pbf_lookup++;
        end else begin
          do_scrub = 1'b1;
          directed_set = pbf_set;
          directed_mask = pbf_mask;
          cov_pbf_scrub++;
        end
      end else if (between_left >= 0 && between_left == between_delay && between_scrub_at < 0) begin
        do_scrub = 1'b1;
        directed_set = int'(between_set);
        directed_mask = between_mask;
        between_scrub_at = cycle;
      end else if (behind_set >= 0 && probe_shown == null && probe_todo.size() != 0 && prb_ready)
      begin
        do_scrub = 1'b1;
        directed_set = behind_set;
        directed_mask = behind_mask;
        behind_set = -1;
      end else if (race_mask != '0 && granted_last && !mnt_req) begin
        do_scrub = 1'b1;
      end else if (sweep_on && sweep_next < NSET && knobs.urgent != 0 && urgent_turn) begin
        do_scrub = 1'b1;
        sweep_scrub = 1'b1;
      end else if (chance(knobs.stray_scrub)) begin
        do_scrub = 1'b1;
      end else if (lookup_todo.size() != 0 || chance(knobs.lookup)) begin
        do_lookup = 1'b1;
      end else if (sweep_on && sweep_next < NSET) begin
        do_scrub = 1'b1;
        sweep_scrub = 1'b1;
      end
      urgent_turn = !urgent_turn;
    end
    granted_last = mnt_grant;
    if (between_left >= 0) between_left++;

    if (do_scrub) begin
      scr_grant = 1'b1;
      if (sweep_scrub) begin
        scr_set  = 7'(sweep_next);
        scr_mask = sweep_mask;
        sweep_next++;
        if (last_sweep_grant == cycle - 1 && scr_set == last_sweep_set + 7'd1)
          cov_scrub_consecutive++;
        last_sweep_grant = cycle;
        last_sweep_set   = scr_set;
      end else if (directed_set >= 0) begin
        scr_set  = 7'(directed_set);
        scr_mask = directed_mask;
      end else begin
        scr_set = forced_set >= 0 ? 7'(forced_set) : set_pool[$urandom_range(set_pool.size()-1, 0)];
        scr_mask = race_mask != '0 ? race_mask : $urandom();
      end
      scrub_is_sweep.push_back(sweep_scrub);
      model.scrub_grant(cycle, scr_set, scr_mask);
    end

    if (do_lookup) begin
      lookup_rec l;
      if (planned_lookup) begin
        l = new();
        l.vpn = pbf_vpn;
        l.ltag = pbf_ltag;
      end else if (lookup_todo.size() != 0) begin
        l = lookup_todo.pop_front();
      end else if (recent.size() != 0 && chance(600)) begin
        // revisit a recent fill, anywhere in its page
        l = new();
        l.vpn = recent[$urandom_range(recent.size()-1, 0)].vpn;
        l.ltag = recent_tag(l.vpn);
      end else begin
        l = new();
        l.vpn = pool_vpn();
        l.ltag = op_tag();
      end
      l.accepted = cycle;
      l.core = 3'($urandom());
      l.id = 3'($urandom());
      lk_valid = 1'b1;
      lk_core = l.core;
      lk_id = l.id;
      lk_vpn = l.vpn;
      lk_ltag = l.ltag;
      pipe.push_back(l);
      if (last_lookup_cycle == cycle - 1 && last_lookup_set != l.vpn[9:3]) cov_back_to_back++;
      foreach (model.fills[i]) begin
        if (model.fills[i].added != null && model.fills[i].added.vpn[9:3] == l.vpn[9:3] &&
            !model.fills[i].added.sp)
          cov_fill_set_read++;
      end
      last_lookup_cycle = cycle;
      last_lookup_set   = l.vpn[9:3];
    end else begin
      lk_vpn = 38'($urandom());
    end

    // fill
    if (!fill_ready) cov_fill_blocked++;
    if (probe_shown != null && !prb_ready) cov_probe_blocked++;
    if (fill_ready && (fill_todo.size() != 0 || chance(knobs.fill))) begin
      fill_req f;
      if (fill_todo.size() != 0) begin
        f = fill_todo.pop_front();
      end else begin
        f = new();
        f.vpn = pool_vpn();
        f.ltag = op_tag();
        f.xlate = random_xlate(chance(knobs.superpage) ? random_super_size() : 3'd0);
      end
      foreach (model.fills[i]) begin
        if (model.fills[i].added.vpn == f.vpn && model.fills[i].ltag == f.ltag) cov_dup_fill++;
      end
      fill_valid = 1'b1;
      fill_ctx   = next_ctx;
      fill_ltag  = f.ltag;
      fill_vpn   = f.vpn;
      fill_xlate = f.xlate;
      model.fill_accept(cycle, next_ctx, f.ltag, f.vpn, f.xlate);
      remember(f);
      next_ctx++;
    end

    // probe, held until taken
    if (probe_shown == null) begin
      if (probe_todo.size() != 0 && behind_set < 0) begin
        probe_shown = probe_todo.pop_front();
      end else if (chance(knobs.probe)) begin
        probe_shown = new();
        probe_shown.vpn = pool_vpn() - vpn_t'($urandom_range(7, 0));
        probe_shown.pages = 3'($urandom());
        probe_shown.mask = chance(500) ? 32'hffff_ffff : $urandom();
      end
      last_probe_offer = cycle;
    end
    prb_valid = probe_shown != null;
    if (probe_shown != null) begin
      prb_mask  = probe_shown.mask;
      prb_vpn   = probe_shown.vpn;
      prb_pages = probe_shown.pages;
      if (prb_ready) begin
        if (fill_valid) cov_fill_probe_same++;
        model.probe_accept(cycle, prb_mask, prb_vpn, prb_pages);
        probe_shown = null;
      end
    end
  endfunction

  function automatic void idle_inputs();
    lk_valid   = 1'b0;
    mnt_grant  = 1'b0;
    scr_grant  = 1'b0;
    fill_valid = 1'b0;
    prb_valid  = 1'b0;
    ret_mask   = '0;
    flush_all  = 1'b0;
  endfunction

  function automatic void forget_traffic();
    pipe.delete();
    fill_todo.delete();
    probe_todo.delete();
    lookup_todo.delete();
    probe_shown = null;
    recent.delete();
    model.reset();
  endfunction

  // Every cycle of work happens here: outputs are read and inputs change at
  // the falling edge, and phases only queue requests and wait.
  int reset_request;
  int reset_left;

  always @(negedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      fail("watchdog: cycle limit reached");
      finish();
    end
    if (rst_n && reset_request > 0) begin
      rst_n = 1'b0;
      reset_left = reset_request;
      reset_request = 0;
      idle_inputs();
      forget_traffic();
    end else if (!rst_n) begin
      if (fill_ready || prb_ready) fail("ready during reset");
      if (mnt_req || res_valid || fill_done || prb_done || scr_done)
        fail("request or pulse during reset");
      reset_left--;
      if (reset_left <= 0) begin
        rst_n = 1'b1;
        tags_restart(8);
        #1;
        if (!fill_ready || !prb_ready) fail("queue not ready in the first cycle after reset");
        else if (fill_todo.size() != 0 || lookup_todo.size() != 0) cov_reset_first++;
        observe();
        drive();
      end
    end else begin
      observe();
      drive();
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.s2_scrub_reg && dut.fill_write && dut.ram_set == dut.s2_set_reg)
      cov_scrub_race++;
    if (rst_n && dut.s2_scrub_reg && dut.probe_read && dut.maint_set == dut.s2_set_reg)
      cov_probe_behind++;
    if (rst_n && dut.fill_write && between_scrub_at >= 0 && dut.maint_set == between_set) begin
      if (cycle == between_scrub_at + 2) cov_between_same++;
      else cov_between_before++;
      if (!dut.ram_write_keep) cov_between_dropped++;
      between_scrub_at = -1;
      between_hold = -1;
      between_left = -1;
    end
  end

  task automatic run(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit quiet();
    return fill_todo.size() == 0 && probe_todo.size() == 0 && lookup_todo.size() == 0 &&
        probe_shown == null && pipe.size() == 0 && model.open_ops() == 0;
  endfunction

  task automatic drain();
    longint start = cycle;
    knobs = '{default: 0};
    while (!quiet() && cycle - start < 4 * OP_LIMIT) @(posedge clk);
    if (!quiet()) fail("traffic did not drain");
    run(2);
  endtask

  // Reset for a few cycles and return while it is still asserted
  task automatic start_reset(int cycles);
    reset_request = cycles;
    while (rst_n) @(posedge clk);
  endtask

  task automatic end_reset();
    while (!rst_n) @(posedge clk);
  endtask

  // Directed phases

  // Fill entries spread over sets, then look each one up
  task automatic phase_basic();
    vpn_t v[$];
    knobs = '{default: 0};
    set_pools(4, 4);
    for (int i = 0; i < 16; i++) begin
      v.push_back(pool_vpn());
      push_fill(5'(i % 4), v[i], random_xlate(3'd0));
    end
    drain();
    foreach (v[i]) push_lookup(v[i], 5'(i % 4));
    for (int i = 0; i < 8; i++) push_lookup(pool_vpn(), 5'(i));
    drain();
  endtask

  // Lookups every cycle, each to another set than the one before
  task automatic phase_back_to_back();
    vpn_t v[$];
    knobs = '{default: 0};
    set_pools(1, 1);
    for (int i = 0; i < 64; i++) begin
      v.push_back({tag_pool[0], 7'(2 * i), 3'(SLICE_ID)});
      push_fill(5'(1), v[i], random_xlate(3'd0));
    end
    drain();
    for (int r = 0; r < 8; r++) begin
      foreach (v[i]) push_lookup(v[(i*5+r)%64], 5'(1));
    end
    drain();
  endtask

  // Fills land in a set that lookups read every cycle, past its capacity
  task automatic phase_fill_into_read_set();
    vpn_t v[$];
    bit [6:0] set = 7'($urandom());
    knobs = '{default: 0};
    set_pools(12, 1);
    set_pool[0] = set;
    for (int i = 0; i < 12; i++) begin
      v.push_back({tag_pool[i], set, 3'(SLICE_ID)});
      push_fill(5'(2), v[i], random_xlate(3'd0));
    end
    for (int i = 0; i < 400; i++) push_lookup(v[i%12], 5'(2));
    drain();
  endtask

  // Two fills of one page and tag back to back, then a third later
  task automatic phase_duplicate_fill();
    vpn_t v;
    knobs = '{default: 0};
    set_pools(2, 2);
    for (int r = 0; r < 20; r++) begin
      v = pool_vpn();
      push_fill(5'(3), v, random_xlate(3'd0));
      push_fill(5'(3), v, random_xlate(3'd0));
      for (int i = 0; i < 12; i++) push_lookup(v, 5'(3));
      run(2);
      push_fill(5'(3), v, random_xlate(3'd0));
      drain();
      push_lookup(v, 5'(3));
      drain();
    end
  endtask

  // Every superpage size, lookups inside and around, then overlap replacement
  task automatic phase_superpage();
    vpn_t base;
    bit [2:0] size;
    knobs = '{default: 0};
    set_pools(4, 8);
    for (int r = 0; r < 24; r++) begin
      size = 3'(r % 4 + 1);
      base = pool_vpn();
      push_fill(5'(r % 3), base, random_xlate(size));
      drain();
      for (int i = 0; i < 16; i++) begin
        vpn_t v = base;
        int   n = offset_bits(size);
        for (int b = 3; b < n; b++) v[b] = 1'($urandom());
        if (i % 4 == 3) v[n+:4] = 4'($urandom_range(15, 0));
        push_lookup(v, 5'(r % 3));
      end
      drain();
    end
    // a larger page over smaller ones of the same tag replaces them
    for (int r = 0; r < 8; r++) begin
      base = pool_vpn();
      push_fill(5'(4), base, random_xlate(3'd1));
      push_fill(5'(5), base, random_xlate(3'd1));
      drain();
      push_fill(5'(4), base, random_xlate(3'd2));
      drain();
      for (int i = 0; i < 8; i++) begin
        push_lookup(base, 5'(4));
        push_lookup(base, 5'(5));
      end
      drain();
    end
  endtask

  // Ranges over filled pages and superpages, owned here or not
  task automatic phase_probe();
    vpn_t base;
    knobs = '{default: 0};
    set_pools(2, 4);
    for (int r = 0; r < 40; r++) begin
      base = pool_vpn() - vpn_t'($urandom_range(7, 0));
      for (int k = 0; k < 16; k++) begin
        vpn_t p = base + vpn_t'(k);
        if (p[2:0] == 3'(SLICE_ID)) begin
          push_fill(5'(k % 2), p, random_xlate(3'd0));
          push_fill(5'(2), p, random_xlate(3'd0));
        end
      end
      if (r % 3 == 0) push_fill(5'(0), base, random_xlate(random_super_size()));
      drain();
      // a probe in the same cycle as a fill, and one right behind fills
      push_fill(5'(1), pool_vpn(), random_xlate(3'd0));
      push_probe(r % 2 == 1 ? 32'h3 : 32'h1, base + vpn_t'($urandom_range(8, 0)), 3'($urandom()));
      push_probe(32'h7, base + vpn_t'($urandom_range(8, 0)), 3'($urandom()));
      drain();
      for (int k = 0; k < 16; k++) begin
        vpn_t p = base + vpn_t'(k);
        if (p[2:0] == 3'(SLICE_ID)) begin
          push_lookup(p, 5'(k % 2));
          push_lookup(p, 5'(2));
          push_lookup(p, 5'(0));
        end
      end
      drain();
    end
  endtask

  // A scrub reads a full set of a retired tag in the cycle between a fill's
  // read and write, so its clear meets the fill write on the victim way
  task automatic phase_scrub_race();
    bit [6:0] set;
    int old_tag;
    int new_tag;
    vpn_t v;
    knobs = '{default: 0};
    for (int r = 0; r < 16; r++) begin
      while (pick_tag(
          TAG_FREE
      ) >= 0 && active_bits() != '1 && $countones(
          active_bits()
      ) < 6)
      activate_tag(pick_tag(TAG_FREE));
      set_pools(9, 1);
      set = 7'(32 + $urandom_range(95, 0));
      set_pool[0] = set;
      old_tag = pick_tag(TAG_ACTIVE);
      do new_tag = pick_tag(TAG_ACTIVE); while (new_tag == old_tag);
      for (int i = 0; i < 8; i++)
      push_fill(5'(old_tag), {tag_pool[i], set, 3'(SLICE_ID)}, random_xlate(3'd0));
      drain();
      ret_request = old_tag;
      race_mask = 32'h1 << old_tag;
      forced_set = int'(set);
      v = {tag_pool[8], set, 3'(SLICE_ID)};
      push_fill(5'(new_tag), v, random_xlate(3'd0));
      run(12);
      race_mask  = '0;
      forced_set = -1;
      drain();
      for (int i = 0; i < 4; i++) push_lookup(v, 5'(new_tag));
      for (int i = 0; i < 8; i++) push_lookup({tag_pool[i], set, 3'(SLICE_ID)}, 5'(old_tag));
      drain();
    end
  endtask

  // Tags for the directed scrub phases, with a few more made active
  function automatic void scrub_tags(output int first, output int second, output int third);
    while (pick_tag(
        TAG_FREE
    ) >= 0 && $countones(
        active_bits()
    ) < 6)
    activate_tag(pick_tag(TAG_FREE));
    first = pick_tag(TAG_ACTIVE);
    do second = pick_tag(TAG_ACTIVE); while (second == first);
    do third = pick_tag(TAG_ACTIVE); while (third == first || third == second);
  endfunction

  // Whole sweeps over sets that hold a retired and a kept tag, first with a
  // scrub slot in every cycle and then with lookups taking every other slot
  task automatic phase_scrub_sweep();
    int gone;
    int kept;
    int spare;
    bit [6:0] base;
    vpn_t gone_vpn[$];
    vpn_t kept_vpn[$];
    knobs = '{default: 0};
    for (int r = 0; r < 2; r++) begin
      while (sweep_on) @(posedge clk);
      scrub_tags(gone, kept, spare);
      set_pools(2, 1);
      base = 7'($urandom());
      gone_vpn.delete();
      kept_vpn.delete();
      for (int i = 0; i < 24; i++) begin
        gone_vpn.push_back({tag_pool[0], base + 7'(i), 3'(SLICE_ID)});
        kept_vpn.push_back({tag_pool[1], base + 7'(i), 3'(SLICE_ID)});
        push_fill(5'(gone), gone_vpn[i], random_xlate(3'd0));
        push_fill(5'(kept), kept_vpn[i], random_xlate(3'd0));
      end
      drain();
      if (r == 1) begin
        knobs.lookup = 1000;
        knobs.urgent = 1;
      end
      ret_request = gone;
      while (!sweep_on) @(posedge clk);
      while (sweep_on) @(posedge clk);
      drain();
      foreach (gone_vpn[i]) begin
        push_lookup(gone_vpn[i], 5'(gone));
        push_lookup(kept_vpn[i], 5'(kept));
      end
      drain();
    end
  endtask

  // A scrub slot of the set a fill is reading, in its read cycle or while
  // its write slot is held back, so the clear lands with the write or before
  // it. Even rounds fill over a full set of a retired tag. Odd rounds refill
  // a page of the fill's own tag and retire that tag at the read, so the
  // write must leave the way invalid after the scrub has passed.
  task automatic phase_scrub_between();
    bit [6:0] set;
    int old_tag;
    int new_tag;
    int spare;
    vpn_t v;
    knobs = '{default: 0};
    for (int r = 0; r < 24; r++) begin
      while (sweep_on) @(posedge clk);
      scrub_tags(old_tag, new_tag, spare);
      set_pools(9, 1);
      set = 7'(32 + $urandom_range(95, 0));
      set_pool[0] = set;
      v = {tag_pool[8], set, 3'(SLICE_ID)};
      if (r % 2 == 0) begin
        for (int i = 0; i < 8; i++)
        push_fill(5'(old_tag), {tag_pool[i], set, 3'(SLICE_ID)}, random_xlate(3'd0));
        drain();
        ret_request = old_tag;
        run(1);
        between_own  = -1;
        between_mask = 32'h1 << old_tag;
      end else begin
        push_fill(5'(new_tag), v, random_xlate(3'd0));
        push_fill(5'(old_tag), {tag_pool[0], set, 3'(SLICE_ID)}, random_xlate(3'd0));
        drain();
        between_own  = new_tag;
        between_mask = 32'h1 << new_tag;
      end
      between_set = set;
      between_hold = (r / 2) % 4;
      between_delay = (r / 8) % (between_hold + 1);
      between_left = -1;
      between_scrub_at = -1;
      push_fill(5'(new_tag), v, random_xlate(3'd0));
      drain();
      if (between_hold >= 0) fail("no scrub slot fell between a fill's compare and its write");
      between_hold = -1;
      between_left = -1;
      between_scrub_at = -1;
      for (int i = 0; i < 4; i++) push_lookup(v, 5'(new_tag));
      push_lookup({tag_pool[0], set, 3'(SLICE_ID)}, 5'(old_tag));
      drain();
    end
  endtask

  // A probe accepted in the cycle of a scrub slot of its set, so it reads the
  // set in the scrub's clear cycle
  task automatic phase_probe_behind_scrub();
    bit [6:0] set;
    int gone;
    int probed;
    int kept;
    vpn_t page;
    knobs = '{default: 0};
    for (int r = 0; r < 12; r++) begin
      while (sweep_on) @(posedge clk);
      scrub_tags(gone, probed, kept);
      set_pools(3, 1);
      set  = 7'($urandom());
      page = {tag_pool[0], set, 3'(SLICE_ID)};
      push_fill(5'(gone), page, random_xlate(3'd0));
      push_fill(5'(probed), page, random_xlate(3'd0));
      push_fill(5'(kept), page, random_xlate(3'd0));
      push_fill(5'(gone), {tag_pool[1], set, 3'(SLICE_ID)}, random_xlate(3'd0));
      push_fill(5'(probed), {tag_pool[2], set, 3'(SLICE_ID)}, random_xlate(3'd0));
      drain();
      ret_request = gone;
      run(1);
      behind_mask = 32'h1 << gone;
      behind_set  = int'(set);
      push_probe(32'h1 << probed, page - vpn_t'(r % 4), 3'(r % 4));
      drain();
      if (behind_set >= 0) fail("the probe behind a scrub was never offered");
      behind_set  = -1;
      behind_mask = '0;
      for (int i = 0; i < 2; i++) begin
        push_lookup(page, 5'(kept));
        push_lookup(page, 5'(probed));
        push_lookup(page, 5'(gone));
        push_lookup({tag_pool[1], set, 3'(SLICE_ID)}, 5'(gone));
        push_lookup({tag_pool[2], set, 3'(SLICE_ID)}, 5'(probed));
      end
      drain();
    end
  endtask

  // A 4 KiB fill and then a probe of the same page queue back to back, and the
  // slot of the fill's read cycle goes to a lookup of the page or a scrub of
  // its set. Rounds 2 and 3 of every four refuse the write slot after the
  // first of them, so the fill reads again and both kinds fall in between. In every other group of
  // four rounds a fill of another set queues ahead. Lookups of the page take
  // every free slot, and from the probe's prb_done on they must miss, while an
  // entry of the page under a tag outside the probe's mask stays.
  task automatic phase_probe_behind_fill();
    bit [6:0] set;
    int gone;
    int filled;
    int kept;
    vpn_t page;
    bit [31:0] mask;
    knobs = '{default: 0};
    for (int r = 0; r < 24; r++) begin
      while (sweep_on) @(posedge clk);
      scrub_tags(gone, filled, kept);
      set_pools(4, 2);
      set = set_pool[0];
      if (set_pool[1] == set) set_pool[1] = set + 7'd1;
      page = {tag_pool[0], set, 3'(SLICE_ID)};
      push_fill(5'(kept), page, random_xlate(3'd0));
      push_fill(5'(gone), {tag_pool[1], set, 3'(SLICE_ID)}, random_xlate(3'd0));
      push_fill(5'(gone), {tag_pool[2], set, 3'(SLICE_ID)}, random_xlate(3'd0));
      drain();
      ret_request = gone;
      run(1);

      // grants wait until the fill and the probe are both queued
      pbf_set = int'(set);
      pbf_vpn = page;
      pbf_ltag = 5'(filled);
      pbf_mask = 32'h1 << gone;
      pbf_hold = 1'b1;
      pbf_served_at = -10;
      pbf_done_at = -1;
      case (r % 4)
        0: pbf_plan = '{0};
        1: pbf_plan = '{1};
        2: pbf_plan = '{0, 1};
        default: pbf_plan = '{1, 0};
      endcase
      if ((r / 4) % 2 == 1)
        push_fill(5'(filled), {tag_pool[3], set_pool[1], 3'(SLICE_ID)}, random_xlate(3'd0));
      push_fill(5'(filled), page, random_xlate(3'd0));
      while (fill_todo.size() != 0) @(posedge clk);
      mask = r % 3 == 2 ? (32'h1 << filled) | (32'h1 << gone) : 32'h1 << filled;
      push_probe(mask, page - vpn_t'(r % 3), 3'(r % 3 + 2 * ((r / 12) % 2)));
      while (probe_todo.size() != 0 || probe_shown != null) @(posedge clk);
      for (int i = 0; i < 24; i++) push_lookup(page, 5'(filled));
      pbf_hold = 1'b0;
      drain();
      if (pbf_plan.size() != 0) fail($sformatf("round %0d: planned slots not all taken", r));
      if (pbf_done_at < 0) fail($sformatf("round %0d: probe never completed", r));
      pbf_set = -1;
      pbf_done_at = -1;
      pbf_plan.delete();

      for (int i = 0; i < 2; i++) begin
        push_lookup(page, 5'(kept));
        push_lookup(page, 5'(filled));
      end
      drain();
    end
  endtask

  // Long random mix of everything
  task automatic phase_random(int cycles, int tags, int sets, int fills);
    int checked = model.n_checked;
    int hits = model.n_hits;
    int must = model.n_must_hit;
    set_pools(tags, sets);
    knobs = '{
        lookup: 700,
        fill: fills,
        superpage: 200,
        probe: 30,
        retire: 2,
        allocate: 5,
        flush: 0,
        stray_scrub: 20,
        urgent: 0,
        withhold: 30,
        any_tag: 100
    };
    run(cycles / 2);
    knobs.urgent = 1;
    knobs.flush  = 2;
    knobs.lookup = 900;
    run(cycles / 2);
    drain();
    $display("random %0d tags x %0d sets: %0d lookups, %0d hits, %0d certain", tags, sets,
             model.n_checked - checked, model.n_hits - hits, model.n_must_hit - must);
  endtask

  // Reset in traffic, then requests in the first cycle after it
  task automatic phase_reset();
    vpn_t v;
    set_pools(4, 4);
    for (int r = 0; r < 6; r++) begin
      knobs = '{
          lookup: 800,
          fill: 300,
          superpage: 200,
          probe: 50,
          retire: 10,
          allocate: 20,
          flush: 0,
          stray_scrub: 20,
          urgent: 0,
          withhold: 0,
          any_tag: 50
      };
      run(50 + r * 7);
      start_reset(2 + r);
      knobs = '{default: 0};
      v = pool_vpn();
      push_fill(5'(1), v, random_xlate(3'd0));
      push_lookup(v, 5'(1));
      push_probe(32'h0, v + 38'd1, 3'd0);
      end_reset();
      drain();
      push_lookup(v, 5'(1));
      drain();
    end
  endtask

  initial begin
    void'($urandom(SEED));
    model = new(SLICE_ID);
    cycle = 0;
    forced_set = -1;
    ret_request = -1;
    race_mask = '0;
    between_hold = -1;
    between_left = -1;
    between_own = -1;
    between_scrub_at = -1;
    behind_set = -1;
    behind_mask = '0;
    pbf_set = -1;
    pbf_hold = 1'b0;
    pbf_served_at = -10;
    pbf_done_at = -1;
    last_sweep_grant = -2;
    knobs = '{default: 0};
    probe_shown = null;
    rst_n = 1'b0;
    idle_inputs();
    lk_core = '0;
    lk_id = '0;
    lk_vpn = '0;
    lk_ltag = '0;
    scr_set = '0;
    scr_mask = '0;
    fill_ctx = '0;
    fill_ltag = '0;
    fill_vpn = '0;
    fill_xlate = '0;
    prb_mask = '0;
    prb_vpn = '0;
    prb_pages = '0;
    ltag_active = '0;
    reset_left = 4;
    reset_request = 0;
    end_reset();

    phase_basic();
    phase_back_to_back();
    phase_fill_into_read_set();
    phase_duplicate_fill();
    phase_superpage();
    phase_probe();
    phase_scrub_race();
    phase_scrub_sweep();
    phase_scrub_between();
    phase_probe_behind_scrub();
    phase_probe_behind_fill();
    phase_random(30000, 6, 6, 200);
    phase_random(30000, 24, 3, 200);
    phase_random(30000, 2, 32, 30);
    phase_reset();

    $display("lookups %0d, hits %0d, certain %0d, superpage hits 64K/2M/1G/512G %0d/%0d/%0d/%0d",
             model.n_checked, model.n_hits, model.n_must_hit, model.n_sp_hits[1],
             model.n_sp_hits[2], model.n_sp_hits[3], model.n_sp_hits[4]);
    $display(
        "replaced %0d, capacity %0d, dropped %0d, probes own/other %0d/%0d cleared %0d, scrub cleared %0d",
        model.n_replaced, model.n_evict_marks, model.n_dropped, model.n_probe_own,
        model.n_probe_other, model.n_probe_cleared, model.n_scrub_cleared);
    $display(
        "back-to-back %0d, fill-set reads %0d, scrub races %0d, duplicate fills %0d, fill+probe %0d, withheld %0d",
        cov_back_to_back, cov_fill_set_read, cov_scrub_race, cov_dup_fill, cov_fill_probe_same,
        cov_withheld);
    $display("fill_ready low %0d cycles, probe waiting on prb_ready %0d cycles", cov_fill_blocked,
             cov_probe_blocked);
    $display(
        "consecutive sweep scrubs %0d, scrub before fill write %0d/%0d (same cycle/earlier), dropped %0d, probe behind scrub %0d",
        cov_scrub_consecutive, cov_between_same, cov_between_before, cov_between_dropped,
        cov_probe_behind);
    $display("probe behind fill: %0d lookup slots, %0d scrub slots, %0d lookups after prb_done",
             cov_pbf_lookup, cov_pbf_scrub, cov_pbf_after);

    if (cov_back_to_back < 400) fail("too few back-to-back lookups to different sets");
    if (cov_fill_set_read == 0) fail("no lookup read a set with a fill in flight");
    if (cov_scrub_race == 0) fail("no scrub clear met a fill write");
    if (cov_dup_fill == 0 || model.n_replaced == 0) fail("no duplicate fill replaced an entry");
    for (int s = 1; s <= 4; s++)
    if (model.n_sp_hits[s] == 0) fail($sformatf("no hit on size %0d", s));
    if (model.n_probe_own == 0 || model.n_probe_other == 0 || model.n_probe_cleared == 0)
      fail("probes did not cover owned and foreign ranges");
    if (model.n_scrub_cleared == 0) fail("no scrub cleared an entry");
    if (model.n_dropped == 0) fail("no fill was dropped");
    if (model.n_evict_marks == 0) fail("no set ran out of ways");
    if (cov_reset_first == 0) fail("no request in the first cycle after reset");
    if (cov_fill_blocked == 0) fail("the queue never pushed back on fills");
    if (cov_scrub_consecutive < NSET - 1)
      fail("no sweep took scrub slots to consecutive sets in consecutive cycles");
    if (cov_between_same == 0 || cov_between_before == 0 || cov_between_dropped == 0)
      fail("scrub slots between a fill's compare and its write not all seen");
    if (cov_probe_behind == 0) fail("no probe read a set in the clear cycle of its scrub");
    if (cov_pbf_lookup < 12 || cov_pbf_scrub < 12 || cov_pbf_after == 0)
      fail("lookups and scrubs between a fill and a probe behind it not all seen");
    finish();
  end

endmodule
