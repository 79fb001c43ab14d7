`include "abt_defs.vh"

// No stale translation after a shootdown, bound to abt_top. The checker keeps
// a record of every walk, walk result and array fill: the context and page
// it translates and the cycle from which its data was read. In the scope
// cycle of each command it marks the records that the command covers and
// whose data is older. From that cycle on no marked walk may finish and no
// marked result may be answered, and from the cycle after the command's
// completion no core may receive a marked translation.
module abt_nostale_sva #(
    parameter int NCORE  = `ABT_NCORE,
    parameter int NSLICE = `ABT_NSLICE,
    parameter int NTAG   = `ABT_NLTAG,
    parameter int NCTX   = `ABT_NCTX,
    parameter int CMD_W  = `ABT_CMD_W
) (
    input logic clk,
    input logic rst_n,

    // commands
    input logic [NCORE-1:0] fn_valid,
    input logic [NCORE-1:0] fn_ready,
    input logic [NCORE*CMD_W-1:0] fn_cmd,
    input logic [NCORE-1:0] fn_done,
    input logic gq_valid,
    input logic gq_ready,
    input logic [CMD_W-1:0] gq_cmd,
    input logic gq_done,
    input logic lr_valid,
    input logic lr_ready,
    input logic [CMD_W-1:0] lr_cmd,
    input logic lr_done,
    input logic rs_valid,
    input logic [NTAG-1:0] rs_mask,

    // contexts of the local tags
    input logic [NTAG-1:0] ent_virt,
    input logic [NTAG*`ABT_VMID_W-1:0] ent_vmid,
    input logic [NTAG*`ABT_ASID_W-1:0] ent_asid,

    // walks and fills
    input logic ws_valid,
    input logic ws_ready,
    input logic [`ABT_CTX_W-1:0] ws_ctx,
    input logic [`ABT_VPN_W-1:0] ws_vpn,
    input logic [`ABT_LTAG_W-1:0] ws_ltag,
    input logic wd_valid,
    input logic [`ABT_CTX_W-1:0] wd_ctx,
    input logic [`ABT_XL_W-1:0] wd_xlate,
    input logic wd_fill,
    input logic [NSLICE-1:0] fill_done,
    input logic [NSLICE*`ABT_CTX_W-1:0] fill_done_ctx,

    // answers
    input logic [NSLICE-1:0] res_valid,
    input logic [NSLICE-1:0] res_hit,
    input logic [NSLICE*`ABT_CORE_W-1:0] res_core,
    input logic [NSLICE*`ABT_VPN_W-1:0] res_vpn,
    input logic [NSLICE*`ABT_LTAG_W-1:0] res_ltag,
    input logic [NSLICE*`ABT_XL_W-1:0] res_xlate,
    input logic [NCORE-1:0] wr_valid,
    input logic [NCORE-1:0] wr_ack,
    input logic [`ABT_CTX_W-1:0] response_ctx[NCORE],
    input logic [NCORE-1:0] m_core_rsp_valid,
    input logic [NCORE*2-1:0] m_core_rsp_kind
);

  localparam int VPN_W = `ABT_VPN_W;
  localparam int SIZE_W = `ABT_SIZE_W;
  localparam int CTX_W = `ABT_CTX_W;
  localparam int LTAG_W = `ABT_LTAG_W;
  localparam int KEY_W = `ABT_SLICE_W + LTAG_W + SIZE_W + VPN_W;
  localparam logic [SIZE_W-1:0] SIZE_4K = `ABT_SIZE_4K;

  // What a record translates, where its data comes from, and the first
  // command that marked it (0 for none). A walk is marked by its context,
  // with a separate flag for its page, because its page size is known only
  // when it finishes.
  typedef struct packed {
    logic virt;
    logic [`ABT_VMID_W-1:0] vmid;
    logic [`ABT_ASID_W-1:0] asid;
    logic [LTAG_W-1:0] ltag;
    logic [VPN_W-1:0] vpn;
    logic [SIZE_W-1:0] size;
    longint unsigned read_cycle;
    int unsigned mark;
    logic mark_page;
  } record_t;

  // Pages of each size, minus one
  function automatic logic [VPN_W:0] page_span(logic [SIZE_W-1:0] size);
    int unsigned bits;
    case (size)
      SIZE_4K: bits = 0;
      `ABT_SIZE_64K: bits = 4;
      `ABT_SIZE_2M: bits = 9;
      `ABT_SIZE_1G: bits = 18;
      default: bits = 27;
    endcase
    return (VPN_W + 1)'((64'd1 << bits) - 1);
  endfunction

  function automatic logic [VPN_W-1:0] page_base(logic [VPN_W-1:0] vpn, logic [SIZE_W-1:0] size);
    logic [VPN_W:0] span;
    span = page_span(size);
    return vpn & ~span[VPN_W-1:0];
  endfunction

  // Scope of a command, as in the scope table of the interface specification
  function automatic logic context_covered(logic [CMD_W-1:0] cmd, record_t rec);
    logic asid_ok;
    logic vmid_ok;
    logic covered;
    asid_ok = !cmd[`ABT_CMD_ASID_EN] || rec.asid == cmd[`ABT_CMD_ASID_R];
    vmid_ok = !cmd[`ABT_CMD_VMID_EN] || rec.vmid == cmd[`ABT_CMD_VMID_R];
    case (cmd[`ABT_CMD_STAGE_R])
      `ABT_STAGE_HOST: covered = !rec.virt && asid_ok;
      `ABT_STAGE_VS: covered = rec.virt && vmid_ok && asid_ok;
      `ABT_STAGE_G: covered = rec.virt && vmid_ok;
      default: covered = 1'b1;
    endcase
    return covered;
  endfunction

  // A G-stage command is taken to cover every page of its VMID, because the
  // records carry no guest-physical address.
  function automatic logic pages_covered(logic [CMD_W-1:0] cmd, logic [VPN_W-1:0] vpn,
                                         logic [SIZE_W-1:0] size);
    logic [VPN_W:0] first;
    logic [VPN_W:0] last;
    logic [VPN_W:0] cmd_first;
    logic [VPN_W:0] cmd_last;
    if (!cmd[`ABT_CMD_ADDR_EN] || cmd[`ABT_CMD_STAGE_R] == `ABT_STAGE_G ||
        cmd[`ABT_CMD_STAGE_R] == `ABT_STAGE_ALL) begin
      return 1'b1;
    end
    first = {1'b0, page_base(vpn, size)};
    last = first + page_span(size);
    cmd_first = {1'b0, cmd[`ABT_CMD_VPN_R]};
    cmd_last = cmd_first + (VPN_W + 1)'(cmd[`ABT_CMD_PAGES_R]);
    return first <= cmd_last && cmd_first <= last;
  endfunction

  function automatic logic covers(logic [CMD_W-1:0] cmd, record_t rec);
    return context_covered(cmd, rec) && pages_covered(cmd, rec.vpn, rec.size);
  endfunction

  function automatic logic [KEY_W-1:0] fill_key(int slice, record_t rec);
    return {slice[`ABT_SLICE_W-1:0], rec.ltag, rec.size, page_base(rec.vpn, rec.size)};
  endfunction

  // Command handshakes
  logic [CMD_W-1:0] take_cmd;
  logic take;
  logic done;

  always_comb begin
    take = 1'b0;
    take_cmd = '0;
    for (int c = 0; c < NCORE; c++) begin
      if (fn_valid[c] && fn_ready[c]) begin
        take = 1'b1;
        take_cmd = fn_cmd[c*CMD_W+:CMD_W];
      end
    end
    if (gq_valid && gq_ready) begin
      take = 1'b1;
      take_cmd = gq_cmd;
    end
    if (lr_valid && lr_ready) begin
      take = 1'b1;
      take_cmd = lr_cmd;
    end
    done = |fn_done || gq_done || lr_done;
  end

  // Records
  longint unsigned cycle;
  int unsigned command;
  int unsigned completed;
  logic [CMD_W-1:0] scope_cmd;
  logic [NCTX-1:0] walking;
  record_t walk[NCTX];
  logic [NCTX-1:0] answered;
  record_t result[NCTX];
  record_t queued[NCTX][$];
  record_t filled[logic [KEY_W-1:0]];
  logic [NCORE-1:0] response_marked;

  // an unmarked record with data older than this scope cycle, and covered
  function automatic logic newly_covered(record_t rec);
    return rec.mark == 0 && rec.read_cycle < cycle && covers(scope_cmd, rec);
  endfunction

  // marks of this cycle's scope, and what leaves in this cycle
  logic [NCTX-1:0] walk_restart;
  logic [NCTX-1:0] walk_covered;
  logic [NCTX-1:0] result_covered;
  logic walk_out_marked;
  logic [NCORE-1:0] answer_marked;
  logic [NCORE-1:0] answer_late;
  logic [NCORE-1:0] hit_late;
  int unsigned completed_now;
  record_t out;

  always_comb begin
    completed_now = done ? command : completed;
    for (int k = 0; k < NCTX; k++) begin
      walk_restart[k] = rs_valid && rs_mask[walk[k].ltag];
      walk_covered[k] = rs_valid && walking[k] && !walk_restart[k] && walk[k].read_cycle < cycle &&
          context_covered(scope_cmd, walk[k]);
      result_covered[k] = rs_valid && answered[k] && result[k].read_cycle < cycle &&
          covers(scope_cmd, result[k]);
    end

    // The walk result leaving now, marked only if its page is covered too.
    // A walk that finishes in a scope cycle is marked even if the engine
    // restarts it in that cycle, because its data is older.
    out = walk[wd_ctx];
    out.size = wd_xlate[`ABT_XL_SIZE_R];
    if (out.mark != 0 && !out.mark_page && out.size == SIZE_4K) out.mark = 0;
    if (out.mark == 0 && newly_covered(out) && rs_valid) out.mark = command + 1;
    walk_out_marked = wd_valid && out.mark != 0;

    // answers from the miss table, and hits
    for (int c = 0; c < NCORE; c++) begin
      answer_marked[c] = wr_valid[c] && wr_ack[c] &&
          (result[response_ctx[c]].mark != 0 || result_covered[response_ctx[c]]);
      answer_late[c] = wr_valid[c] && wr_ack[c] && result[response_ctx[c]].mark != 0 &&
          result[response_ctx[c]].mark <= completed_now;
      hit_late[c] = 1'b0;
    end
    for (int s = 0; s < NSLICE; s++) begin
      record_t hit;
      logic [`ABT_XL_W-1:0] hit_xlate;
      logic [KEY_W-1:0] key;
      hit = '0;
      hit_xlate = res_xlate[s*`ABT_XL_W+:`ABT_XL_W];
      if (res_valid[s] && res_hit[s]) begin
        hit.ltag = res_ltag[s*LTAG_W+:LTAG_W];
        hit.vpn = res_vpn[s*VPN_W+:VPN_W];
        hit.size = hit_xlate[`ABT_XL_SIZE_R];
        key = fill_key(s, hit);
        if (filled.exists(key) && filled[key].mark != 0 && filled[key].mark <= completed_now) begin
          hit_late[res_core[s*`ABT_CORE_W+:`ABT_CORE_W]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      command <= 0;
      completed <= 0;
      walking <= '0;
      answered <= '0;
      response_marked <= '0;
      for (int k = 0; k < NCTX; k++) queued[k].delete();
      filled.delete();
    end else begin
      cycle <= cycle + 1;
      if (take) scope_cmd <= take_cmd;
      response_marked <= answer_late | hit_late;

      // walks start, restart and finish
      for (int k = 0; k < NCTX; k++) begin
        if (ws_valid && ws_ready && ws_ctx == CTX_W'(k)) begin
          walking[k] <= 1'b1;
          walk[k].virt <= ent_virt[ws_ltag];
          walk[k].vmid <= ent_vmid[ws_ltag*`ABT_VMID_W+:`ABT_VMID_W];
          walk[k].asid <= ent_asid[ws_ltag*`ABT_ASID_W+:`ABT_ASID_W];
          walk[k].ltag <= ws_ltag;
          walk[k].vpn <= ws_vpn;
          walk[k].size <= SIZE_4K;
          walk[k].read_cycle <= cycle;
          walk[k].mark <= 0;
          walk[k].mark_page <= 1'b0;
        end else if (wd_valid && wd_ctx == CTX_W'(k)) begin
          walking[k] <= 1'b0;
        end else if (walking[k] && walk_restart[k]) begin
          walk[k].read_cycle <= cycle;
          walk[k].mark <= 0;
          walk[k].mark_page <= 1'b0;
        end else if (walk_covered[k] && walk[k].mark == 0) begin
          walk[k].mark <= command + 1;
          walk[k].mark_page <= pages_covered(scope_cmd, walk[k].vpn, SIZE_4K);
        end
      end
      if (wd_valid) begin
        answered[wd_ctx] <= 1'b1;
        result[wd_ctx]   <= out;
        if (wd_fill) queued[wd_ctx].push_back(out);
      end

      // results in the miss table
      for (int k = 0; k < NCTX; k++) begin
        if (result_covered[k] && result[k].mark == 0 && !(wd_valid && wd_ctx == CTX_W'(k))) begin
          result[k].mark <= command + 1;
        end
      end

      // fills land in the arrays
      for (int s = 0; s < NSLICE; s++) begin
        if (fill_done[s]) begin
          int k;
          k = int'(fill_done_ctx[s*CTX_W+:CTX_W]);
          if (queued[k].size() != 0) begin
            filled[fill_key(s, queued[k][0])] = queued[k][0];
            void'(queued[k].pop_front());
          end
        end
      end

      // entries and queued fills in the scope of a command
      if (rs_valid) begin
        command <= command + 1;
        foreach (filled[key]) begin
          if (newly_covered(filled[key])) begin
            filled[key].mark = command + 1;
          end
        end
        for (int k = 0; k < NCTX; k++) begin
          foreach (queued[k][q]) begin
            if (newly_covered(queued[k][q])) begin
              queued[k][q].mark = command + 1;
            end
          end
        end
      end
      if (done) completed <= command;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A walk in flight at a scope cycle and covered there is restarted.
  a_walk_restarted :
  assert property (!walk_out_marked)
  else $error("walk %0d finished with data read before the scope of a covering command", wd_ctx);

  for (genvar c = 0; c < NCORE; c++) begin : g_core
    // No covered walk result is answered from the scope cycle on.
    a_answer_fresh :
    assert property (!answer_marked[c])
    else $error("core %0d answered with a walk result that a command in scope covers", c);

    // No core receives a covered translation after the completion.
    a_response_fresh :
    assert property (m_core_rsp_valid[c] && m_core_rsp_kind[c*2+:2] != `ABT_RSP_FENCE |->
        !response_marked[c])
    else $error("core %0d received a translation covered by a completed command", c);
  end

endmodule

bind abt_top abt_nostale_sva u_nostale_sva (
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
    .rs_valid(rs_valid),
    .rs_mask(rs_mask),
    .ent_virt(ent_virt),
    .ent_vmid(ent_vmid),
    .ent_asid(ent_asid),
    .ws_valid(ws_valid),
    .ws_ready(ws_ready),
    .ws_ctx(ws_ctx),
    .ws_vpn(ws_vpn),
    .ws_ltag(ws_ltag),
    .wd_valid(wd_valid),
    .wd_ctx(wd_ctx),
    .wd_xlate(wd_xlate),
    .wd_fill(wd_fill),
    .fill_done(fill_done),
    .fill_done_ctx(fill_done_ctx),
    .res_valid(res_valid),
    .res_hit(res_hit),
    .res_core(res_core),
    .res_vpn(res_vpn),
    .res_ltag(res_ltag),
    .res_xlate(res_xlate),
    .wr_valid(wr_valid),
    .wr_ack(wr_ack),
    .response_ctx(u_miss_table.response_ctx_reg),
    .m_core_rsp_valid(m_core_rsp_valid),
    .m_core_rsp_kind(m_core_rsp_kind)
);
