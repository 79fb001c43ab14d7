`include "abt_defs.vh"

// Scrubber checker: sweep order, set coverage and sweep time
module abt_scrubber_sva (
    input wire clk,
    input wire rst_n,
    input wire [`ABT_NLTAG-1:0] sweep_need,
    input wire tag_wait,
    input wire sweep_done,
    input wire [`ABT_NLTAG-1:0] sweep_mask,
    input wire [`ABT_NSLICE-1:0] scr_req,
    input wire [`ABT_NSLICE-1:0] scr_grant,
    input wire [`ABT_NSLICE*`ABT_SET_W-1:0] scr_set,
    input wire [`ABT_NLTAG-1:0] scr_mask,
    input wire scr_urgent,
    input wire [`ABT_NSLICE-1:0] scr_done,
    input wire [`ABT_NSLICE-1:0] mnt_grant,
    input wire busy_reg
);

  localparam int NSLICE = `ABT_NSLICE;
  localparam int NSET = `ABT_NSET;
  localparam int SET_W = `ABT_SET_W;

  // Sweep times of the interface specification (Invalidation, Scrubber
  // sweeps), counted from the start cycle to the sweep_done cycle
  localparam int SWEEP_IDLE_CYCLES = NSET + 2;
  localparam int SWEEP_URGENT_CYCLES = 2 * NSET + 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire start = !busy_reg && sweep_need != '0;

  // A sweep starts from the tags that need one and keeps its mask
  a_start :
  assert property (start |=> busy_reg && scr_mask == $past(
      sweep_need
  ) && scr_req == '1 && scr_set == '0)
  else $error("scrubber: sweep did not start from set 0 with the needed tags");
  a_mask_stable :
  assert property (busy_reg && !sweep_done |=> $stable(scr_mask))
  else $error("scrubber: mask changed during a sweep");
  a_mask_out :
  assert property (sweep_mask == (busy_reg ? scr_mask : '0))
  else $error("scrubber: sweep_mask differs from the running mask");
  a_idle_quiet :
  assert property (!busy_reg |-> scr_req == '0 && !sweep_done && scr_done == '0)
  else $error("scrubber: request or done while idle");
  a_done_end :
  assert property (sweep_done |-> scr_req == '0 ##1 !busy_reg)
  else $error("scrubber: sweep ended with a slice still asking");
  a_urgent :
  assert property (scr_urgent == tag_wait)
  else $error("scrubber: scr_urgent differs from tag_wait");

  // Sweep bookkeeping: sets read per slice, slots refused, maintenance slots
  int sweep_cycles;
  bit urgent_all;
  bit urgent_none;
  bit [NSET-1:0] read_sets[NSLICE];
  int grants[NSLICE];
  int dones[NSLICE];
  int refused[NSLICE];
  int maintenance[NSLICE];
  int refused_max;
  int maintenance_max;

  always_comb begin
    refused_max = 0;
    maintenance_max = 0;
    for (int i = 0; i < NSLICE; i++) begin
      if (refused[i] > refused_max) refused_max = refused[i];
      if (maintenance[i] > maintenance_max) maintenance_max = maintenance[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sweep_cycles <= 1;
      urgent_all   <= 1'b1;
      urgent_none  <= 1'b1;
      for (int i = 0; i < NSLICE; i++) begin
        read_sets[i]   <= '0;
        grants[i]      <= 0;
        dones[i]       <= 0;
        refused[i]     <= 0;
        maintenance[i] <= 0;
      end
    end else if (busy_reg) begin
      sweep_cycles <= sweep_cycles + 1;
      urgent_all   <= urgent_all && scr_urgent;
      urgent_none  <= urgent_none && !scr_urgent;
      for (int i = 0; i < NSLICE; i++) begin
        if (scr_grant[i]) read_sets[i][scr_set[i*SET_W+:SET_W]] <= 1'b1;
        grants[i] <= grants[i] + int'(scr_grant[i]);
        dones[i] <= dones[i] + int'(scr_done[i]);
        refused[i] <= refused[i] + int'(scr_req[i] && !scr_grant[i]);
        maintenance[i] <= maintenance[i] + int'(scr_req[i] && mnt_grant[i]);
      end
    end
  end

  genvar s;
  generate
    for (s = 0; s < NSLICE; s = s + 1) begin : g_slice
      wire [SET_W-1:0] set = scr_set[s*SET_W+:SET_W];

      a_grant_asked :
      assert property (scr_grant[s] |-> scr_req[s])
      else $error("scrubber: slice %0d granted without a request", s);

      // Consecutive grants read consecutive sets, each set once a sweep
      logic [SET_W-1:0] set_next_q;
      logic step_check_q;

      always_ff @(posedge clk) begin
        set_next_q   <= set + SET_W'(scr_grant[s]);
        step_check_q <= busy_reg;
      end

      a_set_step :
      assert property (busy_reg && step_check_q |-> set == set_next_q)
      else $error("scrubber: slice %0d set did not follow its grants", s);
      a_set_once :
      assert property (scr_grant[s] |-> !read_sets[s][set])
      else $error("scrubber: slice %0d set %0d read twice in one sweep", s, set);

      // Every done belongs to a grant, and the requests stop after the last set
      a_done_owed :
      assert property (scr_done[s] |-> dones[s] < grants[s])
      else $error("scrubber: slice %0d done without a scrub in flight", s);
      a_req_until_last :
      assert property (busy_reg |-> scr_req[s] == (grants[s] < NSET))
      else $error("scrubber: slice %0d request does not match the sets left", s);
      a_all_sets :
      assert property (sweep_done |-> read_sets[s] == '1 && dones[s] + int'(scr_done[s]) == NSET)
      else $error("scrubber: slice %0d sweep ended before every set was cleared", s);
    end
  endgenerate

  // Sweep time. Every cycle of a sweep is a grant or a refused slot of each
  // slice until its last set, and the last clear lands two cycles after its
  // grant, so the time is exact. An urgent scrub loses at most every other
  // slot to lookups, and every further slot it loses goes to a fill or a probe.
  a_sweep_time :
  assert property (sweep_done |-> sweep_cycles == SWEEP_IDLE_CYCLES + refused_max)
  else $error("scrubber: sweep took %0d cycles, %0d slots refused", sweep_cycles, refused_max);
  a_sweep_bound :
  assert property (busy_reg |-> sweep_cycles <= SWEEP_IDLE_CYCLES + refused_max)
  else $error("scrubber: sweep running %0d cycles, %0d slots refused", sweep_cycles, refused_max);
  a_sweep_urgent :
  assert property (busy_reg && urgent_all && scr_urgent |->
                   sweep_cycles <= SWEEP_URGENT_CYCLES + maintenance_max)
  else
    $error(
        "scrubber: urgent sweep running %0d cycles, %0d maintenance slots",
        sweep_cycles,
        maintenance_max
    );

  // Longest finished sweep of each kind, for the test logs. A sweep is urgent
  // when scr_urgent is high in all its cycles and idle when it is low in all.
  int sweep_max_idle = -1;
  int sweep_max_urgent = -1;

  always_ff @(posedge clk) begin
    if (rst_n && sweep_done) begin
      if (urgent_all && scr_urgent && sweep_cycles > sweep_max_urgent) begin
        sweep_max_urgent <= sweep_cycles;
      end
      if (urgent_none && !scr_urgent && sweep_cycles > sweep_max_idle) begin
        sweep_max_idle <= sweep_cycles;
      end
    end
  end

  final begin
    if (sweep_max_idle < 0) $display("FIGURE scrub_sweep_max_idle=none");
    else $display("FIGURE scrub_sweep_max_idle=%0d", sweep_max_idle);
    if (sweep_max_urgent < 0) $display("FIGURE scrub_sweep_max_urgent=none");
    else $display("FIGURE scrub_sweep_max_urgent=%0d", sweep_max_urgent);
  end

endmodule

bind abt_top abt_scrubber_sva u_scrubber_sva (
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
    .scr_done(scr_done),
    .mnt_grant(sl_mnt_grant),
    .busy_reg(u_scrubber.busy_reg)
);
