`include "abt_defs.vh"

// One core's request and response channel. A lookup is either answered here
// (Bare, non-canonical, no G stage) or sent to its slice under the current
// local tag of its context, and both kinds come back exactly three cycles
// after the accept. Walk and fence responses take the cycles that no lookup
// owns, and a waiting one stalls lookups for a cycle to make such a slot.
module abt_core_port #(
    parameter GSTAGE_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // core request
    input wire s_req_valid,
    output wire s_req_ready,
    input wire [`ABT_OP_W-1:0] s_req_op,
    input wire [`ABT_ID_W-1:0] s_req_id,
    input wire [`ABT_VA_W-1:0] s_req_addr,
    input wire s_req_virt,
    input wire [`ABT_KIND_W-1:0] s_req_kind,
    input wire s_req_rs1_en,
    input wire s_req_rs2_en,
    input wire [`ABT_ASID_W-1:0] s_req_rs2,

    // core response
    output wire m_rsp_valid,
    output wire [`ABT_ID_W-1:0] m_rsp_id,
    output wire [1:0] m_rsp_kind,
    output wire m_rsp_hit,
    output wire [`ABT_XL_W-1:0] m_rsp_xlate,
    output wire [`ABT_FAULT_W-1:0] m_rsp_fault,
    output wire m_rsp_implicit,
    output wire [`ABT_GPA_W-1:0] m_rsp_gpa,
    output wire [`ABT_VPN_W-1:0] m_rsp_vpn,

    // lookup to the crossbar (cycle 0)
    output wire lk_valid,
    output wire [`ABT_VPN_W-1:0] lk_vpn,
    output wire [`ABT_LTAG_W-1:0] lk_ltag,
    output wire [`ABT_ID_W-1:0] lk_id,
    input wire lk_grant,

    // slice result for this core (cycle 2)
    input wire res_valid,
    input wire res_hit,
    input wire [`ABT_XL_W-1:0] res_xlate,

    // walk response from the miss table
    input wire wr_valid,
    input wire wr_pending,
    output wire wr_ack,
    input wire [`ABT_ID_W-1:0] wr_id,
    input wire [`ABT_FAULT_W-1:0] wr_fault,
    input wire wr_implicit,
    input wire [`ABT_GPA_W-1:0] wr_gpa,
    input wire [`ABT_XL_W-1:0] wr_xlate,
    input wire [`ABT_VPN_W-1:0] wr_vpn,

    // local fence to the shootdown engine
    output wire fn_valid,
    input wire fn_ready,
    output wire [`ABT_CMD_W-1:0] fn_cmd,
    input wire fn_done,

    // local tag resolve with the map
    output wire rv_req,
    output wire [`ABT_KEY_W-1:0] rv_key,
    input wire rv_ack,
    input wire [`ABT_LTAG_W-1:0] rv_ltag,
    input wire [`ABT_NLTAG-1:0] ret_mask,
    output wire [`ABT_NLTAG-1:0] hold_mask,

    // context register shadows
    output wire [63:0] satp,
    output wire [63:0] vsatp,
    output wire [63:0] hgatp,
    output wire ctxw_bad
);

  localparam ID_W = `ABT_ID_W;
  localparam VPN_W = `ABT_VPN_W;
  localparam LTAG_W = `ABT_LTAG_W;
  localparam NLTAG = `ABT_NLTAG;
  localparam XL_W = `ABT_XL_W;
  localparam FAULT_W = `ABT_FAULT_W;
  localparam GPA_W = `ABT_GPA_W;
  localparam CMD_W = `ABT_CMD_W;
  localparam KEY_W = `ABT_KEY_W;

  // Request page address kept per stage (enough for PA, GPA and VPN)
  localparam ADDR_W = `ABT_PA_W;

  localparam [`ABT_OP_W-1:0] OP_RESERVED = 2'd3;

  // Permissions of a Bare stage
  localparam [`ABT_VSPERM_W-1:0] BARE_VSPERM = 7'h6F;
  localparam [`ABT_GPERM_W-1:0] BARE_GPERM = 6'h3F;

  // Request decode
  wire op_lookup = s_req_op == `ABT_OP_LOOKUP;
  wire op_fence = s_req_op == `ABT_OP_FENCE;
  wire op_ctxw = s_req_op == `ABT_OP_CTXW;

  reg [63:0] satp_reg;
  reg [63:0] vsatp_reg;
  reg [63:0] hgatp_reg;

  wire satp_sv48 = satp_reg[`ABT_ATP_MODE_R] == `ABT_MODE_SV48;
  wire vsatp_sv48 = vsatp_reg[`ABT_ATP_MODE_R] == `ABT_MODE_SV48;
  wire hgatp_sv48 = hgatp_reg[`ABT_ATP_MODE_R] == `ABT_MODE_SV48;

  // Address checks
  wire va_canonical = &s_req_addr[63:47] || ~|s_req_addr[63:47];
  wire va_fits_pa = ~|s_req_addr[63:56];
  wire va_fits_gpa = ~|s_req_addr[63:50];
  wire stage1_sv48 = s_req_virt ? vsatp_sv48 : satp_sv48;

  // Lookups the port answers itself, with the fault they get (NONE means
  // a Bare identity translation)
  reg need_slice;
  reg [FAULT_W-1:0] local_fault;

  always @(*) begin
    need_slice  = 1'b0;
    local_fault = `ABT_FAULT_NONE;
    if (s_req_virt && GSTAGE_EN == 0) begin
      local_fault = `ABT_FAULT_ACCESS;
    end else if (stage1_sv48) begin
      if (va_canonical) begin
        need_slice = 1'b1;
      end else begin
        local_fault = `ABT_FAULT_PAGE;
      end
    end else if (!s_req_virt || !hgatp_sv48) begin
      if (!va_fits_pa) begin
        local_fault = `ABT_FAULT_ACCESS;
      end
    end else if (va_fits_gpa) begin
      need_slice = 1'b1;
    end else begin
      local_fault = `ABT_FAULT_GUEST;
    end
  end

  // Accept
  reg tag0_valid_reg;
  reg [LTAG_W-1:0] tag0_reg;
  reg tag1_valid_reg;
  reg [LTAG_W-1:0] tag1_reg;
  reg fence_out_reg;
  reg fence_done_reg;
  reg [ID_W-1:0] fence_id_reg;
  reg s1_valid_reg;
  reg s2_valid_reg;

  wire tag_valid = s_req_virt ? tag1_valid_reg : tag0_valid_reg;
  wire [LTAG_W-1:0] tag = s_req_virt ? tag1_reg : tag0_reg;

  // A waiting walk or fence response needs the slot of the request taken
  // now only when both slots in flight are already owned. The walk side uses
  // wr_pending, which is a flop, so a restart mark that withdraws the
  // response this cycle does not reach the lookup path. The stall then
  // leaves a slot unused.
  wire rsp_wait = fence_done_reg || wr_pending;
  wire stall = rsp_wait && s1_valid_reg && s2_valid_reg;
  wire req_open = rst_n && s_req_valid && !fence_out_reg;

  wire lookup_send = req_open && op_lookup && need_slice && tag_valid && !stall;
  wire local_take = req_open && op_lookup && !need_slice && !stall;
  wire lookup_take = lookup_send && lk_grant;
  wire ctxw_take = req_open && op_ctxw;
  wire fence_send = req_open && op_fence;
  wire fence_take = fence_send && fn_ready;

  // Unknown opcodes are accepted and dropped so the core cannot hang.
  wire other_take = req_open && s_req_op == OP_RESERVED;

  assign s_req_ready = lookup_take || local_take || ctxw_take || fence_take || other_take;

  assign lk_valid = lookup_send;
  assign lk_vpn = s_req_addr[VPN_W+11:12];
  assign lk_ltag = tag;
  assign lk_id = s_req_id;

  // Context writes
  wire [3:0] new_mode = s_req_addr[`ABT_ATP_MODE_R];
  wire mode_ok = new_mode == `ABT_MODE_BARE || new_mode == `ABT_MODE_SV48;
  wire kind_ok = s_req_kind == `ABT_CSR_SATP || s_req_kind == `ABT_CSR_VSATP ||
      s_req_kind == `ABT_CSR_HGATP;
  wire ctxw_apply = ctxw_take && mode_ok && kind_ok;
  wire ctxw_host = ctxw_apply && s_req_kind == `ABT_CSR_SATP;
  wire ctxw_guest = ctxw_apply && s_req_kind != `ABT_CSR_SATP;

  reg ctxw_bad_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      satp_reg <= 64'd0;
      vsatp_reg <= 64'd0;
      hgatp_reg <= 64'd0;
      ctxw_bad_reg <= 1'b0;
    end else begin
      if (ctxw_host) begin
        satp_reg <= s_req_addr;
      end
      if (ctxw_apply && s_req_kind == `ABT_CSR_VSATP) begin
        vsatp_reg <= s_req_addr;
      end
      if (ctxw_apply && s_req_kind == `ABT_CSR_HGATP) begin
        hgatp_reg <= s_req_addr;
      end
      ctxw_bad_reg <= ctxw_take && !(mode_ok && kind_ok);
    end
  end

  assign satp = satp_reg;
  assign vsatp = vsatp_reg;
  assign hgatp = hgatp_reg;
  assign ctxw_bad = ctxw_bad_reg;

  // Local tags
  reg  rv_active_reg;
  reg  rv_virt_reg;

  // The map may answer from a key it sampled a cycle earlier, so a resolve
  // is dropped when its context is rewritten, and an answer that lands with
  // that write or without an active request is ignored.
  wire need_tag = req_open && op_lookup && need_slice && !tag_valid;
  wire rv_cancel = rv_virt_reg ? ctxw_guest : ctxw_host;
  wire rv_load = rv_ack && rv_active_reg && !rv_cancel && !ret_mask[rv_ltag];

  always @(posedge clk) begin
    if (!rst_n) begin
      rv_active_reg <= 1'b0;
      rv_virt_reg   <= 1'b0;
    end else if (rv_active_reg) begin
      if (rv_load || rv_cancel) begin
        rv_active_reg <= 1'b0;
      end
    end else if (need_tag) begin
      rv_active_reg <= 1'b1;
      rv_virt_reg   <= s_req_virt;
    end
  end

  wire load0 = rv_load && !rv_virt_reg;
  wire load1 = rv_load && rv_virt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag0_valid_reg <= 1'b0;
      tag0_reg <= {LTAG_W{1'b0}};
      tag1_valid_reg <= 1'b0;
      tag1_reg <= {LTAG_W{1'b0}};
    end else begin
      if (load0) begin
        tag0_valid_reg <= 1'b1;
        tag0_reg <= rv_ltag;
      end else if (ctxw_host || ret_mask[tag0_reg]) begin
        tag0_valid_reg <= 1'b0;
      end
      if (load1) begin
        tag1_valid_reg <= 1'b1;
        tag1_reg <= rv_ltag;
      end else if (ctxw_guest || ret_mask[tag1_reg]) begin
        tag1_valid_reg <= 1'b0;
      end
    end
  end

  // Resolve key
  reg [KEY_W-1:0] key;

  always @(*) begin
    key = {KEY_W{1'b0}};
    if (rv_virt_reg) begin
      key[`ABT_KEY_VIRT]   = 1'b1;
      key[`ABT_KEY_VMID_R] = hgatp_reg[`ABT_ATP_VMID_R];
      key[`ABT_KEY_ASID_R] = vsatp_reg[`ABT_ATP_ASID_R];
      key[`ABT_KEY_SMODE]  = vsatp_sv48;
      key[`ABT_KEY_SPPN_R] = vsatp_reg[`ABT_ATP_PPN_R];
      key[`ABT_KEY_GMODE]  = hgatp_sv48;
      key[`ABT_KEY_GPPN_R] = hgatp_reg[`ABT_ATP_PPN_R];
    end else begin
      key[`ABT_KEY_ASID_R] = satp_reg[`ABT_ATP_ASID_R];
      key[`ABT_KEY_SMODE]  = satp_sv48;
      key[`ABT_KEY_SPPN_R] = satp_reg[`ABT_ATP_PPN_R];
    end
  end

  assign rv_req = rv_active_reg && rst_n;
  assign rv_key = key;

  reg [NLTAG-1:0] hold;
  integer i;

  always @(*) begin
    for (i = 0; i < NLTAG; i = i + 1) begin
      hold[i] = (tag0_valid_reg && tag0_reg == i[LTAG_W-1:0]) ||
          (tag1_valid_reg && tag1_reg == i[LTAG_W-1:0]);
    end
  end

  assign hold_mask = hold;

  // Local fence
  reg [CMD_W-1:0] cmd;

  always @(*) begin
    cmd = {CMD_W{1'b0}};
    case (s_req_kind)
      `ABT_FENCE_SFENCE_VMA: begin
        cmd[`ABT_CMD_STAGE_R] = `ABT_STAGE_HOST;
        cmd[`ABT_CMD_ADDR_EN] = s_req_rs1_en;
        cmd[`ABT_CMD_ASID_EN] = s_req_rs2_en;
        cmd[`ABT_CMD_ASID_R]  = s_req_rs2_en ? s_req_rs2 : {`ABT_ASID_W{1'b0}};
        cmd[`ABT_CMD_VPN_R]   = s_req_rs1_en ? s_req_addr[VPN_W+11:12] : {VPN_W{1'b0}};
      end
      `ABT_FENCE_HFENCE_VVMA: begin
        cmd[`ABT_CMD_STAGE_R] = `ABT_STAGE_VS;
        cmd[`ABT_CMD_ADDR_EN] = s_req_rs1_en;
        cmd[`ABT_CMD_ASID_EN] = s_req_rs2_en;
        cmd[`ABT_CMD_VMID_EN] = 1'b1;
        cmd[`ABT_CMD_ASID_R]  = s_req_rs2_en ? s_req_rs2 : {`ABT_ASID_W{1'b0}};
        cmd[`ABT_CMD_VMID_R]  = hgatp_reg[`ABT_ATP_VMID_R];
        cmd[`ABT_CMD_VPN_R]   = s_req_rs1_en ? s_req_addr[VPN_W+11:12] : {VPN_W{1'b0}};
      end
      `ABT_FENCE_HFENCE_GVMA: begin
        // rs1 holds the guest physical address shifted right by two
        cmd[`ABT_CMD_STAGE_R] = `ABT_STAGE_G;
        cmd[`ABT_CMD_ADDR_EN] = s_req_rs1_en;
        cmd[`ABT_CMD_VMID_EN] = s_req_rs2_en;
        cmd[`ABT_CMD_VMID_R]  = s_req_rs2_en ? s_req_rs2[`ABT_VMID_W-1:0] : {`ABT_VMID_W{1'b0}};
        cmd[`ABT_CMD_VPN_R]   = s_req_rs1_en ? s_req_addr[VPN_W+9:10] : {VPN_W{1'b0}};
      end
      default: begin
        // Reserved fence kind: flush everything, which is always safe.
        cmd[`ABT_CMD_STAGE_R] = `ABT_STAGE_ALL;
      end
    endcase
  end

  assign fn_valid = fence_send;
  assign fn_cmd   = cmd;

  // Response slots
  reg s1_slice_reg;
  reg [ID_W-1:0] s1_id_reg;
  reg s1_virt_reg;
  reg [FAULT_W-1:0] s1_fault_reg;
  reg [ADDR_W-1:12] s1_addr_reg;
  reg s2_slice_reg;
  reg [ID_W-1:0] s2_id_reg;
  reg s2_virt_reg;
  reg [FAULT_W-1:0] s2_fault_reg;
  reg [ADDR_W-1:12] s2_addr_reg;

  // lookup record, cycles 1 and 2
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= lookup_take || local_take;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_slice_reg <= need_slice;
    s1_id_reg <= s_req_id;
    s1_virt_reg <= s_req_virt;
    s1_fault_reg <= local_fault;
    s1_addr_reg <= s_req_addr[ADDR_W-1:12];
    s2_slice_reg <= s1_slice_reg;
    s2_id_reg <= s1_id_reg;
    s2_virt_reg <= s1_virt_reg;
    s2_fault_reg <= s1_fault_reg;
    s2_addr_reg <= s1_addr_reg;
  end

  // Cycle 2 pick. A walk or fence answer takes only a slot that no lookup
  // owns, hit or miss, because res_hit arrives late from the macros and must
  // not reach wr_ack in the miss table.
  wire s2_hit = s2_valid_reg && s2_slice_reg && res_valid && res_hit;
  wire s2_local = s2_valid_reg && !s2_slice_reg;
  wire slot_free = !s2_valid_reg;
  wire fence_rsp = slot_free && fence_done_reg;
  wire walk_rsp = slot_free && !fence_done_reg && wr_valid && rst_n;

  assign wr_ack = walk_rsp;

  // local answer
  reg [ XL_W-1:0] local_xlate;
  reg [GPA_W-1:0] local_gpa;

  always @(*) begin
    local_xlate = {XL_W{1'b0}};
    local_gpa   = {GPA_W{1'b0}};
    if (s2_fault_reg == `ABT_FAULT_NONE) begin
      local_xlate[`ABT_XL_PPN_R] = s2_addr_reg[ADDR_W-1:12];
      local_xlate[`ABT_XL_SIZE_R] = `ABT_SIZE_4K;
      local_xlate[`ABT_XL_VSPERM_R] = BARE_VSPERM;
      if (s2_virt_reg) begin
        local_xlate[`ABT_XL_GPERM_R] = BARE_GPERM;
        local_xlate[`ABT_XL_GPPN_R]  = s2_addr_reg[VPN_W+11:12];
      end
    end
    // Only a Bare VS stage gives a local guest fault, with the page address as a walk
    if (s2_fault_reg == `ABT_FAULT_GUEST) begin
      local_xlate[`ABT_XL_VSPERM_R] = BARE_VSPERM;
      local_gpa = {s2_addr_reg[GPA_W-1:12], 12'd0};
    end
  end

  // response register
  reg rsp_valid_reg;
  reg [ID_W-1:0] rsp_id_reg;
  reg [1:0] rsp_kind_reg;
  reg rsp_hit_reg;
  reg [XL_W-1:0] rsp_xlate_reg;
  reg [FAULT_W-1:0] rsp_fault_reg;
  reg rsp_implicit_reg;
  reg [GPA_W-1:0] rsp_gpa_reg;
  reg [VPN_W-1:0] rsp_vpn_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= s2_hit || s2_local || fence_rsp || walk_rsp;
    end
  end

  always @(posedge clk) begin
    if (s2_hit) begin
      rsp_id_reg <= s2_id_reg;
      rsp_kind_reg <= `ABT_RSP_XLATE;
      rsp_hit_reg <= 1'b1;
      rsp_xlate_reg <= res_xlate;
      rsp_fault_reg <= `ABT_FAULT_NONE;
      rsp_implicit_reg <= 1'b0;
      rsp_gpa_reg <= {GPA_W{1'b0}};
      rsp_vpn_reg <= s2_addr_reg[VPN_W+11:12];
    end else if (s2_local) begin
      rsp_id_reg <= s2_id_reg;
      rsp_kind_reg <= s2_fault_reg == `ABT_FAULT_NONE ? `ABT_RSP_XLATE : `ABT_RSP_FAULT;
      rsp_hit_reg <= 1'b1;
      rsp_xlate_reg <= local_xlate;
      rsp_fault_reg <= s2_fault_reg;
      rsp_implicit_reg <= 1'b0;
      rsp_gpa_reg <= local_gpa;
      rsp_vpn_reg <= s2_addr_reg[VPN_W+11:12];
    end else if (fence_rsp) begin
      rsp_id_reg <= fence_id_reg;
      rsp_kind_reg <= `ABT_RSP_FENCE;
      rsp_hit_reg <= 1'b0;
      rsp_xlate_reg <= {XL_W{1'b0}};
      rsp_fault_reg <= `ABT_FAULT_NONE;
      rsp_implicit_reg <= 1'b0;
      rsp_gpa_reg <= {GPA_W{1'b0}};
      rsp_vpn_reg <= {VPN_W{1'b0}};
    end else if (walk_rsp) begin
      rsp_id_reg <= wr_id;
      rsp_kind_reg <= wr_fault == `ABT_FAULT_NONE ? `ABT_RSP_XLATE : `ABT_RSP_FAULT;
      rsp_hit_reg <= 1'b0;
      rsp_xlate_reg <= wr_xlate;
      rsp_fault_reg <= wr_fault;
      rsp_implicit_reg <= wr_implicit;
      rsp_gpa_reg <= wr_gpa;
      rsp_vpn_reg <= wr_vpn;
    end
  end

  assign m_rsp_valid = rsp_valid_reg && rst_n;
  assign m_rsp_id = rsp_id_reg;
  assign m_rsp_kind = rsp_kind_reg;
  assign m_rsp_hit = rsp_hit_reg;
  assign m_rsp_xlate = rsp_xlate_reg;
  assign m_rsp_fault = rsp_fault_reg;
  assign m_rsp_implicit = rsp_implicit_reg;
  assign m_rsp_gpa = rsp_gpa_reg;
  assign m_rsp_vpn = rsp_vpn_reg;

  // Fence tracking
  always @(posedge clk) begin
    if (!rst_n) begin
      fence_out_reg  <= 1'b0;
      fence_done_reg <= 1'b0;
      fence_id_reg   <= {ID_W{1'b0}};
    end else begin
      if (fence_take) begin
        fence_out_reg <= 1'b1;
        fence_id_reg  <= s_req_id;
      end else if (fence_rsp) begin
        fence_out_reg <= 1'b0;
      end
      if (fence_rsp) begin
        fence_done_reg <= 1'b0;
      end else if (fn_done && fence_out_reg) begin
        fence_done_reg <= 1'b1;
      end
    end
  end

endmodule
