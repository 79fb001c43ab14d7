`include "abt_defs.vh"

// abt_pte_port between a walker that keeps one read per context and an AXI
// slave that answers only reads it was given
module pte_port_formal (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    input wire [`ABT_CTX_W-1:0] rd_ctx,
    input wire [`ABT_PA_W-1:0] rd_addr,
    input wire pr_ready,
    input wire m_axi_arready,
    input wire m_axi_rvalid,
    input wire [`ABT_AXI_ID_W-1:0] m_axi_rid,
    input wire [`ABT_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire track
);

  localparam integer NCTX = `ABT_NCTX;
  localparam integer CTX_W = `ABT_CTX_W;
  localparam integer PA_W = `ABT_PA_W;

  wire rd_ready;
  wire pr_valid;
  wire [CTX_W-1:0] pr_ctx;
  wire [63:0] pr_data;
  wire pr_err;
  wire m_axi_arvalid;
  wire [`ABT_AXI_ID_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arcache;
  wire m_axi_rready;
  wire err_valid;
  wire [PA_W-1:0] err_addr;
  wire [1:0] err_resp;

  abt_pte_port dut (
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
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(1'b1),
      .err_valid(err_valid),
      .err_addr(err_addr),
      .err_resp(err_resp)
  );

  wire rd_fire = rd_valid && rd_ready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire pr_fire = pr_valid && pr_ready;
  wire r_error = m_axi_rresp != `ABT_AXI_RESP_OKAY;

  // Reads the walker waits for, and reads sent on AR without a beat back
  reg [NCTX-1:0] pending_reg;
  reg [NCTX-1:0] issued_reg;
  reg [1:0] queued_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {NCTX{1'b0}};
      issued_reg  <= {NCTX{1'b0}};
      queued_reg  <= 2'd0;
    end else begin
      pending_reg <= (pending_reg | (rd_fire ? ({{(NCTX - 1) {1'b0}}, 1'b1} << rd_ctx) : {NCTX{1'b0}}))
          & ~(pr_fire ? ({{(NCTX - 1) {1'b0}}, 1'b1} << pr_ctx) : {NCTX{1'b0}});
      issued_reg <= (issued_reg | (ar_fire ? ({{(NCTX - 1) {1'b0}}, 1'b1} << m_axi_arid) : {NCTX{1'b0}}))
          & ~(r_fire ? ({{(NCTX - 1) {1'b0}}, 1'b1} << m_axi_rid) : {NCTX{1'b0}});
      queued_reg <= queued_reg + rd_fire - ar_fire;
    end
  end

  // One read, picked by the solver as the walker issues it
  reg tracked_reg;
  reg [1:0] ahead_reg;
  reg sent_reg;
  reg [CTX_W-1:0] tracked_ctx_reg;
  reg [PA_W-1:0] tracked_addr_reg;
  wire track_fire = rd_fire && track && !tracked_reg;
  wire tracked_ar = tracked_reg && !sent_reg && ar_fire && ahead_reg == 2'd0;
  wire tracked_r = tracked_reg && sent_reg && r_fire && m_axi_rid == tracked_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg <= 1'b0;
      sent_reg <= 1'b0;
      ahead_reg <= 2'd0;
    end else if (track_fire) begin
      tracked_reg <= 1'b1;
      sent_reg <= 1'b0;
      ahead_reg <= queued_reg - ar_fire;
    end else if (tracked_reg) begin
      if (!sent_reg && ar_fire) begin
        sent_reg  <= ahead_reg == 2'd0;
        ahead_reg <= ahead_reg - 2'd1;
      end
      if (tracked_r) tracked_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (track_fire) begin
      tracked_ctx_reg  <= rd_ctx;
      tracked_addr_reg <= rd_addr;
    end
  end

  reg past_valid = 1'b0;
  reg past_tracked_error;
  reg [1:0] past_rresp;
  reg past_r_error;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_tracked_error <= rst_n && tracked_r && r_error;
    past_r_error <= rst_n && r_fire && r_error;
    past_rresp <= m_axi_rresp;
  end

  // Environment: the walker keeps one read per context, and the slave
  // returns a beat only for a read it was given and holds it until taken.
  reg past_r_wait;
  reg [`ABT_AXI_ID_W-1:0] past_rid;
  reg [`ABT_AXI_DATA_W-1:0] past_rdata;

  always @(posedge clk) begin
    past_r_wait <= rst_n && m_axi_rvalid && !m_axi_rready;
    past_rid <= m_axi_rid;
    past_rdata <= m_axi_rdata;
  end

  always @(*) begin
    if (!past_valid) assume (!rst_n);
    if (rd_valid) assume (!pending_reg[rd_ctx]);
    if (m_axi_rvalid) assume (issued_reg[m_axi_rid]);
    if (past_valid && rst_n && past_r_wait) begin
      assume (m_axi_rvalid && m_axi_rid == past_rid && m_axi_rdata == past_rdata &&
              m_axi_rresp == past_rresp);
    end
  end

  always @(*) begin
    if (past_valid && rst_n) begin
      // reads accepted wait on AR in order, at most two, never stalled
      assert (queued_reg <= 2'd2);
      assert (m_axi_arvalid == (queued_reg != 2'd0));
      assert (!tracked_reg || sent_reg || ahead_reg < queued_reg);
      assert (!tracked_ar || (m_axi_arid == tracked_ctx_reg &&
                              m_axi_araddr == {tracked_addr_reg[PA_W-1:3], 3'b000}));
      assert (!m_axi_arvalid || (m_axi_arlen == 8'd0 && m_axi_arsize == 3'd3));

      // one read in flight per ID, and only for a context that waits
      assert (!ar_fire || (pending_reg[m_axi_arid] && !issued_reg[m_axi_arid]));

      // every beat is one return with its own context and its half
      assert (pr_valid == m_axi_rvalid);
      assert (m_axi_rready == pr_ready);
      assert (pr_ctx == m_axi_rid);
      assert (!pr_valid || pending_reg[pr_ctx]);
      assert (!tracked_r || pr_data == (tracked_addr_reg[3] ?
          m_axi_rdata[127:64] : m_axi_rdata[63:0]));

      // an error beat gives pr_err and then the error record
      assert (!pr_valid || pr_err == r_error);
      assert (err_valid == past_r_error);
      assert (!err_valid || err_resp == past_rresp);
      assert (!past_tracked_error || err_addr == {tracked_addr_reg[PA_W-1:3], 3'b000});
    end
    if (past_valid && !rst_n) begin
      assert (!rd_ready && !m_axi_arvalid && !m_axi_rready && !pr_valid && !err_valid);
    end
  end

  // Reachability
  always @(*) begin
    if (past_valid && rst_n) begin
      cover (tracked_r && r_error && m_axi_rvalid && queued_reg == 2'd2);
      cover (past_tracked_error && tracked_ctx_reg == {CTX_W{1'b1}});
    end
  end

endmodule
