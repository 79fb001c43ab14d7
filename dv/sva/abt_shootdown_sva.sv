`include "abt_defs.vh"

// Assertions for the shootdown engine
/* verilator lint_off UNUSEDSIGNAL */
// The checker reads only the command fields that it checks.
module abt_shootdown_sva (
    input wire clk,
    input wire rst_n,
    input wire [`ABT_NCORE-1:0] fn_valid,
    input wire [`ABT_NCORE-1:0] fn_ready,
    input wire [`ABT_NCORE*`ABT_CMD_W-1:0] fn_cmd,
    input wire [`ABT_NCORE-1:0] fn_done,
    input wire gq_valid,
    input wire gq_ready,
    input wire [`ABT_CMD_W-1:0] gq_cmd,
    input wire gq_done,
    input wire lr_valid,
    input wire lr_ready,
    input wire [`ABT_CMD_W-1:0] lr_cmd,
    input wire lr_done,
    input wire ls_valid,
    input wire ls_ready,
    input wire [`ABT_CMD_W-1:0] ls_cmd,
    input wire rt_valid,
    input wire [`ABT_NLTAG-1:0] rt_mask,
    input wire flush_swept,
    input wire rs_valid,
    input wire [`ABT_NLTAG-1:0] rs_mask,
    input wire [`ABT_NLTAG-1:0] prot_mask,
    input wire [`ABT_NLTAG-1:0] vsc_clr_mask,
    input wire flush_all,
    input wire [`ABT_NSLICE-1:0] prb_valid,
    input wire [`ABT_NSLICE-1:0] prb_ready,
    input wire [`ABT_NLTAG-1:0] prb_mask,
    input wire [`ABT_VPN_W-1:0] prb_vpn,
    input wire [2:0] prb_pages,
    input wire l1_inv_valid,
    input wire [`ABT_NCORE-1:0] l1_inv_mask,
    input wire [`ABT_CMD_W-1:0] l1_inv_cmd,
    input wire busy,
    input wire [`ABT_CMD_W-1:0] cur_cmd_reg,
    input wire scope,
    input wire [`ABT_NLTAG-1:0] cur_cover_reg,
    input wire [`ABT_NLTAG-1:0] ltag_active,
    input wire [`ABT_NLTAG-1:0] ent_virt,
    input wire [`ABT_NLTAG*`ABT_VMID_W-1:0] ent_vmid,
    input wire [`ABT_NLTAG*`ABT_ASID_W-1:0] ent_asid,
    input wire [`ABT_NLTAG-1:0] ent_split,
    input wire split_valid,
    input wire [`ABT_LTAG_W-1:0] split_ltag,
    input wire [`ABT_NSLICE-1:0] prb_done
);

  localparam integer NCORE = `ABT_NCORE;
  localparam integer CMD_W = `ABT_CMD_W;
  localparam integer BOUND = 40;
  localparam integer FLUSH_BOUND = 200;

  wire [NCORE-1:0] fn_take = fn_valid & fn_ready;
  wire gq_take = gq_valid & gq_ready;
  wire lr_take = lr_valid & lr_ready;
  wire any_take = |fn_take | gq_take | lr_take;
  wire any_done = |fn_done | gq_done | lr_done;
  wire [CMD_W-1:0] take_cmd;

  reg [CMD_W-1:0] take_cmd_mux;
  integer i;
  always @(*) begin
    take_cmd_mux = lr_take ? lr_cmd : gq_take ? gq_cmd : {CMD_W{1'b0}};
    for (i = 0; i < NCORE; i = i + 1) begin
      if (fn_take[i]) take_cmd_mux = fn_cmd[i*CMD_W+:CMD_W];
    end
  end
  assign take_cmd = take_cmd_mux;
  wire take_flush = take_cmd[`ABT_CMD_STAGE_R] == `ABT_STAGE_ALL;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Source handshakes. Sampled functions stay out of the generate loops
  // (Verilator 5.052 evaluates some of them wrongly there), so the loops
  // compare against registered copies.
  logic [NCORE-1:0] fn_wait_q;
  logic [NCORE*CMD_W-1:0] fn_cmd_q;
  logic [`ABT_NSLICE-1:0] prb_wait_q;
  logic [`ABT_NLTAG-1:0] prb_mask_q;
  logic [`ABT_VPN_W-1:0] prb_vpn_q;
  logic [2:0] prb_pages_q;

  always_ff @(posedge clk) begin
    fn_wait_q   <= rst_n ? fn_valid & ~fn_ready : '0;
    fn_cmd_q    <= fn_cmd;
    prb_wait_q  <= rst_n ? prb_valid & ~prb_ready : '0;
    prb_mask_q  <= prb_mask;
    prb_vpn_q   <= prb_vpn;
    prb_pages_q <= prb_pages;
  end

  genvar c;
  generate
    for (c = 0; c < NCORE; c = c + 1) begin : g_core
      a_fn_ready_valid :
      assert property (fn_ready[c] |-> fn_valid[c]);
      a_fn_hold :
      assert property (fn_wait_q[c] |-> fn_valid[c] &&
          fn_cmd[c*CMD_W+:CMD_W] == fn_cmd_q[c*CMD_W+:CMD_W]);
      a_fn_done_once :
      assert property (fn_take[c] |=> !fn_take[c] until_with fn_done[c]);
    end
  endgenerate

  a_gq_ready_valid :
  assert property (gq_ready |-> gq_valid);
  a_lr_ready_valid :
  assert property (lr_ready |-> lr_valid);
  a_gq_hold :
  assert property (gq_valid && !gq_ready |=> gq_valid && $stable(gq_cmd));
  a_lr_hold :
  assert property (lr_valid && !lr_ready |=> lr_valid && $stable(lr_cmd));
  a_one_take :
  assert property ($onehot0({fn_take, gq_take, lr_take}));
  a_ls_with_gq :
  assert property (ls_valid == gq_take);
  a_ls_ready :
  assert property (ls_valid |-> ls_ready && ls_cmd == gq_cmd);

  // Link commands go first
  a_link_first :
  assert property (lr_valid && $past(lr_valid) && $past(lr_valid, 2) && any_take |-> lr_take);

  // Scope follows the handshake
  a_scope_after_take :
  assert property (any_take |=> rs_valid);
  a_scope_only_after_take :
  assert property (rs_valid |-> $past(any_take));
  a_retire_in_scope :
  assert property (rt_valid |-> rs_valid);
  a_clear_in_scope :
  assert property (!rs_valid |-> vsc_clr_mask == '0 && rs_mask == '0);
  a_prot_clear :
  assert property (rs_valid |-> (rs_mask & $past(prot_mask)) == '0);
  a_flush_all :
  assert property (flush_all |-> rt_valid && rt_mask == '1 && rs_mask == '1);

  // The three masks come from one register, which must match the decode of
  // the scope state and the command's cover in every cycle, reset included.
  a_masks_registered :
  assert property (@(posedge clk) disable iff (1'b0) rs_mask == (scope ? cur_cover_reg : '0) &&
      rt_mask == rs_mask && vsc_clr_mask == rs_mask);

  // One command at a time, finished within its bound
  a_busy_no_take :
  assert property (any_take |-> !busy || any_done);
  a_one_done :
  assert property ($onehot0({fn_done, gq_done, lr_done}));
  a_bound :
  assert property (any_take && !take_flush |-> ##[1:BOUND] any_done);
  a_flush_bound :
  assert property (any_take && take_flush |-> ##[1:FLUSH_BOUND] any_done);
  a_flush_swept :
  assert property (flush_swept |-> any_done && cur_cmd_reg[`ABT_CMD_STAGE_R] == `ABT_STAGE_ALL);

  // Probes
  genvar s;
  generate
    for (s = 0; s < `ABT_NSLICE; s = s + 1) begin : g_slice
      a_prb_hold :
      assert property (prb_wait_q[s] |-> prb_valid[s] && prb_mask == prb_mask_q &&
          prb_vpn == prb_vpn_q && prb_pages == prb_pages_q);
    end
  endgenerate

  // L1 broadcast
  a_l1_valid :
  assert property (l1_inv_valid == (gq_done || lr_done));
  a_l1_mask :
  assert property (l1_inv_valid |-> l1_inv_mask == '1);
  a_l1_widen :
  assert property (l1_inv_valid && l1_inv_cmd[`ABT_CMD_STAGE_R] ==
  `ABT_STAGE_VS
  |-> !l1_inv_cmd[`ABT_CMD_ADDR_EN]);

  // Scope, completion and drain of each command, against a reference scope
  localparam integer NTAG = `ABT_NLTAG;
  localparam integer ASID_W = `ABT_ASID_W;
  localparam integer VMID_W = `ABT_VMID_W;
  wire [NCORE+1:0] take_vec = {lr_take, gq_take, fn_take};
  wire [NCORE+1:0] done_vec = {lr_done, gq_done, fn_done};

  // Command in the engine, captured at its handshake
  logic [NCORE+1:0] open_src;
  logic [CMD_W-1:0] open_cmd;
  logic [`ABT_NSLICE-1:0] answered;
  logic retired;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_src <= '0;
      answered <= '0;
      retired  <= 1'b0;
    end else if (any_take) begin
      open_src <= take_vec;
      answered <= '0;
      retired  <= 1'b0;
      for (int k = 0; k < NCORE; k++) if (take_vec[k]) open_cmd <= fn_cmd[k*CMD_W+:CMD_W];
      if (take_vec[NCORE]) open_cmd <= gq_cmd;
      if (take_vec[NCORE+1]) open_cmd <= lr_cmd;
    end else begin
      if (any_done) open_src <= '0;
      answered <= answered | prb_done;
      if (rt_valid) retired <= 1'b1;
    end
  end

  // Reference scope of a command against the map entries of this cycle
  function automatic logic [NTAG-1:0] cover_of(logic [CMD_W-1:0] cmd);
    for (int t = 0; t < NTAG; t++) begin
      automatic logic asid_ok = !cmd[`ABT_CMD_ASID_EN] ||
          ent_asid[t*ASID_W+:ASID_W] == cmd[`ABT_CMD_ASID_R];
      automatic logic vmid_ok = !cmd[`ABT_CMD_VMID_EN] ||
          ent_vmid[t*VMID_W+:VMID_W] == cmd[`ABT_CMD_VMID_R];
      case (cmd[`ABT_CMD_STAGE_R])
        `ABT_STAGE_HOST: cover_of[t] = !ent_virt[t] && asid_ok;
        `ABT_STAGE_VS: cover_of[t] = ent_virt[t] && vmid_ok && asid_ok;
        `ABT_STAGE_G: cover_of[t] = ent_virt[t] && vmid_ok;
        default: cover_of[t] = 1'b1;
      endcase
    end
  endfunction

  wire [1:0] stage = open_cmd[`ABT_CMD_STAGE_R];
  logic [NTAG-1:0] ref_cover;
  logic ref_split;
  logic ref_retire;

  always_comb begin
    ref_cover = cover_of(open_cmd);
    ref_split = 1'b0;
    for (int t = 0; t < NTAG; t++) begin
      if (ref_cover[t] && (ent_split[t] || (split_valid && split_ltag == t[`ABT_LTAG_W-1:0]))) begin
        ref_split = 1'b1;
      end
    end
    ref_retire = stage == `ABT_STAGE_ALL || stage == `ABT_STAGE_G ||
        !open_cmd[`ABT_CMD_ADDR_EN] || open_cmd[`ABT_CMD_PAGES_R] > `ABT_PROBE_PAGES - 1 ||
        (stage == `ABT_STAGE_VS && ref_split);
  end

  // A tag active from the handshake on keeps its entry, so the scope must
  // hold it when it matches, including a tag handed out in the cycle before
  // the handshake.
  logic [NTAG-1:0] active_q;
  wire [NTAG-1:0] start_fresh;
  logic [NTAG-1:0] start_window_q;
  int window_starts;
  int window_tags;
  int scope_cycle_tags;

  always_ff @(posedge clk) begin
    active_q <= rst_n ? ltag_active : '0;
    start_window_q <= any_take ? start_fresh & cover_of(take_cmd) : '0;
  end

  assign start_fresh = ltag_active & ~active_q;
  wire [NTAG-1:0] kept = ltag_active & active_q;

  a_scope_start_window :
  assert property (rs_valid |-> (start_window_q & ~rs_mask) == '0)
  else $error("shootdown: tag handed out just before the start is missing from the scope");

  // How often the tests reach the window: tags handed out in the cycle before
  // a start, and tags handed out in the scope cycle itself, which have no
  // holder yet and stay out of the scope
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_starts <= 0;
      window_tags <= 0;
      scope_cycle_tags <= 0;
    end else if (rs_valid) begin
      window_starts <= window_starts + int'(start_window_q != '0);
      window_tags <= window_tags + $countones(start_window_q);
      scope_cycle_tags <= scope_cycle_tags + $countones(ltag_active & ~active_q & ref_cover);
    end
  end

  final begin
    $display("FIGURE shootdown_window_starts=%0d", window_starts);
    $display("FIGURE shootdown_window_tags=%0d", window_tags);
    $display("FIGURE shootdown_scope_cycle_tags=%0d", scope_cycle_tags);
  end

  a_scope_marks :
  assert property (rs_valid |-> ((rs_mask ^ ref_cover) & kept) == '0 &&
      ((rt_mask ^ ref_cover) & kept) == '0 && ((vsc_clr_mask ^ ref_cover) & kept) == '0);
  a_scope_retire :
  assert property (rs_valid && ref_retire |-> rt_valid);

  // Completion goes to the source that started, after every probe answer
  // and the drain.
  a_done_to_source :
  assert property (any_done |-> done_vec == open_src);
  a_done_after_probes :
  assert property (any_done |-> retired || &answered);
  a_done_after_drain :
  assert property (any_done |-> $past(!rs_valid && prb_done == '0) &&
      $past(!rs_valid && prb_done == '0, 2));
  a_probe_only_open :
  assert property (prb_valid != '0 |-> open_src != '0 && !retired);

  // Twins of the formal job: a start only when the engine is free, the
  // flush outcome, retirement only for the scope or a VS tag split by the
  // start cycle, no probe in the scope cycle, and nothing taken, started or
  // finished in reset.
  logic [NTAG-1:0] split_seen_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NTAG; t++) begin
      split_seen_q[t] <= ent_split[t] || (split_valid && split_ltag == t[`ABT_LTAG_W-1:0]);
    end
  end

  a_take_when_free :
  assert property (any_take |-> open_src == '0 || any_done);
  a_flush_scope :
  assert property (rs_valid |-> flush_all == (stage == `ABT_STAGE_ALL));
  a_flush_done_swept :
  assert property (any_done && stage == `ABT_STAGE_ALL |-> flush_swept);
  a_retire_only_scope :
  assert property (rt_valid |-> ref_retire || (stage == `ABT_STAGE_VS && (rt_mask & split_seen_q) != '0));

  // The retire decision is registered in the start cycle, so no walk may
  // report a split for a covered tag in the scope cycle.
  a_no_split_in_scope :
  assert property (rs_valid && split_valid |-> !rs_mask[split_ltag]);
  a_probe_after_scope :
  assert property (prb_valid != '0 |-> !rs_valid);
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> fn_ready == '0 && !gq_ready &&
      !lr_ready && !any_done && prb_valid == '0 && !rs_valid && !rt_valid);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind abt_shootdown abt_shootdown_sva u_shootdown_sva (.*);

