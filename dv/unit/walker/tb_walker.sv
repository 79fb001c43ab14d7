// Walker unit testbench: walker, both walk caches and a PTE memory model
`include "abt_defs.vh"

module tb_walker #(
    parameter int GSTAGE_EN = 1
);
  import walker_tb_pkg::*;

  localparam int NCTX = 16;
  localparam int NLTAG = 32;
  localparam int MEM_LATENCY = 150;
  localparam int WALK_AGE_LIMIT = 40000;
  localparam string NAME = GSTAGE_EN != 0 ? "walker" : "walker-nog";

  // Clock, reset and DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit reset_request = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !reset_request;
  end

  logic ws_valid;
  wire ws_ready;
  logic [`ABT_CTX_W-1:0] ws_ctx;
  logic [`ABT_VPN_W-1:0] ws_vpn;
  logic [`ABT_LTAG_W-1:0] ws_ltag;
  wire [`ABT_LTAG_W-1:0] mr_ltag;
  logic [`ABT_KEY_W-1:0] mr_key;
  wire wd_valid;
  wire [`ABT_CTX_W-1:0] wd_ctx;
  wire [`ABT_FAULT_W-1:0] wd_fault;
  wire wd_implicit;
  wire [`ABT_GPA_W-1:0] wd_gpa;
  wire [`ABT_XL_W-1:0] wd_xlate;
  wire wd_fill;
  wire [`ABT_NSLICE-1:0] fill_valid;
  logic [`ABT_NSLICE-1:0] fill_ready;
  wire [`ABT_CTX_W-1:0] fill_ctx;
  wire [`ABT_LTAG_W-1:0] fill_ltag;
  wire [`ABT_VPN_W-1:0] fill_vpn;
  wire [`ABT_XL_W-1:0] fill_xlate;
  wire split_valid;
  wire [`ABT_LTAG_W-1:0] split_ltag;
  wire rs_valid;
  wire [NLTAG-1:0] rs_mask;
  logic [NLTAG-1:0] ltag_active;
  wire [`ABT_LTAG_W-1:0] vsc_lk_ltag;
  wire [35:0] vsc_lk_vpn;
  wire vsc_lk_hit;
  wire [1:0] vsc_lk_level;
  wire [`ABT_PPN_W-1:0] vsc_lk_ppn;
  wire vsc_ins_valid;
  wire [`ABT_LTAG_W-1:0] vsc_ins_ltag;
  wire [1:0] vsc_ins_level;
  wire [35:0] vsc_ins_vpn;
  wire [`ABT_PPN_W-1:0] vsc_ins_ppn;
  wire [`ABT_VMID_W-1:0] gc_lk_vmid;
  wire [`ABT_GPPN_W-1:0] gc_lk_gpn;
  wire gc_lk_hit;
  wire [`ABT_PPN_W-1:0] gc_lk_ppn;
  wire [`ABT_SIZE_W-1:0] gc_lk_size;
  wire [`ABT_GPERM_W-1:0] gc_lk_perm;
  wire gc_ins_valid;
  wire [`ABT_VMID_W-1:0] gc_ins_vmid;
  wire [`ABT_GPPN_W-1:0] gc_ins_gpn;
  wire [`ABT_SIZE_W-1:0] gc_ins_size;
  wire [`ABT_PPN_W-1:0] gc_ins_ppn;
  wire [`ABT_GPERM_W-1:0] gc_ins_perm;
  wire rd_valid;
  logic rd_ready;
  wire [`ABT_CTX_W-1:0] rd_ctx;
  wire [`ABT_PA_W-1:0] rd_addr;
  logic pr_valid;
  wire pr_ready;
  logic [`ABT_CTX_W-1:0] pr_ctx;
  logic [63:0] pr_data;
  logic pr_err;
  logic [NLTAG-1:0] vsc_clr_mask;
  logic vsc_clr_all;
  logic gc_clr_valid;
  logic gc_clr_vmid_en;
  logic [`ABT_VMID_W-1:0] gc_clr_vmid;
  logic gc_clr_gpa_en;
  logic [`ABT_GPPN_W-1:0] gc_clr_gpn;

  abt_walker #(
      .GSTAGE_EN(GSTAGE_EN)
  ) u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .ws_valid(ws_valid),
      .ws_ready(ws_ready),
      .ws_ctx(ws_ctx),
      .ws_vpn(ws_vpn),
      .ws_ltag(ws_ltag),
      .mr_ltag(mr_ltag),
      .mr_key(mr_key),
      .wd_valid(wd_valid),
      .wd_ctx(wd_ctx),
      .wd_fault(wd_fault),
      .wd_implicit(wd_implicit),
      .wd_gpa(wd_gpa),
      .wd_xlate(wd_xlate),
      .wd_fill(wd_fill),
      .fill_valid(fill_valid),
      .fill_ready(fill_ready),
      .fill_ctx(fill_ctx),
      .fill_ltag(fill_ltag),
      .fill_vpn(fill_vpn),
      .fill_xlate(fill_xlate),
      .split_valid(split_valid),
      .split_ltag(split_ltag),
      .rs_valid(rs_valid),
      .rs_mask(rs_mask),
      .ltag_active(ltag_active),
      .vsc_lk_ltag(vsc_lk_ltag),
      .vsc_lk_vpn(vsc_lk_vpn),
      .vsc_lk_hit(vsc_lk_hit),
      .vsc_lk_level(vsc_lk_level),
      .vsc_lk_ppn(vsc_lk_ppn),
      .vsc_ins_valid(vsc_ins_valid),
      .vsc_ins_ltag(vsc_ins_ltag),
      .vsc_ins_level(vsc_ins_level),
      .vsc_ins_vpn(vsc_ins_vpn),
      .vsc_ins_ppn(vsc_ins_ppn),
      .gc_lk_vmid(gc_lk_vmid),
      .gc_lk_gpn(gc_lk_gpn),
      .gc_lk_hit(gc_lk_hit),
      .gc_lk_ppn(gc_lk_ppn),
      .gc_lk_size(gc_lk_size),
      .gc_lk_perm(gc_lk_perm),
      .gc_ins_valid(gc_ins_valid),
      .gc_ins_vmid(gc_ins_vmid),
      .gc_ins_gpn(gc_ins_gpn),
      .gc_ins_size(gc_ins_size),
      .gc_ins_ppn(gc_ins_ppn),
      .gc_ins_perm(gc_ins_perm),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_ctx(rd_ctx),
      .rd_addr(rd_addr),
      .pr_valid(pr_valid),
      .pr_ready(pr_ready),
      .pr_ctx(pr_ctx),
      .pr_data(pr_data),
      .pr_err(pr_err)
  );

  // In the cache test the bench drives the cache ports itself.
  bit cache_mode = 1'b0;
  logic [`ABT_LTAG_W-1:0] direct_vsc_lk_ltag;
  logic [35:0] direct_vsc_lk_vpn;
  logic direct_vsc_ins_valid;
  logic [`ABT_LTAG_W-1:0] direct_vsc_ins_ltag;
  logic [1:0] direct_vsc_ins_level;
  logic [35:0] direct_vsc_ins_vpn;
  logic [`ABT_PPN_W-1:0] direct_vsc_ins_ppn;
  logic [`ABT_VMID_W-1:0] direct_gc_lk_vmid;
  logic [`ABT_GPPN_W-1:0] direct_gc_lk_gpn;
  logic direct_gc_ins_valid;
  logic [`ABT_VMID_W-1:0] direct_gc_ins_vmid;
  logic [`ABT_GPPN_W-1:0] direct_gc_ins_gpn;
  logic [`ABT_SIZE_W-1:0] direct_gc_ins_size;
  logic [`ABT_PPN_W-1:0] direct_gc_ins_ppn;
  logic [`ABT_GPERM_W-1:0] direct_gc_ins_perm;
  logic direct_gc_clr_gpa_en;
  logic [`ABT_GPPN_W-1:0] direct_gc_clr_gpn;
  logic [NLTAG-1:0] direct_vsc_clr_mask;
  logic direct_vsc_clr_all;
  logic direct_gc_clr_valid;
  logic direct_gc_clr_vmid_en;
  logic [`ABT_VMID_W-1:0] direct_gc_clr_vmid;

  abt_walk_cache_vs u_walk_cache_vs (
      .clk(clk),
      .rst_n(rst_n),
      .lk_ltag(cache_mode ? direct_vsc_lk_ltag : vsc_lk_ltag),
      .lk_vpn(cache_mode ? direct_vsc_lk_vpn : vsc_lk_vpn),
      .lk_hit(vsc_lk_hit),
      .lk_level(vsc_lk_level),
      .lk_ppn(vsc_lk_ppn),
      .ins_valid(cache_mode ? direct_vsc_ins_valid : vsc_ins_valid),
      .ins_ltag(cache_mode ? direct_vsc_ins_ltag : vsc_ins_ltag),
      .ins_level(cache_mode ? direct_vsc_ins_level : vsc_ins_level),
      .ins_vpn(cache_mode ? direct_vsc_ins_vpn : vsc_ins_vpn),
      .ins_ppn(cache_mode ? direct_vsc_ins_ppn : vsc_ins_ppn),
      .clr_mask(cache_mode ? direct_vsc_clr_mask : vsc_clr_mask),
      .clr_all(cache_mode ? direct_vsc_clr_all : vsc_clr_all)
  );

  generate
    if (GSTAGE_EN != 0) begin : g_gcache
      abt_walk_cache_g u_walk_cache_g (
          .clk(clk),
          .rst_n(rst_n),
          .lk_vmid(cache_mode ? direct_gc_lk_vmid : gc_lk_vmid),
          .lk_gpn(cache_mode ? direct_gc_lk_gpn : gc_lk_gpn),
          .lk_hit(gc_lk_hit),
          .lk_ppn(gc_lk_ppn),
          .lk_size(gc_lk_size),
          .lk_perm(gc_lk_perm),
          .ins_valid(cache_mode ? direct_gc_ins_valid : gc_ins_valid),
          .ins_vmid(cache_mode ? direct_gc_ins_vmid : gc_ins_vmid),
          .ins_gpn(cache_mode ? direct_gc_ins_gpn : gc_ins_gpn),
          .ins_size(cache_mode ? direct_gc_ins_size : gc_ins_size),
          .ins_ppn(cache_mode ? direct_gc_ins_ppn : gc_ins_ppn),
          .ins_perm(cache_mode ? direct_gc_ins_perm : gc_ins_perm),
          .clr_valid(cache_mode ? direct_gc_clr_valid : gc_clr_valid),
          .clr_vmid_en(cache_mode ? direct_gc_clr_vmid_en : gc_clr_vmid_en),
          .clr_vmid(cache_mode ? direct_gc_clr_vmid : gc_clr_vmid),
          .clr_gpa_en(cache_mode ? direct_gc_clr_gpa_en : gc_clr_gpa_en),
          .clr_gpn(cache_mode ? direct_gc_clr_gpn : gc_clr_gpn)
      );
    end else begin : g_no_gcache
      assign gc_lk_hit  = 1'b0;
      assign gc_lk_ppn  = '0;
      assign gc_lk_size = '0;
      assign gc_lk_perm = '0;
    end
  endgenerate

  // Local tags and their context keys

  key_t keys[NLTAG];

  always_comb begin
    key_t k;
    k = keys[mr_ltag];
    mr_key = '0;
    mr_key[`ABT_KEY_VIRT] = k.virt;
    mr_key[`ABT_KEY_VMID_R] = k.vmid[`ABT_VMID_W-1:0];
    mr_key[`ABT_KEY_ASID_R] = 16'(mr_ltag);
    mr_key[`ABT_KEY_SMODE] = k.smode;
    mr_key[`ABT_KEY_SPPN_R] = k.sppn[`ABT_PPN_W-1:0];
    mr_key[`ABT_KEY_GMODE] = k.gmode;
    mr_key[`ABT_KEY_GPPN_R] = k.gppn[`ABT_PPN_W-1:0];
  end

  // Knobs set by the tests

  int rd_ready_pct = 100;
  int fill_ready_pct = 100;
  int extra_latency = 0;
  bit reorder = 0;
  int ws_pct = 100;

  // Memory model: 150 cycles from the read handshake plus a random extra,
  // answers picked at random among those due, errors from the bad-read set

  typedef struct {
    int ctx;
    u64 addr;
    longint due;
  } mem_req_t;

  mem_req_t pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ready <= 1'b0;
      pr_valid <= 1'b0;
      pr_ctx   <= '0;
      pr_data  <= '0;
      pr_err   <= 1'b0;
      pending.delete();
    end else begin
      if (rd_valid && rd_ready) begin
        pending.push_back('{int'(rd_ctx), u64'(rd_addr),
                          cycle + MEM_LATENCY - 1 + $urandom_range(extra_latency)});
      end
      rd_ready <= $urandom_range(99) < rd_ready_pct;
      if (!pr_valid || pr_ready) begin
        int due[$];
        due = pending.find_index(p) with (p.due <= cycle);
        if (due.size() > 0) begin
          int pick;
          mem_req_t req;
          pick = reorder ? due[$urandom_range(due.size()-1)] : due[0];
          req  = pending[pick];
          pending.delete(pick);
          pr_valid <= 1'b1;
          pr_ctx   <= req.ctx[`ABT_CTX_W-1:0];
          pr_data  <= mem_read(req.addr);
          pr_err   <= bad_read.exists(req.addr);
        end else begin
          pr_valid <= 1'b0;
        end
      end
    end
  end

  // Walk starts: a queue of {ltag, vpn}, each given the lowest free context

  typedef struct {
    int ltag;
    u64 vpn;
  } start_t;

  typedef struct {
    int ltag;
    u64 vpn;
    int reads;
    longint start_cycle;
    longint first_read_cycle;
    longint last_return_cycle;
    longint last_mark_cycle;
    longint done_cycle;
    int fault;
    bit implicit;
    u64 gpa;
    logic [`ABT_XL_W-1:0] xlate;
    bit split;
  } walk_rec_t;

  start_t start_q[$];
  walk_rec_t walks[NCTX];
  walk_rec_t done_q[$];
  bit busy[NCTX];
  bit outstanding[NCTX];

  // Starts follow the reset request rather than rst_n, so a start can be
  // presented in the first cycle after reset.
  always @(posedge clk) begin
    if (reset_request) begin
      ws_valid <= 1'b0;
      ws_ctx   <= '0;
      ws_vpn   <= '0;
      ws_ltag  <= '0;
    end else if (!ws_valid || ws_ready || !rst_n) begin
      int free;
      free = -1;
      for (int c = NCTX - 1; c >= 0; c--) if (!busy[c]) free = c;
      if (start_q.size() > 0 && free >= 0 && $urandom_range(99) < ws_pct) begin
        start_t s;
        s = start_q.pop_front();
        busy[free] = 1'b1;
        walks[free] = '{default: 0};
        walks[free].ltag = s.ltag;
        walks[free].vpn = s.vpn;
        ws_valid <= 1'b1;
        ws_ctx   <= free[`ABT_CTX_W-1:0];
        ws_vpn   <= s.vpn[`ABT_VPN_W-1:0];
        ws_ltag  <= s.ltag[`ABT_LTAG_W-1:0];
      end else begin
        ws_valid <= 1'b0;
      end
    end
  end

  // Restart marks, cache clears, fill ready and tag state

  logic rs_valid_q;
  logic [NLTAG-1:0] rs_mask_q;
  int mark_mode;  // 1: in the cycle of a PTE return of mark_ctx
  int mark_ctx;
  wire mark_on_return;

  assign mark_on_return = mark_mode == 1 && pr_valid && pr_ready && pr_ctx == mark_ctx[3:0];
  assign rs_valid = rs_valid_q | mark_on_return;
  assign rs_mask = rs_mask_q | (mark_on_return ? NLTAG'(1) << walks[mark_ctx].ltag : '0);

  always @(posedge clk) begin
    fill_ready <= '0;
    for (int s = 0; s < `ABT_NSLICE; s++) begin
      fill_ready[s] <= $urandom_range(99) < fill_ready_pct;
    end
  end

  task automatic idle_controls();
    rs_valid_q <= 1'b0;
    rs_mask_q <= '0;
    vsc_clr_mask <= '0;
    vsc_clr_all <= 1'b0;
    gc_clr_valid <= 1'b0;
    gc_clr_vmid_en <= 1'b0;
    gc_clr_vmid <= '0;
    gc_clr_gpa_en <= 1'b0;
    gc_clr_gpn <= '0;
  endtask

  // one cycle of marks and clears, issued at a clock edge
  task automatic pulse_controls(logic [NLTAG-1:0] marks, logic [NLTAG-1:0] vs_clear, bit clear_all,
                                bit g_clear, bit g_vmid_en, int g_vmid);
    rs_valid_q <= marks != 0;
    rs_mask_q <= marks;
    vsc_clr_mask <= vs_clear;
    vsc_clr_all <= clear_all;
    gc_clr_valid <= g_clear | clear_all;
    gc_clr_vmid_en <= g_vmid_en & ~clear_all;
    gc_clr_vmid <= g_vmid[`ABT_VMID_W-1:0];
    gc_clr_gpa_en <= 1'b0;
    @(posedge clk);
    idle_controls();
  endtask

  task automatic clear_caches();
    @(posedge clk);
    pulse_controls('0, '0, 1'b1, 1'b0, 1'b0, 0);
  endtask

  // Monitor and checker, sampled at the falling edge where every handshake
  // of the cycle is settled

  int errors = 0;
  int checked = 0;
  int total_reads = 0;
  int seen_fault[4][2];
  int seen_size[5];
  int seen_split = 0;
  int seen_drop = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, what);
  endtask

  function automatic bit marked(int ltag);
    return rs_valid && rs_mask[ltag];
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      // reads, one per context at a time
      if (rd_valid && rd_ready) begin
        if (!busy[rd_ctx]) fail($sformatf("read for idle context %0d", rd_ctx));
        if (outstanding[rd_ctx]) fail($sformatf("second read for context %0d", rd_ctx));
        if (rd_addr[2:0] != 0) fail("unaligned PTE read");
        outstanding[rd_ctx] = 1'b1;
        walks[rd_ctx].reads++;
        total_reads++;
        if (walks[rd_ctx].first_read_cycle == 0) walks[rd_ctx].first_read_cycle = cycle;
      end
      if (pr_valid && pr_ready) begin
        if (!outstanding[pr_ctx]) fail($sformatf("return for context %0d with no read", pr_ctx));
        outstanding[pr_ctx] = 1'b0;
        walks[pr_ctx].last_return_cycle = cycle;
        if (marked(walks[pr_ctx].ltag) || u_walker.ctx_drop_reg[pr_ctx]) seen_drop++;
      end
      for (int c = 0; c < NCTX; c++) begin
        if (busy[c] && marked(walks[c].ltag)) walks[c].last_mark_cycle = cycle;
      end

      // insertions only under active, unmarked tags
      if (vsc_ins_valid && (!ltag_active[vsc_ins_ltag] || marked(vsc_ins_ltag)))
        fail("VS-cache insertion under an inactive or marked tag");

      // walk done
      if (fill_valid != 0 && !wd_valid) fail("fill without walk done");
      if (split_valid && !wd_valid) fail("split without walk done");
      if (wd_valid) check_done();
    end
  end

  task automatic check_done();
    walk_rec_t w;
    walk_t want;
    bit want_fill;
    int slice;
    w = walks[wd_ctx];
    if (!busy[wd_ctx]) begin
      fail($sformatf("walk done for idle context %0d", wd_ctx));
      return;
    end
    if (outstanding[wd_ctx]) fail("walk done with a read outstanding");
    if (marked(w.ltag)) fail("walk done in a cycle that marks its tag");

    // A walk through a VS stage reads at least its leaf, so after a mark it
    // must have taken a PTE that returned later than the mark.
    if (keys[w.ltag].smode && !(keys[w.ltag].virt && GSTAGE_EN == 0) && w.last_mark_cycle != 0 &&
        w.last_mark_cycle >= w.last_return_cycle)
      fail($sformatf("context %0d reports from data older than its mark", wd_ctx));
    want = reference::walk(keys[w.ltag], w.vpn << 12, GSTAGE_EN != 0);
    checked++;
    if (int'(wd_fault) != want.fault) begin
      fail($sformatf("ltag %0d vpn %h: fault %0d, expected %0d", w.ltag, w.vpn, wd_fault, want.fault
           ));
    end else if (want.fault != FAULT_NONE) begin
      if (wd_implicit != want.implicit || u64'(wd_gpa) != want.gpa)
        fail($sformatf(
             "ltag %0d vpn %h: fault %0d implicit %0d gpa %h, expected %0d %h",
             w.ltag,
             w.vpn,
             wd_fault,
             wd_implicit,
             wd_gpa,
             want.implicit,
             want.gpa
             ));
    end else begin
      if (u64'(wd_xlate[`ABT_XL_PPN_R]) != want.ppn ||
          int'(wd_xlate[`ABT_XL_SIZE_R]) != want.size ||
          int'(wd_xlate[`ABT_XL_VSPERM_R]) != want.vsperm ||
          int'(wd_xlate[`ABT_XL_GPERM_R]) != want.gperm ||
          u64'(wd_xlate[`ABT_XL_GPPN_R]) != want.gppn)
        fail($sformatf(
             "ltag %0d vpn %h: ppn %h size %0d vsperm %h gperm %h gppn %h, expected %h %0d %h %h %h",
             w.ltag,
             w.vpn,
             wd_xlate[`ABT_XL_PPN_R],
             wd_xlate[`ABT_XL_SIZE_R],
             wd_xlate[`ABT_XL_VSPERM_R],
             wd_xlate[`ABT_XL_GPERM_R],
             wd_xlate[`ABT_XL_GPPN_R],
             want.ppn,
             want.size,
             want.vsperm,
             want.gperm,
             want.gppn
             ));
    end
    if (split_valid != (want.fault == FAULT_NONE && want.split))
      fail($sformatf("ltag %0d vpn %h: split %0d", w.ltag, w.vpn, split_valid));
    if (split_valid && split_ltag != w.ltag) fail("split tag");

    // fill atomic with the report
    want_fill = want.fault == FAULT_NONE && ltag_active[w.ltag];
    slice = int'(w.vpn[2:0]);
    if (wd_fill != want_fill) fail($sformatf("wd_fill %0d, expected %0d", wd_fill, want_fill));
    if (fill_valid != (want_fill ? `ABT_NSLICE'(1) << slice : '0))
      fail($sformatf("fill_valid %b for slice %0d", fill_valid, slice));
    if (want_fill) begin
      if (!fill_ready[slice]) fail("fill to a slice that is not ready");
      if (fill_ctx != wd_ctx || fill_ltag != w.ltag || u64'(fill_vpn) != w.vpn ||
          fill_xlate != wd_xlate)
        fail("fill fields differ from the walk");
    end

    // coverage
    seen_fault[want.fault][want.implicit]++;
    if (want.fault == FAULT_NONE) begin
      seen_size[want.size]++;
      if (want.split) seen_split++;
    end

    w.done_cycle = cycle;
    w.fault = wd_fault;
    w.implicit = wd_implicit;
    w.gpa = wd_gpa;
    w.xlate = wd_xlate;
    w.split = split_valid;
    done_q.push_back(w);
    busy[wd_ctx] = 1'b0;
  endtask

  // nothing is offered or accepted in reset
  always @(negedge clk) begin
    if (!rst_n && (ws_ready || pr_ready || rd_valid || wd_valid || fill_valid != 0 || split_valid ||
                   vsc_ins_valid || gc_ins_valid))
      fail("port active in reset");
  end

  // walk age watchdog
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCTX; c++) begin
        if (busy[c] && walks[c].start_cycle != 0 && cycle - walks[c].start_cycle > WALK_AGE_LIMIT)
        begin
          fail($sformatf(
               "context %0d walk older than %0d cycles (state %0d, outstanding %0d)",
               c,
               WALK_AGE_LIMIT,
               u_walker.ctx_state_reg[c],
               outstanding[c]
               ));
          $display("pending %0d pr_valid %0d pr_ready %0d pr_ctx %0d rst_n %0d", pending.size(),
                   pr_valid, pr_ready, pr_ctx, rst_n);
          foreach (pending[q]) $display("  ctx %0d due %0d", pending[q].ctx, pending[q].due);
          walks[c].start_cycle = cycle;
        end
      end
      if (ws_valid && ws_ready) walks[ws_ctx].start_cycle = cycle;
    end
  end

  // Translation contexts and mappings

  // local tags of the standard contexts
  localparam int LT_HOST0 = 0;  // V=0, lower half
  localparam int LT_HOST1 = 1;  // V=0, upper half
  localparam int LT_GUEST1A = 2;  // Sv48 over Sv48x4, VMID 1
  localparam int LT_GUEST1B = 3;  // Sv48 over Sv48x4, VMID 1, own VS root
  localparam int LT_GUEST2 = 4;  // Sv48 over Sv48x4, VMID 2, chunked tables
  localparam int LT_GONLY1 = 5;  // vsatp Bare over Sv48x4, VMID 1
  localparam int LT_VSONLY = 6;  // Sv48 with hgatp Bare
  localparam int LT_IDENT = 7;  // both Bare
  localparam int LT_GONLY2 = 8;  // vsatp Bare over Sv48x4, VMID 2
  localparam int LT_SCRATCH = 9;  // directed cases

  typedef struct {
    int ltag;
    u64 vpn;
    u64 vs_leaf;  // host address of the VS leaf PTE, 0 if none
    u64 g_leaf;   // host address of the final G leaf PTE, 0 if none
  } target_t;

  target_t targets[$];
  u64 next_vpn[NLTAG];

  function automatic int table_space(int ltag);
    return (keys[ltag].virt && keys[ltag].gmode) ? keys[ltag].vmid : -1;
  endfunction

  function automatic bit two_stage(int ltag);
    return keys[ltag].virt && keys[ltag].gmode;
  endfunction

  function automatic void set_key(int ltag, bit virt, int vmid, bit smode, bit gmode);
    keys[ltag].virt  = virt;
    keys[ltag].vmid  = vmid;
    keys[ltag].smode = smode;
    keys[ltag].gmode = gmode;
    keys[ltag].gppn  = gmode ? guest_root[vmid] : 0;
    keys[ltag].sppn  = smode ? generator::new_vs_table((virt && gmode) ? vmid : -1) : 0;
  endfunction

  function automatic void build_world();
    generator::reset();
    targets.delete();
    for (int t = 0; t < NLTAG; t++) begin
      keys[t] = '{default: 0};
      next_vpn[t] = 64'h10_0000 + u64'(t) * 64'h100_0000;
    end
    next_vpn[LT_HOST1] = 64'h8_1000_0000;
    generator::new_guest(1, 1'b0);
    generator::new_guest(2, 1'b1);
    set_key(LT_HOST0, 0, 0, 1, 0);
    set_key(LT_HOST1, 0, 0, 1, 0);
    set_key(LT_GUEST1A, 1, 1, 1, 1);
    set_key(LT_GUEST1B, 1, 1, 1, 1);
    set_key(LT_GUEST2, 1, 2, 1, 1);
    set_key(LT_GONLY1, 1, 1, 0, 1);
    set_key(LT_VSONLY, 1, 3, 1, 0);
    set_key(LT_IDENT, 1, 2, 0, 0);
    set_key(LT_GONLY2, 1, 2, 0, 1);
  endfunction

  function automatic u64 take_vpn(int ltag, int size);
    u64 pages = u64'(1) << (size_shift(size) - 12);
    u64 vpn = generator::align_up(next_vpn[ltag], pages);
    next_vpn[ltag] = vpn + pages;
    return vpn;
  endfunction

  // sign-extend an Sv48 VPN to VA[49:12]
  function automatic u64 wide_vpn(u64 vpn);
    return vpn[35] ? (vpn | (u64'(3) << 36)) : vpn;
  endfunction

  // Map one page for a context and return the target. The VS leaf has size
  // vs_size, the final G leaf g_size; the page walked lies at a random offset.
  function automatic target_t add_mapping(int ltag, int vs_size, int g_size,
                                          u64 vs_bits = LEAF_RWXAD, u64 g_bits = GLEAF_ALL);
    target_t t;
    key_t k = keys[ltag];
    int big = vs_size > g_size ? vs_size : g_size;
    t = '{default: 0};
    t.ltag = ltag;
    if (!k.smode) begin
      // VS stage Bare: the VA is the GPA
      u64 gpn = generator::alloc_guest_data(g_size);
      u64 span = u64'(1) << (size_shift(g_size) - 12);
      t.vpn = gpn + $urandom_range(32'(span - 1));
      if (k.gmode) begin
        generator::g_map(k.vmid, gpn, generator::alloc_frame(g_size), g_size, g_bits);
        t.g_leaf = generator::g_pte_addr(k.vmid, t.vpn, generator::leaf_level(g_size));
      end
    end else begin
      u64 vpn = take_vpn(ltag, vs_size);
      u64 vs_span = u64'(1) << (size_shift(vs_size) - 12);
      u64 offset = $urandom_range(32'(vs_span - 1));
      t.vpn = wide_vpn(vpn + offset);
      if (two_stage(ltag)) begin
        u64 region = generator::alloc_guest_data(big);
        u64 vs_gpn = region;
        u64 g_span = u64'(1) << (size_shift(g_size) - 12);
        u64 final_gpn = vs_gpn + offset;
        u64 g_base = final_gpn & ~(g_span - 1);
        generator::vs_map(k.vmid, k.sppn, vpn, vs_gpn, vs_size, vs_bits);
        generator::g_map(k.vmid, g_base, generator::alloc_frame(g_size), g_size, g_bits);
        t.g_leaf = generator::g_pte_addr(k.vmid, final_gpn, generator::leaf_level(g_size));
      end else begin
        generator::vs_map(-1, k.sppn, vpn, generator::alloc_frame(vs_size), vs_size, vs_bits);
      end
      t.vs_leaf = generator::vs_pte_addr(table_space(ltag), k.sppn, vpn + offset,
                                         generator::leaf_level(vs_size));
    end
    return t;
  endfunction

  // Test helpers

  // Change a PTE. A NAPOT leaf is changed in all 16 copies, because the
  // walker may cache the leaf from any page of the group.
  function automatic void edit_pte(u64 addr, u64 set_bits, u64 clear_bits, u64 flip_bits);
    bit napot = mem_read(addr) >> 63;
    u64 first = napot ? addr & ~u64'('h7f) : addr;
    for (int k = 0; k < (napot ? 16 : 1); k++) begin
      u64 a = first + u64'(k) * 8;
      mem[a] = ((mem_read(a) | set_bits) & ~clear_bits) ^ flip_bits;
    end
  endfunction

  task automatic reset_dut(int cycles = 4);
    reset_request = 1'b1;
    repeat (cycles + 1) @(posedge clk);
    #1;
    for (int c = 0; c < NCTX; c++) begin
      busy[c] = 1'b0;
      outstanding[c] = 1'b0;
    end
    start_q.delete();
    done_q.delete();
    reset_request = 1'b0;
  endtask

  task automatic wait_idle(int limit = 200000);
    int waited = 0;
    bit any;
    do begin
      @(posedge clk);
      waited++;
      any = start_q.size() != 0;
      for (int c = 0; c < NCTX; c++) any |= busy[c];
    end while (any && waited < limit);
    if (any) fail("walks did not drain");
  endtask

  // one walk alone, returning its record
  task automatic walk_one(int ltag, u64 vpn, output walk_rec_t rec);
    done_q.delete();
    start_q.push_back('{ltag, vpn});
    wait_idle();
    if (done_q.size() != 1) begin
      fail("walk_one lost its walk");
      rec = '{default: 0};
    end else begin
      rec = done_q.pop_front();
    end
  endtask

  task automatic expect_value(string what, longint got, longint want);
    if (got != want) fail($sformatf("%s: %0d, expected %0d", what, got, want));
  endtask

  task automatic default_knobs();
    rd_ready_pct = 100;
    fill_ready_pct = 100;
    extra_latency = 0;
    reorder = 0;
    ws_pct = 100;
    mark_mode = 0;
    ltag_active = '1;
  endtask

  // Tests

  // every page size in each stage, with split guest superpages
  task automatic test_page_sizes();
    walk_rec_t rec;
    for (int s = SIZE_4K; s <= SIZE_512G; s++) begin
      for (int n = 0; n < 3; n++) begin
        target_t t = add_mapping(n == 2 ? LT_HOST1 : LT_HOST0, s, s);
        walk_one(t.ltag, t.vpn, rec);
      end
    end
    if (GSTAGE_EN == 0) return;
    for (int vs = SIZE_4K; vs <= SIZE_512G; vs++) begin
      for (int gs = SIZE_4K; gs <= SIZE_512G; gs++) begin
        target_t t = add_mapping(vs[0] ? LT_GUEST2 : LT_GUEST1A, vs, gs);
        walk_one(t.ltag, t.vpn, rec);
        expect_value("split", rec.split, gs < vs);
        expect_value("size", rec.xlate[`ABT_XL_SIZE_R], gs < vs ? gs : vs);
      end
      begin
        target_t t = add_mapping(LT_GONLY1, vs, vs);
        walk_one(t.ltag, t.vpn, rec);
        t = add_mapping(LT_VSONLY, vs, vs);
        walk_one(t.ltag, t.vpn, rec);
      end
    end
    walk_one(LT_IDENT, 64'h12_3456, rec);
  endtask

  // exactly 24 reads for a cold two-stage walk and one for a warm one
  task automatic test_read_counts();
    walk_rec_t rec;
    target_t   t;
    t = add_mapping(LT_HOST0, SIZE_4K, SIZE_4K);
    clear_caches();
    walk_one(t.ltag, t.vpn, rec);
    expect_value("cold single-stage reads", rec.reads, 4);
    walk_one(t.ltag, t.vpn, rec);
    expect_value("warm single-stage reads", rec.reads, 1);
    if (GSTAGE_EN == 0) return;

    t = add_mapping(LT_GUEST1A, SIZE_4K, SIZE_4K);
    clear_caches();
    walk_one(t.ltag, t.vpn, rec);
    expect_value("cold two-stage reads", rec.reads, 24);
    $display("FIGURE walker cold two-stage walk: %0d reads", rec.reads);
    walk_one(t.ltag, t.vpn, rec);
    expect_value("warm two-stage reads", rec.reads, 1);
    expect_value("warm walk start to read", rec.first_read_cycle - rec.start_cycle, 2);
    expect_value("warm leaf return to done", rec.done_cycle - rec.last_return_cycle, 2);
    $display("FIGURE walker warm two-stage walk: %0d read, start to read %0d cycles, %s %0d cycles",
             rec.reads, rec.first_read_cycle - rec.start_cycle, "leaf return to done",
             rec.done_cycle - rec.last_return_cycle);
    expect_value("warm walk start to done", rec.done_cycle - rec.start_cycle, 2 + MEM_LATENCY + 2);

    // another page in the same VS table and G superpage: still one read
    t = add_mapping(LT_GUEST1A, SIZE_4K, SIZE_4K);
    walk_one(t.ltag, t.vpn, rec);
    t = add_mapping(LT_GUEST2, SIZE_4K, SIZE_2M);
    walk_one(t.ltag, t.vpn, rec);
    walk_one(t.ltag, t.vpn ^ 64'h1, rec);
    expect_value("warm two-stage reads, chunked guest", rec.reads, 1);
  endtask

  typedef struct {
    string what;
    int ltag;
    int vs_size;
    int g_size;
    int stage;
    int level;
    u64 set_bits;
    u64 clear_bits;
    int fault;
    bit implicit;
    bit table_leaf;
    bit error;
  } fault_spec_t;

  // each fault encoding
  task automatic fault_case(fault_spec_t spec);
    string what = spec.what;
    int ltag = spec.ltag;
    int level = spec.level;
    target_t t;
    walk_rec_t rec;
    walk_t want;
    u64 addr;
    u64 saved;
    key_t k;
    t = add_mapping(ltag, spec.vs_size, spec.g_size);
    k = keys[ltag];
    if (spec.stage == 0) begin
      addr = generator::vs_pte_addr(table_space(ltag), k.sppn, t.vpn & low_bits(36), level);
    end else if (spec.table_leaf) begin
      // G leaf of the VS table read at this level
      u64 table_gpn = k.sppn;
      for (int l = 3; l > level; l--) begin
        u64 host = generator::vs_pte_addr(table_space(ltag), k.sppn, t.vpn & low_bits(36), l);
        table_gpn = (mem_read(host) >> 10) & PPN_MASK;
      end
      addr = generator::g_pte_addr(k.vmid, table_gpn, 0);
    end else begin
      addr = t.g_leaf;
    end
    if (addr == 0) begin
      fail({what, ": no PTE to change"});
      return;
    end
    saved = mem_read(addr);
    if (spec.error) bad_read[addr] = 1'b1;
    else edit_pte(addr, spec.set_bits, spec.clear_bits, 0);
    clear_caches();
    walk_one(ltag, t.vpn, rec);
    want = reference::walk(keys[ltag], t.vpn << 12, GSTAGE_EN != 0);
    if (want.fault != spec.fault || want.implicit != spec.implicit)
      fail($sformatf("%s: reference gives fault %0d implicit %0d", what, want.fault, want.implicit
           ));
    if (rec.fault != spec.fault || rec.implicit != spec.implicit)
      fail($sformatf("%s: fault %0d implicit %0d", what, rec.fault, rec.implicit));
    // a chunked guest's table pages share one G-stage leaf, so only the
    // other walks read exactly what the reference reads
    if (!(two_stage(ltag) && guest_chunked[k.vmid]) && rec.reads != ref_reads)
      fail($sformatf("%s: %0d reads, reference %0d", what, rec.reads, ref_reads));
    if (spec.error) bad_read.delete(addr);
    edit_pte(addr, 0, 0, mem_read(addr) ^ saved);
    clear_caches();
  endtask

  task automatic test_faults();
    u64 rsvd = u64'(1) << 54;
    u64 pbmt = u64'(1) << 61;
    u64 ppn_bit = u64'(1) << 10;
    fault_spec_t cases[$];

    // single stage
    cases.push_back('{"V clear", LT_HOST0, SIZE_4K, SIZE_4K, 0, 0, 0, PTE_V, FAULT_PAGE, 0, 0, 0});
    cases.push_back('{"W without R", LT_HOST0, SIZE_4K, SIZE_4K, 0, 0, 0, PTE_R, FAULT_PAGE, 0, 0, 0
                    });
    cases.push_back('{"reserved bits", LT_HOST0, SIZE_4K, SIZE_4K, 0, 0, rsvd, 0, FAULT_PAGE, 0, 0,
                    0});
    cases.push_back('{"PBMT", LT_HOST0, SIZE_4K, SIZE_4K, 0, 1, pbmt, 0, FAULT_PAGE, 0, 0, 0});
    cases.push_back('{"pointer with A", LT_HOST0, SIZE_4K, SIZE_4K, 0, 2, PTE_A, 0, FAULT_PAGE, 0,
                    0, 0});
    cases.push_back('{"pointer with D", LT_HOST0, SIZE_4K, SIZE_4K, 0, 3, PTE_D, 0, FAULT_PAGE, 0,
                    0, 0});
    cases.push_back('{"pointer with U", LT_HOST0, SIZE_4K, SIZE_4K, 0, 1, PTE_U, 0, FAULT_PAGE, 0,
                    0, 0});
    cases.push_back('{"pointer with N", LT_HOST0, SIZE_4K, SIZE_4K, 0, 1, PTE_N, 0, FAULT_PAGE, 0,
                    0, 0});
    cases.push_back('{"pointer at level 0", LT_HOST0, SIZE_4K, SIZE_4K, 0, 0, 0,
                    PTE_R | PTE_W | PTE_X | PTE_A | PTE_D, FAULT_PAGE, 0, 0, 0});
    cases.push_back('{"NAPOT PPN", LT_HOST0, SIZE_64K, SIZE_64K, 0, 0, ppn_bit, 0, FAULT_PAGE, 0, 0,
                    0});
    cases.push_back('{"NAPOT above level 0", LT_HOST0, SIZE_2M, SIZE_2M, 0, 1, PTE_N, 0, FAULT_PAGE,
                    0, 0, 0});
    cases.push_back('{"misaligned 2M", LT_HOST0, SIZE_2M, SIZE_2M, 0, 1, ppn_bit, 0, FAULT_PAGE, 0,
                    0, 0});
    cases.push_back('{"misaligned 1G", LT_HOST1, SIZE_1G, SIZE_1G, 0, 2, ppn_bit << 9, 0,
                    FAULT_PAGE, 0, 0, 0});
    cases.push_back('{"misaligned 512G", LT_HOST0, SIZE_512G, SIZE_512G, 0, 3, ppn_bit << 26, 0,
                    FAULT_PAGE, 0, 0, 0});
    cases.push_back('{"read error, single stage", LT_HOST0, SIZE_4K, SIZE_4K, 0, 2, 0, 0,
                    FAULT_ACCESS, 0, 0, 1});
    if (GSTAGE_EN == 0) begin
      cases.push_back('{"V=1 without the G stage", LT_GUEST1A, SIZE_4K, SIZE_4K, 0, 0, 0, 0,
                      FAULT_ACCESS, 0, 0, 0});
    end else begin
      // VS stage of a two-stage walk
      cases.push_back('{"VS misaligned 1G", LT_GUEST1A, SIZE_1G, SIZE_4K, 0, 2, ppn_bit, 0,
                      FAULT_PAGE, 0, 0, 0});
      cases.push_back('{"VS pointer with U", LT_GUEST2, SIZE_4K, SIZE_4K, 0, 2, PTE_U, 0,
                      FAULT_PAGE, 0, 0, 0});
      cases.push_back('{"VS read error", LT_GUEST1A, SIZE_4K, SIZE_4K, 0, 1, 0, 0, FAULT_ACCESS, 0,
                      0, 1});
      cases.push_back('{"VS leaf GPA above bit 49", LT_GUEST1A, SIZE_4K, SIZE_4K, 0, 0,
                      u64'(1) << 48, 0, FAULT_GUEST, 0, 0, 0});
      cases.push_back('{"VS table GPA above bit 49", LT_GUEST1B, SIZE_4K, SIZE_4K, 0, 2,
                      u64'(1) << 48, 0, FAULT_GUEST, 1, 0, 0});
      cases.push_back('{"VS leaf GPA bit 55", LT_GUEST1B, SIZE_2M, SIZE_4K, 0, 1, u64'(1) << 53,
                      0, FAULT_GUEST, 0, 0, 0});
      cases.push_back('{"VS table GPA bit 55", LT_GUEST1A, SIZE_4K, SIZE_4K, 0, 1, u64'(1) << 53,
                      0, FAULT_GUEST, 1, 0, 0});

      // G stage on the final GPA
      cases.push_back('{"G leaf without U", LT_GUEST1A, SIZE_4K, SIZE_4K, 1, 0, 0, PTE_U,
                      FAULT_GUEST, 0, 0, 0});
      cases.push_back('{"G leaf V clear", LT_GUEST1B, SIZE_2M, SIZE_2M, 1, 0, 0, PTE_V, FAULT_GUEST,
                      0, 0, 0});
      cases.push_back('{"G leaf reserved", LT_GUEST1A, SIZE_4K, SIZE_64K, 1, 0, rsvd, 0,
                      FAULT_GUEST, 0, 0, 0});
      cases.push_back('{"G misaligned 2M", LT_GUEST1A, SIZE_4K, SIZE_2M, 1, 0, ppn_bit, 0,
                      FAULT_GUEST, 0, 0, 0});
      cases.push_back('{"G leaf without R, final", LT_GUEST1A, SIZE_4K, SIZE_4K, 1, 0, 0,
                      PTE_R | PTE_W, FAULT_NONE, 0, 0, 0});
      cases.push_back('{"G read error, final", LT_GUEST1A, SIZE_4K, SIZE_4K, 1, 0, 0, 0,
                      FAULT_ACCESS, 0, 0, 1});
      cases.push_back('{"G only, leaf without U", LT_GONLY1, SIZE_4K, SIZE_1G, 1, 0, 0, PTE_U,
                      FAULT_GUEST, 0, 0, 0});

      // G stage on an implicit VS-stage PTE read
      cases.push_back('{"G table leaf without R", LT_GUEST1A, SIZE_4K, SIZE_4K, 1, 1, 0,
                      PTE_R | PTE_W, FAULT_GUEST, 1, 1, 0});
      cases.push_back('{"G table leaf without A", LT_GUEST1B, SIZE_4K, SIZE_4K, 1, 0, 0, PTE_A,
                      FAULT_GUEST, 1, 1, 0});
      cases.push_back('{"G table leaf without U", LT_GUEST1A, SIZE_4K, SIZE_4K, 1, 2, 0, PTE_U,
                      FAULT_GUEST, 1, 1, 0});
      cases.push_back('{"G table read error", LT_GUEST1B, SIZE_4K, SIZE_4K, 1, 1, 0, 0,
                      FAULT_ACCESS, 0, 1, 1});
    end
    foreach (cases[n]) fault_case(cases[n]);
    if (GSTAGE_EN != 0) wide_root_case();
  endtask

  // vsatp root above 2^50: the first implicit access faults before any read
  task automatic wide_root_case();
    walk_rec_t rec;
    walk_t want;
    keys[LT_SCRATCH] = keys[LT_GUEST1A];
    keys[LT_SCRATCH].sppn = keys[LT_SCRATCH].sppn | (u64'(1) << 43);
    want = reference::walk(keys[LT_SCRATCH], u64'(64'h12_3456) << 12, 1'b1);
    if (want.fault != FAULT_GUEST || !want.implicit || (want.gpa >> 55) != 1)
      fail("wide root: reference gives no implicit guest fault at GPA bit 55");
    clear_caches();
    walk_one(LT_SCRATCH, 64'h12_3456, rec);
    expect_value("wide root reads", rec.reads, 0);
    expect_value("wide root gpa bit 55", longint'(rec.gpa >> 55), 1);
  endtask

  // Restart marks: with a read outstanding, and in the cycle of the leaf
  // return, the step after it and the report cycle
  task automatic test_restart();
    walk_rec_t rec;
    target_t t;
    int ltag = GSTAGE_EN != 0 ? LT_GUEST1A : LT_HOST0;
    // the single-stage restart finds the level-1 table in the VS cache
    int again = GSTAGE_EN != 0 ? 24 : 2;

    // cold walk marked while its third read is outstanding
    t = add_mapping(ltag, SIZE_4K, SIZE_4K);
    clear_caches();
    done_q.delete();
    start_q.push_back('{ltag, t.vpn});
    wait (walks[0].reads == 3 && outstanding[0]);
    @(posedge clk);
    pulse_controls(NLTAG'(1) << ltag, '0, 0, 0, 0, 0);
    wait_idle();
    rec = done_q.pop_front();
    expect_value("reads after a mark with a read outstanding", rec.reads, 3 + again);

    // warm walk, marks placed by offset from the leaf return
    for (int offset = 0; offset < 3; offset++) begin
      walk_one(ltag, t.vpn, rec);
      expect_value("warm reads", rec.reads, 1);
      done_q.delete();
      if (offset == 0) begin
        mark_ctx  = 0;
        mark_mode = 1;
      end
      start_q.push_back('{ltag, t.vpn});
      if (offset > 0) begin
        wait (outstanding[0]);
        wait (!outstanding[0]);
        @(posedge clk);
        if (offset == 2) @(posedge clk);
        pulse_controls(NLTAG'(1) << ltag, '0, 0, 0, 0, 0);
      end else begin
        wait (outstanding[0]);
        wait (!outstanding[0]);
        @(posedge clk);
        #1 mark_mode = 0;
      end
      wait_idle();
      rec = done_q.pop_front();
      expect_value($sformatf("reads with a mark %0d cycles after the leaf return", offset),
                   rec.reads, 2);
    end

    // finished walks held back by a full slice queue restart on a mark
    fill_ready_pct = 0;
    done_q.delete();
    for (int n = 0; n < NCTX; n++) start_q.push_back('{ltag, t.vpn});
    repeat (MEM_LATENCY + 60) @(posedge clk);
    if (done_q.size() != 0) fail("walk done without a fill slot");
    pulse_controls(NLTAG'(1) << ltag, '0, 0, 0, 0, 0);
    fill_ready_pct = 100;
    wait_idle();
    expect_value("walks restarted while waiting for a fill", done_q.size(), NCTX);
    while (done_q.size() != 0) begin
      rec = done_q.pop_front();
      expect_value("reads of a walk restarted while waiting for a fill", rec.reads, 2);
    end
  endtask

  // random walks on every context, with marks, table edits, errors and reset
  task automatic test_stress(int walks_total, int seed);
    int issued = 0;
    int edits = 0;
    int kinds[$];
    kinds = {LT_HOST0, LT_HOST1};
    if (GSTAGE_EN != 0)
      kinds = {
        LT_HOST0,
        LT_HOST1,
        LT_GUEST1A,
        LT_GUEST1B,
        LT_GUEST2,
        LT_GONLY1,
        LT_VSONLY,
        LT_IDENT,
        LT_GONLY2
      };
    else kinds = {LT_HOST0, LT_HOST1, LT_GUEST1A};

    // mappings, a few of them bad
    for (int n = 0; n < 160; n++) begin
      int ltag = kinds[$urandom_range(kinds.size()-1)];
      int vs = $urandom_range(SIZE_512G);
      int gs = $urandom_range(SIZE_512G);
      target_t t;
      if ($urandom_range(3) != 0 && vs > SIZE_2M) vs = $urandom_range(SIZE_2M);
      if ($urandom_range(3) != 0 && gs > SIZE_2M) gs = $urandom_range(SIZE_2M);
      t = add_mapping(ltag, vs, gs);
      if ($urandom_range(15) == 0 && t.vs_leaf != 0) edit_pte(t.vs_leaf, 0, 0, PTE_R);
      if ($urandom_range(15) == 0 && t.g_leaf != 0) edit_pte(t.g_leaf, 0, PTE_U, 0);
      if ($urandom_range(31) == 0 && t.vs_leaf != 0) bad_read[t.vs_leaf] = 1'b1;
      targets.push_back(t);
    end

    rd_ready_pct = 70;
    fill_ready_pct = 75;
    extra_latency = 40;
    reorder = 1;
    ws_pct = 80;
    while (issued < walks_total) begin
      @(posedge clk);
      if (start_q.size() < 4) begin
        target_t t = targets[$urandom_range(targets.size()-1)];
        u64 vpn = t.vpn;
        if ($urandom_range(7) == 0) vpn = vpn ^ u64'($urandom_range(3));
        start_q.push_back('{t.ltag, vpn});
        issued++;
      end

      // Marks and retirement-like clears. Marks come rarely enough for a cold
      // two-stage walk (about 4,000 cycles) to finish between two of them.
      if ($urandom_range(1999) == 0) begin
        logic [NLTAG-1:0] m = NLTAG'(1) << kinds[$urandom_range(kinds.size()-1)];
        pulse_controls(m, $urandom_range(1) ? m : '0, 0, 0, 0, 0);
      end else if ($urandom_range(1999) == 0) begin
        // edit a leaf, with the marks and clears a shootdown would bring
        target_t t = targets[$urandom_range(targets.size()-1)];
        logic [NLTAG-1:0] m = NLTAG'(1) << t.ltag;
        bit g_edit = t.g_leaf != 0 && $urandom_range(1);
        if (g_edit) begin
          for (int l = 0; l < NLTAG; l++)
          if (keys[l].virt && keys[l].gmode && keys[l].vmid == keys[t.ltag].vmid) m[l] = 1'b1;
          edit_pte(t.g_leaf, 0, 0, u64'(1) << (10 + 27));
        end else if (t.vs_leaf != 0) begin
          edit_pte(t.vs_leaf, 0, 0, u64'(1) << (10 + 30));
        end
        edits++;
        pulse_controls(m, m, 0, g_edit, 1, keys[t.ltag].vmid);
      end else if ($urandom_range(999) < 2) begin
        // a tag retires for a while
        int l = kinds[$urandom_range(kinds.size()-1)];
        ltag_active[l] <= 1'b0;
        pulse_controls('0, NLTAG'(1) << l, 0, 0, 0, 0);
        repeat ($urandom_range(400)) @(posedge clk);
        ltag_active[l] <= 1'b1;
      end else if ($urandom_range(9999) < 3) begin
        clear_caches();
      end
    end
    wait_idle();
    $display("stress %0d: %0d walks, %0d reads, %0d edits, %0d dropped returns", seed, walks_total,
             total_reads, edits, seen_drop);
  endtask

  // Walk caches alone against models of their contents. With small key
  // pools nothing is ever evicted and every answer is exact. With large pools
  // a hit must still return what was inserted for the key that hit.
  typedef struct {
    int ltag;
    int level;
    u64 prefix;
    u64 ppn;
  } vs_entry_t;

  typedef struct {
    int vmid;
    u64 base;
    int size;
    u64 ppn;
    int perm;
  } g_entry_t;

  vs_entry_t vs_model[$];
  g_entry_t g_model[$];
  bit cache_exact;
  int cache_hits;
  int g_hits;
  u64 vpn_pool[$];
  u64 gpn_pool[$];

  function automatic u64 vs_prefix(u64 vpn, int level);
    return (vpn & low_bits(36)) >> (9 * (level + 1));
  endfunction

  function automatic u64 g_mask(int size);
    return low_bits(size_shift(size) - 12);
  endfunction

  always @(posedge clk) begin
    if (cache_mode) begin
      u64 v;
      u64 g;
      int size;
      v = vpn_pool[$urandom_range(vpn_pool.size()-1)];
      g = gpn_pool[$urandom_range(gpn_pool.size()-1)];
      size = $urandom_range(SIZE_512G);
      direct_vsc_lk_ltag <= `ABT_LTAG_W'($urandom_range(3));
      direct_vsc_lk_vpn <= 36'(vpn_pool[$urandom_range(vpn_pool.size()-1)] ^ $urandom_range(511));
      direct_vsc_ins_valid <= $urandom_range(99) < 30;
      direct_vsc_ins_ltag <= `ABT_LTAG_W'($urandom_range(3));
      direct_vsc_ins_level <= 2'($urandom_range(2));
      direct_vsc_ins_vpn <= 36'(v ^ $urandom_range(511));
      direct_vsc_ins_ppn <= {$urandom, $urandom};
      direct_gc_lk_vmid <= `ABT_VMID_W'(1 + $urandom_range(1));
      direct_gc_lk_gpn <= 38'(gpn_pool[$urandom_range(gpn_pool.size()-1)] ^ $urandom_range(15));
      direct_gc_ins_valid <= $urandom_range(99) < 30;
      direct_gc_ins_vmid <= `ABT_VMID_W'(1 + $urandom_range(1));
      direct_gc_ins_gpn <= 38'(g ^ $urandom_range(15));
      direct_gc_ins_size <= 3'(size);
      direct_gc_ins_ppn <= {$urandom, $urandom};
      direct_gc_ins_perm <= 6'($urandom);
      direct_gc_clr_gpa_en <= $urandom_range(1);
      direct_gc_clr_gpn <= 38'(gpn_pool[$urandom_range(gpn_pool.size()-1)] ^ $urandom_range(255));
      direct_vsc_clr_mask <= $urandom_range(49) == 0 ? NLTAG'(1) << $urandom_range(3) : '0;
      direct_vsc_clr_all <= $urandom_range(499) == 0;
      direct_gc_clr_valid <= $urandom_range(39) == 0;
      direct_gc_clr_vmid_en <= $urandom_range(3) != 0;
      direct_gc_clr_vmid <= `ABT_VMID_W'(1 + $urandom_range(1));
    end
  end

  always @(negedge clk) begin
    if (cache_mode && rst_n) begin
      check_vs_cache();
      if (GSTAGE_EN != 0) check_g_cache();
      update_cache_models();
    end
  end

  task automatic check_vs_cache();
    int best = -1;
    int found = -1;
    foreach (vs_model[n]) begin
      vs_entry_t e = vs_model[n];
      if (e.ltag == int'(direct_vsc_lk_ltag) && e.prefix == vs_prefix(
              direct_vsc_lk_vpn, e.level
          )) begin
        if (best < 0 || e.level < vs_model[best].level) best = n;
        if (vsc_lk_hit && e.level == int'(vsc_lk_level)) found = n;
      end
    end
    if (vsc_lk_hit) cache_hits++;
    if (cache_exact) begin
      if (vsc_lk_hit != (best >= 0)) fail($sformatf("VS cache hit %0d", vsc_lk_hit));
      else if (best >= 0 && (int'(vsc_lk_level) != vs_model[best].level ||
                              u64'(vsc_lk_ppn) != vs_model[best].ppn))
        fail("VS cache answer");
    end else if (vsc_lk_hit && (found < 0 || u64'(vsc_lk_ppn) != vs_model[found].ppn)) begin
      fail("VS cache answer not inserted");
    end
  endtask

  task automatic check_g_cache();
    int found = -1;
    foreach (g_model[n]) begin
      g_entry_t e = g_model[n];
      if (e.vmid == int'(direct_gc_lk_vmid) && e.base == (direct_gc_lk_gpn & ~g_mask(e.size)))
        found = n;
    end
    if (gc_lk_hit) g_hits++;
    if ((cache_exact || gc_lk_hit) && gc_lk_hit != (found >= 0)) begin
      fail($sformatf("G cache hit %0d", gc_lk_hit));
    end else if (gc_lk_hit) begin
      g_entry_t e = g_model[found];
      if (u64'(gc_lk_ppn) != ((e.ppn & ~g_mask(
              e.size
          )) | (direct_gc_lk_gpn & g_mask(
              e.size
          ))) || int'(gc_lk_size) != e.size || int'(gc_lk_perm) != e.perm)
        fail("G cache answer");
    end
  endtask

  task automatic update_cache_models();
    // clears
    for (int n = vs_model.size() - 1; n >= 0; n--)
      if (direct_vsc_clr_all || direct_vsc_clr_mask[vs_model[n].ltag]) vs_model.delete(n);
    if (direct_gc_clr_valid) begin
      for (int n = g_model.size() - 1; n >= 0; n--) begin
        g_entry_t e = g_model[n];
        if ((!direct_gc_clr_vmid_en || e.vmid == int'(direct_gc_clr_vmid)) &&
            (!direct_gc_clr_gpa_en || e.base == (direct_gc_clr_gpn & ~g_mask(
                e.size
            ))))
          g_model.delete(n);
      end
    end

    // insertions lose against a same-cycle clear of their tag or VMID
    if (direct_vsc_ins_valid && !direct_vsc_clr_all && !direct_vsc_clr_mask[direct_vsc_ins_ltag]) begin
      vs_entry_t e;
      e.ltag = direct_vsc_ins_ltag;
      e.level = direct_vsc_ins_level;
      e.prefix = vs_prefix(direct_vsc_ins_vpn, e.level);
      e.ppn = direct_vsc_ins_ppn;
      for (int n = vs_model.size() - 1; n >= 0; n--)
      if (vs_model[n].ltag == e.ltag && vs_model[n].level == e.level &&
            vs_model[n].prefix == e.prefix)
        vs_model.delete(n);
      vs_model.push_back(e);
    end
    if (GSTAGE_EN != 0 && direct_gc_ins_valid &&
        !(direct_gc_clr_valid && (!direct_gc_clr_vmid_en || direct_gc_clr_vmid == direct_gc_ins_vmid))) begin
      g_entry_t e;
      e.vmid = direct_gc_ins_vmid;
      e.size = direct_gc_ins_size;
      e.base = direct_gc_ins_gpn & ~g_mask(e.size);
      e.ppn  = direct_gc_ins_ppn & ~g_mask(e.size);
      e.perm = direct_gc_ins_perm;
      for (int n = g_model.size() - 1; n >= 0; n--) begin
        u64 mask = g_mask(g_model[n].size) | g_mask(e.size);
        if (g_model[n].vmid == e.vmid && (g_model[n].base & ~mask) == (e.base & ~mask))
          g_model.delete(n);
      end
      g_model.push_back(e);
    end
  endtask

  task automatic test_caches(bit exact, int cycles);
    vpn_pool.delete();
    gpn_pool.delete();
    vs_model.delete();
    g_model.delete();
    cache_exact = exact;
    cache_hits = 0;
    g_hits = 0;
    // a handful of VAs and GPAs sharing upper bits, so levels and sizes nest
    for (int n = 0; n < (exact ? 5 : 40); n++) begin
      vpn_pool.push_back((u64'($urandom_range(3)) << 27) | (u64'($urandom_range(3
                         )) << 18) | (u64'($urandom_range(exact ? 1 : 63)) << 9));
    end
    for (int n = 0; n < (exact ? 3 : 60); n++) begin
      gpn_pool.push_back((u64'($urandom_range(1)) << 27) | (u64'($urandom_range(1
                         )) << 18) | (u64'($urandom_range(exact ? 0 : 255
                         )) << 9) | (u64'($urandom_range(1)) << 4));
    end
    idle_controls();
    reset_dut(2);
    @(posedge clk);
    cache_mode = 1'b1;
    repeat (cycles) @(posedge clk);
    #1 cache_mode = 1'b0;
    clear_caches();
    $display("cache test, %s: %0d VS-cache hits, %0d G-cache hits", exact ? "exact" : "overflow",
             cache_hits, g_hits);
    if (cache_hits < cycles / 10 || (GSTAGE_EN != 0 && g_hits < cycles / 10))
      fail("cache test made too few hits");
  endtask

  // reset with walks in flight, then walk again at once
  task automatic test_reset_in_traffic();
    walk_rec_t rec;
    target_t   t;
    for (int n = 0; n < 16; n++) begin
      t = targets[$urandom_range(targets.size()-1)];
      start_q.push_back('{t.ltag, t.vpn});
    end
    repeat (200) @(posedge clk);
    reset_dut(3);
    default_knobs();

    // a start in the very first cycle out of reset
    t = add_mapping(LT_HOST0, SIZE_4K, SIZE_4K);
    start_q.push_back('{t.ltag, t.vpn});
    @(posedge clk);
    @(negedge clk);
    if (!(ws_valid && ws_ready && rst_n)) fail("no start in the first cycle after reset");
    wait_idle();
    rec = done_q.pop_front();
    expect_value("reads after reset", rec.reads, 4);
  endtask

  // Sequence

  task automatic run(string what, int errors_before);
    if (errors == errors_before) $display("CHECK PASS %s", what);
    else $display("CHECK FAIL %s", what);
  endtask

  initial begin
    int errors_before;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    default_knobs();
    idle_controls();
    build_world();
    reset_dut();

    errors_before = errors;
    test_page_sizes();
    run("page sizes", errors_before);

    errors_before = errors;
    test_read_counts();
    run("read counts and warm latency", errors_before);

    errors_before = errors;
    test_faults();
    run("faults", errors_before);

    errors_before = errors;
    test_restart();
    run("restart marks", errors_before);

    errors_before = errors;
    test_caches(1, 20000);
    test_caches(0, 20000);
    run("walk caches against a model", errors_before);

    errors_before = errors;
    test_stress(15000, seed);
    run("sixteen contexts, random", errors_before);

    errors_before = errors;
    test_reset_in_traffic();
    run("reset in traffic", errors_before);
    default_knobs();

    // coverage of the result kinds
    if (seen_fault[FAULT_PAGE][0] == 0 || seen_fault[FAULT_ACCESS][0] == 0) fail("fault kinds");
    if (GSTAGE_EN != 0 &&
        (seen_fault[FAULT_GUEST][0] == 0 || seen_fault[FAULT_GUEST][1] == 0 || seen_split == 0))
      fail("guest faults or splits not seen");
    for (int s = SIZE_4K; s <= SIZE_512G; s++) if (seen_size[s] == 0) fail("page size not seen");
    if (seen_drop == 0) fail("no return was dropped by a mark");

    $display("%0d walks checked, %0d errors", checked, errors);
    if (errors == 0) begin
      $display("TEST PASS %s", NAME);
      $finish;
    end else begin
      $display("TEST FAIL %s: %0d errors", NAME, errors);
      $fatal(1);
    end
  end

  // global watchdog
  initial begin
    #(10 * 3_000_000);
    $display("TEST FAIL %s: watchdog", NAME);
    $fatal(1);
  end

endmodule
