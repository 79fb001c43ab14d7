`include "abt_defs.vh"

// AXI4-Lite register block for software. It stages a global invalidation and
// pushes it into an eight-entry queue that the shootdown engine drains, counts
// pushes, dequeues and completions, and keeps one fault record per core. The
// slave handles one read and one write at a time, and every access takes its
// address from a register, so the decode and read select have a whole cycle.
module abt_cmd_regs #(
    parameter GSTAGE_EN = 1,
    parameter XLINK_EN  = 1
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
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

    // global command queue
    output wire gq_valid,
    input wire gq_ready,
    output wire [`ABT_CMD_W-1:0] gq_cmd,
    input wire gq_done,
    input wire ls_acked,

    // context shadows from the core ports
    input wire [`ABT_NCORE*64-1:0] sh_satp,
    input wire [`ABT_NCORE*64-1:0] sh_vsatp,
    input wire [`ABT_NCORE*64-1:0] sh_hgatp,
    input wire [`ABT_NCORE-1:0] ctxw_bad,

    // fault responses seen on the core ports
    input wire [`ABT_NCORE-1:0] fe_valid,
    input wire [`ABT_NCORE*`ABT_FAULT_W-1:0] fe_fault,
    input wire [`ABT_NCORE-1:0] fe_implicit,
    input wire [`ABT_NCORE*`ABT_VPN_W-1:0] fe_vpn,
    input wire [`ABT_NCORE*`ABT_GPA_W-1:0] fe_gpa,

    // last AXI read error
    input wire ae_valid,
    input wire [`ABT_PA_W-1:0] ae_addr,
    input wire [1:0] ae_resp,

    // link and tag status
    input wire link_synced,
    input wire [2:0] link_tx_outstanding,
    input wire [`ABT_NLTAG-1:0] ltag_free,
    input wire [`ABT_NCTX-1:0] ctx_busy,

    output wire irq
);

  localparam NCORE = `ABT_NCORE;
  localparam CORE_W = `ABT_CORE_W;
  localparam ADDR_W = `ABT_REG_ADDR_W;
  localparam DATA_W = `ABT_REG_DATA_W;
  localparam CMD_W = `ABT_CMD_W;
  localparam FAULT_W = `ABT_FAULT_W;
  localparam VPN_W = `ABT_VPN_W;
  localparam GPA_W = `ABT_GPA_W;

  // Word offsets (byte offset >> 2)
  localparam [9:0] REG_ID = 10'h000;
  localparam [9:0] REG_CAP = 10'h001;
  localparam [9:0] REG_CMD_OP = 10'h004;
  localparam [9:0] REG_CMD_ASID = 10'h005;
  localparam [9:0] REG_CMD_VMID = 10'h006;
  localparam [9:0] REG_CMD_ADDR_LO = 10'h007;
  localparam [9:0] REG_CMD_ADDR_HI = 10'h008;
  localparam [9:0] REG_CMD_PAGES = 10'h009;
  localparam [9:0] REG_CMD_PUSH = 10'h00A;
  localparam [9:0] REG_QUEUE_STATUS = 10'h00C;
  localparam [9:0] REG_PUSH_COUNT = 10'h00D;
  localparam [9:0] REG_DEQ_COUNT = 10'h00E;
  localparam [9:0] REG_DONE_COUNT = 10'h00F;
  localparam [9:0] REG_IRQ_STATUS = 10'h010;
  localparam [9:0] REG_IRQ_ENABLE = 10'h011;
  localparam [9:0] REG_LINK_STATUS = 10'h012;
  localparam [9:0] REG_TAG_STATUS = 10'h013;
  localparam [9:0] REG_AXI_ERR_ADDR_LO = 10'h014;
  localparam [9:0] REG_AXI_ERR_ADDR_HI = 10'h015;
  localparam [9:0] REG_AXI_ERR_RESP = 10'h016;
  localparam [9:0] REG_CTXW_STATUS = 10'h017;

  // Per-core word offsets within a 0x40-byte block
  localparam [3:0] CORE_SATP_LO = 4'h0;
  localparam [3:0] CORE_SATP_HI = 4'h1;
  localparam [3:0] CORE_VSATP_LO = 4'h2;
  localparam [3:0] CORE_VSATP_HI = 4'h3;
  localparam [3:0] CORE_HGATP_LO = 4'h4;
  localparam [3:0] CORE_HGATP_HI = 4'h5;
  localparam [3:0] CORE_FAULT_INFO = 4'h6;
  localparam [3:0] CORE_FAULT_COUNT = 4'h7;
  localparam [3:0] CORE_FAULT_VA_LO = 4'h8;
  localparam [3:0] CORE_FAULT_VA_HI = 4'h9;
  localparam [3:0] CORE_FAULT_GPA_LO = 4'hA;
  localparam [3:0] CORE_FAULT_GPA_HI = 4'hB;

  localparam [DATA_W-1:0] ID_VALUE = 32'h4142_5401;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Interrupt status bits
  localparam IRQ_DONE = 0;
  localparam IRQ_FAULT = 1;
  localparam IRQ_AXI_ERR = 2;
  localparam IRQ_OVERFLOW = 3;
  localparam IRQ_CTXW = 4;
  localparam IRQ_W = 5;

  localparam [7:0] CAP_LTAGS = `ABT_NLTAG;
  localparam [4:0] CAP_CONTEXTS = `ABT_NCTX;
  localparam [3:0] CAP_CORES = `ABT_NCORE - 1;
  localparam [0:0] CAP_GSTAGE = GSTAGE_EN != 0;
  localparam [0:0] CAP_XLINK = XLINK_EN != 0;
  localparam [DATA_W-1:0] CAP_VALUE = {
    CAP_LTAGS, 3'd0, CAP_CONTEXTS, 4'd0, CAP_CORES, 6'd0, CAP_XLINK, CAP_GSTAGE
  };

  // Protection and byte strobes are not used: every register is a full word.
  wire unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb, s_axil_awaddr[1:0],
                         s_axil_araddr[1:0], ls_acked};

  // Write channel
  reg aw_full_reg;
  reg [ADDR_W-1:2] aw_addr_reg;
  reg w_full_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg b_valid_reg;
  reg [1:0] b_resp_reg;

  assign s_axil_awready = rst_n && !aw_full_reg;
  assign s_axil_wready  = rst_n && !w_full_reg;
  assign s_axil_bvalid  = b_valid_reg && rst_n;
  assign s_axil_bresp   = b_resp_reg;

  wire write_go = aw_full_reg && w_full_reg && !b_valid_reg;
  wire [9:0] write_word = aw_addr_reg[ADDR_W-1:2];

  // Per-core block: 0x100 to 0x2FF
  wire write_core_area = aw_addr_reg[11:8] == 4'h1 || aw_addr_reg[11:8] == 4'h2;
  wire [CORE_W-1:0] write_core = {~aw_addr_reg[8], aw_addr_reg[7:6]};
  wire [3:0] write_core_word = aw_addr_reg[5:2];

  // Write decode
  wire queue_ready;
  reg write_ok;
  reg write_cmd_op;
  reg write_cmd_asid;
  reg write_cmd_vmid;
  reg write_addr_lo;
  reg write_addr_hi;
  reg write_pages;
  reg write_push;
  reg write_irq_status;
  reg write_irq_enable;
  reg write_ctxw_status;
  reg write_fault_count;

  always @(*) begin
    write_ok = 1'b0;
    write_cmd_op = 1'b0;
    write_cmd_asid = 1'b0;
    write_cmd_vmid = 1'b0;
    write_addr_lo = 1'b0;
    write_addr_hi = 1'b0;
    write_pages = 1'b0;
    write_push = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    write_ctxw_status = 1'b0;
    write_fault_count = 1'b0;
    if (write_core_area) begin
      write_fault_count = write_core_word == CORE_FAULT_COUNT;
      write_ok = write_fault_count;
    end else begin
      case (write_word)
        REG_CMD_OP: write_cmd_op = 1'b1;
        REG_CMD_ASID: write_cmd_asid = 1'b1;
        REG_CMD_VMID: write_cmd_vmid = 1'b1;
        REG_CMD_ADDR_LO: write_addr_lo = 1'b1;
        REG_CMD_ADDR_HI: write_addr_hi = 1'b1;
        REG_CMD_PAGES: write_pages = 1'b1;
        REG_CMD_PUSH: write_push = 1'b1;
        REG_IRQ_STATUS: write_irq_status = 1'b1;
        REG_IRQ_ENABLE: write_irq_enable = 1'b1;
        REG_CTXW_STATUS: write_ctxw_status = 1'b1;
        default: ;
      endcase
      write_ok = write_cmd_op || write_cmd_asid || write_cmd_vmid || write_addr_lo ||
          write_addr_hi || write_pages || (write_push && queue_ready) || write_irq_status ||
          write_irq_enable || write_ctxw_status;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      aw_addr_reg <= {ADDR_W - 2{1'b0}};
      w_full_reg  <= 1'b0;
      w_data_reg  <= {DATA_W{1'b0}};
      b_valid_reg <= 1'b0;
      b_resp_reg  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr[ADDR_W-1:2];
      end else if (write_go) begin
        aw_full_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
      end else if (write_go) begin
        w_full_reg <= 1'b0;
      end
      if (write_go) begin
        b_valid_reg <= 1'b1;
        b_resp_reg  <= write_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  // Command staging and queue
  reg [4:0] cmd_op_reg;
  reg [`ABT_ASID_W-1:0] cmd_asid_reg;
  reg [`ABT_VMID_W-1:0] cmd_vmid_reg;
  reg [19:0] cmd_addr_lo_reg;
  reg [17:0] cmd_addr_hi_reg;
  reg [`ABT_PAGES_W-1:0] cmd_pages_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_op_reg <= 5'd0;
      cmd_asid_reg <= {`ABT_ASID_W{1'b0}};
      cmd_vmid_reg <= {`ABT_VMID_W{1'b0}};
      cmd_addr_lo_reg <= 20'd0;
      cmd_addr_hi_reg <= 18'd0;
      cmd_pages_reg <= {`ABT_PAGES_W{1'b0}};
    end else if (write_go) begin
      if (write_cmd_op) begin
        cmd_op_reg <= w_data_reg[4:0];
      end
      if (write_cmd_asid) begin
        cmd_asid_reg <= w_data_reg[`ABT_ASID_W-1:0];
      end
      if (write_cmd_vmid) begin
        cmd_vmid_reg <= w_data_reg[`ABT_VMID_W-1:0];
      end
      if (write_addr_lo) begin
        cmd_addr_lo_reg <= w_data_reg[31:12];
      end
      if (write_addr_hi) begin
        cmd_addr_hi_reg <= w_data_reg[17:0];
      end
      if (write_pages) begin
        cmd_pages_reg <= w_data_reg[`ABT_PAGES_W-1:0];
      end
    end
  end

  // staged command record
  reg [CMD_W-1:0] staged_cmd;

  always @(*) begin
    staged_cmd = {CMD_W{1'b0}};
    staged_cmd[`ABT_CMD_STAGE_R] = cmd_op_reg[1:0];
    staged_cmd[`ABT_CMD_ADDR_EN] = cmd_op_reg[2];
    staged_cmd[`ABT_CMD_ASID_EN] = cmd_op_reg[3];
    staged_cmd[`ABT_CMD_VMID_EN] = cmd_op_reg[4];
    staged_cmd[`ABT_CMD_ASID_R] = cmd_asid_reg;
    staged_cmd[`ABT_CMD_VMID_R] = cmd_vmid_reg;
    staged_cmd[`ABT_CMD_VPN_R] = {cmd_addr_hi_reg, cmd_addr_lo_reg};
    staged_cmd[`ABT_CMD_PAGES_R] = cmd_pages_reg;
  end

  wire push = write_go && write_push && queue_ready;
  wire overflow = write_go && write_push && !queue_ready;
  wire [3:0] queue_count;

  abt_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(8),
      .PTR_W(3)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(push),
      .s_ready(queue_ready),
      .s_data(staged_cmd),
      .m_valid(gq_valid),
      .m_ready(gq_ready),
      .m_data(gq_cmd),
      .count(queue_count)
  );

  // Counters
  reg [DATA_W-1:0] push_count_reg;
  reg [DATA_W-1:0] deq_count_reg;
  reg [DATA_W-1:0] done_count_reg;
  reg [3:0] local_ahead_reg;
  reg [3:0] remote_ahead_reg;

  // A command is done once it has its local done and, with the link, the
  // remote acknowledge. Both arrive in command order, so we only count how
  // far one runs ahead of the other.
  wire remote_ack = XLINK_EN != 0 ? ls_acked : gq_done;
  wire local_have = gq_done || local_ahead_reg != 4'd0;
  wire remote_have = remote_ack || remote_ahead_reg != 4'd0;
  wire done_step = local_have && remote_have;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_count_reg <= {DATA_W{1'b0}};
      deq_count_reg <= {DATA_W{1'b0}};
      done_count_reg <= {DATA_W{1'b0}};
      local_ahead_reg <= 4'd0;
      remote_ahead_reg <= 4'd0;
    end else begin
      if (push) begin
        push_count_reg <= push_count_reg + 1'b1;
      end
      if (gq_valid && gq_ready) begin
        deq_count_reg <= deq_count_reg + 1'b1;
      end
      if (done_step) begin
        done_count_reg <= done_count_reg + 1'b1;
      end
      local_ahead_reg  <= local_ahead_reg + {3'd0, gq_done} - {3'd0, done_step};
      remote_ahead_reg <= remote_ahead_reg + {3'd0, remote_ack} - {3'd0, done_step};
    end
  end

  // Fault records
  reg [NCORE-1:0] fault_valid_reg;
  reg [NCORE*FAULT_W-1:0] fault_kind_reg;
  reg [NCORE-1:0] fault_implicit_reg;
  reg [NCORE*VPN_W-1:0] fault_vpn_reg;
  reg [NCORE*GPA_W-1:0] fault_gpa_reg;
  reg [NCORE*DATA_W-1:0] fault_count_reg;

  genvar c;
  generate
    for (c = 0; c < NCORE; c = c + 1) begin : g_fault
      wire clear = write_go && write_fault_count && write_core == c;
      wire [DATA_W-1:0] count = fault_count_reg[c*DATA_W+:DATA_W];

      // A fault in the clearing cycle wins and starts a new count at one.
      always @(posedge clk) begin
        if (!rst_n) begin
          fault_valid_reg[c] <= 1'b0;
          fault_kind_reg[c*FAULT_W+:FAULT_W] <= `ABT_FAULT_NONE;
          fault_implicit_reg[c] <= 1'b0;
          fault_vpn_reg[c*VPN_W+:VPN_W] <= {VPN_W{1'b0}};
          fault_gpa_reg[c*GPA_W+:GPA_W] <= {GPA_W{1'b0}};
          fault_count_reg[c*DATA_W+:DATA_W] <= {DATA_W{1'b0}};
        end else if (fe_valid[c]) begin
          fault_valid_reg[c] <= 1'b1;
          fault_kind_reg[c*FAULT_W+:FAULT_W] <= fe_fault[c*FAULT_W+:FAULT_W];
          fault_implicit_reg[c] <= fe_implicit[c];
          fault_vpn_reg[c*VPN_W+:VPN_W] <= fe_vpn[c*VPN_W+:VPN_W];
          fault_gpa_reg[c*GPA_W+:GPA_W] <= fe_gpa[c*GPA_W+:GPA_W];
          if (clear) begin
            fault_count_reg[c*DATA_W+:DATA_W] <= {{DATA_W - 1{1'b0}}, 1'b1};
          end else if (~&count) begin
            fault_count_reg[c*DATA_W+:DATA_W] <= count + 1'b1;
          end
        end else if (clear) begin
          fault_valid_reg[c] <= 1'b0;
          fault_count_reg[c*DATA_W+:DATA_W] <= {DATA_W{1'b0}};
        end
      end
    end
  endgenerate

  // Status, errors and interrupt
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [NCORE-1:0] ctxw_status_reg;
  reg err_valid_reg;
  reg [`ABT_PA_W-1:0] err_addr_reg;
  reg [1:0] err_resp_reg;
  reg [5:0] free_tags_reg;
  reg [5:0] busy_contexts_reg;
  reg [IRQ_W-1:0] irq_set;
  reg [5:0] free_tags;
  reg [5:0] busy_contexts;
  integer i;

  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[IRQ_DONE] = done_step;
    irq_set[IRQ_FAULT] = |fe_valid;
    irq_set[IRQ_AXI_ERR] = ae_valid;
    irq_set[IRQ_OVERFLOW] = overflow;
    irq_set[IRQ_CTXW] = |ctxw_bad;
  end

  always @(*) begin
    free_tags = 6'd0;
    for (i = 0; i < `ABT_NLTAG; i = i + 1) begin
      free_tags = free_tags + {5'd0, ltag_free[i]};
    end
    busy_contexts = 6'd0;
    for (i = 0; i < `ABT_NCTX; i = i + 1) begin
      busy_contexts = busy_contexts + {5'd0, ctx_busy[i]};
    end
  end

  // Set wins over a write-one-to-clear in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      ctxw_status_reg <= {NCORE{1'b0}};
      err_valid_reg <= 1'b0;
      err_addr_reg <= {`ABT_PA_W{1'b0}};
      err_resp_reg <= 2'd0;
      free_tags_reg <= 6'd0;
      busy_contexts_reg <= 6'd0;
    end else begin
      if (write_go && write_irq_status) begin
        irq_status_reg <= (irq_status_reg & ~w_data_reg[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_reg <= irq_status_reg | irq_set;
      end
      if (write_go && write_irq_enable) begin
        irq_enable_reg <= w_data_reg[IRQ_W-1:0];
      end
      if (write_go && write_ctxw_status) begin
        ctxw_status_reg <= (ctxw_status_reg & ~w_data_reg[NCORE-1:0]) | ctxw_bad;
      end else begin
        ctxw_status_reg <= ctxw_status_reg | ctxw_bad;
      end
      if (ae_valid) begin
        err_valid_reg <= 1'b1;
        err_addr_reg  <= ae_addr;
        err_resp_reg  <= ae_resp;
      end
      free_tags_reg <= free_tags;
      busy_contexts_reg <= busy_contexts;
    end
  end

  assign irq = rst_n && |(irq_status_reg & irq_enable_reg);

  // Read channel
  reg ar_full_reg;
  reg [ADDR_W-1:2] ar_addr_reg;
  reg r_valid_reg;
  reg [DATA_W-1:0] r_data_reg;
  reg [1:0] r_resp_reg;

  assign s_axil_arready = rst_n && !ar_full_reg && !r_valid_reg;
  assign s_axil_rvalid  = r_valid_reg && rst_n;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = r_resp_reg;

  wire read_go = ar_full_reg && !r_valid_reg;
  wire [9:0] read_word = ar_addr_reg[ADDR_W-1:2];
  wire read_core_area = ar_addr_reg[11:8] == 4'h1 || ar_addr_reg[11:8] == 4'h2;
  wire [CORE_W-1:0] read_core = {~ar_addr_reg[8], ar_addr_reg[7:6]};
  wire [3:0] read_core_word = ar_addr_reg[5:2];

  // per-core fields of the addressed core
  wire [63:0] rd_satp = sh_satp[read_core*64+:64];
  wire [63:0] rd_vsatp = sh_vsatp[read_core*64+:64];
  wire [63:0] rd_hgatp = sh_hgatp[read_core*64+:64];
  wire [VPN_W-1:0] rd_vpn = fault_vpn_reg[read_core*VPN_W+:VPN_W];
  wire [GPA_W-1:0] rd_gpa = fault_gpa_reg[read_core*GPA_W+:GPA_W];
  wire [FAULT_W-1:0] rd_kind = fault_kind_reg[read_core*FAULT_W+:FAULT_W];

  reg [DATA_W-1:0] read_data;
  reg read_ok;

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    read_ok   = 1'b1;
    if (read_core_area) begin
      case (read_core_word)
        CORE_SATP_LO: read_data = rd_satp[31:0];
        CORE_SATP_HI: read_data = rd_satp[63:32];
        CORE_VSATP_LO: read_data = rd_vsatp[31:0];
        CORE_VSATP_HI: read_data = rd_vsatp[63:32];
        CORE_HGATP_LO: read_data = rd_hgatp[31:0];
        CORE_HGATP_HI: read_data = rd_hgatp[63:32];
        CORE_FAULT_INFO: begin
          read_data[1:0] = rd_kind;
          read_data[4]   = fault_implicit_reg[read_core];
          read_data[8]   = fault_valid_reg[read_core];
        end
        CORE_FAULT_COUNT: read_data = fault_count_reg[read_core*DATA_W+:DATA_W];
        CORE_FAULT_VA_LO: read_data = {rd_vpn[19:0], 12'd0};
        CORE_FAULT_VA_HI: read_data = {14'd0, rd_vpn[VPN_W-1:20]};
        CORE_FAULT_GPA_LO: read_data = rd_gpa[31:0];
        CORE_FAULT_GPA_HI: read_data = {{(64 - GPA_W) {1'b0}}, rd_gpa[GPA_W-1:32]};
        default: read_ok = 1'b0;
      endcase
    end else begin
      case (read_word)
        REG_ID: read_data = ID_VALUE;
        REG_CAP: read_data = CAP_VALUE;
        REG_CMD_OP: read_data = {27'd0, cmd_op_reg};
        REG_CMD_ASID: read_data = {16'd0, cmd_asid_reg};
        REG_CMD_VMID: read_data = {18'd0, cmd_vmid_reg};
        REG_CMD_ADDR_LO: read_data = {cmd_addr_lo_reg, 12'd0};
        REG_CMD_ADDR_HI: read_data = {14'd0, cmd_addr_hi_reg};
        REG_CMD_PAGES: read_data = {16'd0, cmd_pages_reg};
        REG_CMD_PUSH: read_data = {DATA_W{1'b0}};
        REG_QUEUE_STATUS: read_data = {28'd0, queue_count};
        REG_PUSH_COUNT: read_data = push_count_reg;
        REG_DEQ_COUNT: read_data = deq_count_reg;
        REG_DONE_COUNT: read_data = done_count_reg;
        REG_IRQ_STATUS: read_data = {27'd0, irq_status_reg};
        REG_IRQ_ENABLE: read_data = {27'd0, irq_enable_reg};
        REG_LINK_STATUS: read_data = {28'd0, link_tx_outstanding, link_synced};
        REG_TAG_STATUS: read_data = {10'd0, busy_contexts_reg, 10'd0, free_tags_reg};
        REG_AXI_ERR_ADDR_LO: read_data = err_addr_reg[31:0];
        REG_AXI_ERR_ADDR_HI: read_data = {8'd0, err_addr_reg[`ABT_PA_W-1:32]};
        REG_AXI_ERR_RESP: read_data = {err_valid_reg, 29'd0, err_resp_reg};
        REG_CTXW_STATUS: read_data = {24'd0, ctxw_status_reg};
        default: read_ok = 1'b0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_full_reg <= 1'b0;
      ar_addr_reg <= {ADDR_W - 2{1'b0}};
      r_valid_reg <= 1'b0;
      r_data_reg  <= {DATA_W{1'b0}};
      r_resp_reg  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_reg <= 1'b1;
        ar_addr_reg <= s_axil_araddr[ADDR_W-1:2];
      end else if (read_go) begin
        ar_full_reg <= 1'b0;
      end
      if (read_go) begin
        r_valid_reg <= 1'b1;
        r_data_reg  <= read_data;
        r_resp_reg  <= read_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

endmodule
