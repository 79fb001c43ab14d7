`include "abt_defs.vh"

// PTE reads for the walker on a single-beat AXI4 read channel. A walk context
// has at most one read in flight and its index is the AXI ID, so reads come
// back in any order without a reorder buffer. We keep the address of each ID
// to pick the 64-bit half of the 128-bit beat and to report a failing read.
module abt_pte_port (
    input wire clk,
    input wire rst_n,

    // PTE reads from the walker
    input wire rd_valid,
    output wire rd_ready,
    input wire [`ABT_CTX_W-1:0] rd_ctx,
    // PTEs are 8-byte aligned, so address bits 2:0 are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`ABT_PA_W-1:0] rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire pr_valid,
    input wire pr_ready,
    output wire [`ABT_CTX_W-1:0] pr_ctx,
    output wire [63:0] pr_data,
    output wire pr_err,

    // AXI4 read master
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [`ABT_AXI_ID_W-1:0] m_axi_arid,
    output wire [`ABT_PA_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [2:0] m_axi_arprot,
    output wire [3:0] m_axi_arcache,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [`ABT_AXI_ID_W-1:0] m_axi_rid,
    input wire [`ABT_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    // every read is one beat, so rlast carries nothing (the checker asserts it)
    /* verilator lint_off UNUSEDSIGNAL */
    input wire m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // last read error
    output wire err_valid,
    output wire [`ABT_PA_W-1:0] err_addr,
    output wire [1:0] err_resp
);

  localparam integer NCTX = `ABT_NCTX;
  localparam integer PTE_ADDR_W = `ABT_PA_W - 3;
  localparam [7:0] AR_LEN_SINGLE = 8'd0;
  localparam [2:0] AR_SIZE_8B = 3'd3;
  localparam [1:0] AR_BURST_INCR = 2'b01;
  localparam [2:0] AR_PROT_PRIV_DATA = 3'b001;
  localparam [3:0] AR_CACHE_NORMAL = 4'b0011;

  // AR register and skid slot
  reg ar_valid_reg;
  reg [`ABT_CTX_W-1:0] ar_id_reg;
  reg [PTE_ADDR_W-1:0] ar_addr_reg;
  reg skid_valid_reg;
  reg [`ABT_CTX_W-1:0] skid_id_reg;
  reg [PTE_ADDR_W-1:0] skid_addr_reg;

  // per-ID read address
  reg [PTE_ADDR_W-1:0] read_addr_reg[0:NCTX-1];

  // error record
  reg err_valid_reg;
  reg [PTE_ADDR_W-1:0] err_addr_reg;
  reg [1:0] err_resp_reg;

  wire rd_fire;
  wire ar_open;
  wire r_fire;
  wire [PTE_ADDR_W-1:0] beat_addr;

  // The skid slot keeps rd_ready a flop output, so the walker never sees
  // arready combinationally.
  assign rd_ready = rst_n && !skid_valid_reg;
  assign rd_fire  = rd_valid && rd_ready;
  assign ar_open  = !ar_valid_reg || m_axi_arready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg   <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (ar_open) begin
      ar_valid_reg   <= skid_valid_reg || rd_fire;
      skid_valid_reg <= 1'b0;
    end else if (rd_fire) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ar_open) begin
      ar_id_reg   <= skid_valid_reg ? skid_id_reg : rd_ctx;
      ar_addr_reg <= skid_valid_reg ? skid_addr_reg : rd_addr[`ABT_PA_W-1:3];
    end
    if (!ar_open && rd_fire) begin
      skid_id_reg   <= rd_ctx;
      skid_addr_reg <= rd_addr[`ABT_PA_W-1:3];
    end
    if (rd_fire) begin
      read_addr_reg[rd_ctx] <= rd_addr[`ABT_PA_W-1:3];
    end
  end

  // read address
  assign m_axi_arvalid = rst_n && ar_valid_reg;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = {ar_addr_reg, 3'b000};
  assign m_axi_arlen = AR_LEN_SINGLE;
  assign m_axi_arsize = AR_SIZE_8B;
  assign m_axi_arburst = AR_BURST_INCR;
  assign m_axi_arprot = AR_PROT_PRIV_DATA;
  assign m_axi_arcache = AR_CACHE_NORMAL;

  // read data
  assign beat_addr = read_addr_reg[m_axi_rid];
  assign m_axi_rready = rst_n && pr_ready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign pr_valid = rst_n && m_axi_rvalid;
  assign pr_ctx = m_axi_rid;
  assign pr_data = beat_addr[0] ? m_axi_rdata[127:64] : m_axi_rdata[63:0];

  // EXOKAY is never asked for, so it counts as an error like SLVERR and DECERR.
  assign pr_err = m_axi_rresp != `ABT_AXI_RESP_OKAY;

  // error record
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= r_fire && pr_err;
    end
  end

  always @(posedge clk) begin
    if (r_fire && pr_err) begin
      err_addr_reg <= beat_addr;
      err_resp_reg <= m_axi_rresp;
    end
  end

  assign err_valid = rst_n && err_valid_reg;
  assign err_addr  = {err_addr_reg, 3'b000};
  assign err_resp  = err_resp_reg;

endmodule
