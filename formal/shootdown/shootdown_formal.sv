`include "abt_defs.vh"

// abt_shootdown with sources that hold their commands, slices that take and
// finish a probe within a few cycles, a walker that reports no split for a
// tag marked in the same cycle, and a tag map that behaves as the ltag_map
// proof shows: an entry changes only while its tag is FREE or leaves FREE, a
// tag that leaves FREE is ACTIVE unless the engine retires it, and a split
// flag rises only after a report for its tag
module shootdown_formal (
    input wire clk,
    input wire rst_n,
    input wire [`ABT_NCORE-1:0] fn_valid,
    input wire [`ABT_NCORE*`ABT_CMD_W-1:0] fn_cmd,
    input wire gq_valid,
    input wire [`ABT_CMD_W-1:0] gq_cmd,
    input wire lr_valid,
    input wire [`ABT_CMD_W-1:0] lr_cmd,
    input wire ls_ready,
    input wire [`ABT_NLTAG-1:0] ltag_active,
    input wire [`ABT_NLTAG-1:0] ltag_free,
    input wire [`ABT_NLTAG-1:0] ent_virt,
    input wire [`ABT_NLTAG*`ABT_VMID_W-1:0] ent_vmid,
    input wire [`ABT_NLTAG*`ABT_ASID_W-1:0] ent_asid,
    input wire [`ABT_NLTAG-1:0] ent_split,
    input wire split_valid,
    input wire [`ABT_LTAG_W-1:0] split_ltag,
    input wire [`ABT_NLTAG-1:0] prot_mask,
    input wire [`ABT_NSLICE-1:0] prb_ready,
    input wire [`ABT_NSLICE-1:0] prb_done
);

  localparam integer NCORE = `ABT_NCORE;
  localparam integer NTAG = `ABT_NLTAG;
  localparam integer NSLICE = `ABT_NSLICE;
  localparam integer CMD_W = `ABT_CMD_W;
  localparam integer ASID_W = `ABT_ASID_W;
  localparam integer VMID_W = `ABT_VMID_W;

  // Acknowledge bounds of the specification, and what the slices are
  // allowed here: a probe is taken within PROBE_TAKE cycles of being
  // offered and answered within PROBE_ANSWER cycles of being taken.
  localparam integer BOUND = 40;
  localparam integer FLUSH_BOUND = 200;
  localparam integer PROBE_TAKE = 3;
  localparam integer PROBE_ANSWER = 4;
  localparam integer DRAIN = 3;

  wire [NCORE-1:0] fn_ready;
  wire [NCORE-1:0] fn_done;
  wire gq_ready;
  wire gq_done;
  wire lr_ready;
  wire lr_done;
  wire ls_valid;
  wire [CMD_W-1:0] ls_cmd;
  wire rt_valid;
  wire [NTAG-1:0] rt_mask;
  wire flush_swept;
  wire rs_valid;
  wire [NTAG-1:0] rs_mask;
  wire [NTAG-1:0] vsc_clr_mask;
  wire gc_clr_valid;
  wire gc_clr_vmid_en;
  wire [VMID_W-1:0] gc_clr_vmid;
  wire gc_clr_gpa_en;
  wire [`ABT_GPPN_W-1:0] gc_clr_gpn;
  wire flush_all;
  wire [NSLICE-1:0] prb_valid;
  wire [NTAG-1:0] prb_mask;
  wire [`ABT_VPN_W-1:0] prb_vpn;
  wire [2:0] prb_pages;
  wire l1_inv_valid;
  wire [NCORE-1:0] l1_inv_mask;
  wire [CMD_W-1:0] l1_inv_cmd;
  wire busy;

  abt_shootdown dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_valid(fn_valid),
      .fn_ready(fn_ready),
      .fn_cmd(fn_cmd),
      .fn_done(fn_done),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_cmd(gq_cmd),
      .gq_done(gq_done),
      .lr_valid(lr_valid),
      .lr_ready(lr_ready),
      .lr_cmd(lr_cmd),
      .lr_done(lr_done),
      .ls_valid(ls_valid),
      .ls_ready(ls_ready),
      .ls_cmd(ls_cmd),
      .ltag_active(ltag_active),
      .ent_virt(ent_virt),
      .ent_vmid(ent_vmid),
      .ent_asid(ent_asid),
      .ent_split(ent_split),
      .split_valid(split_valid),
      .split_ltag(split_ltag),
      .rt_valid(rt_valid),
      .rt_mask(rt_mask),
      .flush_swept(flush_swept),
      .rs_valid(rs_valid),
      .rs_mask(rs_mask),
      .prot_mask(prot_mask),
      .vsc_clr_mask(vsc_clr_mask),
      .gc_clr_valid(gc_clr_valid),
      .gc_clr_vmid_en(gc_clr_vmid_en),
      .gc_clr_vmid(gc_clr_vmid),
      .gc_clr_gpa_en(gc_clr_gpa_en),
      .gc_clr_gpn(gc_clr_gpn),
      .flush_all(flush_all),
      .prb_valid(prb_valid),
      .prb_ready(prb_ready),
      .prb_mask(prb_mask),
      .prb_vpn(prb_vpn),
      .prb_pages(prb_pages),
      .prb_done(prb_done),
      .l1_inv_valid(l1_inv_valid),
      .l1_inv_mask(l1_inv_mask),
      .l1_inv_cmd(l1_inv_cmd),
      .busy(busy)
  );

  integer i;
  integer t;

  // Handshakes and completions
  wire [NCORE-1:0] fn_take = fn_valid & fn_ready;
  wire gq_take = gq_valid && gq_ready;
  wire lr_take = lr_valid && lr_ready;
  wire [NCORE+1:0] take_vec = {lr_take, gq_take, fn_take};
  wire [NCORE+1:0] done_vec = {lr_done, gq_done, fn_done};
  wire take = |take_vec;
  wire complete = |done_vec;

  reg [CMD_W-1:0] take_cmd;
  always @(*) begin
    take_cmd = {CMD_W{1'b0}};
    for (i = 0; i < NCORE; i = i + 1) if (fn_take[i]) take_cmd = fn_cmd[i*CMD_W+:CMD_W];
    if (gq_take) take_cmd = gq_cmd;
    if (lr_take) take_cmd = lr_cmd;
  end

  // Command in the engine, by the handshakes
  reg open_reg;
  reg [NCORE+1:0] open_src_reg;
  reg [CMD_W-1:0] open_cmd_reg;
  reg [7:0] age_reg;
  reg past_take;
  reg [NTAG-1:0] free_seen_reg;
  reg [NTAG-1:0] free_since_reg;
  reg [NTAG-1:0] past_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      open_src_reg <= {(NCORE + 2) {1'b0}};
      age_reg <= 8'd0;
      past_take <= 1'b0;
    end else begin
      past_take <= take;
      if (take) begin
        open_reg <= 1'b1;
        open_src_reg <= take_vec;
        age_reg <= 8'd1;
      end else if (complete) begin
        open_reg <= 1'b0;
        open_src_reg <= {(NCORE + 2) {1'b0}};
      end else if (open_reg && age_reg != 8'hff) begin
        age_reg <= age_reg + 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) open_cmd_reg <= take_cmd;
    past_free <= ltag_free;
    free_seen_reg <= take ? (ltag_free | past_free) : (free_seen_reg | ltag_free);
    free_since_reg <= take ? ltag_free : (free_since_reg | ltag_free);
  end

  wire [1:0] open_stage = open_cmd_reg[`ABT_CMD_STAGE_R];
  wire open_flush = open_stage == `ABT_STAGE_ALL;

  // Tags that were not FREE from the cycle before the handshake on keep
  // their entry, so the scope of the command is defined for them. Tags handed
  // out in the cycle before the handshake (fresh) have their entry from the
  // start cycle on. The candidate compared their FREE fields, so the engine
  // may cover them beyond the scope, never short of it.
  wire [NTAG-1:0] kept = ~(free_seen_reg | ltag_free);
  wire [NTAG-1:0] entered = ~(free_since_reg | ltag_free);
  wire [NTAG-1:0] fresh = entered & ~kept;

  // Reference scope of the open command against the entries of this cycle
  reg [NTAG-1:0] ref_cover;
  reg ref_split;
  reg [NTAG-1:0] split_now;
  reg ref_retire;
  reg virt_ok;
  reg asid_ok;
  reg vmid_ok;

  always @(*) begin
    ref_split = 1'b0;
    for (t = 0; t < NTAG; t = t + 1) begin
      asid_ok = !open_cmd_reg[`ABT_CMD_ASID_EN] ||
          ent_asid[t*ASID_W+:ASID_W] == open_cmd_reg[`ABT_CMD_ASID_R];
      vmid_ok = !open_cmd_reg[`ABT_CMD_VMID_EN] ||
          ent_vmid[t*VMID_W+:VMID_W] == open_cmd_reg[`ABT_CMD_VMID_R];
      case (open_stage)
        `ABT_STAGE_HOST: ref_cover[t] = !ent_virt[t] && asid_ok;
        `ABT_STAGE_VS: ref_cover[t] = ent_virt[t] && vmid_ok && asid_ok;
        `ABT_STAGE_G: ref_cover[t] = ent_virt[t] && vmid_ok;
        default: ref_cover[t] = 1'b1;
      endcase
      split_now[t] = ent_split[t] || (split_valid && split_ltag == t);
      if (ref_cover[t] && entered[t] && split_now[t]) ref_split = 1'b1;
    end
    ref_retire = open_flush || open_stage == `ABT_STAGE_G || !open_cmd_reg[`ABT_CMD_ADDR_EN] ||
        open_cmd_reg[`ABT_CMD_PAGES_R] > 7 || (open_stage == `ABT_STAGE_VS && ref_split);
  end

  // Probes seen by each slice of the open command
  reg [NSLICE-1:0] offered_reg;
  reg [NSLICE-1:0] in_slice_reg;
  reg [NSLICE-1:0] answered_reg;
  reg [2:0] take_wait_reg[0:NSLICE-1];
  reg [2:0] answer_wait_reg[0:NSLICE-1];
  reg retired_reg;
  reg [2:0] quiet_reg;

  always @(posedge clk) begin
    if (!rst_n || take) begin
      offered_reg  <= {NSLICE{1'b0}};
      in_slice_reg <= {NSLICE{1'b0}};
      answered_reg <= {NSLICE{1'b0}};
      retired_reg  <= 1'b0;
      quiet_reg    <= 3'd0;
      for (i = 0; i < NSLICE; i = i + 1) begin
        take_wait_reg[i]   <= 3'd0;
        answer_wait_reg[i] <= 3'd0;
      end
    end else begin
      offered_reg  <= offered_reg | prb_valid;
      in_slice_reg <= (in_slice_reg | (prb_valid & prb_ready)) & ~prb_done;
      answered_reg <= answered_reg | prb_done;
      if (rt_valid) retired_reg <= 1'b1;
      if (rs_valid || |prb_done) begin
        quiet_reg <= 3'd0;
      end else if (quiet_reg != 3'd7) begin
        quiet_reg <= quiet_reg + 3'd1;
      end
      for (i = 0; i < NSLICE; i = i + 1) begin
        take_wait_reg[i]   <= (prb_valid[i] && !prb_ready[i]) ? take_wait_reg[i] + 3'd1 : 3'd0;
        answer_wait_reg[i] <= (in_slice_reg[i] && !prb_done[i]) ? answer_wait_reg[i] + 3'd1 : 3'd0;
      end
    end
  end

  // Environment
  reg past_valid = 1'b0;
  reg [NCORE-1:0] past_fn_wait;
  reg [NCORE*CMD_W-1:0] past_fn_cmd;
  reg past_gq_wait;
  reg [CMD_W-1:0] past_gq_cmd;
  reg past_lr_wait;
  reg [CMD_W-1:0] past_lr_cmd;
  reg [NTAG-1:0] past_virt;
  reg [NTAG*VMID_W-1:0] past_vmid;
  reg [NTAG*ASID_W-1:0] past_asid;
  reg [NTAG-1:0] past_split;
  reg [NTAG-1:0] past_split_seen;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_fn_wait <= rst_n ? fn_valid & ~fn_ready : {NCORE{1'b0}};
    past_fn_cmd <= fn_cmd;
    past_gq_wait <= rst_n && gq_valid && !gq_ready;
    past_gq_cmd <= gq_cmd;
    past_lr_wait <= rst_n && lr_valid && !lr_ready;
    past_lr_cmd <= lr_cmd;
    past_virt <= ent_virt;
    past_vmid <= ent_vmid;
    past_asid <= ent_asid;
    past_split <= ent_split;
    past_split_seen <= split_now;
  end

  always @(*) begin
    if (!past_valid) assume (!rst_n);

    // sources hold a command until it is taken
    for (i = 0; i < NCORE; i = i + 1) begin
      if (past_valid && past_fn_wait[i]) begin
        assume (fn_valid[i] && fn_cmd[i*CMD_W+:CMD_W] == past_fn_cmd[i*CMD_W+:CMD_W]);
      end
    end
    if (past_valid && past_gq_wait) assume (gq_valid && gq_cmd == past_gq_cmd);
    if (past_valid && past_lr_wait) assume (lr_valid && lr_cmd == past_lr_cmd);

    // tag map, as proved in the ltag_map job
    for (t = 0; t < NTAG; t = t + 1) begin
      if (past_valid && !past_free[t] && !ltag_free[t]) begin
        assume (ent_virt[t] == past_virt[t] &&
                ent_vmid[t*VMID_W+:VMID_W] == past_vmid[t*VMID_W+:VMID_W] &&
                ent_asid[t*ASID_W+:ASID_W] == past_asid[t*ASID_W+:ASID_W]);
      end
      if (past_valid && past_free[t] && !ltag_free[t]) assume (ltag_active[t] || rt_mask[t]);
      assume (!(ltag_free[t] && ltag_active[t]));

      // a split flag is set only by a report in the cycle before
      if (past_valid && ent_split[t] && !past_split[t]) begin
        assume (past_split_seen[t]);
      end
    end

    // a restart mark holds back the walk's result and its split report
    if (rs_valid && split_valid) assume (!rs_mask[split_ltag]);

    // slices take a probe and answer it once, within a few cycles
    for (i = 0; i < NSLICE; i = i + 1) begin
      if (take_wait_reg[i] == PROBE_TAKE - 1) assume (!prb_valid[i] || prb_ready[i]);
      if (prb_done[i]) assume (in_slice_reg[i]);
      if (answer_wait_reg[i] == PROBE_ANSWER - 1 && in_slice_reg[i]) assume (prb_done[i]);
    end
  end

  // Properties
  always @(*) begin
    if (past_valid && rst_n) begin
      // a source is handshaken only in the start cycle: one source, the
      // engine free, and the scope step next
      assert ((take_vec & (take_vec - 1'b1)) == {(NCORE + 2) {1'b0}});
      assert (!take || !open_reg || complete);
      assert (rs_valid == past_take);
      assert (ls_valid == gq_take);
      assert (!ls_valid || ls_cmd == gq_cmd);

      // exactly one completion per start, to the source that started
      assert (!complete || open_reg);
      assert (!complete || done_vec == open_src_reg);

      // acknowledge bounds
      assert (!open_reg || open_flush || age_reg < BOUND);
      assert (!open_reg || age_reg < FLUSH_BOUND);

      // scope step: restart marks and retirement cover the scope
      if (rs_valid) begin
        for (t = 0; t < NTAG; t = t + 1) begin
          if (kept[t]) begin
            assert (rs_mask[t] == ref_cover[t]);
            assert (rt_mask[t] == ref_cover[t]);
            assert (vsc_clr_mask[t] == ref_cover[t]);
          end
          if (fresh[t] && ref_cover[t]) begin
            assert (rs_mask[t] && rt_mask[t] && vsc_clr_mask[t]);
          end
        end
        assert (!ref_retire || rt_valid);
        assert (!rt_valid || ref_retire || (open_stage == `ABT_STAGE_VS && |(rt_mask & past_split_seen)));
        assert (flush_all == open_flush);
        assert (!open_flush || (&rs_mask && &rt_mask));
      end
      assert (rs_valid || (rs_mask == {NTAG{1'b0}} && !rt_valid && !flush_all));

      // probes go to every slice for a command that did not retire, and
      // the acknowledge waits for all of them and then the drain
      assert (prb_valid == {NSLICE{1'b0}} || (open_reg && !retired_reg && !rs_valid));
      if (complete) begin
        assert (retired_reg || (&offered_reg && &answered_reg));
        assert (quiet_reg >= DRAIN - 1);
        assert (flush_swept == open_flush);
        assert (l1_inv_valid == (gq_done || lr_done));
      end
    end
    if (past_valid && !rst_n) begin
      assert (fn_ready == {NCORE{1'b0}} && !gq_ready && !lr_ready);
      assert (!complete);
      assert (prb_valid == {NSLICE{1'b0}} && !rs_valid && !rt_valid);
      assert (rs_mask == {NTAG{1'b0}} && rt_mask == {NTAG{1'b0}} && vsc_clr_mask == {NTAG{1'b0}});
    end
  end

  // Reachability of each path
  always @(*) begin
    if (past_valid && rst_n) begin
      cover (complete && !retired_reg && open_src_reg[0]);
      cover (complete && retired_reg && open_stage == `ABT_STAGE_VS && open_cmd_reg[`ABT_CMD_ADDR_EN]);
      cover (complete && open_flush && lr_done);
      cover (complete && take && gq_take);
      cover (rs_valid && |(fresh & ref_cover));
    end
  end

endmodule
