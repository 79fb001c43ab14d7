`include "abt_defs.vh"

module abt_top #(
    parameter GSTAGE_EN = 1,
    parameter XLINK_EN  = 1
) (
    input wire clk,
    input wire rst_n,

    // core requests
    input wire [`ABT_NCORE-1:0] s_core_req_valid,
    output wire [`ABT_NCORE-1:0] s_core_req_ready,
    input wire [`ABT_NCORE*`ABT_OP_W-1:0] s_core_req_op,
    input wire [`ABT_NCORE*`ABT_ID_W-1:0] s_core_req_id,
    input wire [`ABT_NCORE*`ABT_VA_W-1:0] s_core_req_addr,
    input wire [`ABT_NCORE-1:0] s_core_req_virt,
    input wire [`ABT_NCORE*`ABT_KIND_W-1:0] s_core_req_kind,
    input wire [`ABT_NCORE-1:0] s_core_req_rs1_en,
    input wire [`ABT_NCORE-1:0] s_core_req_rs2_en,
    input wire [`ABT_NCORE*`ABT_ASID_W-1:0] s_core_req_rs2,

    // core responses
    output wire [`ABT_NCORE-1:0] m_core_rsp_valid,
    output wire [`ABT_NCORE*`ABT_ID_W-1:0] m_core_rsp_id,
    output wire [`ABT_NCORE*2-1:0] m_core_rsp_kind,
    output wire [`ABT_NCORE-1:0] m_core_rsp_hit,
    output wire [`ABT_NCORE*`ABT_PPN_W-1:0] m_core_rsp_ppn,
    output wire [`ABT_NCORE*`ABT_SIZE_W-1:0] m_core_rsp_size,
    output wire [`ABT_NCORE*`ABT_VSPERM_W-1:0] m_core_rsp_vsperm,
    output wire [`ABT_NCORE*`ABT_GPERM_W-1:0] m_core_rsp_gperm,
    output wire [`ABT_NCORE*`ABT_GPPN_W-1:0] m_core_rsp_gppn,
    output wire [`ABT_NCORE*`ABT_FAULT_W-1:0] m_core_rsp_fault,
    output wire [`ABT_NCORE-1:0] m_core_rsp_implicit,
    output wire [`ABT_NCORE*`ABT_GPA_W-1:0] m_core_rsp_gpa,

    // L1 invalidation broadcast
    output wire m_l1_inv_valid,
    output wire [`ABT_NCORE-1:0] m_l1_inv_mask,
    output wire [`ABT_STAGE_W-1:0] m_l1_inv_stage,
    output wire m_l1_inv_addr_en,
    output wire m_l1_inv_asid_en,
    output wire m_l1_inv_vmid_en,
    output wire [`ABT_ASID_W-1:0] m_l1_inv_asid,
    output wire [`ABT_VMID_W-1:0] m_l1_inv_vmid,
    output wire [`ABT_VPN_W-1:0] m_l1_inv_vpn,
    output wire [`ABT_PAGES_W-1:0] m_l1_inv_pages,

    // AXI4 read master for PTE fetches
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
    input wire m_axi_rlast,

    // AXI4-Lite register slave
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`ABT_REG_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [`ABT_REG_DATA_W-1:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [`ABT_REG_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [`ABT_REG_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    // cross-cluster invalidation link
    output wire m_xlink_valid,
    input wire m_xlink_ready,
    output wire [63:0] m_xlink_data,
    input wire s_xlink_valid,
    output wire s_xlink_ready,
    input wire [63:0] s_xlink_data,
    output wire m_xlink_ack_valid,
    output wire [`ABT_LINK_TAG_W-1:0] m_xlink_ack_tag,
    input wire s_xlink_ack_valid,
    input wire [`ABT_LINK_TAG_W-1:0] s_xlink_ack_tag,

    output wire irq
);

  // Core port to crossbar
  wire [`ABT_NCORE-1:0] lk_valid;
  wire [`ABT_NCORE*`ABT_VPN_W-1:0] lk_vpn;
  wire [`ABT_NCORE*`ABT_LTAG_W-1:0] lk_ltag;
  wire [`ABT_NCORE*`ABT_ID_W-1:0] lk_id;
  wire [`ABT_NCORE-1:0] lk_grant;

  // Crossbar to slices
  wire [`ABT_NSLICE-1:0] sl_lk_valid;
  wire [`ABT_NSLICE*`ABT_CORE_W-1:0] sl_lk_core;
  wire [`ABT_NSLICE*`ABT_VPN_W-1:0] sl_lk_vpn;
  wire [`ABT_NSLICE*`ABT_LTAG_W-1:0] sl_lk_ltag;
  wire [`ABT_NSLICE*`ABT_ID_W-1:0] sl_lk_id;
  wire [`ABT_NSLICE-1:0] sl_mnt_grant;
  wire [`ABT_NSLICE-1:0] sl_scr_grant;
  wire [`ABT_NSLICE-1:0] mnt_req;

  // Slice results
  wire [`ABT_NSLICE-1:0] res_valid;
  wire [`ABT_NSLICE*`ABT_CORE_W-1:0] res_core;
  wire [`ABT_NSLICE*`ABT_ID_W-1:0] res_id;
  wire [`ABT_NSLICE-1:0] res_hit;
  wire [`ABT_NSLICE*`ABT_VPN_W-1:0] res_vpn;
  wire [`ABT_NSLICE*`ABT_LTAG_W-1:0] res_ltag;
  wire [`ABT_NSLICE*`ABT_XL_W-1:0] res_xlate;

  // Slice misses registered for the miss table (cycle 3)
  reg [`ABT_NSLICE-1:0] miss_valid_reg;
  reg [`ABT_NSLICE*`ABT_CORE_W-1:0] miss_core_reg;
  reg [`ABT_NSLICE*`ABT_ID_W-1:0] miss_id_reg;
  reg [`ABT_NSLICE*`ABT_VPN_W-1:0] miss_vpn_reg;
  reg [`ABT_NSLICE*`ABT_LTAG_W-1:0] miss_ltag_reg;

  // Slice result routed back to each core
  reg [`ABT_NCORE-1:0] core_res_valid;
  reg [`ABT_NCORE-1:0] core_res_hit;
  reg [`ABT_NCORE*`ABT_XL_W-1:0] core_res_xlate;

  // Scrubber
  wire [`ABT_NSLICE-1:0] scr_req;
  wire [`ABT_NSLICE*`ABT_SET_W-1:0] scr_set;
  wire [`ABT_NLTAG-1:0] scr_mask;
  wire scr_urgent;
  wire [`ABT_NSLICE-1:0] scr_done;
  wire sweep_done;
  wire [`ABT_NLTAG-1:0] sweep_mask;
  wire [`ABT_NLTAG-1:0] sweep_need;
  wire tag_wait;

  // Fills
  wire [`ABT_NSLICE-1:0] fill_valid;
  wire [`ABT_NSLICE-1:0] fill_ready;
  wire [`ABT_CTX_W-1:0] fill_ctx;
  wire [`ABT_LTAG_W-1:0] fill_ltag;
  wire [`ABT_VPN_W-1:0] fill_vpn;
  wire [`ABT_XL_W-1:0] fill_xlate;
  wire [`ABT_NSLICE-1:0] fill_done;
  wire [`ABT_NSLICE*`ABT_CTX_W-1:0] fill_done_ctx;

  // Probes
  wire [`ABT_NSLICE-1:0] prb_valid;
  wire [`ABT_NSLICE-1:0] prb_ready;
  wire [`ABT_NLTAG-1:0] prb_mask;
  wire [`ABT_VPN_W-1:0] prb_vpn;
  wire [2:0] prb_pages;
  wire [`ABT_NSLICE-1:0] prb_done;

  // Local tags
  wire [`ABT_NCORE-1:0] rv_req;
  wire [`ABT_NCORE*`ABT_KEY_W-1:0] rv_key;
  wire [`ABT_NCORE-1:0] rv_ack;
  wire [`ABT_LTAG_W-1:0] rv_ltag;
  wire [`ABT_NCORE*`ABT_NLTAG-1:0] port_hold;
  wire [`ABT_NSLICE*`ABT_NLTAG-1:0] slice_hold;
  reg [`ABT_NSLICE*`ABT_NLTAG-1:0] lookup_hold;
  wire [`ABT_NLTAG-1:0] miss_hold;
  wire [`ABT_NLTAG-1:0] ltag_active;
  wire [`ABT_NLTAG-1:0] ltag_free;
  wire [`ABT_NLTAG-1:0] ent_virt;
  wire [`ABT_NLTAG*`ABT_VMID_W-1:0] ent_vmid;
  wire [`ABT_NLTAG*`ABT_ASID_W-1:0] ent_asid;
  wire [`ABT_NLTAG-1:0] ent_split;
  wire rt_valid;
  wire [`ABT_NLTAG-1:0] rt_mask;
  wire [`ABT_NLTAG-1:0] ret_mask;
  wire [`ABT_LTAG_W-1:0] mr_ltag;
  wire [`ABT_KEY_W-1:0] mr_key;
  wire split_valid;
  wire [`ABT_LTAG_W-1:0] split_ltag;
  wire flush_swept;

  // Walks
  wire ws_valid;
  wire ws_ready;
  wire [`ABT_CTX_W-1:0] ws_ctx;
  wire [`ABT_VPN_W-1:0] ws_vpn;
  wire [`ABT_LTAG_W-1:0] ws_ltag;
  wire wd_valid;
  wire [`ABT_CTX_W-1:0] wd_ctx;
  wire [`ABT_FAULT_W-1:0] wd_fault;
  wire wd_implicit;
  wire [`ABT_GPA_W-1:0] wd_gpa;
  wire [`ABT_XL_W-1:0] wd_xlate;
  wire wd_fill;
  wire rs_valid;
  wire [`ABT_NLTAG-1:0] rs_mask;
  wire [`ABT_NLTAG-1:0] prot_mask;
  wire [`ABT_NCTX-1:0] ctx_busy;

  // Walk responses
  wire [`ABT_NCORE-1:0] wr_valid;
  wire [`ABT_NCORE-1:0] wr_pending;
  wire [`ABT_NCORE-1:0] wr_ack;
  wire [`ABT_NCORE*`ABT_ID_W-1:0] wr_id;
  wire [`ABT_NCORE*`ABT_FAULT_W-1:0] wr_fault;
  wire [`ABT_NCORE-1:0] wr_implicit;
  wire [`ABT_NCORE*`ABT_GPA_W-1:0] wr_gpa;
  wire [`ABT_NCORE*`ABT_XL_W-1:0] wr_xlate;
  wire [`ABT_NCORE*`ABT_VPN_W-1:0] wr_vpn;

  // Walk caches
  wire [`ABT_LTAG_W-1:0] vsc_lk_ltag;
  wire [35:0] vsc_lk_vpn;
  wire vsc_lk_hit;
  wire [1:0] vsc_lk_level;
  wire [`ABT_PPN_W-1:0] vsc_lk_ppn;
  wire vsc_ins_valid;
  wire [`ABT_LTAG_W-1:0] vsc_ins_ltag;
  wire [1:0] vsc_ins_level;
  wire [35:0] vsc_ins_vpn;
  wire [`ABT_PPN_W-1:0] vsc_ins_ppn;
  wire [`ABT_NLTAG-1:0] vsc_clr_mask;
  wire [`ABT_VMID_W-1:0] gc_lk_vmid;
  wire [`ABT_GPPN_W-1:0] gc_lk_gpn;
  wire gc_lk_hit;
  wire [`ABT_PPN_W-1:0] gc_lk_ppn;
  wire [`ABT_SIZE_W-1:0] gc_lk_size;
  wire [`ABT_GPERM_W-1:0] gc_lk_perm;
  wire gc_ins_valid;
  wire [`ABT_VMID_W-1:0] gc_ins_vmid;
  wire [`ABT_GPPN_W-1:0] gc_ins_gpn;
  wire [`ABT_SIZE_W-1:0] gc_ins_size;
  wire [`ABT_PPN_W-1:0] gc_ins_ppn;
  wire [`ABT_GPERM_W-1:0] gc_ins_perm;
  wire gc_clr_valid;
  wire gc_clr_vmid_en;
  wire [`ABT_VMID_W-1:0] gc_clr_vmid;
  wire gc_clr_gpa_en;
  wire [`ABT_GPPN_W-1:0] gc_clr_gpn;
  wire flush_all;

  // PTE port
  wire rd_valid;
  wire rd_ready;
  wire [`ABT_CTX_W-1:0] rd_ctx;
  wire [`ABT_PA_W-1:0] rd_addr;
  wire pr_valid;
  wire pr_ready;
  wire [`ABT_CTX_W-1:0] pr_ctx;
  wire [63:0] pr_data;
  wire pr_err;
  wire ae_valid;
  wire [`ABT_PA_W-1:0] ae_addr;
  wire [1:0] ae_resp;

  // Shootdown sources
  wire [`ABT_NCORE-1:0] fn_valid;
  wire [`ABT_NCORE-1:0] fn_ready;
  wire [`ABT_NCORE*`ABT_CMD_W-1:0] fn_cmd;
  wire [`ABT_NCORE-1:0] fn_done;
  wire gq_valid;
  wire gq_ready;
  wire [`ABT_CMD_W-1:0] gq_cmd;
  wire gq_done;
  wire lr_valid;
  wire lr_ready;
  wire [`ABT_CMD_W-1:0] lr_cmd;
  wire lr_done;
  wire ls_valid;
  wire ls_ready;
  wire [`ABT_CMD_W-1:0] ls_cmd;
  wire ls_acked;
  wire link_synced;
  wire [2:0] link_tx_outstanding;
  wire l1_inv_valid;
  wire [`ABT_NCORE-1:0] l1_inv_mask;
  wire [`ABT_CMD_W-1:0] l1_inv_cmd;

  // verilator lint_off UNUSEDSIGNAL
  // The engine's busy flag drives nothing at this level. It is kept on the
  // port for the engine's own checker and proof.
  wire sd_busy;
  // verilator lint_on UNUSEDSIGNAL

  // Context shadows and faults
  wire [`ABT_NCORE*64-1:0] sh_satp;
  wire [`ABT_NCORE*64-1:0] sh_vsatp;
  wire [`ABT_NCORE*64-1:0] sh_hgatp;
  wire [`ABT_NCORE-1:0] ctxw_bad;
  wire [`ABT_NCORE*`ABT_XL_W-1:0] rsp_xlate;
  wire [`ABT_NCORE*`ABT_VPN_W-1:0] rsp_vpn;
  wire [`ABT_NCORE-1:0] fe_valid;

  genvar c;
  genvar s;

  // Core ports
  generate
    for (c = 0; c < `ABT_NCORE; c = c + 1) begin : g_core
      abt_core_port #(
          .GSTAGE_EN(GSTAGE_EN)
      ) u_core_port (
          .clk(clk),
          .rst_n(rst_n),
          .s_req_valid(s_core_req_valid[c]),
          .s_req_ready(s_core_req_ready[c]),
          .s_req_op(s_core_req_op[c*`ABT_OP_W+:`ABT_OP_W]),
          .s_req_id(s_core_req_id[c*`ABT_ID_W+:`ABT_ID_W]),
          .s_req_addr(s_core_req_addr[c*`ABT_VA_W+:`ABT_VA_W]),
          .s_req_virt(s_core_req_virt[c]),
          .s_req_kind(s_core_req_kind[c*`ABT_KIND_W+:`ABT_KIND_W]),
          .s_req_rs1_en(s_core_req_rs1_en[c]),
          .s_req_rs2_en(s_core_req_rs2_en[c]),
          .s_req_rs2(s_core_req_rs2[c*`ABT_ASID_W+:`ABT_ASID_W]),
          .m_rsp_valid(m_core_rsp_valid[c]),
          .m_rsp_id(m_core_rsp_id[c*`ABT_ID_W+:`ABT_ID_W]),
          .m_rsp_kind(m_core_rsp_kind[c*2+:2]),
          .m_rsp_hit(m_core_rsp_hit[c]),
          .m_rsp_xlate(rsp_xlate[c*`ABT_XL_W+:`ABT_XL_W]),
          .m_rsp_fault(m_core_rsp_fault[c*`ABT_FAULT_W+:`ABT_FAULT_W]),
          .m_rsp_implicit(m_core_rsp_implicit[c]),
          .m_rsp_gpa(m_core_rsp_gpa[c*`ABT_GPA_W+:`ABT_GPA_W]),
          .m_rsp_vpn(rsp_vpn[c*`ABT_VPN_W+:`ABT_VPN_W]),
          .lk_valid(lk_valid[c]),
          .lk_vpn(lk_vpn[c*`ABT_VPN_W+:`ABT_VPN_W]),
          .lk_ltag(lk_ltag[c*`ABT_LTAG_W+:`ABT_LTAG_W]),
          .lk_id(lk_id[c*`ABT_ID_W+:`ABT_ID_W]),
          .lk_grant(lk_grant[c]),
          .res_valid(core_res_valid[c]),
          .res_hit(core_res_hit[c]),
          .res_xlate(core_res_xlate[c*`ABT_XL_W+:`ABT_XL_W]),
          .wr_valid(wr_valid[c]),
          .wr_pending(wr_pending[c]),
          .wr_ack(wr_ack[c]),
          .wr_id(wr_id[c*`ABT_ID_W+:`ABT_ID_W]),
          .wr_fault(wr_fault[c*`ABT_FAULT_W+:`ABT_FAULT_W]),
          .wr_implicit(wr_implicit[c]),
          .wr_gpa(wr_gpa[c*`ABT_GPA_W+:`ABT_GPA_W]),
          .wr_xlate(wr_xlate[c*`ABT_XL_W+:`ABT_XL_W]),
          .wr_vpn(wr_vpn[c*`ABT_VPN_W+:`ABT_VPN_W]),
          .fn_valid(fn_valid[c]),
          .fn_ready(fn_ready[c]),
          .fn_cmd(fn_cmd[c*`ABT_CMD_W+:`ABT_CMD_W]),
          .fn_done(fn_done[c]),
          .rv_req(rv_req[c]),
          .rv_key(rv_key[c*`ABT_KEY_W+:`ABT_KEY_W]),
          .rv_ack(rv_ack[c]),
          .rv_ltag(rv_ltag),
          .ret_mask(ret_mask),
          .hold_mask(port_hold[c*`ABT_NLTAG+:`ABT_NLTAG]),
          .satp(sh_satp[c*64+:64]),
          .vsatp(sh_vsatp[c*64+:64]),
          .hgatp(sh_hgatp[c*64+:64]),
          .ctxw_bad(ctxw_bad[c])
      );

      assign m_core_rsp_ppn[c*`ABT_PPN_W+:`ABT_PPN_W] = rsp_xlate[c*`ABT_XL_W+0+:`ABT_PPN_W];
      assign m_core_rsp_size[c*`ABT_SIZE_W+:`ABT_SIZE_W] = rsp_xlate[c*`ABT_XL_W+44+:`ABT_SIZE_W];
      assign m_core_rsp_vsperm[c*`ABT_VSPERM_W+:`ABT_VSPERM_W] = rsp_xlate[c*`ABT_XL_W+47+:`ABT_VSPERM_W];
      assign m_core_rsp_gperm[c*`ABT_GPERM_W+:`ABT_GPERM_W] = rsp_xlate[c*`ABT_XL_W+54+:`ABT_GPERM_W];
      assign m_core_rsp_gppn[c*`ABT_GPPN_W+:`ABT_GPPN_W] = rsp_xlate[c*`ABT_XL_W+60+:`ABT_GPPN_W];
    end
  endgenerate

  // Route each slice result to the core that issued the lookup, in the
  // cycle of its compare. A core has at most one lookup in each pipeline
  // stage, so at most one slice matches.
  integer r;
  integer q;
  always @(*) begin
    core_res_valid = {`ABT_NCORE{1'b0}};
    core_res_hit   = {`ABT_NCORE{1'b0}};
    core_res_xlate = {`ABT_NCORE * `ABT_XL_W{1'b0}};
    for (r = 0; r < `ABT_NCORE; r = r + 1) begin
      for (q = 0; q < `ABT_NSLICE; q = q + 1) begin
        if (res_valid[q] && res_core[q*`ABT_CORE_W+:`ABT_CORE_W] == r[`ABT_CORE_W-1:0]) begin
          core_res_valid[r] = 1'b1;
          core_res_hit[r] = core_res_hit[r] | res_hit[q];
          core_res_xlate[r*`ABT_XL_W+:`ABT_XL_W] = core_res_xlate[r*`ABT_XL_W+:`ABT_XL_W] |
              res_xlate[q*`ABT_XL_W+:`ABT_XL_W];
        end
      end
    end
  end

  // Crossbar
  abt_xbar u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(lk_valid),
      .lk_vpn(lk_vpn),
      .lk_ltag(lk_ltag),
      .lk_id(lk_id),
      .lk_grant(lk_grant),
      .mnt_req(mnt_req),
      .scr_req(scr_req),
      .scr_urgent(scr_urgent),
      .sl_lk_valid(sl_lk_valid),
      .sl_lk_core(sl_lk_core),
      .sl_lk_vpn(sl_lk_vpn),
      .sl_lk_ltag(sl_lk_ltag),
      .sl_lk_id(sl_lk_id),
      .sl_mnt_grant(sl_mnt_grant),
      .sl_scr_grant(sl_scr_grant)
  );

  // Slices
  generate
    for (s = 0; s < `ABT_NSLICE; s = s + 1) begin : g_slice
      abt_slice #(
          .SLICE_ID(s)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n),
          .lk_valid(sl_lk_valid[s]),
          .lk_core(sl_lk_core[s*`ABT_CORE_W+:`ABT_CORE_W]),
          .lk_id(sl_lk_id[s*`ABT_ID_W+:`ABT_ID_W]),
          .lk_vpn(sl_lk_vpn[s*`ABT_VPN_W+:`ABT_VPN_W]),
          .lk_ltag(sl_lk_ltag[s*`ABT_LTAG_W+:`ABT_LTAG_W]),
          .mnt_req(mnt_req[s]),
          .mnt_grant(sl_mnt_grant[s]),
          .scr_grant(sl_scr_grant[s]),
          .scr_set(scr_set[s*`ABT_SET_W+:`ABT_SET_W]),
          .scr_mask(scr_mask),
          .scr_done(scr_done[s]),
          .res_valid(res_valid[s]),
          .res_core(res_core[s*`ABT_CORE_W+:`ABT_CORE_W]),
          .res_id(res_id[s*`ABT_ID_W+:`ABT_ID_W]),
          .res_hit(res_hit[s]),
          .res_vpn(res_vpn[s*`ABT_VPN_W+:`ABT_VPN_W]),
          .res_ltag(res_ltag[s*`ABT_LTAG_W+:`ABT_LTAG_W]),
          .res_xlate(res_xlate[s*`ABT_XL_W+:`ABT_XL_W]),
          .fill_valid(fill_valid[s]),
          .fill_ready(fill_ready[s]),
          .fill_ctx(fill_ctx),
          .fill_ltag(fill_ltag),
          .fill_vpn(fill_vpn),
          .fill_xlate(fill_xlate),
          .fill_done(fill_done[s]),
          .fill_done_ctx(fill_done_ctx[s*`ABT_CTX_W+:`ABT_CTX_W]),
          .prb_valid(prb_valid[s]),
          .prb_ready(prb_ready[s]),
          .prb_mask(prb_mask),
          .prb_vpn(prb_vpn),
          .prb_pages(prb_pages),
          .prb_done(prb_done[s]),
          .ret_mask(ret_mask),
          .flush_all(flush_all),
          .ltag_active(ltag_active),
          .hold_mask(slice_hold[s*`ABT_NLTAG+:`ABT_NLTAG])
      );
    end
  endgenerate

  // Slice misses are registered before the miss table, because the table
  // sits far from the slices and the result is ready late in cycle 2. The
  // register holds the miss's tag for the map, between the slice pipeline
  // and the miss table entry.
  always @(posedge clk) begin
    if (!rst_n) begin
      miss_valid_reg <= {`ABT_NSLICE{1'b0}};
    end else begin
      miss_valid_reg <= res_valid & ~res_hit;
    end
  end

  integer m;
  integer n;
  always @(posedge clk) begin
    for (m = 0; m < `ABT_NSLICE; m = m + 1) begin
      if (res_valid[m]) begin
        miss_core_reg[m*`ABT_CORE_W+:`ABT_CORE_W] <= res_core[m*`ABT_CORE_W+:`ABT_CORE_W];
        miss_id_reg[m*`ABT_ID_W+:`ABT_ID_W] <= res_id[m*`ABT_ID_W+:`ABT_ID_W];
        miss_vpn_reg[m*`ABT_VPN_W+:`ABT_VPN_W] <= res_vpn[m*`ABT_VPN_W+:`ABT_VPN_W];
        miss_ltag_reg[m*`ABT_LTAG_W+:`ABT_LTAG_W] <= res_ltag[m*`ABT_LTAG_W+:`ABT_LTAG_W];
      end
    end
  end

  always @(*) begin
    lookup_hold = slice_hold;
    for (m = 0; m < `ABT_NSLICE; m = m + 1) begin
      for (n = 0; n < `ABT_NLTAG; n = n + 1) begin
        if (miss_valid_reg[m] && miss_ltag_reg[m*`ABT_LTAG_W+:`ABT_LTAG_W] == n[`ABT_LTAG_W-1:0]) begin
          lookup_hold[m*`ABT_NLTAG+n] = 1'b1;
        end
      end
    end
  end

  // Miss table and walk scheduler
  abt_miss_table u_miss_table (
      .clk(clk),
      .rst_n(rst_n),
      .res_valid(miss_valid_reg),
      .res_hit({`ABT_NSLICE{1'b0}}),
      .res_core(miss_core_reg),
      .res_id(miss_id_reg),
      .res_vpn(miss_vpn_reg),
      .res_ltag(miss_ltag_reg),
      .ws_valid(ws_valid),
      .ws_ready(ws_ready),
      .ws_ctx(ws_ctx),
      .ws_vpn(ws_vpn),
      .ws_ltag(ws_ltag),
      .wd_valid(wd_valid),
      .wd_ctx(wd_ctx),
      .wd_fault(wd_fault),
      .wd_implicit(wd_implicit),
      .wd_gpa(wd_gpa),
      .wd_xlate(wd_xlate),
      .wd_fill(wd_fill),
      .fd_valid(fill_done),
      .fd_ctx(fill_done_ctx),
      .rs_valid(rs_valid),
      .rs_mask(rs_mask),
      .prot_mask(prot_mask),
      .wr_valid(wr_valid),
      .wr_pending(wr_pending),
      .wr_ack(wr_ack),
      .wr_id(wr_id),
      .wr_fault(wr_fault),
      .wr_implicit(wr_implicit),
      .wr_gpa(wr_gpa),
      .wr_xlate(wr_xlate),
      .wr_vpn(wr_vpn),
      .hold_mask(miss_hold),
      .ctx_busy(ctx_busy)
  );

  // Nested walker
  abt_walker #(
      .GSTAGE_EN(GSTAGE_EN)
  ) u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .ws_valid(ws_valid),
      .ws_ready(ws_ready),
      .ws_ctx(ws_ctx),
      .ws_vpn(ws_vpn),
      .ws_ltag(ws_ltag),
      .mr_ltag(mr_ltag),
      .mr_key(mr_key),
      .wd_valid(wd_valid),
      .wd_ctx(wd_ctx),
      .wd_fault(wd_fault),
      .wd_implicit(wd_implicit),
      .wd_gpa(wd_gpa),
      .wd_xlate(wd_xlate),
      .wd_fill(wd_fill),
      .fill_valid(fill_valid),
      .fill_ready(fill_ready),
      .fill_ctx(fill_ctx),
      .fill_ltag(fill_ltag),
      .fill_vpn(fill_vpn),
      .fill_xlate(fill_xlate),
      .split_valid(split_valid),
      .split_ltag(split_ltag),
      .rs_valid(rs_valid),
      .rs_mask(rs_mask),
      .ltag_active(ltag_active),
      .vsc_lk_ltag(vsc_lk_ltag),
      .vsc_lk_vpn(vsc_lk_vpn),
      .vsc_lk_hit(vsc_lk_hit),
      .vsc_lk_level(vsc_lk_level),
      .vsc_lk_ppn(vsc_lk_ppn),
      .vsc_ins_valid(vsc_ins_valid),
      .vsc_ins_ltag(vsc_ins_ltag),
      .vsc_ins_level(vsc_ins_level),
      .vsc_ins_vpn(vsc_ins_vpn),
      .vsc_ins_ppn(vsc_ins_ppn),
      .gc_lk_vmid(gc_lk_vmid),
      .gc_lk_gpn(gc_lk_gpn),
      .gc_lk_hit(gc_lk_hit),
      .gc_lk_ppn(gc_lk_ppn),
      .gc_lk_size(gc_lk_size),
      .gc_lk_perm(gc_lk_perm),
      .gc_ins_valid(gc_ins_valid),
      .gc_ins_vmid(gc_ins_vmid),
      .gc_ins_gpn(gc_ins_gpn),
      .gc_ins_size(gc_ins_size),
      .gc_ins_ppn(gc_ins_ppn),
      .gc_ins_perm(gc_ins_perm),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_ctx(rd_ctx),
      .rd_addr(rd_addr),
      .pr_valid(pr_valid),
      .pr_ready(pr_ready),
      .pr_ctx(pr_ctx),
      .pr_data(pr_data),
      .pr_err(pr_err)
  );

  // Walk caches
  abt_walk_cache_vs u_walk_cache_vs (
      .clk(clk),
      .rst_n(rst_n),
      .lk_ltag(vsc_lk_ltag),
      .lk_vpn(vsc_lk_vpn),
      .lk_hit(vsc_lk_hit),
      .lk_level(vsc_lk_level),
      .lk_ppn(vsc_lk_ppn),
      .ins_valid(vsc_ins_valid),
      .ins_ltag(vsc_ins_ltag),
      .ins_level(vsc_ins_level),
      .ins_vpn(vsc_ins_vpn),
      .ins_ppn(vsc_ins_ppn),
      .clr_mask(ret_mask | vsc_clr_mask),
      .clr_all(flush_all)
  );

  generate
    if (GSTAGE_EN != 0) begin : g_gcache
      abt_walk_cache_g u_walk_cache_g (
          .clk(clk),
          .rst_n(rst_n),
          .lk_vmid(gc_lk_vmid),
          .lk_gpn(gc_lk_gpn),
          .lk_hit(gc_lk_hit),
          .lk_ppn(gc_lk_ppn),
          .lk_size(gc_lk_size),
          .lk_perm(gc_lk_perm),
          .ins_valid(gc_ins_valid),
          .ins_vmid(gc_ins_vmid),
          .ins_gpn(gc_ins_gpn),
          .ins_size(gc_ins_size),
          .ins_ppn(gc_ins_ppn),
          .ins_perm(gc_ins_perm),
          .clr_valid(gc_clr_valid | flush_all),
          .clr_vmid_en(gc_clr_vmid_en & ~flush_all),
          .clr_vmid(gc_clr_vmid),
          .clr_gpa_en(gc_clr_gpa_en & ~flush_all),
          .clr_gpn(gc_clr_gpn)
      );
    end else begin : g_no_gcache
      // verilator lint_off UNUSEDSIGNAL
      // Without the G stage the walker's G-cache requests have no load.
      wire unused_gcache = &{
        1'b0,
        gc_lk_vmid,
        gc_lk_gpn,
        gc_ins_valid,
        gc_ins_vmid,
        gc_ins_gpn,
        gc_ins_size,
        gc_ins_ppn,
        gc_ins_perm,
        gc_clr_valid,
        gc_clr_vmid_en,
        gc_clr_vmid,
        gc_clr_gpa_en,
        gc_clr_gpn
      };
      // verilator lint_on UNUSEDSIGNAL

      assign gc_lk_hit  = 1'b0;
      assign gc_lk_ppn  = {`ABT_PPN_W{1'b0}};
      assign gc_lk_size = `ABT_SIZE_4K;
      assign gc_lk_perm = {`ABT_GPERM_W{1'b0}};
    end
  endgenerate

  // PTE fetch port
  abt_pte_port u_pte_port (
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
      .m_axi_rlast(m_axi_rlast),
      .err_valid(ae_valid),
      .err_addr(ae_addr),
      .err_resp(ae_resp)
  );

  // Local tag map
  abt_ltag_map u_ltag_map (
      .clk(clk),
      .rst_n(rst_n),
      .rv_req(rv_req),
      .rv_key(rv_key),
      .rv_ack(rv_ack),
      .rv_ltag(rv_ltag),
      .port_hold(port_hold),
      .slice_hold(lookup_hold),
      .miss_hold(miss_hold),
      .ltag_active(ltag_active),
      .ent_virt(ent_virt),
      .ent_vmid(ent_vmid),
      .ent_asid(ent_asid),
      .ent_split(ent_split),
      .rt_valid(rt_valid),
      .rt_mask(rt_mask),
      .ret_mask(ret_mask),
      .mr_ltag(mr_ltag),
      .mr_key(mr_key),
      .split_valid(split_valid),
      .split_ltag(split_ltag),
      .sweep_need(sweep_need),
      .tag_wait(tag_wait),
      .sweep_done(sweep_done),
      .sweep_mask(sweep_mask),
      .flush_swept(flush_swept),
      .ltag_free(ltag_free)
  );

  // Scrubber
  abt_scrubber u_scrubber (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_need(sweep_need),
      .tag_wait(tag_wait),
      .sweep_done(sweep_done),
      .sweep_mask(sweep_mask),
      .scr_req(scr_req),
      .scr_grant(sl_scr_grant),
      .scr_set(scr_set),
      .scr_mask(scr_mask),
      .scr_urgent(scr_urgent),
      .scr_done(scr_done)
  );

  // Shootdown engine
  abt_shootdown #(
      .GSTAGE_EN(GSTAGE_EN),
      .XLINK_EN (XLINK_EN)
  ) u_shootdown (
      .clk(clk),
      .rst_n(rst_n),
      .fn_valid(fn_valid),
      .fn_ready(fn_ready),
      .fn_cmd(fn_cmd),
      .fn_done(fn_done),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_cmd(gq_cmd),
      .gq_done(gq_done),
      .lr_valid(lr_valid),
      .lr_ready(lr_ready),
      .lr_cmd(lr_cmd),
      .lr_done(lr_done),
      .ls_valid(ls_valid),
      .ls_ready(ls_ready),
      .ls_cmd(ls_cmd),
      .ltag_active(ltag_active),
      .ent_virt(ent_virt),
      .ent_vmid(ent_vmid),
      .ent_asid(ent_asid),
      .ent_split(ent_split),
      .split_valid(split_valid),
      .split_ltag(split_ltag),
      .rt_valid(rt_valid),
      .rt_mask(rt_mask),
      .flush_swept(flush_swept),
      .rs_valid(rs_valid),
      .rs_mask(rs_mask),
      .prot_mask(prot_mask),
      .vsc_clr_mask(vsc_clr_mask),
      .gc_clr_valid(gc_clr_valid),
      .gc_clr_vmid_en(gc_clr_vmid_en),
      .gc_clr_vmid(gc_clr_vmid),
      .gc_clr_gpa_en(gc_clr_gpa_en),
      .gc_clr_gpn(gc_clr_gpn),
      .flush_all(flush_all),
      .prb_valid(prb_valid),
      .prb_ready(prb_ready),
      .prb_mask(prb_mask),
      .prb_vpn(prb_vpn),
      .prb_pages(prb_pages),
      .prb_done(prb_done),
      .l1_inv_valid(l1_inv_valid),
      .l1_inv_mask(l1_inv_mask),
      .l1_inv_cmd(l1_inv_cmd),
      .busy(sd_busy)
  );

  assign m_l1_inv_valid = l1_inv_valid;
  assign m_l1_inv_mask = l1_inv_mask;
  assign m_l1_inv_stage = l1_inv_cmd[`ABT_CMD_STAGE_R];
  assign m_l1_inv_addr_en = l1_inv_cmd[`ABT_CMD_ADDR_EN];
  assign m_l1_inv_asid_en = l1_inv_cmd[`ABT_CMD_ASID_EN];
  assign m_l1_inv_vmid_en = l1_inv_cmd[`ABT_CMD_VMID_EN];
  assign m_l1_inv_asid = l1_inv_cmd[`ABT_CMD_ASID_R];
  assign m_l1_inv_vmid = l1_inv_cmd[`ABT_CMD_VMID_R];
  assign m_l1_inv_vpn = l1_inv_cmd[`ABT_CMD_VPN_R];
  assign m_l1_inv_pages = l1_inv_cmd[`ABT_CMD_PAGES_R];

  // Cross-cluster link
  abt_xlink #(
      .XLINK_EN(XLINK_EN)
  ) u_xlink (
      .clk(clk),
      .rst_n(rst_n),
      .m_xlink_valid(m_xlink_valid),
      .m_xlink_ready(m_xlink_ready),
      .m_xlink_data(m_xlink_data),
      .s_xlink_valid(s_xlink_valid),
      .s_xlink_ready(s_xlink_ready),
      .s_xlink_data(s_xlink_data),
      .m_xlink_ack_valid(m_xlink_ack_valid),
      .m_xlink_ack_tag(m_xlink_ack_tag),
      .s_xlink_ack_valid(s_xlink_ack_valid),
      .s_xlink_ack_tag(s_xlink_ack_tag),
      .lr_valid(lr_valid),
      .lr_ready(lr_ready),
      .lr_cmd(lr_cmd),
      .lr_done(lr_done),
      .ls_valid(ls_valid),
      .ls_ready(ls_ready),
      .ls_cmd(ls_cmd),
      .ls_acked(ls_acked),
      .synced(link_synced),
      .tx_outstanding(link_tx_outstanding)
  );

  // Command and fault unit
  abt_cmd_regs #(
      .GSTAGE_EN(GSTAGE_EN),
      .XLINK_EN (XLINK_EN)
  ) u_cmd_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_cmd(gq_cmd),
      .gq_done(gq_done),
      .ls_acked(ls_acked),
      .sh_satp(sh_satp),
      .sh_vsatp(sh_vsatp),
      .sh_hgatp(sh_hgatp),
      .ctxw_bad(ctxw_bad),
      .fe_valid(fe_valid),
      .fe_fault(m_core_rsp_fault),
      .fe_implicit(m_core_rsp_implicit),
      .fe_vpn(rsp_vpn),
      .fe_gpa(m_core_rsp_gpa),
      .ae_valid(ae_valid),
      .ae_addr(ae_addr),
      .ae_resp(ae_resp),
      .link_synced(link_synced),
      .link_tx_outstanding(link_tx_outstanding),
      .ltag_free(ltag_free),
      .ctx_busy(ctx_busy),
      .irq(irq)
  );

  // Fault events are the fault responses on the core channels
  generate
    for (c = 0; c < `ABT_NCORE; c = c + 1) begin : g_fault
      assign fe_valid[c] = m_core_rsp_valid[c] && m_core_rsp_kind[c*2+:2] == `ABT_RSP_FAULT;
    end
  endgenerate

endmodule
