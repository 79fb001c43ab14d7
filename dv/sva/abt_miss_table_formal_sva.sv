// Answer, context and cap properties of the miss table
`include "abt_defs.vh"

module abt_miss_table_formal_sva #(
    parameter int NCORE = `ABT_NCORE,
    parameter int NSLICE = `ABT_NSLICE,
    parameter int NID = `ABT_NID,
    parameter int NCTX = `ABT_NCTX,
    parameter int KEY_W = `ABT_LTAG_W + `ABT_VPN_W
) (
    input logic clk,
    input logic rst_n,
    input logic [NSLICE-1:0] res_valid,
    input logic [NSLICE-1:0] res_hit,
    input logic [NSLICE*`ABT_CORE_W-1:0] res_core,
    input logic [NSLICE*`ABT_ID_W-1:0] res_id,
    input logic [NSLICE*`ABT_VPN_W-1:0] res_vpn,
    input logic [NSLICE*`ABT_LTAG_W-1:0] res_ltag,
    input logic wd_valid,
    input logic [`ABT_CTX_W-1:0] wd_ctx,
    input logic rs_valid,
    input logic [`ABT_NLTAG-1:0] rs_mask,
    input logic [NCORE-1:0] wr_valid,
    input logic [NCORE*`ABT_ID_W-1:0] wr_id,
    input logic [1:0] ctx_state_reg[NCTX],
    input logic [KEY_W-1:0] ctx_key_reg[NCTX],
    input logic [`ABT_CORE_W-1:0] ctx_owner_reg[NCTX],
    input logic [`ABT_CTX_W-1:0] response_ctx_reg[NCORE],
    input logic [NCTX-1:0] ctx_hit,
    input logic candidate_valid_reg,
    input logic [NCTX-1:0] free
);

  localparam logic [1:0] CTX_IDLE = 2'd0;
  localparam int VPN_W = `ABT_VPN_W;
  localparam int LTAG_W = `ABT_LTAG_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Key of every miss, from the slice results alone
  logic [KEY_W-1:0] miss_key[NCORE*NID];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NSLICE; s++) begin
      if (res_valid[s] && !res_hit[s]) begin
        miss_key[{
          res_core[s*`ABT_CORE_W+:`ABT_CORE_W], res_id[s*`ABT_ID_W+:`ABT_ID_W]
        }] <= {
          res_ltag[s*LTAG_W+:LTAG_W], res_vpn[s*VPN_W+:VPN_W]
        };
      end
    end
  end

  // Contexts whose result was fetched before a restart mark of their tag
  logic [NCTX-1:0] stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else begin
      for (int k = 0; k < NCTX; k++) begin
        if (wd_valid && wd_ctx == k[`ABT_CTX_W-1:0]) begin
          stale[k] <= 1'b0;
        end else if (rs_valid && rs_mask[ctx_key_reg[k][VPN_W+:LTAG_W]]) begin
          stale[k] <= 1'b1;
        end
      end
    end
  end

  generate
    for (genvar c = 0; c < NCORE; c++) begin : g_core
      wire [`ABT_CTX_W-1:0] ctx = response_ctx_reg[c];
      wire [KEY_W-1:0] key = miss_key[{c[`ABT_CORE_W-1:0], wr_id[c*`ABT_ID_W+:`ABT_ID_W]}];

      // a response carries a fresh result of its own page and tag
      a_response_key :
      assert property (wr_valid[c] |-> ctx_key_reg[ctx] == key);
      a_response_fresh :
      assert property (wr_valid[c] |-> !stale[ctx] && !(rs_valid && rs_mask[key[VPN_W+:LTAG_W]]));

      // per-core cap
      a_core_cap :
      assert property (owned_count(c[`ABT_CORE_W-1:0]) <= `ABT_MAX_WALKS_PER_CORE);
    end

    // a context frees only in a cycle with no attach
    for (genvar k = 0; k < NCTX; k++) begin : g_ctx
      a_free_no_attach :
      assert property (free[k] |-> !(candidate_valid_reg && ctx_hit[k]));
    end
  endgenerate

  function automatic int owned_count(logic [`ABT_CORE_W-1:0] core);
    int count = 0;
    for (int k = 0; k < NCTX; k++) begin
      if (ctx_state_reg[k] != CTX_IDLE && ctx_owner_reg[k] == core) count++;
    end
    return count;
  endfunction

endmodule

bind abt_miss_table abt_miss_table_formal_sva u_formal_sva (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .res_hit(res_hit),
    .res_core(res_core),
    .res_id(res_id),
    .res_vpn(res_vpn),
    .res_ltag(res_ltag),
    .wd_valid(wd_valid),
    .wd_ctx(wd_ctx),
    .rs_valid(rs_valid),
    .rs_mask(rs_mask),
    .wr_valid(wr_valid),
    .wr_id(wr_id),
    .ctx_state_reg(ctx_state_reg),
    .ctx_key_reg(ctx_key_reg),
    .ctx_owner_reg(ctx_owner_reg),
    .response_ctx_reg(response_ctx_reg),
    .ctx_hit(ctx_hit),
    .candidate_valid_reg(candidate_valid_reg),
    .free(free)
);
