// Transaction model of one slice with per-entry visibility windows
package slice_model_pkg;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam int NWAY = 8;
  localparam int NSP = 32;

  typedef bit [37:0] vpn_t;
  typedef bit [97:0] xlate_t;

  // Translation record fields
  function automatic bit [2:0] xl_size(xlate_t x);
    return x[46:44];
  endfunction

  // VPN bits inside a page of the given size
  function automatic int offset_bits(bit [2:0] size);
    case (size)
      3'd0: return 0;
      3'd1: return 4;
      3'd2: return 9;
      3'd3: return 18;
      default: return 27;
    endcase
  endfunction

  function automatic bit page_contains(vpn_t base, bit [2:0] size, vpn_t vpn);
    int n = offset_bits(size);
    return (base >> n) == (vpn >> n);
  endfunction

  // Translation seen by a lookup of vpn through an entry: the PPN and guest
  // PPN of the 4 KiB page holding the address. An entry without G-stage
  // permissions is a V=0 translation, whose guest PPN stays zero.
  function automatic xlate_t merged(xlate_t x, vpn_t vpn);
    xlate_t m = x;
    int n = offset_bits(xl_size(x));
    for (int b = 0; b < n; b++) begin
      m[b] = vpn[b];
      m[60+b] = (x[59:54] != 0) ? vpn[b] : 1'b0;
    end
    return m;
  endfunction

  // One cached translation. A lookup accepted in cycle L may see it when
  // add_pos <= L < rm_cert and must see it when add_cert <= L < rm_pos.
  class entry;
    int id;
    bit sp;
    vpn_t vpn;
    bit [4:0] ltag;
    xlate_t xlate;
    longint accepted;
    longint add_pos;
    longint add_cert;
    longint rm_pos;
    longint rm_cert;
    longint w_lo;
    longint w_hi;

    function bit covers(vpn_t v, bit [4:0] t);
      if (t != ltag) return 0;
      if (!sp) return v == vpn;
      return page_contains(vpn, xl_size(xlate), v);
    endfunction

    function bit overlaps(vpn_t v, bit [2:0] size);
      int n = offset_bits(xl_size(xlate));
      int m = offset_bits(size);
      if (m > n) n = m;
      return (vpn >> n) == (v >> n);
    endfunction

    function void may_go(longint c);
      if (c < rm_pos) rm_pos = c;
    endfunction

    function void must_go(longint c);
      if (c < rm_pos) rm_pos = c;
      if (c < rm_cert) rm_cert = c;
    endfunction
  endclass

  class fill_rec;
    bit [3:0] ctx;
    bit [4:0] ltag;
    longint accepted;
    bit active_at_accept;
    entry added;
    entry replaced[$];
  endclass

  class clear_rec;
    longint accepted;
    entry   certain  [$];
  endclass

  class slice_model;
    int slice_id;
    entry entries[$];
    fill_rec fills[$];
    clear_rec probes[$];
    clear_rec scrubs[$];
    int next_id;

    bit tag_active[32];
    longint tag_changed[32];

    // statistics
    int n_checked;
    int n_hits;
    int n_must_hit;
    int n_sp_hits[5];
    int n_replaced;
    int n_evict_marks;
    int n_dropped;
    int n_probe_own;
    int n_probe_other;
    int n_probe_cleared;
    int n_scrub_cleared;

    function new(int id);
      slice_id = id;
      reset();
    endfunction

    function void reset();
      entries.delete();
      fills.delete();
      probes.delete();
      scrubs.delete();
    endfunction

    function void set_tag(int t, bit active, longint c);
      if (tag_active[t] != active) begin
        tag_active[t]  = active;
        tag_changed[t] = c;
      end
    endfunction

    function bit live(entry e, longint c);
      return e.rm_cert > c;
    endfunction

    // Fill accepted in cycle a
    function void fill_accept(longint a, bit [3:0] ctx, bit [4:0] ltag, vpn_t vpn, xlate_t x);
      fill_rec f = new();
      bit sp = xl_size(x) != 3'd0;
      int others = 0;
      entry e;
      f.ctx = ctx;
      f.ltag = ltag;
      f.accepted = a;
      f.active_at_accept = tag_active[ltag];

      // same key is replaced, anything else counts toward the capacity
      foreach (entries[i]) begin
        e = entries[i];
        if (!live(e, a) || e.sp != sp) continue;
        if (!sp && e.vpn[9:3] != vpn[9:3]) continue;
        if (e.ltag == ltag && (sp ? e.overlaps(vpn, xl_size(x)) : e.vpn == vpn)) begin
          e.may_go(a + 1);
          f.replaced.push_back(e);
        end else begin
          others++;
        end
      end
      if (others >= (sp ? NSP : NWAY)) begin
        n_evict_marks++;
        foreach (entries[i]) begin
          e = entries[i];
          if (!live(e, a) || e.sp != sp) continue;
          if (!sp && e.vpn[9:3] != vpn[9:3]) continue;
          e.may_go(a + 1);
        end
      end

      // the entry exists from the accept on as a possibility, and the
      // completion settles whether it was written
      e = new();
      e.id = next_id++;
      e.sp = sp;
      e.vpn = vpn;
      e.ltag = ltag;
      e.xlate = x;
      e.accepted = a;
      e.add_pos = a + 1;
      e.add_cert = NEVER;
      e.rm_pos = NEVER;
      e.rm_cert = NEVER;
      e.w_lo = a;
      e.w_hi = NEVER;
      entries.push_back(e);
      f.added = e;
      fills.push_back(f);
    endfunction

    // Fill completion in cycle d, returns an error text or ""
    function string fill_done(longint d, bit [3:0] ctx);
      fill_rec f;
      if (fills.size() == 0) return "fill_done with no open fill";
      f = fills.pop_front();
      if (f.ctx != ctx) return $sformatf("fill_done ctx %0d, expected %0d", ctx, f.ctx);
      foreach (probes[i]) begin
        if (probes[i].accepted < f.accepted) return "fill completed ahead of an earlier probe";
      end
      if (tag_changed[f.ltag] <= f.accepted) begin
        if (f.active_at_accept) begin
          f.added.add_cert = d;
          f.added.w_hi = d;
          foreach (f.replaced[i]) f.replaced[i].must_go(d);
          if (f.replaced.size() != 0) n_replaced++;
        end else begin
          // dropped, so never visible
          f.added.add_pos = NEVER;
          f.added.must_go(d);
          n_dropped++;
        end
      end else if (f.active_at_accept) begin
        // retired on the way: written before the retirement or not at all
        f.added.w_hi = tag_changed[f.ltag] - 1;
      end else begin
        // became active on the way: written after that or not at all
        f.added.w_lo = tag_changed[f.ltag];
        f.added.w_hi = d;
      end
      return "";
    endfunction

    // Probe accepted in cycle p
    function void probe_accept(longint p, bit [31:0] mask, vpn_t base, bit [2:0] pages);
      clear_rec r = new();
      vpn_t last = base + vpn_t'(pages);
      bit own = 0;
      vpn_t page;
      entry e;
      r.accepted = p;
      for (int k = 0; k <= pages; k++) begin
        if (((base + vpn_t'(k)) & 38'h7) == vpn_t'(slice_id)) begin
          own  = 1;
          page = base + vpn_t'(k);
        end
      end
      if (own) n_probe_own++;
      else n_probe_other++;
      foreach (entries[i]) begin
        e = entries[i];
        if (!live(e, p) || !mask[e.ltag]) continue;
        if (e.sp) begin
          if (!page_contains(
                  e.vpn, xl_size(e.xlate), base
              ) && !page_contains(
                  e.vpn, xl_size(e.xlate), last
              ))
            continue;
        end else begin
          if (!own || e.vpn != page) continue;
        end
        e.may_go(p + 1);
        if (e.accepted < p) r.certain.push_back(e);
      end
      probes.push_back(r);
    endfunction

    function string probe_done(longint q);
      clear_rec r;
      if (probes.size() == 0) return "prb_done with no open probe";
      r = probes.pop_front();
      foreach (fills[i]) begin
        if (fills[i].accepted < r.accepted) return "probe completed ahead of an earlier fill";
      end
      foreach (r.certain[i]) r.certain[i].must_go(q);
      n_probe_cleared += r.certain.size();
      return "";
    endfunction

    // Scrub read of one set in cycle g
    function void scrub_grant(longint g, bit [6:0] set, bit [31:0] mask);
      clear_rec r = new();
      entry e;
      r.accepted = g;
      foreach (entries[i]) begin
        e = entries[i];
        if (!live(e, g) || e.sp || e.vpn[9:3] != set || !mask[e.ltag]) continue;
        if (e.w_lo > g) continue;
        e.may_go(g + 1);
        if (e.w_hi < g) r.certain.push_back(e);
      end
      scrubs.push_back(r);
    endfunction

    function string scrub_done(longint s);
      clear_rec r;
      if (scrubs.size() == 0) return "scr_done with no open scrub";
      r = scrubs.pop_front();
      foreach (r.certain[i]) r.certain[i].must_go(s);
      n_scrub_cleared += r.certain.size();
      return "";
    endfunction

    // Retirement pulse in cycle r: superpage entries go at once
    function void retire(longint r, bit [31:0] mask);
      foreach (entries[i]) begin
        if (entries[i].sp && mask[entries[i].ltag]) begin
          entries[i].may_go(r);
          entries[i].must_go(r + 1);
        end
      end
    endfunction

    // Flush-all in cycle f. A lookup compares the ways two cycles after its
    // accept, so one accepted in the cycle before the flush may miss a way.
    function void flush(longint f);
      foreach (entries[i]) begin
        entries[i].may_go(entries[i].sp ? f : f - 1);
        entries[i].must_go(f + 1);
      end
    endfunction

    // Lookup accepted in cycle l, returns an error text or ""
    function string check_lookup(longint l, vpn_t vpn, bit [4:0] ltag, bit hit, xlate_t x);
      bit must = 0;
      bit found = 0;
      int found_size = 0;
      xlate_t want;
      string seen = "";
      n_checked++;
      foreach (entries[i]) begin
        entry e = entries[i];
        if (!e.covers(vpn, ltag)) continue;
        if (e.add_pos <= l && l < e.rm_cert) begin
          want = merged(e.xlate, vpn);
          seen = {seen, $sformatf(" %h", want)};
          if (hit && want == x) begin
            found = 1;
            found_size = int'(xl_size(e.xlate));
          end
        end
        if (e.add_cert <= l && l < e.rm_pos) must = 1;
      end
      if (must) n_must_hit++;
      if (hit) begin
        n_hits++;
        if (!found)
          return $sformatf(
              "lookup vpn %h ltag %0d at %0d hit %h, allowed:%s",
              vpn,
              ltag,
              l,
              x,
              seen == "" ? " none" : seen
          );
        n_sp_hits[found_size]++;
      end else if (must) begin
        foreach (entries[i]) begin
          entry e = entries[i];
          if (e.covers(vpn, ltag))
            $display(
                "  entry %0d sp %0d vpn %h acc %0d add %0d/%0d rm %0d/%0d w %0d..%0d",
                e.id,
                e.sp,
                e.vpn,
                e.accepted,
                e.add_pos,
                e.add_cert,
                e.rm_pos,
                e.rm_cert,
                e.w_lo,
                e.w_hi
            );
        end
        return $sformatf("lookup vpn %h ltag %0d at %0d missed a present entry", vpn, ltag, l);
      end
      return "";
    endfunction

    function void prune(longint c);
      int k = 0;
      foreach (entries[i]) begin
        if (entries[i].rm_cert >= c - 4) entries[k++] = entries[i];
      end
      while (entries.size() > k) void'(entries.pop_back());
    endfunction

    function int open_ops();
      return fills.size() + probes.size() + scrubs.size();
    endfunction
  endclass

endpackage
