// Assertions for the PTE fetch port, bound into every instance
`include "abt_defs.vh"

module abt_pte_port_sva (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic rd_ready,
    input logic [`ABT_CTX_W-1:0] rd_ctx,
    input logic [`ABT_PA_W-1:0] rd_addr,
    input logic pr_valid,
    input logic pr_ready,
    input logic [`ABT_CTX_W-1:0] pr_ctx,
    input logic [63:0] pr_data,
    input logic pr_err,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [`ABT_AXI_ID_W-1:0] m_axi_arid,
    input logic [`ABT_PA_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [`ABT_AXI_ID_W-1:0] m_axi_rid,
    input logic [`ABT_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic err_valid,
    input logic [`ABT_PA_W-1:0] err_addr,
    input logic [1:0] err_resp
);

  localparam int NID = 1 << `ABT_AXI_ID_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reads accepted from the walker and not yet sent on AR, and reads sent
  // whose beat has not come back.
  logic [NID-1:0] queued;
  logic [NID-1:0] outstanding;
  logic [`ABT_PA_W-1:0] shadow_addr[NID];
  wire rd_fire = rd_valid && rd_ready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire [`ABT_PA_W-1:3] beat_addr = shadow_addr[m_axi_rid][`ABT_PA_W-1:3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      outstanding <= '0;
    end else begin
      if (rd_fire) begin
        queued[rd_ctx] <= 1'b1;
        shadow_addr[rd_ctx] <= rd_addr;
      end
      if (ar_fire) begin
        queued[m_axi_arid] <= 1'b0;
        outstanding[m_axi_arid] <= 1'b1;
      end
      if (r_fire) outstanding[m_axi_rid] <= 1'b0;
    end
  end

  // One read per ID
  a_one_read_per_id :
  assert property (rd_fire |-> !queued[rd_ctx] && !outstanding[rd_ctx]);
  a_ar_was_queued :
  assert property (ar_fire |-> queued[m_axi_arid] && !outstanding[m_axi_arid]);
  a_ar_address :
  assert property (m_axi_arvalid |-> m_axi_araddr == {shadow_addr[m_axi_arid][`ABT_PA_W-1:3], 3'b000});

  // Read channel
  a_r_for_busy_id :
  assert property (m_axi_rvalid |-> outstanding[m_axi_rid]);
  a_r_single_beat :
  assert property (m_axi_rvalid |-> m_axi_rlast);
  a_pr_passes_beat :
  assert property (pr_valid == m_axi_rvalid && pr_ready == m_axi_rready && pr_ctx == m_axi_rid);
  a_pr_half :
  assert property (pr_valid |-> pr_data == (beat_addr[3] ?
      m_axi_rdata[127:64] : m_axi_rdata[63:0]));
  a_pr_err :
  assert property (pr_valid |-> pr_err == (m_axi_rresp != `ABT_AXI_RESP_OKAY));

  // AR handshake and fixed fields
  a_ar_held :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));
  a_ar_fields :
  assert property (m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_arsize == 3'd3 &&
      m_axi_arburst == 2'b01);

  // error record follows each failing beat
  a_err_record :
  assert property (r_fire && m_axi_rresp != `ABT_AXI_RESP_OKAY |=> err_valid && err_resp == $past(
      m_axi_rresp
  ) && err_addr == {$past(
      beat_addr[`ABT_PA_W-1:3]
  ), 3'b000});
  a_err_only_on_error :
  assert property (err_valid |-> $past(r_fire && m_axi_rresp != `ABT_AXI_RESP_OKAY));

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !rd_ready && !m_axi_arvalid && !m_axi_rready && !pr_valid);
  a_err_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !err_valid);

  // Reads go out on AR in the order the walker gave them, at most two wait,
  // and each ID returns once to a walk that is waiting for it.
  logic [`ABT_CTX_W-1:0] ar_order_q[$];
  logic [NID-1:0] waiting;
  wire pr_fire = pr_valid && pr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_order_q.delete();
      waiting <= '0;
    end else begin
      if (ar_fire) void'(ar_order_q.pop_front());
      if (rd_fire) ar_order_q.push_back(rd_ctx);
      if (rd_fire) waiting[rd_ctx] <= 1'b1;
      if (pr_fire) waiting[pr_ctx] <= 1'b0;
    end
  end

  a_ar_order :
  assert property (ar_fire |-> ar_order_q.size() != 0 && m_axi_arid == ar_order_q[0]);
  a_ar_backlog :
  assert property (ar_order_q.size() <= 2 && m_axi_arvalid == (ar_order_q.size() != 0));
  a_pr_once :
  assert property (pr_valid |-> waiting[pr_ctx]);
  a_ar_for_waiting :
  assert property (ar_fire |-> waiting[m_axi_arid]);

endmodule

bind abt_pte_port abt_pte_port_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_ctx(rd_ctx),
    .rd_addr(rd_addr),
    .pr_valid(pr_valid),
    .pr_ready(pr_ready),
    .pr_ctx(pr_ctx),
    .pr_data(pr_data),
    .pr_err(pr_err),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .err_valid(err_valid),
    .err_addr(err_addr),
    .err_resp(err_resp)
);
