// Testbench cover points on the ports
`include "abt_defs.vh"

module abt_tb_cover (
    abt_tb_if tbif
);
  localparam int HISTORY = 6;

  logic start;
  logic probe_hit;
  logic [HISTORY-1:0] start_history;

  // Engine starts: fence handshake, global dequeue. A remote command starts
  // from the link's inbound register, which the ports show only a cycle
  // later, so its points below take the hit a cycle late.
  always_comb begin
    start = tbif.gq_fire;
    for (int c = 0; c < `ABT_NCORE; c++)
      if (tbif.req_valid[c] && tbif.req_ready[c] && tbif.req_op[c] == `ABT_OP_FENCE) start = 1'b1;
  end

  always_ff @(posedge tbif.clk) begin
    if (!tbif.rst_n) start_history <= '0;
    else start_history <= {start_history[HISTORY-2:0], start};
  end

  assign probe_hit = tbif.probe_on && tbif.rsp_valid[tbif.probe_core] && tbif.rsp_hit[tbif.probe_core] &&
      tbif.rsp_kind[tbif.probe_core] == `ABT_RSP_XLATE && tbif.rsp_id[tbif.probe_core] == tbif.probe_id;

  // A hit answers three cycles after its accept. A start in the answer cycle
  // came three cycles after the accept, and bit k of the history holds a start
  // k - 2 cycles after it.
  c_start_hit_before_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && start);

  c_start_hit_before_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && start_history[0]);

  c_start_hit_before_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && start_history[1]);

  c_start_hit_at:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && start_history[2]);

  c_start_hit_after_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && start_history[3]);

  c_start_hit_after_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && start_history[4]);

  c_start_hit_after_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && start_history[5]);

  // Starts by stage and from the link
  logic start_vs;
  logic start_g;
  logic remote_held;
  logic remote_start;
  logic probe_hit_late;
  logic [HISTORY-1:0] vs_history;
  logic [HISTORY-1:0] g_history;
  logic [HISTORY-1:0] remote_history;

  always_comb begin
    start_vs = 1'b0;
    start_g = 1'b0;
    for (int c = 0; c < `ABT_NCORE; c++)
      if (tbif.req_valid[c] && tbif.req_ready[c] && tbif.req_op[c] == `ABT_OP_FENCE) begin
        if (tbif.req_kind[c] == `ABT_FENCE_HFENCE_VVMA) start_vs = 1'b1;
        if (tbif.req_kind[c] == `ABT_FENCE_HFENCE_GVMA) start_g = 1'b1;
      end
  end

  // The start was the cycle before s_xlink_ready returns high after an
  // address flit
  assign remote_start = remote_held && tbif.rx_ready;

  always_ff @(posedge tbif.clk) begin
    if (!tbif.rst_n) begin
      remote_held <= 1'b0;
      probe_hit_late <= 1'b0;
      vs_history <= '0;
      g_history <= '0;
      remote_history <= '0;
    end else begin
      if (tbif.rx_valid && tbif.rx_ready && tbif.rx_data[63:61] == `ABT_FLIT_CMD_ADDR) remote_held <= 1'b1;
      else if (tbif.rx_ready) remote_held <= 1'b0;
      probe_hit_late <= probe_hit;
      vs_history <= {vs_history[HISTORY-2:0], start_vs};
      g_history <= {g_history[HISTORY-2:0], start_g};
      remote_history <= {remote_history[HISTORY-2:0], remote_start};
    end
  end

  c_start_vs_hit_before_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && start_vs);

  c_start_vs_hit_before_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && vs_history[0]);

  c_start_vs_hit_before_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && vs_history[1]);

  c_start_vs_hit_at:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && vs_history[2]);

  c_start_vs_hit_after_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && vs_history[3]);

  c_start_vs_hit_after_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && vs_history[4]);

  c_start_vs_hit_after_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && vs_history[5]);

  c_start_g_hit_before_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && start_g);

  c_start_g_hit_before_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && g_history[0]);

  c_start_g_hit_before_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && g_history[1]);

  c_start_g_hit_at:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && g_history[2]);

  c_start_g_hit_after_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && g_history[3]);

  c_start_g_hit_after_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && g_history[4]);

  c_start_g_hit_after_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit && g_history[5]);

  // Remote starts and hits, both seen a cycle late
  c_start_remote_hit_before_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit_late && remote_start);

  c_start_remote_hit_before_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit_late && remote_history[0]);

  c_start_remote_hit_before_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit_late && remote_history[1]);

  c_start_remote_hit_at:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit_late && remote_history[2]);

  c_start_remote_hit_after_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit_late && remote_history[3]);

  c_start_remote_hit_after_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit_late && remote_history[4]);

  c_start_remote_hit_after_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_hit_late && remote_history[5]);

  // Global commands by the broadcast that ends them, and flush-all fences.
  // The ports show a global command's fields only at its broadcast, which
  // comes no earlier than the hit, so the offsets of the hits since the
  // dequeue are kept until then.
  logic start_all;
  logic global_range;
  logic global_context;
  logic global_all;
  logic [HISTORY-1:0] queue_history;
  logic [HISTORY-1:0] all_history;
  logic [HISTORY:0] queue_hits;
  logic [HISTORY:0] queue_hits_kept;
  logic [HISTORY:0] queue_offsets;
  logic [HISTORY:0] all_hits;

  always_comb begin
    start_all = 1'b0;
    for (int c = 0; c < `ABT_NCORE; c++)
      if (tbif.req_valid[c] && tbif.req_ready[c] && tbif.req_op[c] == `ABT_OP_FENCE && tbif.req_kind[c] == 2'd3)
        start_all = 1'b1;
  end

  assign queue_hits = {(HISTORY + 1){probe_hit}} & {queue_history, tbif.gq_fire};
  assign queue_offsets = tbif.gq_fire ? queue_hits : queue_hits_kept | queue_hits;
  assign all_hits = {(HISTORY + 1){probe_hit}} & {all_history, start_all};
  assign global_range = tbif.inv_valid && tbif.inv_addr_en && tbif.inv_pages != '0;
  assign global_context = tbif.inv_valid && !tbif.inv_addr_en && tbif.inv_stage != `ABT_STAGE_ALL;
  assign global_all = tbif.inv_valid && tbif.inv_stage == `ABT_STAGE_ALL;

  always_ff @(posedge tbif.clk) begin
    if (!tbif.rst_n) begin
      queue_history <= '0;
      all_history <= '0;
      queue_hits_kept <= '0;
    end else begin
      queue_history <= {queue_history[HISTORY-2:0], tbif.gq_fire};
      all_history <= {all_history[HISTORY-2:0], start_all};
      queue_hits_kept <= tbif.inv_valid ? '0 : queue_offsets;
    end
  end

  c_start_range_hit_before_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_range && queue_offsets[0]);

  c_start_range_hit_before_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_range && queue_offsets[1]);

  c_start_range_hit_before_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_range && queue_offsets[2]);

  c_start_range_hit_at:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_range && queue_offsets[3]);

  c_start_range_hit_after_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_range && queue_offsets[4]);

  c_start_range_hit_after_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_range && queue_offsets[5]);

  c_start_range_hit_after_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_range && queue_offsets[6]);

  c_start_context_hit_before_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_context && queue_offsets[0]);

  c_start_context_hit_before_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_context && queue_offsets[1]);

  c_start_context_hit_before_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_context && queue_offsets[2]);

  c_start_context_hit_at:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_context && queue_offsets[3]);

  c_start_context_hit_after_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_context && queue_offsets[4]);

  c_start_context_hit_after_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_context && queue_offsets[5]);

  c_start_context_hit_after_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) global_context && queue_offsets[6]);

  // The block answers a lookup accepted at the start of a flush-all, or in
  // the cycle after it, with a walk, which the rule allows. Those two
  // offsets are covered by the miss of the swept lookup instead of a hit.
  logic probe_accept;
  logic probe_miss;
  logic [1:0] queue_accepts;
  logic [1:0] queue_accepts_kept;
  logic [1:0] all_accepts;
  logic [1:0] all_accepts_kept;

  assign probe_accept = tbif.probe_on && tbif.req_valid[tbif.probe_core] && tbif.req_ready[tbif.probe_core] &&
      tbif.req_op[tbif.probe_core] == `ABT_OP_LOOKUP && tbif.req_id[tbif.probe_core] == tbif.probe_id;
  assign probe_miss = tbif.probe_on && tbif.rsp_valid[tbif.probe_core] && !tbif.rsp_hit[tbif.probe_core] &&
      tbif.rsp_kind[tbif.probe_core] == `ABT_RSP_XLATE && tbif.rsp_id[tbif.probe_core] == tbif.probe_id;
  assign queue_accepts = {probe_accept && queue_history[0], probe_accept && tbif.gq_fire} |
      (tbif.gq_fire ? 2'b00 : queue_accepts_kept);
  assign all_accepts = {probe_accept && all_history[0], probe_accept && start_all} | all_accepts_kept |
      (global_all ? queue_accepts : 2'b00);

  always_ff @(posedge tbif.clk) begin
    if (!tbif.rst_n) begin
      queue_accepts_kept <= '0;
      all_accepts_kept <= '0;
    end else begin
      queue_accepts_kept <= tbif.inv_valid ? 2'b00 : queue_accepts;
      all_accepts_kept <= probe_miss || probe_hit ? 2'b00 : all_accepts;
    end
  end

  c_start_all_hit_before_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) (global_all && queue_offsets[0]) || all_hits[0]);

  c_start_all_hit_before_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) (global_all && queue_offsets[1]) || all_hits[1]);

  c_start_all_hit_before_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) (global_all && queue_offsets[2]) || all_hits[2]);

  c_start_all_miss_at:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_miss && all_accepts_kept[0]);

  c_start_all_miss_after_1:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) probe_miss && all_accepts_kept[1]);

  c_start_all_hit_after_2:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) (global_all && queue_offsets[5]) || all_hits[5]);

  c_start_all_hit_after_3:
  cover property (@(posedge tbif.clk) disable iff (!tbif.rst_n) (global_all && queue_offsets[6]) || all_hits[6]);
endmodule
