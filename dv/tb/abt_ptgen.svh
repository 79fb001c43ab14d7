// Page-table generator for Sv48 and Sv48x4 images

typedef struct {
  bit [63:0] va;
  bit [2:0] size;
  int level;
  bit [55:0] leaf_pa;
  string note;
} abt_page_t;

typedef struct {
  bit [49:0] gpa;
  bit [55:0] pa;
  longint unsigned bytes;
  int level;
  bit napot;
} abt_region_t;

class abt_guest;
  bit [13:0] vmid;
  bit [55:0] root;
  bit [63:0] hgatp;
  bit [49:0] next_table_gpa;
  abt_region_t tables[$];
  abt_region_t data[$];
  bit [55:0] data_pa_base;
endclass

class abt_space;
  string name;
  bit virt;
  abt_guest guest;
  bit guest_tables;
  bit [63:0] satp;
  bit [63:0] vsatp;
  bit [63:0] hgatp;
  bit [55:0] root;
  abt_page_t pages[$];
  abt_page_t faults[$];

  function abt_ctx_t ctx();
    abt_ctx_t c;
    c.virt = virt;
    c.satp = satp;
    c.vsatp = vsatp;
    c.hgatp = hgatp;
    return c;
  endfunction

  function bit [15:0] asid();
    return virt ? atp_asid(vsatp) : atp_asid(satp);
  endfunction

  function bit [13:0] vmid();
    return atp_vmid(hgatp);
  endfunction

  // A random address inside a random mapped page
  function bit [63:0] pick_va();
    abt_page_t p;
    longint unsigned offset;
    if (pages.size() == 0) return 64'h1000;
    p = pages[$urandom_range(pages.size() - 1)];
    offset = {$urandom, $urandom} % (size_pages(p.size) * 4096);
    return p.va + offset;
  endfunction
endclass

