// Shared testbench types

localparam int NCORE = `ABT_NCORE;
localparam int NID = `ABT_NID;
localparam int HIT_LATENCY = 3;
localparam int MEM_LATENCY = 150;
localparam int BOUND_NARROW = 40;
localparam int BOUND_FLUSH = 200;
localparam int WARM_MISS_BOUND = MEM_LATENCY + 16;

localparam bit [7:0] PTE_V = 8'h01;
localparam bit [7:0] PTE_R = 8'h02;
localparam bit [7:0] PTE_W = 8'h04;
localparam bit [7:0] PTE_X = 8'h08;
localparam bit [7:0] PTE_U = 8'h10;
localparam bit [7:0] PTE_G = 8'h20;
localparam bit [7:0] PTE_A = 8'h40;
localparam bit [7:0] PTE_D = 8'h80;
localparam bit [63:0] PTE_N = 64'h8000_0000_0000_0000;

localparam bit [6:0] BARE_VSPERM = 7'h6F;
localparam bit [5:0] BARE_GPERM = 6'h3F;

// Source of an invalidation command
localparam int SRC_FENCE = 0;
localparam int SRC_GLOBAL = 1;
localparam int SRC_REMOTE = 2;

typedef struct packed {
  bit [1:0] op;
  bit [2:0] id;
  bit [63:0] addr;
  bit virt;
  bit [1:0] kind;
  bit rs1_en;
  bit rs2_en;
  bit [15:0] rs2;
} abt_req_t;

typedef struct packed {
  bit [2:0] id;
  bit [1:0] kind;
  bit hit;
  bit [43:0] ppn;
  bit [2:0] size;
  bit [6:0] vsperm;
  bit [5:0] gperm;
  bit [37:0] gppn;
  bit [1:0] fault;
  bit implicit;
  bit [55:0] gpa;
} abt_rsp_t;

// One legal outcome of a lookup
typedef struct packed {
  bit [1:0] kind;
  bit [43:0] ppn;
  bit [2:0] size;
  bit [6:0] vsperm;
  bit [5:0] gperm;
  bit [37:0] gppn;
  bit [1:0] fault;
  bit implicit;
  bit [55:0] gpa;
  int reads;
} abt_outcome_t;

typedef struct packed {
  bit [1:0] stage;
  bit addr_en;
  bit asid_en;
  bit vmid_en;
  bit [15:0] asid;
  bit [13:0] vmid;
  bit [37:0] vpn;
  bit [15:0] pages;
} abt_cmd_t;

typedef struct packed {
  bit virt;
  bit [63:0] satp;
  bit [63:0] vsatp;
  bit [63:0] hgatp;
} abt_ctx_t;

function automatic bit [3:0] atp_mode(bit [63:0] atp);
  return atp[63:60];
endfunction

function automatic bit [43:0] atp_ppn(bit [63:0] atp);
  return atp[43:0];
endfunction

function automatic bit [15:0] atp_asid(bit [63:0] atp);
  return atp[59:44];
endfunction

function automatic bit [13:0] atp_vmid(bit [63:0] atp);
  return atp[57:44];
endfunction

function automatic bit [63:0] make_atp(bit [3:0] mode, bit [15:0] asid_or_vmid, bit [43:0] ppn);
  return {mode, asid_or_vmid, ppn};
endfunction

function automatic bit [63:0] make_pte(bit [43:0] ppn, bit [7:0] flags);
  return {10'd0, ppn, 2'b00, flags};
endfunction

function automatic string size_name(bit [2:0] size);
  case (size)
    `ABT_SIZE_4K: return "4K";
    `ABT_SIZE_64K: return "64K";
    `ABT_SIZE_2M: return "2M";
    `ABT_SIZE_1G: return "1G";
    `ABT_SIZE_512G: return "512G";
    default: return "?";
  endcase
endfunction

// Number of 4 KiB pages in a page of the given size code
function automatic longint unsigned size_pages(bit [2:0] size);
  case (size)
    `ABT_SIZE_4K: return 1;
    `ABT_SIZE_64K: return 16;
    `ABT_SIZE_2M: return 512;
    `ABT_SIZE_1G: return 512 * 512;
    default: return 64'd512 * 512 * 512;
  endcase
endfunction

function automatic string cmd_str(abt_cmd_t c);
  string stage_names[4] = '{"host", "vs", "g", "all"};
  string s;
  s = $sformatf("%s", stage_names[c.stage]);
  if (c.addr_en) s = {s, $sformatf(" vpn=%h+%0d", c.vpn, c.pages)};
  if (c.asid_en) s = {s, $sformatf(" asid=%0h", c.asid)};
  if (c.vmid_en) s = {s, $sformatf(" vmid=%0h", c.vmid)};
  return s;
endfunction

function automatic string rsp_str(abt_rsp_t r);
  if (r.kind == `ABT_RSP_FAULT)
    return $sformatf("fault kind=%0d implicit=%0d gpa=%h vsperm=%h hit=%0d", r.fault, r.implicit, r.gpa, r.vsperm, r.hit);
  if (r.kind == `ABT_RSP_FENCE) return "fence-done";
  return $sformatf("xlate ppn=%h size=%s vsperm=%h gperm=%h gppn=%h hit=%0d", r.ppn, size_name(r.size),
                   r.vsperm, r.gperm, r.gppn, r.hit);
endfunction

function automatic string outcome_str(abt_outcome_t o);
  if (o.kind == `ABT_RSP_FAULT)
    return $sformatf("fault kind=%0d implicit=%0d gpa=%h vsperm=%h", o.fault, o.implicit, o.gpa, o.vsperm);
  return $sformatf("xlate ppn=%h size=%s vsperm=%h gperm=%h gppn=%h", o.ppn, size_name(o.size), o.vsperm,
                   o.gperm, o.gppn);
endfunction
