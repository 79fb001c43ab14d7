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
endmodule
