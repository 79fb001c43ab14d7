// Testbench view of the abt_top ports
`include "abt_defs.vh"
interface abt_tb_if (
    input logic clk
);
  logic rst_n;

  // core requests
  logic [7:0] req_valid;
  logic [7:0] req_ready;
  logic [7:0][1:0] req_op;
  logic [7:0][2:0] req_id;
  logic [7:0][63:0] req_addr;
  logic [7:0] req_virt;
  logic [7:0][1:0] req_kind;
  logic [7:0] req_rs1_en;
  logic [7:0] req_rs2_en;
  logic [7:0][15:0] req_rs2;

  // core responses
  logic [7:0] rsp_valid;
  logic [7:0][2:0] rsp_id;
  logic [7:0][1:0] rsp_kind;
  logic [7:0] rsp_hit;
  logic [7:0][43:0] rsp_ppn;
  logic [7:0][2:0] rsp_size;
  logic [7:0][6:0] rsp_vsperm;
  logic [7:0][5:0] rsp_gperm;
  logic [7:0][37:0] rsp_gppn;
  logic [7:0][1:0] rsp_fault;
  logic [7:0] rsp_implicit;
  logic [7:0][55:0] rsp_gpa;

  // L1 invalidation broadcast
  logic inv_valid;
  logic [7:0] inv_mask;
  logic [1:0] inv_stage;
  logic inv_addr_en;
  logic inv_asid_en;
  logic inv_vmid_en;
  logic [15:0] inv_asid;
  logic [13:0] inv_vmid;
  logic [37:0] inv_vpn;
  logic [15:0] inv_pages;

  // AXI4 read port
  logic arvalid;
  logic arready;
  logic [3:0] arid;
  logic [55:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [2:0] arprot;
  logic [3:0] arcache;
  logic rvalid;
  logic rready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // AXI4-Lite registers
  logic awvalid;
  logic awready;
  logic [11:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic lar_valid;
  logic lar_ready;
  logic [11:0] lar_addr;
  logic [2:0] lar_prot;
  logic lr_valid;
  logic lr_ready;
  logic [31:0] lr_data;
  logic [1:0] lr_resp;

  // cross-cluster link
  logic tx_valid;
  logic tx_ready;
  logic [63:0] tx_data;
  logic rx_valid;
  logic rx_ready;
  logic [63:0] rx_data;
  logic tx_ack_valid;
  logic [1:0] tx_ack_tag;
  logic rx_ack_valid;
  logic [1:0] rx_ack_tag;

  logic irq;

  // Global queue dequeue inside the block, the accept of a global command
  logic gq_fire;

  // Walk contexts between walk start and walk done
  logic [`ABT_NCTX-1:0] walking;

  // Swept lookup of the start-cycle test, set by the test for the cover points
  logic probe_on;
  logic [2:0] probe_core;
  logic [2:0] probe_id;
endinterface
