// Register map of the command and fault unit, as software sees it

class abt_reg_model;
  abt_model model;

  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CAP = 12'h004;
  localparam bit [11:0] REG_CMD_OP = 12'h010;
  localparam bit [11:0] REG_CMD_ASID = 12'h014;
  localparam bit [11:0] REG_CMD_VMID = 12'h018;
  localparam bit [11:0] REG_CMD_ADDR_LO = 12'h01c;
  localparam bit [11:0] REG_CMD_ADDR_HI = 12'h020;
  localparam bit [11:0] REG_CMD_PAGES = 12'h024;
  localparam bit [11:0] REG_CMD_PUSH = 12'h028;
  localparam bit [11:0] REG_QUEUE_STATUS = 12'h030;
  localparam bit [11:0] REG_PUSH_COUNT = 12'h034;
  localparam bit [11:0] REG_DEQ_COUNT = 12'h038;
  localparam bit [11:0] REG_DONE_COUNT = 12'h03c;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h040;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h044;
  localparam bit [11:0] REG_LINK_STATUS = 12'h048;
  localparam bit [11:0] REG_TAG_STATUS = 12'h04c;
  localparam bit [11:0] REG_AXI_ERR_ADDR_LO = 12'h050;
  localparam bit [11:0] REG_AXI_ERR_ADDR_HI = 12'h054;
  localparam bit [11:0] REG_AXI_ERR_RESP = 12'h058;
  localparam bit [11:0] REG_CTXW_STATUS = 12'h05c;
  localparam bit [11:0] REG_CORE_BASE = 12'h100;
  localparam bit [11:0] REG_CORE_STRIDE = 12'h040;

  localparam bit [31:0] ID_VALUE = 32'h4142_5401;

  // Staged command and interrupt state
  bit [4:0] cmd_op;
  bit [15:0] cmd_asid;
  bit [13:0] cmd_vmid;
  bit [31:12] cmd_addr_lo;
  bit [17:0] cmd_addr_hi;
  bit [15:0] cmd_pages;
  bit [4:0] irq_enable;
  bit [4:0] irq_status;
  bit [7:0] ctxw_status;
  int push_count;
  int pushes_rejected;
  int global_acked;
  int done_seen;

  function new(abt_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    cmd_op = 0;
    cmd_asid = 0;
    cmd_vmid = 0;
    cmd_addr_lo = 0;
    cmd_addr_hi = 0;
    cmd_pages = 0;
    irq_enable = 0;
    irq_status = 0;
    ctxw_status = 0;
    push_count = 0;
    global_acked = 0;
    done_seen = 0;
  endfunction

  function bit [31:0] cap_value();
    return {8'd32, 3'd0, 5'd16, 4'd0, 4'd7, 6'd0, model.xlink_en, model.gstage_en};
  endfunction

  function abt_cmd_t staged();
    abt_cmd_t c;
    c = '0;
    c.stage = cmd_op[1:0];
    c.addr_en = cmd_op[2];
    c.asid_en = cmd_op[3];
    c.vmid_en = cmd_op[4];
    c.asid = cmd_asid;
    c.vmid = cmd_vmid;
    c.vpn = {cmd_addr_hi, cmd_addr_lo};
    c.pages = cmd_pages;
    return c;
  endfunction

  function int done_count();
    if (!model.xlink_en) return model.global_local_done;
    return model.global_local_done < global_acked ? model.global_local_done : global_acked;
  endfunction

  // Sticky interrupt causes seen by the model, before software clears them
  function void sample_events();
    if (model.irq_fault) irq_status[1] = 1;
    if (model.irq_axi_error) irq_status[2] = 1;
    if (model.ctxw_bad) irq_status[4] = 1;
    ctxw_status |= model.ctxw_bad_core;
    model.ctxw_bad_core = 0;
    if (done_count() != done_seen) irq_status[0] = 1;
    done_seen = done_count();
    model.irq_fault = 0;
    model.irq_axi_error = 0;
    model.ctxw_bad = 0;
  endfunction

  static function bit is_core_reg(bit [11:0] addr, output int core, output bit [5:0] offset);
    core = (int'(addr) - int'(REG_CORE_BASE)) / int'(REG_CORE_STRIDE);
    offset = addr[5:0];
    return addr >= REG_CORE_BASE && addr < REG_CORE_BASE + NCORE * REG_CORE_STRIDE && offset <= 6'h2c;
  endfunction

  static function bit mapped(bit [11:0] addr);
    int core;
    bit [5:0] offset;
    addr[1:0] = 0;
    if (is_core_reg(addr, core, offset)) return 1;
    return addr <= REG_CMD_PUSH && addr != 12'h008 && addr != 12'h00c ||
        addr >= REG_QUEUE_STATUS && addr <= REG_CTXW_STATUS;
  endfunction

  static function bit writable(bit [11:0] addr);
    int core;
    bit [5:0] offset;
    addr[1:0] = 0;
    if (is_core_reg(addr, core, offset)) return offset == 6'h1c;
    return addr >= REG_CMD_OP && addr <= REG_CMD_PUSH || addr == REG_IRQ_STATUS || addr == REG_IRQ_ENABLE ||
        addr == REG_CTXW_STATUS;
  endfunction

  // A register write once its address and data are in; returns the response it must get, -1 when that
  // depends on a dequeue before the write takes effect
  function int write(bit [11:0] addr, bit [31:0] data);
    int core;
    bit [5:0] offset;
    addr[1:0] = 0;
    if (!mapped(addr) || !writable(addr)) return `ABT_AXI_RESP_SLVERR;
    if (is_core_reg(addr, core, offset)) begin
      model.fault_count[core] = 0;
      model.fault_valid[core] = 0;
      return `ABT_AXI_RESP_OKAY;
    end
    case (addr)
      REG_CMD_OP: cmd_op = data[4:0];
      REG_CMD_ASID: cmd_asid = data[15:0];
      REG_CMD_VMID: cmd_vmid = data[13:0];
      REG_CMD_ADDR_LO: cmd_addr_lo = data[31:12];
      REG_CMD_ADDR_HI: cmd_addr_hi = data[17:0];
      REG_CMD_PAGES: cmd_pages = data[15:0];
      REG_IRQ_STATUS: begin
        sample_events();
        irq_status &= ~data[4:0];
      end
      REG_IRQ_ENABLE: irq_enable = data[4:0];
      REG_CTXW_STATUS: begin
        sample_events();
        ctxw_status &= ~data[7:0];
      end
      REG_CMD_PUSH: begin
        int queued = push_count - model.global_dequeued;
        push_count++;
        model.global_push(staged());
        return queued < 8 ? `ABT_AXI_RESP_OKAY : -1;
      end
      default: ;
    endcase
    return `ABT_AXI_RESP_OKAY;
  endfunction

  // A push answered with SLVERR was dropped
  function void write_done(bit [11:0] addr, bit [1:0] resp);
    if ({addr[11:2], 2'b00} != REG_CMD_PUSH || resp == `ABT_AXI_RESP_OKAY) return;
    push_count--;
    model.global_unpush();
    irq_status[3] = 1;
    pushes_rejected++;
  endfunction

  // Expected read value and the bits that can be judged when the block is quiet
  function bit read_expect(bit [11:0] addr, output bit [31:0] value, output bit [31:0] care);
    int core;
    bit [5:0] offset;
    addr[1:0] = 0;
    value = 0;
    care = '1;
    if (!mapped(addr)) return 0;
    if (is_core_reg(addr, core, offset)) begin
      case (offset)
        6'h00: value = model.satp[core][31:0];
        6'h04: value = model.satp[core][63:32];
        6'h08: value = model.vsatp[core][31:0];
        6'h0c: value = model.vsatp[core][63:32];
        6'h10: value = model.hgatp[core][31:0];
        6'h14: value = model.hgatp[core][63:32];
        6'h18: value = {23'd0, model.fault_valid[core], 3'd0, model.fault_implicit[core], 2'd0, model.fault_kind[core]};
        6'h1c: value = model.fault_count[core][31:0];
        6'h20: value = {model.fault_va[core][31:12], 12'd0};
        6'h24: value = {14'd0, model.fault_va[core][49:32]};
        6'h28: value = model.fault_gpa[core][31:0];
        6'h2c: value = {8'd0, model.fault_gpa[core][55:32]};
        default: care = 0;
      endcase
      return 1;
    end
    sample_events();
    case (addr)
      REG_ID: value = ID_VALUE;
      REG_CAP: value = cap_value();
      REG_CMD_OP: value = {27'd0, cmd_op};
      REG_CMD_ASID: value = {16'd0, cmd_asid};
      REG_CMD_VMID: value = {18'd0, cmd_vmid};
      REG_CMD_ADDR_LO: value = {cmd_addr_lo, 12'd0};
      REG_CMD_ADDR_HI: value = {14'd0, cmd_addr_hi};
      REG_CMD_PAGES: value = {16'd0, cmd_pages};
      REG_CMD_PUSH: value = 0;
      REG_QUEUE_STATUS: value = push_count - model.global_dequeued;
      REG_PUSH_COUNT: value = push_count;
      REG_DEQ_COUNT: value = model.global_dequeued;
      REG_DONE_COUNT: value = done_count();
      REG_IRQ_STATUS: value = {27'd0, irq_status};
      REG_IRQ_ENABLE: value = {27'd0, irq_enable};
      REG_LINK_STATUS: value = model.xlink_en ? {28'd0, 3'(model.global_dequeued - global_acked), model.link_synced} : 0;
      REG_TAG_STATUS: begin
        value = model.fresh ? 32'h20 : 0;
        care = model.fresh ? '1 : 32'h003f_0000;
      end
      REG_CTXW_STATUS: value = {24'd0, ctxw_status};
      REG_AXI_ERR_ADDR_LO: value = model.axi_err_addr[31:0];
      REG_AXI_ERR_ADDR_HI: value = {8'd0, model.axi_err_addr[55:32]};
      REG_AXI_ERR_RESP: value = {model.axi_err_valid, 29'd0, model.axi_err_resp};
      default: care = 0;
    endcase
    return 1;
  endfunction
endclass
