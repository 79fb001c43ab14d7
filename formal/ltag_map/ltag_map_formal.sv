`include "abt_defs.vh"

// Tag life cycle of the local tag map, with every other input left free
module ltag_map_formal (
    input wire clk,
    input wire rst_n,
    input wire [`ABT_NCORE-1:0] rv_req,
    input wire [`ABT_NCORE*`ABT_KEY_W-1:0] rv_key,
    input wire [`ABT_NCORE*`ABT_NLTAG-1:0] port_hold,
    input wire [`ABT_NSLICE*`ABT_NLTAG-1:0] slice_hold,
    input wire [`ABT_NLTAG-1:0] miss_hold,
    input wire rt_valid,
    input wire [`ABT_NLTAG-1:0] rt_mask,
    input wire split_valid,
    input wire [`ABT_LTAG_W-1:0] split_ltag,
    input wire sweep_done,
    input wire [`ABT_NLTAG-1:0] sweep_mask,
    input wire flush_swept,
    input wire [`ABT_LTAG_W-1:0] read_ltag
);

  localparam integer NTAG = `ABT_NLTAG;
  localparam integer NPORT = `ABT_NCORE;
  localparam integer NSLICE = `ABT_NSLICE;
  localparam integer KEY_W = `ABT_KEY_W;

  wire [NPORT-1:0] rv_ack;
  wire [`ABT_LTAG_W-1:0] rv_ltag;
  wire [NTAG-1:0] ltag_active;
  wire [NTAG-1:0] ent_virt;
  wire [NTAG*`ABT_VMID_W-1:0] ent_vmid;
  wire [NTAG*`ABT_ASID_W-1:0] ent_asid;
  wire [NTAG-1:0] ent_split;
  wire [NTAG-1:0] ret_mask;
  wire [KEY_W-1:0] mr_key;
  wire [NTAG-1:0] sweep_need;
  wire tag_wait;
  wire [NTAG-1:0] ltag_free;

  abt_ltag_map dut (
      .clk(clk),
      .rst_n(rst_n),
      .rv_req(rv_req),
      .rv_key(rv_key),
      .rv_ack(rv_ack),
      .rv_ltag(rv_ltag),
      .port_hold(port_hold),
      .slice_hold(slice_hold),
      .miss_hold(miss_hold),
      .ltag_active(ltag_active),
      .ent_virt(ent_virt),
      .ent_vmid(ent_vmid),
      .ent_asid(ent_asid),
      .ent_split(ent_split),
      .rt_valid(rt_valid),
      .rt_mask(rt_mask),
      .ret_mask(ret_mask),
      .mr_ltag(read_ltag),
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

  // Every holder of a tag, and the key of the acknowledged port
  reg [NTAG-1:0] hold_any;
  reg [NTAG-1:0] port_held;
  reg [KEY_W-1:0] ack_key;
  integer i;

  always @(*) begin
    port_held = {NTAG{1'b0}};
    for (i = 0; i < NPORT; i = i + 1) port_held = port_held | port_hold[i*NTAG+:NTAG];
  end

  always @(*) begin
    hold_any = miss_hold;
    for (i = 0; i < NPORT; i = i + 1) hold_any = hold_any | port_hold[i*NTAG+:NTAG];
    for (i = 0; i < NSLICE; i = i + 1) hold_any = hold_any | slice_hold[i*NTAG+:NTAG];
  end

  always @(*) begin
    ack_key = {KEY_W{1'b0}};
    for (i = 0; i < NPORT; i = i + 1) if (rv_ack[i]) ack_key = rv_key[i*KEY_W+:KEY_W];
  end

  // Previous cycle
  reg past_valid = 1'b0;
  reg [NTAG-1:0] past_hold;
  reg [NTAG-1:0] past_active;
  reg [NTAG-1:0] past_free;
  reg [NTAG-1:0] past_virt;
  reg [NTAG*`ABT_VMID_W-1:0] past_vmid;
  reg [NTAG*`ABT_ASID_W-1:0] past_asid;
  reg [NTAG-1:0] past_split;
  reg [NTAG-1:0] past_report;

  always @(posedge clk) begin
    past_valid  <= 1'b1;
    past_hold   <= rst_n ? hold_any : {NTAG{1'b0}};
    past_active <= rst_n ? ltag_active : {NTAG{1'b0}};
    past_free   <= ltag_free;
    past_virt   <= ent_virt;
    past_vmid   <= ent_vmid;
    past_asid   <= ent_asid;
    past_split  <= ent_split;
    past_report <= split_valid ? {{(NTAG - 1) {1'b0}}, 1'b1} << split_ltag : {NTAG{1'b0}};
  end

  // RETIRED tags, rebuilt from the retirements and the FREE set
  reg  [NTAG-1:0] retired_seen;
  wire [NTAG-1:0] retired_now;
  wire [NTAG-1:0] evictable;

  always @(posedge clk) begin
    retired_seen <= rst_n ? (retired_seen & ~ltag_free) | ret_mask : {NTAG{1'b0}};
  end

  assign retired_now = retired_seen & ~ltag_free;
  assign evictable   = ~ltag_free & ~retired_now & ~port_held & ~rt_mask;

  // Cycles in which a request waits while every tag is ACTIVE, none retires
  // and one could be evicted. A request dropped before its ack ends the count.
  localparam integer STALL_LIMIT = 3;
  reg [NPORT-1:0] req_last;
  reg [NPORT-1:0] ack_last;
  reg [2:0] stall_count;
  wire stall;
  wire dropped;

  assign stall = (rv_req & ~rv_ack) != {NPORT{1'b0}} && rv_ack == {NPORT{1'b0}}
      && ltag_free == {NTAG{1'b0}} && retired_now == {NTAG{1'b0}} && ret_mask == {NTAG{1'b0}}
      && rt_mask == {NTAG{1'b0}} && evictable != {NTAG{1'b0}};
  assign dropped = (req_last & ~ack_last & ~rv_req) != {NPORT{1'b0}};

  always @(posedge clk) begin
    req_last <= rst_n ? rv_req : {NPORT{1'b0}};
    ack_last <= rst_n ? rv_ack : {NPORT{1'b0}};
    if (!rst_n || !stall || dropped) stall_count <= 3'd0;
    else if (stall_count != 3'd7) stall_count <= stall_count + 3'd1;
  end

  // Environment: reset first, and a holder appears only for a tag that was
  // live (ACTIVE, not retiring) or already held in the cycle before.
  always @(*) begin
    if (!past_valid) assume (!rst_n);
    if (!rst_n) assume (hold_any == {NTAG{1'b0}});
    if (past_valid) assume ((hold_any & ~past_hold & ~past_active) == {NTAG{1'b0}});
  end

  // Tag life cycle
  always @(posedge clk) begin
    if (past_valid && rst_n) begin
      // a held tag is never FREE
      assert ((hold_any & ltag_free) == {NTAG{1'b0}});
      // a tag is reused only when nothing holds it
      assert ((past_free & ~ltag_free & (hold_any | past_hold)) == {NTAG{1'b0}});
      // a port is given only a live tag, never one retiring in that cycle
      assert (!(|rv_ack) || (ltag_active[rv_ltag] && !ret_mask[rv_ltag]));
      // and it is the tag of the port's own context, seen when the key read
      // is of the answered tag
      assert (!(|rv_ack) || read_ltag != rv_ltag || mr_key == ack_key);
      // at most one port is answered a cycle
      assert ((rv_ack & (rv_ack - 1'b1)) == {NPORT{1'b0}});
      // only ACTIVE tags retire, and the states exclude each other
      assert ((ret_mask & ltag_free) == {NTAG{1'b0}});
      assert ((ltag_active & (ltag_free | ret_mask)) == {NTAG{1'b0}});
      // a waiting request is answered, or a tag is evicted for it, within
      // the limit while nothing is on its way back to FREE
      assert (stall_count <= STALL_LIMIT);
    end
    // no port is answered in reset
    if (past_valid && !rst_n) assert (rv_ack == {NPORT{1'b0}});
  end

  // Key read of any tag: the fields of its entry, and zero for a FREE tag. At
  // the proof sizes the fields make up the whole key.
  always @(posedge clk) begin
    assert (mr_key[`ABT_KEY_VIRT] == ent_virt[read_ltag] &&
            mr_key[`ABT_KEY_VMID_R] == ent_vmid[read_ltag*`ABT_VMID_W+:`ABT_VMID_W] &&
            mr_key[`ABT_KEY_ASID_R] == ent_asid[read_ltag*`ABT_ASID_W+:`ABT_ASID_W]);
    assert (!ltag_free[read_ltag] || mr_key == {KEY_W{1'b0}});
  end

  // What the shootdown proof takes from the map, in every cycle, reset or
  // not: an entry changes only while its tag is FREE or leaves FREE, a tag
  // that leaves FREE is ACTIVE unless the engine retires it in that cycle,
  // and a split flag rises only after a report for its tag.
  integer t;

  always @(posedge clk) begin
    if (past_valid) begin
      for (t = 0; t < NTAG; t = t + 1) begin
        if (!past_free[t] && !ltag_free[t]) begin
          assert (ent_virt[t] == past_virt[t] &&
                  ent_vmid[t*`ABT_VMID_W+:`ABT_VMID_W] == past_vmid[t*`ABT_VMID_W+:`ABT_VMID_W] &&
                  ent_asid[t*`ABT_ASID_W+:`ABT_ASID_W] == past_asid[t*`ABT_ASID_W+:`ABT_ASID_W]);
        end
        if (past_free[t] && !ltag_free[t]) assert (ltag_active[t] || rt_mask[t]);
        if (ent_split[t] && !past_split[t]) assert (past_report[t]);
      end
    end
  end

endmodule
