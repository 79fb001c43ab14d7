// Memory image, page-table generator and reference walk for the walker testbench
package walker_tb_pkg;

  typedef longint unsigned u64;

  localparam u64 PAGE = 64'd4096;
  localparam u64 PPN_MASK = (64'd1 << 44) - 1;

  // page sizes, numbered as in the translation record
  localparam int SIZE_4K = 0;
  localparam int SIZE_64K = 1;
  localparam int SIZE_2M = 2;
  localparam int SIZE_1G = 3;
  localparam int SIZE_512G = 4;

  localparam int FAULT_NONE = 0;
  localparam int FAULT_PAGE = 1;
  localparam int FAULT_GUEST = 2;
  localparam int FAULT_ACCESS = 3;

  // PTE bits
  localparam u64 PTE_V = 64'h01;
  localparam u64 PTE_R = 64'h02;
  localparam u64 PTE_W = 64'h04;
  localparam u64 PTE_X = 64'h08;
  localparam u64 PTE_U = 64'h10;
  localparam u64 PTE_G = 64'h20;
  localparam u64 PTE_A = 64'h40;
  localparam u64 PTE_D = 64'h80;
  localparam u64 PTE_N = 64'h1 << 63;
  localparam u64 LEAF_RWXAD = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D;
  localparam u64 GLEAF_ALL = LEAF_RWXAD | PTE_U;

  // Memory image: 8-byte words by byte address, and the addresses whose
  // reads answer with an error
  u64 mem[u64];
  bit bad_read[u64];

  // PTE reads made by the last reference walk
  int ref_reads;

  // translation context of one local tag
  typedef struct {
    bit virt;
    int vmid;
    bit smode;
    u64 sppn;
    bit gmode;
    u64 gppn;
  } key_t;

  // walk outcome, fields as in the walk-done report
  typedef struct {
    int fault;
    bit implicit;
    u64 gpa;
    u64 ppn;
    int size;
    int vsperm;
    int gperm;
    u64 gppn;
    bit split;
  } walk_t;

  function automatic u64 mem_read(u64 addr);
    if (mem.exists(addr)) return mem[addr];
    return 0;
  endfunction

  function automatic int size_shift(int size);
    case (size)
      SIZE_64K:  return 16;
      SIZE_2M:   return 21;
      SIZE_1G:   return 30;
      SIZE_512G: return 39;
      default:   return 12;
    endcase
  endfunction

  function automatic u64 low_bits(int bits);
    return (64'd1 << bits) - 1;
  endfunction

  // Reference walk after the RISC-V privileged specification, with Sv48,
  // Svnapot and Svade, and Sv48x4 for the G stage. Implicit VS-stage PTE
  // reads are checked as loads. A final-address guest-page fault reports the
  // GPA of the page, because the walk sees only the VPN.

  // Static methods, so that Verilator keeps one copy of each walk.
  class reference;

    // one PTE of either stage: 0 = fault, 1 = pointer, 2 = leaf
    static function int pte_kind(u64 pte, int level);
      bit v = pte[0];
      bit r = pte[1];
      bit w = pte[2];
      bit x = pte[3];
      u64 ppn = (pte >> 10) & PPN_MASK;
      if (!v || (!r && w)) return 0;
      if (pte[60:54] != 0 || pte[62:61] != 0) return 0;
      if (!r && !x) begin
        if (pte[7] || pte[6] || pte[4] || pte[63]) return 0;
        if (level == 0) return 0;
        return 1;
      end
      if (pte[63]) begin
        if (level != 0 || ppn[3:0] != 4'b1000) return 0;
      end else if (level > 0 && (ppn & low_bits(9 * level)) != 0) begin
        return 0;
      end
      return 2;
    endfunction

    static function int leaf_size(u64 pte, int level);
      if (level == 0) return pte[63] ? SIZE_64K : SIZE_4K;
      return level + 1;
    endfunction

    // G-stage translation of a guest physical address
    static function int gstage(key_t k, u64 gpa, bit implicit, output u64 spa, output int size,
                               output int perm);
      u64 table_base;
      spa  = 0;
      size = 0;
      perm = 0;
      if ((gpa >> 50) != 0) return FAULT_GUEST;
      table_base = (k.gppn & ~u64'(3)) * PAGE;
      for (int level = 3; level >= 0; level--) begin
        u64 index = (level == 3) ? (gpa >> 39) & 'h7ff : (gpa >> (12 + 9 * level)) & 'h1ff;
        u64 addr = table_base + index * 8;
        u64 pte;
        int kind;
        ref_reads++;
        if (bad_read.exists(addr)) return FAULT_ACCESS;
        pte  = mem_read(addr);
        kind = pte_kind(pte, level);
        if (kind == 0) return FAULT_GUEST;
        if (kind == 1) begin
          table_base = ((pte >> 10) & PPN_MASK) * PAGE;
          continue;
        end
        if (!pte[4]) return FAULT_GUEST;
        if (implicit && (!pte[1] || !pte[6])) return FAULT_GUEST;
        size = leaf_size(pte, level);
        spa = ((((pte >> 10) & PPN_MASK) * PAGE) & ~low_bits(size_shift(size))) |
            (gpa & low_bits(size_shift(size)));
        perm = {pte[7], pte[6], pte[4], pte[3], pte[2], pte[1]};
        return FAULT_NONE;
      end
      return FAULT_GUEST;
    endfunction

    static function walk_t walk(key_t k, u64 va, bit gstage_en);
      walk_t w;
      bit two_stage;
      u64 table_base;
      w = '{default: 0};
      ref_reads = 0;
      va = va & ~low_bits(12);
      if (k.virt && !gstage_en) begin
        w.fault = FAULT_ACCESS;
        return w;
      end
      two_stage = k.virt && k.gmode;

      // VS stage Bare
      if (!k.smode) begin
        u64 gpa = va & low_bits(50);
        if (two_stage) begin
          u64 spa;
          int gsize, gperm, f;
          f = gstage(k, gpa, 0, spa, gsize, gperm);
          if (f != FAULT_NONE) begin
            w.fault = f;
            if (f == FAULT_GUEST) w.gpa = gpa;
            return w;
          end
          w.ppn   = spa >> 12;
          w.size  = gsize;
          w.gperm = gperm;
        end else begin
          w.ppn   = gpa >> 12;
          w.size  = SIZE_4K;
          w.gperm = k.virt ? 'h3f : 0;
        end
        w.vsperm = 'h6f;
        w.gppn   = k.virt ? gpa >> 12 : 0;
        return w;
      end

      table_base = k.sppn * PAGE;
      for (int level = 3; level >= 0; level--) begin
        u64 pte_gpa = table_base + ((va >> (12 + 9 * level)) & 'h1ff) * 8;
        u64 pte_pa = pte_gpa;
        u64 pte;
        int kind;
        if (two_stage) begin
          int gsize, gperm, f;
          f = gstage(k, pte_gpa, 1, pte_pa, gsize, gperm);
          if (f != FAULT_NONE) begin
            w.fault = f;
            if (f == FAULT_GUEST) begin
              w.implicit = 1;
              w.gpa = pte_gpa & low_bits(56);
            end
            return w;
          end
        end
        ref_reads++;
        if (bad_read.exists(pte_pa)) begin
          w.fault = FAULT_ACCESS;
          return w;
        end
        pte  = mem_read(pte_pa);
        kind = pte_kind(pte, level);
        if (kind == 0) begin
          w.fault = FAULT_PAGE;
          return w;
        end
        if (kind == 1) begin
          table_base = ((pte >> 10) & PPN_MASK) * PAGE;
          continue;
        end
        begin
          int vs_size = leaf_size(pte, level);
          u64 gpa = ((((pte >> 10) & PPN_MASK) * PAGE) & ~low_bits(
              size_shift(vs_size)
          )) | (va & low_bits(
              size_shift(vs_size)
          ));
          w.vsperm = (pte >> 1) & 'h7f;
          if (!k.virt) begin
            w.ppn  = gpa >> 12;
            w.size = vs_size;
          end else if (!two_stage) begin
            w.ppn   = gpa >> 12;
            w.size  = vs_size;
            w.gperm = 'h3f;
            w.gppn  = (gpa >> 12) & low_bits(38);
          end else begin
            u64 spa;
            int gsize, gperm, f;
            f = gstage(k, gpa, 0, spa, gsize, gperm);
            if (f != FAULT_NONE) begin
              w = '{default: 0};
              w.fault = f;
              if (f == FAULT_GUEST) w.gpa = gpa & low_bits(56);
              return w;
            end
            w.ppn   = spa >> 12;
            w.size  = gsize < vs_size ? gsize : vs_size;
            w.gperm = gperm;
            w.gppn  = gpa >> 12;
            w.split = gsize < vs_size;
          end
          return w;
        end
      end
      w.fault = FAULT_PAGE;
      return w;
    endfunction

  endclass

  // Page-table generator. Host tables come from a bump allocator. A guest's
  // VS tables live in its guest physical space. Each table page gets a GPA
  // and a host page, mapped by a 4 KiB G-stage leaf, or for a chunked guest
  // by one 2 MiB G-stage leaf over a block of table pages.

  u64 next_table_ppn;
  u64 next_frame_ppn;
  u64 next_guest_table_gpn;
  u64 next_guest_data_gpn;
  u64 guest_root[int];
  bit guest_chunked[int];
  u64 chunk_gpn[int];
  u64 chunk_hppn[int];
  int chunk_used[int];
  u64 guest_to_host[u64];

  class generator;

    static function void reset();
      mem.delete();
      bad_read.delete();
      guest_root.delete();
      guest_chunked.delete();
      chunk_gpn.delete();
      chunk_hppn.delete();
      chunk_used.delete();
      guest_to_host.delete();
      next_table_ppn = 64'h100;
      next_frame_ppn = 64'h1000_0000;
      next_guest_table_gpn = 64'h400;
      next_guest_data_gpn = 64'h0800_0000;
    endfunction

    static function u64 align_up(u64 value, u64 align);
      return (value + align - 1) & ~(align - 1);
    endfunction

    static function u64 alloc_table(int pages = 1);
      u64 ppn = align_up(next_table_ppn, pages);
      next_table_ppn = ppn + pages;
      return ppn;
    endfunction

    // data frame of a leaf, never read by a walk
    static function u64 alloc_frame(int size);
      u64 pages = u64'(1) << (size_shift(size) - 12);
      u64 ppn = align_up(next_frame_ppn, pages);
      next_frame_ppn = ppn + pages;
      return ppn;
    endfunction

    static function u64 alloc_guest_data(int size);
      u64 pages = u64'(1) << (size_shift(size) - 12);
      u64 gpn = align_up(next_guest_data_gpn, pages);
      next_guest_data_gpn = gpn + pages;
      return gpn;
    endfunction

    static function int leaf_level(int size);
      return (size <= SIZE_64K) ? 0 : size - 1;
    endfunction

    static function u64 leaf_pte(u64 ppn, int size, u64 bits);
      if (size == SIZE_64K) return ((((ppn & ~u64'('hf)) | 8) << 10) | bits | PTE_N);
      return ((ppn & ~low_bits(size_shift(size) - 12)) << 10) | bits;
    endfunction

    // G stage, tables in host memory
    static function void new_guest(int vmid, bit chunked);
      guest_root[vmid] = alloc_table(4);
      guest_chunked[vmid] = chunked;
      if (chunked) begin
        chunk_gpn[vmid] = align_up(next_guest_table_gpn, 512);
        next_guest_table_gpn = chunk_gpn[vmid] + 512;
        chunk_hppn[vmid] = align_up(next_table_ppn, 512);
        next_table_ppn = chunk_hppn[vmid] + 512;
        chunk_used[vmid] = 0;
        g_map(vmid, chunk_gpn[vmid], chunk_hppn[vmid], SIZE_2M, GLEAF_ALL);
      end
    endfunction

    static function u64 g_pte_addr(int vmid, u64 gpn, int stop_level);
      u64 table_ppn = guest_root[vmid] & ~u64'(3);
      for (int level = 3; level >= 0; level--) begin
        u64 index = (level == 3) ? (gpn >> 27) & 'h7ff : (gpn >> (9 * level)) & 'h1ff;
        u64 addr = table_ppn * PAGE + index * 8;
        u64 pte;
        if (level == stop_level) return addr;
        pte = mem_read(addr);
        if (!pte[0] || pte[1] || pte[3]) return 0;
        table_ppn = (pte >> 10) & PPN_MASK;
      end
      return 0;
    endfunction

    static function void g_map(int vmid, u64 gpn, u64 hppn, int size, u64 bits);
      u64 table_ppn = guest_root[vmid] & ~u64'(3);
      int stop = leaf_level(size);
      for (int level = 3; level > stop; level--) begin
        u64 index = (level == 3) ? (gpn >> 27) & 'h7ff : (gpn >> (9 * level)) & 'h1ff;
        u64 addr = table_ppn * PAGE + index * 8;
        u64 pte = mem_read(addr);
        if (pte[0] && !pte[1] && !pte[3]) begin
          table_ppn = (pte >> 10) & PPN_MASK;
        end else begin
          u64 fresh = alloc_table();
          mem[addr] = (fresh << 10) | PTE_V;
          table_ppn = fresh;
        end
      end
      if (size == SIZE_64K) begin
        for (int k = 0; k < 16; k++) begin
          u64 index = ((gpn & ~u64'('hf)) + k) & 'h1ff;
          mem[table_ppn*PAGE+index*8] = leaf_pte(hppn, size, bits);
        end
      end else begin
        u64 index = (stop == 3) ? (gpn >> 27) & 'h7ff : (gpn >> (9 * stop)) & 'h1ff;
        mem[table_ppn*PAGE+index*8] = leaf_pte(hppn, size, bits);
      end
    endfunction

    // VS stage, with the tables in host memory when vmid is negative (single
    // stage, or hgatp Bare)
    static function u64 table_host(int vmid, u64 table_ppn);
      if (vmid < 0) return table_ppn;
      return guest_to_host[(u64'(vmid)<<48)|table_ppn];
    endfunction

    static function u64 new_vs_table(int vmid);
      u64 gpn, hppn;
      if (vmid < 0) return alloc_table();
      if (guest_chunked[vmid]) begin
        gpn  = chunk_gpn[vmid] + chunk_used[vmid];
        hppn = chunk_hppn[vmid] + chunk_used[vmid];
        chunk_used[vmid]++;
      end else begin
        gpn  = next_guest_table_gpn++;
        hppn = alloc_table();
        g_map(vmid, gpn, hppn, SIZE_4K, GLEAF_ALL);
      end
      guest_to_host[(u64'(vmid)<<48)|gpn] = hppn;
      return gpn;
    endfunction

    static function u64 vs_pte_addr(int vmid, u64 root, u64 vpn, int stop_level);
      u64 table_ppn = root;
      for (int level = 3; level >= 0; level--) begin
        u64 addr = table_host(vmid, table_ppn) * PAGE + ((vpn >> (9 * level)) & 'h1ff) * 8;
        u64 pte;
        if (level == stop_level) return addr;
        pte = mem_read(addr);
        if (!pte[0] || pte[1] || pte[3]) return 0;
        table_ppn = (pte >> 10) & PPN_MASK;
      end
      return 0;
    endfunction

    static function void vs_map(int vmid, u64 root, u64 vpn, u64 ppn, int size, u64 bits);
      u64 table_ppn = root;
      int stop = leaf_level(size);
      for (int level = 3; level > stop; level--) begin
        u64 addr = table_host(vmid, table_ppn) * PAGE + ((vpn >> (9 * level)) & 'h1ff) * 8;
        u64 pte = mem_read(addr);
        if (pte[0] && !pte[1] && !pte[3]) begin
          table_ppn = (pte >> 10) & PPN_MASK;
        end else begin
          u64 fresh = new_vs_table(vmid);
          mem[addr] = (fresh << 10) | PTE_V;
          table_ppn = fresh;
        end
      end
      if (size == SIZE_64K) begin
        for (int k = 0; k < 16; k++) begin
          u64 index = ((vpn & ~u64'('hf)) + k) & 'h1ff;
          mem[table_host(vmid, table_ppn)*PAGE+index*8] = leaf_pte(ppn, size, bits);
        end
      end else begin
        u64 addr = table_host(vmid, table_ppn) * PAGE + ((vpn >> (9 * stop)) & 'h1ff) * 8;
        mem[addr] = leaf_pte(ppn, size, bits);
      end
    endfunction

  endclass

endpackage
