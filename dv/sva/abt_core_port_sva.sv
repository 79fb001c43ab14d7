`include "abt_defs.vh"

// Checker for abt_core_port
module abt_core_port_sva #(
    parameter GSTAGE_EN = 1
) (
    input logic clk,
    input logic rst_n,
    input logic s_req_valid,
    input logic s_req_ready,
    input logic [`ABT_OP_W-1:0] s_req_op,
    input logic [`ABT_ID_W-1:0] s_req_id,
    input logic [`ABT_VA_W-1:0] s_req_addr,
    input logic s_req_virt,
    input logic [`ABT_KIND_W-1:0] s_req_kind,
    input logic s_req_rs1_en,
    input logic s_req_rs2_en,
    input logic [`ABT_ASID_W-1:0] s_req_rs2,
    input logic m_rsp_valid,
    input logic [`ABT_ID_W-1:0] m_rsp_id,
    input logic [1:0] m_rsp_kind,
    input logic m_rsp_hit,
    input logic [`ABT_FAULT_W-1:0] m_rsp_fault,
    input logic lk_valid,
    input logic lk_grant,
    input logic res_valid,
    input logic res_hit,
    input logic wr_valid,
    input logic wr_pending,
    input logic wr_ack,
    input logic [`ABT_ID_W-1:0] wr_id,
    input logic [`ABT_VPN_W-1:0] wr_vpn,
    input logic fn_valid,
    input logic fn_ready,
    input logic [`ABT_CMD_W-1:0] fn_cmd,
    input logic fn_done,
    input logic rv_req,
    input logic [`ABT_KEY_W-1:0] rv_key,
    input logic rv_ack,
    input logic [`ABT_NLTAG-1:0] hold_mask,
    input logic ctxw_bad,
    input logic s1_valid_reg,
    input logic s2_valid_reg,
    input logic s2_slice_reg,
    input logic fence_out_reg,
    input logic fence_done_reg,
    input logic [`ABT_ID_W-1:0] fence_id_reg
);

  localparam NID = `ABT_NID;

  wire take = s_req_valid && s_req_ready;
  wire take_lookup = take && s_req_op == `ABT_OP_LOOKUP;
  wire take_fence = take && s_req_op == `ABT_OP_FENCE;
  wire take_ctxw = take && s_req_op == `ABT_OP_CTXW;
  wire take_local = take_lookup && !lk_valid;

  wire [`ABT_ID_W+`ABT_VA_W+`ABT_ASID_W+6:0] req_payload = {
    s_req_op, s_req_id, s_req_addr, s_req_virt, s_req_kind, s_req_rs1_en, s_req_rs2_en, s_req_rs2
  };

  // request ids one to three cycles back
  logic [`ABT_ID_W-1:0] req_id_d1;
  logic [`ABT_ID_W-1:0] req_id_d2;
  logic [`ABT_ID_W-1:0] req_id_d3;
  logic [`ABT_ID_W-1:0] fence_id_d1;
  logic [`ABT_ID_W-1:0] walk_id_d1;

  always_ff @(posedge clk) begin
    req_id_d1   <= s_req_id;
    req_id_d2   <= req_id_d1;
    req_id_d3   <= req_id_d2;
    fence_id_d1 <= fence_id_reg;
    walk_id_d1  <= wr_id;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // nothing accepted or sent in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !s_req_ready && !lk_valid && !fn_valid && !rv_req && !m_rsp_valid && !wr_ack);

  // core side holds its request until accepted
  a_req_stable :
  assert property (s_req_valid && !s_req_ready |=> s_req_valid && $stable(req_payload));

  // reserved op 3: taken like a context write and dropped without a response
  wire req_reserved = s_req_valid && s_req_op == 2'd3;

  c_req_reserved :
  cover property (req_reserved && s_req_ready);
  a_reserved_taken :
  assert property (req_reserved && !fence_out_reg |-> s_req_ready);
  a_reserved_dropped :
  assert property (req_reserved |-> !lk_valid && !fn_valid);
  a_reserved_no_rsp :
  assert property (req_reserved && s_req_ready |=> !s1_valid_reg);

  // fence handshake toward the engine
  a_fence_stable :
  assert property (fn_valid && !fn_ready |=> fn_valid && $stable(fn_cmd));
  a_fence_blocks :
  assert property (fence_out_reg |-> !s_req_ready && !lk_valid && !fn_valid);
  a_fence_done_once :
  assert property (fn_done |-> fence_out_reg && !fence_done_reg);
  a_fence_rsp :
  assert property (fence_done_reg |=> m_rsp_valid && m_rsp_kind == `ABT_RSP_FENCE &&
      m_rsp_id == fence_id_d1);

  // lookup handshake toward the crossbar
  a_grant_asked :
  assert property (lk_grant |-> lk_valid);
  a_lookup_ready :
  assert property (lk_valid |-> s_req_ready == lk_grant);

  // slice results only for own slice lookups, and every one of them
  a_res_owned :
  assert property (res_valid |-> s2_valid_reg && s2_slice_reg);
  a_res_every :
  assert property (s2_valid_reg && s2_slice_reg |-> res_valid);

  // hits and local answers in exactly three cycles
  a_hit_latency :
  assert property (lk_grant ##2 (res_valid && res_hit) |=>
      m_rsp_valid && m_rsp_hit && m_rsp_id == req_id_d3);
  a_local_latency :
  assert property (take_local |-> ##3 m_rsp_valid && m_rsp_hit && m_rsp_id == req_id_d3);
  a_local_kind :
  assert property (take_local |-> ##3
      (m_rsp_kind == `ABT_RSP_XLATE) == (m_rsp_fault == `ABT_FAULT_NONE));

  // A V=1 lookup without the G stage is refused locally.
  generate
    if (GSTAGE_EN == 0) begin : g_no_gstage
      a_no_gstage :
      assert property (take_lookup && s_req_virt |-> !lk_valid ##3
          m_rsp_valid && m_rsp_fault == `ABT_FAULT_ACCESS);
    end
  endgenerate

  // walk responses
  a_walk_stall :
  assert property (wr_pending && s1_valid_reg && s2_valid_reg |-> !lk_valid);
  a_walk_pending :
  assert property (wr_valid |-> wr_pending);
  a_walk_ack_valid :
  assert property (wr_ack |-> wr_valid);
  // A restart mark may withdraw a waiting answer (the miss table's checker
  // allows only that), so the port sees either the same answer or none.
  a_walk_hold :
  assert property (wr_valid && !wr_ack |=> !wr_valid || $stable({wr_id, wr_vpn}));
  a_walk_progress :
  assert property (wr_valid |-> ##[0:3] (wr_ack || !wr_valid));
  a_walk_rsp :
  assert property (wr_ack |=> m_rsp_valid && !m_rsp_hit && m_rsp_id == walk_id_d1);

  // tags
  a_hold_two :
  assert property ($countones(hold_mask) <= 2);
  a_resolve_hold :
  assert property (rv_req && !rv_ack && !take_ctxw |=> rv_req && $stable(rv_key));

  // unsupported context writes are flagged
  a_ctxw_bad :
  assert property (take_ctxw && !(s_req_addr[63:60] == `ABT_MODE_BARE ||
      s_req_addr[63:60] == `ABT_MODE_SV48) |=> ctxw_bad);

  // An id is outstanding from its accept to its response and is never
  // reused in between. A response frees its id before a same-cycle accept.
  logic [NID-1:0] busy_reg;
  logic [NID-1:0] busy_free;

  always_comb begin
    busy_free = busy_reg;
    if (m_rsp_valid) begin
      busy_free[m_rsp_id] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= '0;
    end else begin
      busy_reg <= busy_free;
      if (take_lookup || take_fence) begin
        busy_reg[s_req_id] <= 1'b1;
      end
    end
  end

  a_id_free :
  assert property (take_lookup || take_fence |-> !busy_free[s_req_id]);
  a_rsp_owned :
  assert property (m_rsp_valid |-> busy_reg[m_rsp_id]);

endmodule

bind abt_core_port abt_core_port_sva #(.GSTAGE_EN(GSTAGE_EN)) u_core_port_sva (.*);
