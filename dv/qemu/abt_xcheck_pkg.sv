// Reference model and load checks of the QEMU cross-check
`include "abt_defs.vh"

package abt_xcheck_pkg;
  import "DPI-C" function void abt_xcheck_exit(input int code);

  `include "abt_tb_types.svh"
  `include "abt_mem_image.svh"
  `include "abt_ptgen.svh"
  `include "abt_xlate.svh"

  localparam int MODE_S = 0;
  localparam int MODE_U = 1;
  localparam int MODE_VS = 2;
  localparam int MODE_VU = 3;

  localparam bit [63:0] CAUSE_LOAD_ACCESS = 64'd5;
  localparam bit [63:0] CAUSE_LOAD_PAGE = 64'd13;
  localparam bit [63:0] CAUSE_LOAD_GUEST = 64'd21;
  localparam bit [63:0] TINST_PTE_READ_32 = 64'h2000;
  localparam bit [63:0] TINST_PTE_READ_64 = 64'h3000;
  localparam int MISA_H = 7;
  localparam int ENVCFG_ADUE = 61;

  // One load as the architecture sees it
  typedef struct {
    bit trap;
    bit [63:0] value;
    bit [63:0] cause;
    bit [63:0] tval;
    bit [63:0] tval2;
    bit implicit;
    string mode;
  } abt_load_t;

  typedef struct {
    int mode;
    bit [63:0] va;
    abt_ctx_t ctx;
    string note;
  } abt_access_t;

  function automatic string mode_name(int mode);
    string names[4] = '{"S", "U", "VS", "VU"};
    return names[mode[1:0]];
  endfunction

  function automatic int mode_code(string name);
    for (int mode = MODE_S; mode <= MODE_VU; mode++) if (mode_name(mode) == name) return mode;
    return -1;
  endfunction

  function automatic string load_str(abt_load_t l);
    if (!l.trap) return $sformatf("value %h in %s", l.value, l.mode);
    if (l.cause != CAUSE_LOAD_GUEST) return $sformatf("cause %0d tval %h in %s", l.cause, l.tval, l.mode);
    return $sformatf("cause %0d tval %h tval2 %h implicit %0d in %s", l.cause, l.tval, l.tval2, l.implicit, l.mode);
  endfunction

  function automatic bit vs_leaf_denies(bit [6:0] vsperm, bit user);
    return !vsperm[0] || user != vsperm[3] || !vsperm[5];
  endfunction

  // The checks the block leaves to the L1 for a load. There is no MXR, SUM is
  // clear and A is never set by hardware. A Bare stage reports U set, so its
  // checks are skipped.
  function automatic abt_load_t architectural(abt_outcome_t o, abt_access_t a);
    abt_load_t l;
    bit user = a.mode == MODE_U || a.mode == MODE_VU;
    bit first_bare = atp_mode(a.ctx.virt ? a.ctx.vsatp : a.ctx.satp) == `ABT_MODE_BARE;
    bit second_stage = a.ctx.virt && atp_mode(a.ctx.hgatp) != `ABT_MODE_BARE;
    l = '{default: 0};
    l.mode = mode_name(a.mode);
    l.tval = a.va;

    // A final-address guest-page fault that carries the VS leaf's bits is
    // checked against them first, because the VS leaf checks come first.
    if (o.kind == `ABT_RSP_FAULT && o.fault == `ABT_FAULT_GUEST && !o.implicit && o.vsperm != 0 && !first_bare &&
        vs_leaf_denies(o.vsperm, user)) begin
      l.trap = 1;
      l.cause = CAUSE_LOAD_PAGE;
      return l;
    end

    if (o.kind == `ABT_RSP_FAULT) begin
      l.trap = 1;
      case (o.fault)
        `ABT_FAULT_PAGE: l.cause = CAUSE_LOAD_PAGE;
        `ABT_FAULT_GUEST: begin
          l.cause = CAUSE_LOAD_GUEST;
          l.implicit = o.implicit;

          // A final-address fault gives only the guest page, so the L1 adds
          // its own page offset. With vsatp Bare the GPA is the VA, and the
          // L1 also supplies VA[63:56], which the response does not carry.
          if (o.implicit) l.tval2 = {8'd0, o.gpa} >> 2;
          else if (first_bare) l.tval2 = {a.va[63:56], o.gpa[55:12], a.va[11:0]} >> 2;
          else l.tval2 = {8'd0, o.gpa[55:12], a.va[11:0]} >> 2;
        end
        default: l.cause = CAUSE_LOAD_ACCESS;
      endcase
      return l;
    end

    // VS-stage or single-stage leaf
    if (!first_bare && vs_leaf_denies(o.vsperm, user)) begin
      l.trap = 1;
      l.cause = CAUSE_LOAD_PAGE;
      return l;
    end

    // G-stage leaf of the final address
    if (second_stage && (!o.gperm[0] || !o.gperm[4])) begin
      l.trap = 1;
      l.cause = CAUSE_LOAD_GUEST;
      l.tval2 = {14'd0, o.gppn, a.va[11:0]} >> 2;
      return l;
    end

    l.value = {8'd0, o.ppn, a.va[11:0]};
    return l;
  endfunction

  function automatic bit agrees(abt_load_t want, abt_load_t seen);
    if (want.mode != seen.mode || want.trap != seen.trap) return 0;
    if (!want.trap) return want.value == seen.value;
    if (want.cause != seen.cause || want.tval != seen.tval) return 0;
    if (want.cause != CAUSE_LOAD_GUEST) return 1;
    return want.implicit == seen.implicit && want.tval2 == seen.tval2;
  endfunction
endpackage
