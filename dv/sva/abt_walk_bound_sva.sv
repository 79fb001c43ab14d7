// Walk bound per walk context, bound to abt_top
`include "abt_defs.vh"

module abt_walk_bound_sva #(
    parameter int NCTX = `ABT_NCTX,
    parameter int NTAG = `ABT_NLTAG,
    parameter int MEM_LATENCY = 150
) (
    input logic clk,
    input logic rst_n,

    // walk start, walk done and restart marks
    input logic ws_valid,
    input logic ws_ready,
    input logic [`ABT_CTX_W-1:0] ws_ctx,
    input logic [`ABT_LTAG_W-1:0] ws_ltag,
    input logic wd_valid,
    input logic [`ABT_CTX_W-1:0] wd_ctx,
    input logic rs_valid,
    input logic [NTAG-1:0] rs_mask,

    // PTE fetch port
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [`ABT_AXI_ID_W-1:0] m_axi_arid,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [`ABT_AXI_ID_W-1:0] m_axi_rid
);

  localparam int NID = 1 << `ABT_AXI_ID_W;
  localparam int READS_PER_WALK = 24;
  localparam int STEP_CYCLES = 32;

  longint cycle;

  // Memory time of every read, from the cycle arvalid is raised to the R
  // handshake. A read still outstanding counts with its age so far, so a slow
  // read widens the bound before it returns.
  logic [NID-1:0] read_open;
  longint read_start[NID];
  longint latency_max = 0;

  // Walks in flight, and the start of the current try of each
  logic [NCTX-1:0] walking;
  logic [`ABT_LTAG_W-1:0] walk_tag[NCTX];
  longint walk_start[NCTX];
  longint walk_cycles_max = -1;

  function automatic longint latency_now();
    longint worst = latency_max;
    if (worst < MEM_LATENCY) worst = MEM_LATENCY;
    for (int i = 0; i < NID; i++) begin
      if (read_open[i] && cycle - read_start[i] > worst) worst = cycle - read_start[i];
    end
    return worst;
  endfunction

  function automatic longint walk_limit();
    return READS_PER_WALK * (latency_now() + STEP_CYCLES);
  endfunction

  function automatic bit restarted(int c);
    return rs_valid && rs_mask[walk_tag[c]];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      read_open <= '0;
      walking <= '0;
    end else begin
      cycle <= cycle + 1;

      // reads
      for (int i = 0; i < NID; i++) begin
        if (read_open[i] && m_axi_rvalid && m_axi_rready && m_axi_rid == i) begin
          read_open[i] <= 1'b0;
          if (cycle - read_start[i] > latency_max) latency_max <= cycle - read_start[i];
        end else if (!read_open[i] && m_axi_arvalid && m_axi_arid == i) begin
          read_open[i]  <= 1'b1;
          read_start[i] <= cycle;
        end
      end

      // walks
      for (int c = 0; c < NCTX; c++) begin
        if (walking[c] && (wd_valid && wd_ctx == c || restarted(c))) begin
          if (cycle - walk_start[c] > walk_cycles_max) walk_cycles_max <= cycle - walk_start[c];
          walk_start[c] <= cycle;
        end
        if (walking[c] && wd_valid && wd_ctx == c) walking[c] <= 1'b0;
        if (ws_valid && ws_ready && ws_ctx == c) begin
          walking[c] <= 1'b1;
          walk_tag[c] <= ws_ltag;
          walk_start[c] <= cycle;
        end
      end
    end
  end

  // every try of a walk ends in a walk done or a restart within the bound
  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_walk_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        walking[c] |-> cycle - walk_start[c] <= walk_limit())
    else
      $error(
          "walk bound: context %0d walking for %0d cycles, limit %0d with L = %0d",
          c,
          cycle - walk_start[c],
          walk_limit(),
          latency_now()
      );
  end

  final begin
    if (walk_cycles_max < 0) $display("FIGURE walk_cycles_max=none");
    else $display("FIGURE walk_cycles_max=%0d", walk_cycles_max);
    $display("FIGURE walk_memory_latency_max=%0d", latency_now());
  end

endmodule

bind abt_top abt_walk_bound_sva u_walk_bound_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ws_valid(ws_valid),
    .ws_ready(ws_ready),
    .ws_ctx(ws_ctx),
    .ws_ltag(ws_ltag),
    .wd_valid(wd_valid),
    .wd_ctx(wd_ctx),
    .rs_valid(rs_valid),
    .rs_mask(rs_mask),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid)
);
