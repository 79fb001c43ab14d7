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
  // later, so it is left out.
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
endmodule
