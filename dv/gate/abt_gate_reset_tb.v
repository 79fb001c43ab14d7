// Reset from an unknown state at gate level
`timescale 1ns / 1ps
`include "abt_defs.vh"

module abt_gate_reset_tb;
  localparam NCORE = `ABT_NCORE;
  localparam RESET_CYCLES = 4;
  localparam IDLE_CYCLES = 16;

  reg clk = 1'b0;
  reg rst_n;
  always #1.25 clk = ~clk;

  // Valid and ready inputs are held idle. Every payload input stays X, so a
  // control output that leaks an unqualified payload shows up as X.
  wire [NCORE-1:0] s_core_req_ready;
  wire [NCORE-1:0] m_core_rsp_valid;
  wire [NCORE*`ABT_ID_W-1:0] m_core_rsp_id;
  wire [NCORE*2-1:0] m_core_rsp_kind;
  wire [NCORE-1:0] m_core_rsp_hit;
  wire [NCORE*`ABT_PPN_W-1:0] m_core_rsp_ppn;
  wire [NCORE*`ABT_SIZE_W-1:0] m_core_rsp_size;
  wire [NCORE*`ABT_VSPERM_W-1:0] m_core_rsp_vsperm;
  wire [NCORE*`ABT_GPERM_W-1:0] m_core_rsp_gperm;
  wire [NCORE*`ABT_GPPN_W-1:0] m_core_rsp_gppn;
  wire [NCORE*`ABT_FAULT_W-1:0] m_core_rsp_fault;
  wire [NCORE-1:0] m_core_rsp_implicit;
  wire [NCORE*`ABT_GPA_W-1:0] m_core_rsp_gpa;
  wire m_l1_inv_valid;
  wire [NCORE-1:0] m_l1_inv_mask;
  wire [`ABT_STAGE_W-1:0] m_l1_inv_stage;
  wire m_l1_inv_addr_en;
  wire m_l1_inv_asid_en;
  wire m_l1_inv_vmid_en;
  wire [`ABT_ASID_W-1:0] m_l1_inv_asid;
  wire [`ABT_VMID_W-1:0] m_l1_inv_vmid;
  wire [`ABT_VPN_W-1:0] m_l1_inv_vpn;
  wire [`ABT_PAGES_W-1:0] m_l1_inv_pages;
  wire m_axi_arvalid;
  wire [`ABT_AXI_ID_W-1:0] m_axi_arid;
  wire [`ABT_PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arcache;
  wire m_axi_rready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [`ABT_REG_DATA_W-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire m_xlink_valid;
  wire [63:0] m_xlink_data;
  wire s_xlink_ready;
  wire m_xlink_ack_valid;
  wire [`ABT_LINK_TAG_W-1:0] m_xlink_ack_tag;
  wire irq;

  abt_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_core_req_valid({NCORE{1'b0}}),
      .s_core_req_ready(s_core_req_ready),
      .s_core_req_op({NCORE * `ABT_OP_W{1'bx}}),
      .s_core_req_id({NCORE * `ABT_ID_W{1'bx}}),
      .s_core_req_addr({NCORE * `ABT_VA_W{1'bx}}),
      .s_core_req_virt({NCORE{1'bx}}),
      .s_core_req_kind({NCORE * `ABT_KIND_W{1'bx}}),
      .s_core_req_rs1_en({NCORE{1'bx}}),
      .s_core_req_rs2_en({NCORE{1'bx}}),
      .s_core_req_rs2({NCORE * `ABT_ASID_W{1'bx}}),
      .m_core_rsp_valid(m_core_rsp_valid),
      .m_core_rsp_id(m_core_rsp_id),
      .m_core_rsp_kind(m_core_rsp_kind),
      .m_core_rsp_hit(m_core_rsp_hit),
      .m_core_rsp_ppn(m_core_rsp_ppn),
      .m_core_rsp_size(m_core_rsp_size),
      .m_core_rsp_vsperm(m_core_rsp_vsperm),
      .m_core_rsp_gperm(m_core_rsp_gperm),
      .m_core_rsp_gppn(m_core_rsp_gppn),
      .m_core_rsp_fault(m_core_rsp_fault),
      .m_core_rsp_implicit(m_core_rsp_implicit),
      .m_core_rsp_gpa(m_core_rsp_gpa),
      .m_l1_inv_valid(m_l1_inv_valid),
      .m_l1_inv_mask(m_l1_inv_mask),
      .m_l1_inv_stage(m_l1_inv_stage),
      .m_l1_inv_addr_en(m_l1_inv_addr_en),
      .m_l1_inv_asid_en(m_l1_inv_asid_en),
      .m_l1_inv_vmid_en(m_l1_inv_vmid_en),
      .m_l1_inv_asid(m_l1_inv_asid),
      .m_l1_inv_vmid(m_l1_inv_vmid),
      .m_l1_inv_vpn(m_l1_inv_vpn),
      .m_l1_inv_pages(m_l1_inv_pages),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid({`ABT_AXI_ID_W{1'bx}}),
      .m_axi_rdata({`ABT_AXI_DATA_W{1'bx}}),
      .m_axi_rresp(2'bxx),
      .m_axi_rlast(1'bx),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr({`ABT_REG_ADDR_W{1'bx}}),
      .s_axil_awprot(3'bxxx),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata({`ABT_REG_DATA_W{1'bx}}),
      .s_axil_wstrb(4'bxxxx),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr({`ABT_REG_ADDR_W{1'bx}}),
      .s_axil_arprot(3'bxxx),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_xlink_valid(m_xlink_valid),
      .m_xlink_ready(1'b1),
      .m_xlink_data(m_xlink_data),
      .s_xlink_valid(1'b0),
      .s_xlink_ready(s_xlink_ready),
      .s_xlink_data(64'bx),
      .m_xlink_ack_valid(m_xlink_ack_valid),
      .m_xlink_ack_tag(m_xlink_ack_tag),
      .s_xlink_ack_valid(1'b0),
      .s_xlink_ack_tag({`ABT_LINK_TAG_W{1'bx}}),
      .irq(irq)
  );

  // Every output is printed in each checked cycle, and reset_check.sh judges
  // the log, so an output left out here fails there as missing.
  integer cycle;

  task show;
    input [8*8-1:0] phase;
    begin
      $display("OUT %0s %0d s_core_req_ready %b", phase, cycle, s_core_req_ready);
      $display("OUT %0s %0d m_core_rsp_valid %b", phase, cycle, m_core_rsp_valid);
      $display("OUT %0s %0d m_core_rsp_id %b", phase, cycle, m_core_rsp_id);
      $display("OUT %0s %0d m_core_rsp_kind %b", phase, cycle, m_core_rsp_kind);
      $display("OUT %0s %0d m_core_rsp_hit %b", phase, cycle, m_core_rsp_hit);
      $display("OUT %0s %0d m_core_rsp_ppn %b", phase, cycle, m_core_rsp_ppn);
      $display("OUT %0s %0d m_core_rsp_size %b", phase, cycle, m_core_rsp_size);
      $display("OUT %0s %0d m_core_rsp_vsperm %b", phase, cycle, m_core_rsp_vsperm);
      $display("OUT %0s %0d m_core_rsp_gperm %b", phase, cycle, m_core_rsp_gperm);
      $display("OUT %0s %0d m_core_rsp_gppn %b", phase, cycle, m_core_rsp_gppn);
      $display("OUT %0s %0d m_core_rsp_fault %b", phase, cycle, m_core_rsp_fault);
      $display("OUT %0s %0d m_core_rsp_implicit %b", phase, cycle, m_core_rsp_implicit);
      $display("OUT %0s %0d m_core_rsp_gpa %b", phase, cycle, m_core_rsp_gpa);
      $display("OUT %0s %0d m_l1_inv_valid %b", phase, cycle, m_l1_inv_valid);
      $display("OUT %0s %0d m_l1_inv_mask %b", phase, cycle, m_l1_inv_mask);
      $display("OUT %0s %0d m_l1_inv_stage %b", phase, cycle, m_l1_inv_stage);
      $display("OUT %0s %0d m_l1_inv_addr_en %b", phase, cycle, m_l1_inv_addr_en);
      $display("OUT %0s %0d m_l1_inv_asid_en %b", phase, cycle, m_l1_inv_asid_en);
      $display("OUT %0s %0d m_l1_inv_vmid_en %b", phase, cycle, m_l1_inv_vmid_en);
      $display("OUT %0s %0d m_l1_inv_asid %b", phase, cycle, m_l1_inv_asid);
      $display("OUT %0s %0d m_l1_inv_vmid %b", phase, cycle, m_l1_inv_vmid);
      $display("OUT %0s %0d m_l1_inv_vpn %b", phase, cycle, m_l1_inv_vpn);
      $display("OUT %0s %0d m_l1_inv_pages %b", phase, cycle, m_l1_inv_pages);
      $display("OUT %0s %0d m_axi_arvalid %b", phase, cycle, m_axi_arvalid);
      $display("OUT %0s %0d m_axi_arid %b", phase, cycle, m_axi_arid);
      $display("OUT %0s %0d m_axi_araddr %b", phase, cycle, m_axi_araddr);
      $display("OUT %0s %0d m_axi_arlen %b", phase, cycle, m_axi_arlen);
      $display("OUT %0s %0d m_axi_arsize %b", phase, cycle, m_axi_arsize);
      $display("OUT %0s %0d m_axi_arburst %b", phase, cycle, m_axi_arburst);
      $display("OUT %0s %0d m_axi_arprot %b", phase, cycle, m_axi_arprot);
      $display("OUT %0s %0d m_axi_arcache %b", phase, cycle, m_axi_arcache);
      $display("OUT %0s %0d m_axi_rready %b", phase, cycle, m_axi_rready);
      $display("OUT %0s %0d s_axil_awready %b", phase, cycle, s_axil_awready);
      $display("OUT %0s %0d s_axil_wready %b", phase, cycle, s_axil_wready);
      $display("OUT %0s %0d s_axil_bvalid %b", phase, cycle, s_axil_bvalid);
      $display("OUT %0s %0d s_axil_bresp %b", phase, cycle, s_axil_bresp);
      $display("OUT %0s %0d s_axil_arready %b", phase, cycle, s_axil_arready);
      $display("OUT %0s %0d s_axil_rvalid %b", phase, cycle, s_axil_rvalid);
      $display("OUT %0s %0d s_axil_rdata %b", phase, cycle, s_axil_rdata);
      $display("OUT %0s %0d s_axil_rresp %b", phase, cycle, s_axil_rresp);
      $display("OUT %0s %0d m_xlink_valid %b", phase, cycle, m_xlink_valid);
      $display("OUT %0s %0d m_xlink_data %b", phase, cycle, m_xlink_data);
      $display("OUT %0s %0d s_xlink_ready %b", phase, cycle, s_xlink_ready);
      $display("OUT %0s %0d m_xlink_ack_valid %b", phase, cycle, m_xlink_ack_valid);
      $display("OUT %0s %0d m_xlink_ack_tag %b", phase, cycle, m_xlink_ack_tag);
      $display("OUT %0s %0d irq %b", phase, cycle, irq);
    end
  endtask

  initial begin
    rst_n = 1'b0;

    // Reset held from an unknown state, checked once the first edge has passed
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      show("reset");
    end
    rst_n = 1'b1;

    // Idle after reset, from the cycle it is released
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      #0.5;
      show("idle");
      @(posedge clk);
    end

    $display("DONE %0d %0d", RESET_CYCLES, IDLE_CYCLES);
    $finish;
  end
endmodule
