// OS and hypervisor agent: page-table edits followed by the matching shootdown

// Address spaces shared by the tests
class abt_world;
  abt_space host[$];
  abt_guest guests[$];
  abt_space guest_spaces[$];
  abt_space spaces[$];

  function new(abt_env env, int host_count, int guest_count, int spaces_per_guest, int pages);
    for (int i = 0; i < host_count; i++) begin
      abt_space s = env.gen.host_space(16'(i + 1), $sformatf("host%0d", i));
      env.gen.populate(s, pages);
      host.push_back(s);
      spaces.push_back(s);
    end
    for (int g = 0; g < guest_count; g++) begin
      abt_guest guest = env.gen.new_guest(14'(g + 1));
      guests.push_back(guest);
      for (int i = 0; i < spaces_per_guest; i++) begin
        abt_space s = env.gen.guest_space(guest, 16'(i + 1), $sformatf("guest%0d.%0d", g, i));
        env.gen.populate(s, pages);
        guest_spaces.push_back(s);
        spaces.push_back(s);
      end
    end
  endfunction

  function abt_space pick(bit virt_ok = 1, bit host_ok = 1);
    abt_space choices[$];
    foreach (spaces[i]) if (spaces[i].virt ? virt_ok : host_ok) choices.push_back(spaces[i]);
    return choices[$urandom_range(choices.size() - 1)];
  endfunction
endclass

localparam int VIA_FENCE = 0;
localparam int VIA_GLOBAL = 1;
localparam int VIA_REMOTE = 2;

localparam int SCOPE_PAGE = 0;
localparam int SCOPE_ASID = 1;
localparam int SCOPE_STAGE = 2;
localparam int SCOPE_ALL = 3;

class abt_os;
  abt_env env;
  int fence_core = 7;
  int edits;
  int shootdowns;

  function new(abt_env env);
    this.env = env;
  endfunction

  task edit(bit [55:0] pa, bit [63:0] value, bit error = 1'b0);
    env.image.edit(pa, value, env.now + 1, error);
    edits++;
  endtask

  // Same flags, another target page
  function bit [63:0] moved_leaf(abt_space s, abt_page_t p, bit [63:0] old);
    bit [55:0] target;
    bit [43:0] ppn;
    if (s.virt && s.guest_tables) target = {6'd0, env.gen.pick_gpa(s.guest, p.size)};
    else target = env.gen.alloc_data(size_pages(p.size) * 4096);
    ppn = target[55:12];
    if (old[63]) ppn[3:0] = 4'b1000;
    return {old[63:54], ppn, old[9:0]};
  endfunction

  task remap(abt_space s, abt_page_t p);
    bit [63:0] old = env.image.peek(p.leaf_pa);
    bit [63:0] value = moved_leaf(s, p, old);
    for (int i = 0; i < (p.size == `ABT_SIZE_64K ? 16 : 1); i++) edit(p.leaf_pa + 8 * i, value);
  endtask

  task set_valid(abt_space s, abt_page_t p, bit valid);
    bit [63:0] old = env.image.peek(p.leaf_pa);
    old[0] = valid;
    for (int i = 0; i < (p.size == `ABT_SIZE_64K ? 16 : 1); i++) edit(p.leaf_pa + 8 * i, old);
  endtask

  function abt_cmd_t command_for(abt_space s, bit [63:0] va, int scope, int pages = 0);
    abt_cmd_t c = '0;
    c.stage = s.virt ? `ABT_STAGE_VS : `ABT_STAGE_HOST;
    c.vpn = va[49:12];
    c.pages = pages[15:0];
    c.asid = s.asid();
    c.vmid = s.vmid();
    c.vmid_en = s.virt;
    case (scope)
      SCOPE_PAGE: begin
        c.addr_en = 1;
        c.asid_en = $urandom_range(1);
      end
      SCOPE_ASID: c.asid_en = 1;
      SCOPE_STAGE: ;
      default: c.stage = `ABT_STAGE_ALL;
    endcase
    return c;
  endfunction

  // A local fence with the same scope as a command
  task fence_for(abt_cmd_t c, int core);
    abt_item it;
    case (c.stage)
      `ABT_STAGE_HOST:
      it = abt_item::fence(`ABT_FENCE_SFENCE_VMA, c.addr_en, {14'd0, c.vpn, 12'd0}, c.asid_en, c.asid);
      `ABT_STAGE_VS: begin
        // HFENCE.VVMA takes its VMID from hgatp. Load the whole hgatp of that
        // guest, because one VMID with two G-stage roots would mix tables in
        // the VMID-keyed G-stage cache.
        bit [63:0] hgatp = make_atp(`ABT_MODE_SV48, {2'b00, c.vmid}, env.model.hgatp[core][43:0]);
        foreach (env.gen.guests[i]) if (env.gen.guests[i].vmid == c.vmid) hgatp = env.gen.guests[i].hgatp;
        env.ctxw(core, `ABT_CSR_HGATP, hgatp);
        it = abt_item::fence(`ABT_FENCE_HFENCE_VVMA, c.addr_en, {14'd0, c.vpn, 12'd0}, c.asid_en, c.asid);
      end
      `ABT_STAGE_G:
      it = abt_item::fence(`ABT_FENCE_HFENCE_GVMA, c.addr_en, {14'd0, c.vpn, 12'd0} >> 2, c.vmid_en, {2'b00, c.vmid});
      default: it = abt_item::fence(2'd3, 1'b0, 64'd0, 1'b0, 16'd0);
    endcase
    env.put(core, it);
    env.wait_item(it);
  endtask

  task shootdown(abt_cmd_t c, int via, int core = -1);
    bit [1:0] resp;
    shootdowns++;
    if (via == VIA_REMOTE && !env.xlink_en) via = VIA_GLOBAL;
    case (via)
      VIA_FENCE: fence_for(c, core < 0 ? fence_core : core);
      VIA_GLOBAL: begin
        int target = env.model.global_pushed + 1;
        int resets = env.resets;
        longint start = env.now;
        env.global_cmd(c, resp);
        // A block reset drops the queue, and the command with it
        while (resp == `ABT_AXI_RESP_OKAY && env.model.global_local_done < target && env.resets == resets &&
               env.now - start < 20000)
          env.tick();
        if (env.model.global_local_done < target && env.resets == resets && resp == `ABT_AXI_RESP_OKAY)
          env.fail($sformatf("global command %s never completed", cmd_str(c)));
      end
      default: begin
        longint start = env.now;
        env.remote.send(c);
        while ((env.remote.commands.size() != 0 || env.remote.unacked.size() != 0) && env.now - start < 20000) env.tick();
      end
    endcase
  endtask

  // Remap a page and remove the old translation through one channel
  task move_page(abt_space s, abt_page_t p, int via, int scope);
    remap(s, p);
    env.tick($urandom_range(3));
    shootdown(command_for(s, p.va, scope), via);
  endtask

  // Remap a G-stage data leaf of a guest and fence it
  task g_move(abt_guest g, int region, int via, int scope);
    abt_region_t r = g.data[region];
    bit [55:0] word = env.gen.g_pte_pa(g, r.gpa, r.level, 1'b0);
    bit [63:0] old = env.image.peek(word);
    bit [55:0] target = env.gen.alloc_data(r.bytes);
    bit [43:0] ppn = target[55:12];
    abt_cmd_t c = '0;
    if (r.napot) ppn[3:0] = 4'b1000;
    for (int i = 0; i < (r.napot ? 16 : 1); i++) edit(word + 8 * i, {old[63:54], ppn, old[9:0]});
    r.pa = target;
    g.data[region] = r;
    env.tick($urandom_range(3));
    c.stage = `ABT_STAGE_G;
    c.vmid = g.vmid;
    c.vpn = r.gpa[49:12];
    case (scope)
      SCOPE_PAGE: begin
        c.addr_en = 1;
        c.vmid_en = 1;
      end
      SCOPE_ASID: c.vmid_en = 1;
      SCOPE_STAGE: ;
      default: c.stage = `ABT_STAGE_ALL;
    endcase
    shootdown(c, via);
  endtask

  // Background activity for random tests
  task run(abt_world w, int count, int gap, int via_mask = 3'b111);
    for (int i = 0; i < count; i++) begin
      int via;
      env.tick(gap / 2 + $urandom_range(gap));
      do via = $urandom_range(2); while (!via_mask[via]);
      if (w.guests.size() != 0 && env.gstage_en && $urandom_range(3) == 0) begin
        abt_guest g = w.guests[$urandom_range(w.guests.size() - 1)];
        g_move(g, $urandom_range(g.data.size() - 1), via, $urandom_range(2));
      end else begin
        abt_space s = w.pick(env.gstage_en, 1);
        abt_page_t p;
        if (s.pages.size() == 0) continue;
        p = s.pages[$urandom_range(s.pages.size() - 1)];
        move_page(s, p, via, $urandom_range(9) == 0 ? SCOPE_ALL : $urandom_range(2));
      end
    end
  endtask
endclass
