// Tags handed out around the start of an invalidation

class abt_tests_window;
  localparam bit [63:0] PAGE_VA = 64'h0000_0061_2345_6000;
  localparam bit [49:0] PAGE_GPA = 50'h0003_0000_0000;
  localparam bit [15:0] HOST_ASID = 16'h01c1;
  localparam bit [15:0] GUEST_ASID = 16'h01c2;
  localparam bit [13:0] GUEST_VMID = 14'h01c3;

  // Offsets of the context write on core 1 from the fence on core 0. The
  // resolve of the new context ends a few cycles after its write, and the
  // fence starts two cycles after it is presented, so this range puts the
  // new tag on every cycle around the start.
  localparam int OFFSET_FIRST = -8;
  localparam int OFFSET_LAST = 4;

  typedef enum {
    HOST_ASID_RETIRE,
    HOST_ASID_PROBE,
    GUEST_ASID_PROBE,
    GUEST_VMID_RETIRE
  } kind_e;

  // Core 2 keeps an old translation of the page under the command's ASID or
  // VMID. Core 1 switches to a new context with the same ASID and VMID but
  // its own root, so its port is handed a new tag, in cycles around the
  // start of the fence from core 0. The page changes before the fence, and
  // every lookup from both cores is checked by the model.
  static task automatic alloc_at_fence_start(abt_env env);
    abt_os os = new(env);
    abt_space host = env.gen.host_space(HOST_ASID, "window host");
    abt_guest g = null;
    abt_space guest = null;
    int rounds = 0;

    foreach (env.cores[c]) env.cores[c].gap_pct = 0;
    void'(env.gen.vs_map(host, PAGE_VA, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_W | PTE_A | PTE_D));
    if (env.gstage_en) begin
      g = env.gen.new_guest(GUEST_VMID);
      guest = env.gen.guest_space(g, GUEST_ASID, "window guest");
      void'(env.gen.g_map(g, PAGE_GPA, 0, env.gen.alloc_data(4096), PTE_V | PTE_R | PTE_U | PTE_A));
      void'(env.gen.vs_map(guest, PAGE_VA, 0, {6'd0, PAGE_GPA}, PTE_V | PTE_R | PTE_A));
      env.ctxw(0, `ABT_CSR_HGATP, g.hgatp);
      env.ctxw(1, `ABT_CSR_HGATP, g.hgatp);
      env.ctxw(2, `ABT_CSR_HGATP, g.hgatp);
      env.ctxw(2, `ABT_CSR_VSATP, guest.vsatp);
    end
    env.ctxw(2, `ABT_CSR_SATP, host.satp);

    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
      for (int k = 0; k < 4; k++) begin
        kind_e kind = kind_e'(k);
        bit virt = kind == GUEST_ASID_PROBE || kind == GUEST_VMID_RETIRE;
        abt_space old_space = virt ? guest : host;
        abt_space fresh;
        abt_item warm;
        abt_item f;
        abt_item cw;
        abt_item look;
        abt_item again_old;
        abt_item again_fresh;
        longint base;

        if (virt && !env.gstage_en) continue;

        // A new root under the same ASID and VMID maps the same page
        if (virt) begin
          fresh = env.gen.guest_space(g, GUEST_ASID, $sformatf("window guest %0d", rounds));
          void'(env.gen.vs_map(fresh, PAGE_VA, 0, {6'd0, PAGE_GPA}, PTE_V | PTE_R | PTE_A));
          cw = abt_item::ctxw(`ABT_CSR_VSATP, fresh.vsatp);
        end else begin
          fresh = env.gen.host_space(HOST_ASID, $sformatf("window host %0d", rounds));
          void'(env.gen.vs_map(fresh, PAGE_VA, 0, env.gen.alloc_data(4096),
                               PTE_V | PTE_R | PTE_W | PTE_A | PTE_D));
          cw = abt_item::ctxw(`ABT_CSR_SATP, fresh.satp);
        end

        // Old translation on core 2
        warm = abt_item::lookup(PAGE_VA + 12'h318, virt);
        env.put(2, warm);
        env.wait_item(warm);

        // Page change, then the fence that covers it
        case (kind)
          HOST_ASID_RETIRE: begin
            os.remap(old_space, old_space.pages[0]);
            os.remap(fresh, fresh.pages[0]);
            f = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b0, 64'd0, 1'b1, HOST_ASID);
          end
          HOST_ASID_PROBE: begin
            os.remap(old_space, old_space.pages[0]);
            os.remap(fresh, fresh.pages[0]);
            f = abt_item::fence(`ABT_FENCE_SFENCE_VMA, 1'b1, PAGE_VA, 1'b1, HOST_ASID);
          end
          GUEST_ASID_PROBE: begin
            os.remap(old_space, old_space.pages[0]);
            os.remap(fresh, fresh.pages[0]);
            f = abt_item::fence(`ABT_FENCE_HFENCE_VVMA, 1'b1, PAGE_VA, 1'b1, GUEST_ASID);
          end
          default: begin
            bit [55:0] word = env.gen.g_pte_pa(g, PAGE_GPA, 0, 1'b0);
            bit [63:0] pte = env.image.peek(word);
            pte[53:10] = env.gen.alloc_data(4096) >> 12;
            os.edit(word, pte);
            f = abt_item::fence(`ABT_FENCE_HFENCE_GVMA, 1'b0, 64'd0, 1'b1, {2'b00, GUEST_VMID});
          end
        endcase
        env.tick(2);

        // Fence on core 0 and the new context on core 1, offset by a cycle a round
        look = abt_item::lookup(PAGE_VA + 12'h8a0, virt);
        base = env.now + 12;
        fork
          begin
            env.at(base);
            env.put(0, f);
          end
          begin
            env.at(base + offset);
            env.put(1, cw);
            env.put(1, look);
          end
        join
        env.wait_item(f);
        env.wait_item(look);

        // Both contexts after the acknowledge
        again_old = abt_item::lookup(PAGE_VA + 12'h040, virt);
        again_fresh = abt_item::lookup(PAGE_VA + 12'h7f8, virt);
        env.put(2, again_old);
        env.put(1, again_fresh);
        env.wait_item(again_old);
        env.wait_item(again_fresh);
        rounds++;
      end
    end

    env.figure("alloc_at_fence_start_rounds", $sformatf("%0d", rounds));
    env.drain();
  endtask
endclass