class abt_ptgen;
  abt_guest guests[$];
  abt_mem_image mem;
  bit [55:0] next_host;
  bit [55:0] next_data_pa;

  function new(abt_mem_image mem);
    this.mem = mem;
    next_host = 56'h0000_8000_0000;
    next_data_pa = 56'h0010_0000_0000;
  endfunction

  function bit [55:0] alloc_host(longint unsigned bytes);
    bit [55:0] base;
    base = (next_host + bytes - 1) & ~(bytes - 1);
    next_host = base + bytes;
    return base;
  endfunction

  // Physical ranges for data pages are never read, so they are only numbers
  function bit [55:0] alloc_data(longint unsigned bytes);
    bit [55:0] base;
    base = (next_data_pa + bytes - 1) & ~(bytes - 1);
    next_data_pa = base + bytes;
    return base;
  endfunction

  static function int level_shift(int level);
    return 12 + 9 * level;
  endfunction

  static function bit [2:0] level_size(int level, bit napot);
    if (napot) return `ABT_SIZE_64K;
    case (level)
      0: return `ABT_SIZE_4K;
      1: return `ABT_SIZE_2M;
      2: return `ABT_SIZE_1G;
      default: return `ABT_SIZE_512G;
    endcase
  endfunction

  static function int g_index(bit [49:0] gpa, int level);
    if (level == 3) return int'(gpa[49:39]);
    return int'((gpa >> level_shift(level)) & 9'h1ff);
  endfunction

  static function int v_index(bit [63:0] va, int level);
    return int'((va >> level_shift(level)) & 9'h1ff);
  endfunction

  static function bit is_pointer(bit [63:0] pte);
    return pte[0] && !pte[1] && !pte[2] && !pte[3];
  endfunction

  // Leaf permission sets
  function bit [7:0] vs_flags();
    bit [7:0] f;
    case ($urandom_range(4))
      0: f = PTE_R;
      1: f = PTE_R | PTE_W;
      2: f = PTE_R | PTE_X;
      3: f = PTE_R | PTE_W | PTE_X;
      default: f = PTE_X;
    endcase
    f |= PTE_V;
    if ($urandom_range(9) != 0) f |= PTE_A;
    if ($urandom_range(1)) f |= PTE_D;
    if ($urandom_range(1)) f |= PTE_U;
    return f;
  endfunction

  function bit [7:0] g_flags();
    bit [7:0] f;
    f = PTE_V | PTE_U | PTE_A | PTE_R;
    if ($urandom_range(1)) f |= PTE_W;
    if ($urandom_range(1)) f |= PTE_X;
    if ($urandom_range(1)) f |= PTE_D;
    return f;
  endfunction

  // G stage

  function abt_guest new_guest(bit [13:0] vmid, bit with_data = 1'b1);
    abt_guest g = new();
    g.vmid = vmid;
    g.root = alloc_host(16384);
    g.hgatp = make_atp(`ABT_MODE_SV48, {2'b00, vmid}, g.root[55:12]);
    g.next_table_gpa = 50'h0000_4000_0000;
    if (with_data) add_guest_data(g);
    guests.push_back(g);
    return g;
  endfunction

  // Address of the G-stage PTE at a level, creating missing tables
  function bit [55:0] g_pte_pa(abt_guest g, bit [49:0] gpa, int level, bit create = 1'b1);
    bit [55:0] table_pa = g.root;
    for (int l = 3; l > level; l--) begin
      bit [55:0] word_pa = table_pa + 8 * g_index(gpa, l);
      bit [63:0] pte = mem.peek(word_pa);
      if (is_pointer(pte)) begin
        table_pa = {pte[53:10], 12'h000};
      end else if (pte == 0 && create) begin
        bit [55:0] next = alloc_host(4096);
        mem.poke(word_pa, make_pte(next[55:12], PTE_V));
        table_pa = next;
      end else begin
        return '1;
      end
    end
    return table_pa + 8 * g_index(gpa, level);
  endfunction

  function bit g_map(abt_guest g, bit [49:0] gpa, int level, bit [55:0] pa, bit [7:0] flags, bit napot = 1'b0,
                     bit is_table = 1'b0);
    bit [55:0] word_pa = g_pte_pa(g, gpa, level);
    abt_region_t r;
    if (word_pa == '1 || mem.peek(word_pa) != 0) return 0;
    if (napot) begin
      for (int i = 0; i < 16; i++)
        mem.poke(word_pa + 8 * i, PTE_N | make_pte({pa[55:16], 4'b1000}, flags));
    end else begin
      mem.poke(word_pa, make_pte(pa[55:12], flags));
    end
    r.gpa = gpa;
    r.pa = pa;
    r.bytes = napot ? 65536 : 64'd1 << level_shift(level);
    r.level = level;
    r.napot = napot;
    if (is_table) g.tables.push_back(r);
    else g.data.push_back(r);
    return 1;
  endfunction

  // Guest data regions, one per G-stage page size
  function void add_guest_data(abt_guest g);
    bit [55:0] pa;
    pa = alloc_data(64'd1 << 30);
    void'(g_map(g, 50'h0001_0000_0000, 2, pa, g_flags()));
    for (int i = 0; i < 4; i++) begin
      pa = alloc_data(64'd1 << 21);
      void'(g_map(g, 50'h0001_4000_0000 + i * (64'd1 << 21), 1, pa, g_flags()));
    end
    for (int i = 0; i < 512; i++) begin
      pa = alloc_data(4096);
      void'(g_map(g, 50'h0001_8000_0000 + i * 4096, 0, pa, g_flags()));
    end
    for (int i = 0; i < 32; i++) begin
      pa = alloc_data(65536);
      void'(g_map(g, 50'h0001_c000_0000 + i * 65536, 0, pa, g_flags(), 1'b1));
    end
    pa = alloc_data(64'd1 << 39);
    void'(g_map(g, 50'h0100_0000_0000, 3, pa, g_flags()));
  endfunction

  // A guest-physical target for a VS leaf of the given size
  function bit [49:0] pick_gpa(abt_guest g, bit [2:0] size);
    abt_region_t choices[$];
    abt_region_t r;
    longint unsigned bytes = size_pages(size) * 4096;
    longint unsigned span;
    // Regions of a size group are contiguous, so a leaf may cover several of them
    foreach (g.data[i]) begin
      r = g.data[i];
      case (r.gpa[49:28])
        22'h10: span = 64'd1 << 30;
        22'h14: span = 64'd4 << 21;
        22'h18: span = 64'd1 << 21;
        22'h1c: span = 64'd1 << 21;
        default: span = 64'd1 << 39;
      endcase
      if (span >= bytes && (r.gpa & (bytes - 1)) == 0 && (r.gpa & (span - 1)) == 0) choices.push_back(r);
    end
    if (choices.size() == 0) return 50'h0100_0000_0000;
    r = choices[$urandom_range(choices.size() - 1)];
    case (r.gpa[49:28])
      22'h10: span = 64'd1 << 30;
      22'h14: span = 64'd4 << 21;
      22'h18: span = 64'd1 << 21;
      22'h1c: span = 64'd1 << 21;
      default: span = 64'd1 << 39;
    endcase
    return r.gpa + (({$urandom, $urandom} % (span / bytes)) * bytes);
  endfunction

  function bit [55:0] gpa_to_pa(abt_guest g, bit [49:0] gpa);
    foreach (g.tables[i])
      if (gpa >= g.tables[i].gpa && gpa < g.tables[i].gpa + g.tables[i].bytes)
        return g.tables[i].pa + (gpa - g.tables[i].gpa);
    foreach (g.data[i])
      if (gpa >= g.data[i].gpa && gpa < g.data[i].gpa + g.data[i].bytes) return g.data[i].pa + (gpa - g.data[i].gpa);
    $fatal(1, "ptgen: GPA %h has no G-stage mapping", gpa);
    return 0;
  endfunction

  // A fresh guest page for a VS-stage table, mapped by its own 4 KiB G-stage leaf
  function bit [49:0] guest_table(abt_guest g, bit [7:0] gflags = PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D);
    bit [49:0] gpa = g.next_table_gpa;
    bit [55:0] pa = alloc_host(4096);
    g.next_table_gpa += 4096;
    void'(g_map(g, gpa, 0, pa, gflags, 1'b0, 1'b1));
    return gpa;
  endfunction

  // Spaces

  function abt_space host_space(bit [15:0] asid, string name = "");
    abt_space s = new();
    s.name = name;
    s.virt = 0;
    s.root = alloc_host(4096);
    s.satp = make_atp(`ABT_MODE_SV48, asid, s.root[55:12]);
    return s;
  endfunction

  function abt_space guest_space(abt_guest g, bit [15:0] asid, string name = "");
    abt_space s = new();
    s.name = name;
    s.virt = 1;
    s.guest = g;
    s.guest_tables = 1;
    s.hgatp = g.hgatp;
    s.root = guest_table(g);
    s.vsatp = make_atp(`ABT_MODE_SV48, asid, s.root[55:12]);
    return s;
  endfunction

  // Guest with hgatp Bare: VS tables sit in host memory
  function abt_space guest_space_gbare(bit [15:0] asid, string name = "");
    abt_space s = new();
    s.name = name;
    s.virt = 1;
    s.root = alloc_host(4096);
    s.vsatp = make_atp(`ABT_MODE_SV48, asid, s.root[55:12]);
    s.hgatp = '0;
    return s;
  endfunction

  // Guest with vsatp Bare: the VA is the GPA
  function abt_space guest_space_vsbare(abt_guest g, string name = "");
    abt_space s = new();
    abt_page_t p;
    s.name = name;
    s.virt = 1;
    s.guest = g;
    s.hgatp = g.hgatp;
    s.vsatp = '0;
    foreach (g.data[i]) begin
      p.va = {14'd0, g.data[i].gpa};
      p.size = level_size(g.data[i].level, g.data[i].napot);
      p.level = g.data[i].level;
      p.leaf_pa = '0;
      p.note = "gpa";
      s.pages.push_back(p);
    end
    return s;
  endfunction

  function bit [55:0] table_pa(abt_space s, bit [55:0] table_addr);
    if (s.guest_tables) return gpa_to_pa(s.guest, table_addr[49:0]);
    return table_addr;
  endfunction

  function bit [55:0] new_table(abt_space s);
    if (s.guest_tables) return {6'd0, guest_table(s.guest)};
    return alloc_host(4096);
  endfunction

  // Host address of the VS-stage (or single-stage) PTE at a level
  function bit [55:0] vs_pte_pa(abt_space s, bit [63:0] va, int level, bit create = 1'b1);
    bit [55:0] table_addr = s.root;
    for (int l = 3; l > level; l--) begin
      bit [55:0] word_pa = table_pa(s, table_addr) + 8 * v_index(va, l);
      bit [63:0] pte = mem.peek(word_pa);
      if (is_pointer(pte)) begin
        table_addr = {pte[53:10], 12'h000};
      end else if (pte == 0 && create) begin
        bit [55:0] next = new_table(s);
        mem.poke(word_pa, make_pte(next[55:12], PTE_V));
        table_addr = next;
      end else begin
        return '1;
      end
    end
    return table_pa(s, table_addr) + 8 * v_index(va, level);
  endfunction

  function bit vs_map(abt_space s, bit [63:0] va, int level, bit [55:0] target, bit [7:0] flags, bit napot = 1'b0,
                      string note = "");
    bit [55:0] word_pa = vs_pte_pa(s, va, level);
    abt_page_t p;
    if (word_pa == '1) return 0;
    for (int i = 0; i < (napot ? 16 : 1); i++) if (mem.peek(word_pa + 8 * i) != 0) return 0;
    if (napot) begin
      for (int i = 0; i < 16; i++) mem.poke(word_pa + 8 * i, PTE_N | make_pte({target[55:16], 4'b1000}, flags));
    end else begin
      mem.poke(word_pa, make_pte(target[55:12], flags));
    end
    p.va = va;
    p.size = level_size(level, napot);
    p.level = level;
    p.leaf_pa = word_pa;
    p.note = note;
    s.pages.push_back(p);
    return 1;
  endfunction

  // Random canonical VA aligned to a page of the given level inside one of a few windows
  function bit [63:0] random_va(int level, bit napot);
    bit [63:0] va;
    longint unsigned align = napot ? 65536 : 64'd1 << level_shift(level);
    va = {$urandom, $urandom};
    case ($urandom_range(3))
      0: va[47:30] = 18'h00001;
      1: va[47:30] = 18'h00002 + $urandom_range(3);
      2: va[47:30] = 18'h3fffe;
      default: ;
    endcase
    va = va & ~(align - 1);
    va[63:48] = {16{va[47]}};
    return va;
  endfunction

  function int random_level(output bit napot);
    int pick = $urandom_range(99);
    napot = 0;
    if (pick < 50) return 0;
    if (pick < 65) begin
      napot = 1;
      return 0;
    end
    if (pick < 85) return 1;
    if (pick < 97) return 2;
    return 3;
  endfunction

  // Fill a space with random mappings of every page size
  function void populate(abt_space s, int count);
    int made = 0;
    int tries = 0;
    while (made < count && tries < count * 20) begin
      bit napot;
      int level = random_level(napot);
      bit [63:0] va;
      bit [55:0] target;
      tries++;
      if (s.virt && s.guest == null && level == 3) level = 2;
      va = (s.virt && s.vsatp == 0) ? 0 : random_va(level, napot);
      if (s.virt && s.guest_tables) target = {6'd0, pick_gpa(s.guest, level_size(level, napot))};
      else target = alloc_data(napot ? 65536 : 64'd1 << level_shift(level));
      if (vs_map(s, va, level, target, vs_flags(), napot)) made++;
    end
  endfunction

  // Write a raw PTE on the path of a VA, creating the levels above it
  function bit [55:0] vs_raw(abt_space s, bit [63:0] va, int level, bit [63:0] value, bit error = 1'b0,
                             string note = "", bit [2:0] size = `ABT_SIZE_4K);
    bit [55:0] word_pa = vs_pte_pa(s, va, level);
    abt_page_t p;
    if (word_pa == '1) $fatal(1, "ptgen: cannot place raw PTE for %h", va);
    mem.poke(word_pa, value, error);
    p.va = va;
    p.size = size;
    p.level = level;
    p.leaf_pa = word_pa;
    p.note = note;
    s.faults.push_back(p);
    return word_pa;
  endfunction

  function bit [55:0] g_raw(abt_guest g, bit [49:0] gpa, int level, bit [63:0] value, bit error = 1'b0);
    bit [55:0] word_pa = g_pte_pa(g, gpa, level);
    if (word_pa == '1) $fatal(1, "ptgen: cannot place raw G PTE for %h", gpa);
    mem.poke(word_pa, value, error);
    return word_pa;
  endfunction
endclass
