// Aberlour-TLB top-level testbench
`timescale 1ns / 1ps
`include "abt_defs.vh"

module abt_tb #(
    parameter GSTAGE_EN = 1,
    parameter XLINK_EN = 1
);
  import abt_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  abt_tb_if tbif (.clk(clk));

  abt_top #(
      .GSTAGE_EN(GSTAGE_EN),
      .XLINK_EN (XLINK_EN)
  ) dut (
      .clk(clk),
      .rst_n(tbif.rst_n),
      .s_core_req_valid(tbif.req_valid),
      .s_core_req_ready(tbif.req_ready),
      .s_core_req_op(tbif.req_op),
      .s_core_req_id(tbif.req_id),
      .s_core_req_addr(tbif.req_addr),
      .s_core_req_virt(tbif.req_virt),
      .s_core_req_kind(tbif.req_kind),
      .s_core_req_rs1_en(tbif.req_rs1_en),
      .s_core_req_rs2_en(tbif.req_rs2_en),
      .s_core_req_rs2(tbif.req_rs2),
      .m_core_rsp_valid(tbif.rsp_valid),
      .m_core_rsp_id(tbif.rsp_id),
      .m_core_rsp_kind(tbif.rsp_kind),
      .m_core_rsp_hit(tbif.rsp_hit),
      .m_core_rsp_ppn(tbif.rsp_ppn),
      .m_core_rsp_size(tbif.rsp_size),
      .m_core_rsp_vsperm(tbif.rsp_vsperm),
      .m_core_rsp_gperm(tbif.rsp_gperm),
      .m_core_rsp_gppn(tbif.rsp_gppn),
      .m_core_rsp_fault(tbif.rsp_fault),
      .m_core_rsp_implicit(tbif.rsp_implicit),
      .m_core_rsp_gpa(tbif.rsp_gpa),
      .m_l1_inv_valid(tbif.inv_valid),
      .m_l1_inv_mask(tbif.inv_mask),
      .m_l1_inv_stage(tbif.inv_stage),
      .m_l1_inv_addr_en(tbif.inv_addr_en),
      .m_l1_inv_asid_en(tbif.inv_asid_en),
      .m_l1_inv_vmid_en(tbif.inv_vmid_en),
      .m_l1_inv_asid(tbif.inv_asid),
      .m_l1_inv_vmid(tbif.inv_vmid),
      .m_l1_inv_vpn(tbif.inv_vpn),
      .m_l1_inv_pages(tbif.inv_pages),
      .m_axi_arvalid(tbif.arvalid),
      .m_axi_arready(tbif.arready),
      .m_axi_arid(tbif.arid),
      .m_axi_araddr(tbif.araddr),
      .m_axi_arlen(tbif.arlen),
      .m_axi_arsize(tbif.arsize),
      .m_axi_arburst(tbif.arburst),
      .m_axi_arprot(tbif.arprot),
      .m_axi_arcache(tbif.arcache),
      .m_axi_rvalid(tbif.rvalid),
      .m_axi_rready(tbif.rready),
      .m_axi_rid(tbif.rid),
      .m_axi_rdata(tbif.rdata),
      .m_axi_rresp(tbif.rresp),
      .m_axi_rlast(tbif.rlast),
      .s_axil_awvalid(tbif.awvalid),
      .s_axil_awready(tbif.awready),
      .s_axil_awaddr(tbif.awaddr),
      .s_axil_awprot(tbif.awprot),
      .s_axil_wvalid(tbif.wvalid),
      .s_axil_wready(tbif.wready),
      .s_axil_wdata(tbif.wdata),
      .s_axil_wstrb(tbif.wstrb),
      .s_axil_bvalid(tbif.bvalid),
      .s_axil_bready(tbif.bready),
      .s_axil_bresp(tbif.bresp),
      .s_axil_arvalid(tbif.lar_valid),
      .s_axil_arready(tbif.lar_ready),
      .s_axil_araddr(tbif.lar_addr),
      .s_axil_arprot(tbif.lar_prot),
      .s_axil_rvalid(tbif.lr_valid),
      .s_axil_rready(tbif.lr_ready),
      .s_axil_rdata(tbif.lr_data),
      .s_axil_rresp(tbif.lr_resp),
      .m_xlink_valid(tbif.tx_valid),
      .m_xlink_ready(tbif.tx_ready),
      .m_xlink_data(tbif.tx_data),
      .s_xlink_valid(tbif.rx_valid),
      .s_xlink_ready(tbif.rx_ready),
      .s_xlink_data(tbif.rx_data),
      .m_xlink_ack_valid(tbif.tx_ack_valid),
      .m_xlink_ack_tag(tbif.tx_ack_tag),
      .s_xlink_ack_valid(tbif.rx_ack_valid),
      .s_xlink_ack_tag(tbif.rx_ack_tag),
      .irq(tbif.irq)
  );

  assign tbif.gq_fire = dut.u_cmd_regs.gq_valid && dut.u_cmd_regs.gq_ready;

  // Walks in flight, from the walk-start and walk-done reports
  always_ff @(posedge clk) begin
    if (!tbif.rst_n) begin
      tbif.walking <= '0;
    end else begin
      logic [`ABT_NCTX-1:0] walking_next;
      walking_next = tbif.walking;
      if (dut.wd_valid) walking_next[dut.wd_ctx] = 1'b0;
      if (dut.ws_valid && dut.ws_ready) walking_next[dut.ws_ctx] = 1'b1;
      tbif.walking <= walking_next;
    end
  end

  abt_tb_cover u_cover (.tbif(tbif));

  abt_env env;

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    env = new(tbif, GSTAGE_EN != 0, XLINK_EN != 0, name);
    env.start();
    abt_tests::run(env, name);
    env.finish();
  end

  initial begin
    wait (env != null && env.started);
    env.run();
  end
endmodule
