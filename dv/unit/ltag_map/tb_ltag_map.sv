// Local tag map unit testbench
`include "abt_defs.vh"

module tb_ltag_map #(
    parameter SEED = 1
);
  import "DPI-C" function void exit(input int code);

  localparam int NPORT = `ABT_NCORE;
  localparam int NSLICE = `ABT_NSLICE;
  localparam int NTAG = `ABT_NLTAG;
  localparam int TAG_W = `ABT_LTAG_W;
  localparam int KEY_W = `ABT_KEY_W;
  localparam int VMID_W = `ABT_VMID_W;
  localparam int ASID_W = `ABT_ASID_W;

  // The scrubber model takes a fixed time per sweep. Claims are answered
  // oldest first, so a waiting port needs the sweep in progress when it
  // evicts and one more, plus up to 84 cycles to evict and to hand the freed
  // tags out. A cycle in which no tag is FREE and a tag that its sweep has
  // passed is still held does not count. The engine model picks its tag a
  // cycle ahead, so it never retires a tag in the cycle it is handed out.
  localparam int SWEEP_CYCLES = 64;
  localparam int SWEEP_PERIOD = SWEEP_CYCLES + 2;
  localparam int HANDOUT_CYCLES = 84;
  localparam int RACE_BOUND = 3 * SWEEP_PERIOD + 4 * NPORT;
  localparam int ACK_BOUND = 2 * SWEEP_PERIOD + HANDOUT_CYCLES;
  localparam int ORDER_GAP = 6;
  localparam int CONTEXTS = 48;
  localparam int RACE_OFFSETS = 8;
  localparam int RANDOM_CYCLES = 40000;
  localparam int HOLD_CYCLES = 2000;
  localparam string NAME = "ltag_map";

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic rst_n;
  logic [NPORT-1:0] rv_req;
  logic [NPORT*KEY_W-1:0] rv_key;
  logic [NPORT-1:0] rv_ack;
  logic [TAG_W-1:0] rv_ltag;
  logic [NPORT*NTAG-1:0] port_hold;
  logic [NSLICE*NTAG-1:0] slice_hold;
  logic [NTAG-1:0] miss_hold;
  logic [NTAG-1:0] ltag_active;
  logic [NTAG-1:0] ent_virt;
  logic [NTAG*VMID_W-1:0] ent_vmid;
  logic [NTAG*ASID_W-1:0] ent_asid;
  logic [NTAG-1:0] ent_split;
  logic rt_valid;
  logic [NTAG-1:0] rt_mask;
  logic [NTAG-1:0] ret_mask;
  logic [TAG_W-1:0] read_tag;
  logic [KEY_W-1:0] mr_key;
  logic [NTAG-1:0] sweep_need;
  logic tag_wait;
  logic sweep_done;
  logic [NTAG-1:0] sweep_mask;
  logic [NTAG-1:0] ltag_free;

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
      .mr_ltag(read_tag),
      .mr_key(mr_key),
      .split_valid(1'b0),
      .split_ltag({TAG_W{1'b0}}),
      .sweep_need(sweep_need),
      .tag_wait(tag_wait),
      .sweep_done(sweep_done),
      .sweep_mask(sweep_mask),
      .flush_swept(1'b0),
      .ltag_free(ltag_free)
  );

  // Core port model
  bit request[NPORT];
  int context_id[NPORT];
  bit held[NPORT];
  int held_tag[NPORT];
  int held_context[NPORT];
  int waited[NPORT];
  int idle[NPORT];
  bit traffic;
  int engine_rate;
  logic [NTAG-1:0] pinned;
  int retire_tag;
  longint ack_cycle[NPORT];
  longint cycle;
  longint acks;
  int worst_wait;
  string failures[$];

  function automatic void fail(string why);
    if (failures.size() < 20) $display("[%0d] error: %s", cycle, why);
    failures.push_back(why);
  endfunction

  function automatic logic [KEY_W-1:0] key_of(int id);
    return KEY_W'(id) * KEY_W'(64'h9e37_79b9_7f4a_7c15) + KEY_W'(id);
  endfunction

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      rv_req[p] = request[p];
      rv_key[p*KEY_W+:KEY_W] = key_of(context_id[p]);
      for (int t = 0; t < NTAG; t++) port_hold[p*NTAG+t] = held[p] && held_tag[p] == t;
    end
  end

  // Tags held past their sweep, from the retirements and the sweep model
  logic [NTAG-1:0] retired_seen;
  logic [NTAG-1:0] swept_seen;
  logic [NTAG-1:0] held_last;
  logic [NTAG-1:0] held_now;
  logic hold_wait;

  always_comb begin
    held_now = miss_hold;
    for (int u = 0; u < NSLICE; u++) held_now |= slice_hold[u*NTAG+:NTAG];
    for (int p = 0; p < NPORT; p++) held_now |= port_hold[p*NTAG+:NTAG];
  end

  assign hold_wait = ltag_free == '0 && (retired_seen & swept_seen & held_last) != '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      retired_seen <= '0;
      swept_seen <= '0;
      held_last <= '0;
    end else begin
      retired_seen <= (retired_seen | ret_mask) & ~ltag_free;
      swept_seen <= (swept_seen | (sweep_done ? sweep_taken : '0)) & ~ltag_free;
      held_last <= held_now;
    end
  end

  // Key reads. An answer reads its own tag. Between answers, even cycles read
  // the tag that a port holds, which must carry that port's context, and the
  // other cycles step through every tag for the checker. The reads draw no
  // random numbers, so they leave the seeded traffic alone.
  int   read_port;
  logic read_held;

  always_comb begin
    read_port = int'((cycle >> 1) % NPORT);
    read_held = rv_ack == '0 && !cycle[0] && held[read_port];
    if (rv_ack != '0) read_tag = rv_ltag;
    else if (read_held) read_tag = TAG_W'(held_tag[read_port]);
    else read_tag = TAG_W'(cycle >> 1);
  end

  always @(posedge clk) begin
    if (rst_n && read_held && mr_key !== key_of(held_context[read_port]))
      fail($sformatf("tag %0d held by port %0d reads another key", read_tag, read_port));
  end

  // Answers, checked against the port's own context and every other holder
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        if (rv_ack[p] && !request[p]) fail($sformatf("ack to port %0d without a request", p));
        if (rv_ack[p] && request[p]) begin
          if (mr_key !== key_of(context_id[p]))
            fail($sformatf("port %0d got tag %0d of another context", p, rv_ltag));
          if (ret_mask[rv_ltag])
            fail($sformatf("port %0d got tag %0d while it retires", p, rv_ltag));
          for (int q = 0; q < NPORT; q++) begin
            if (q != p && held[q] && held_tag[q] == int'(rv_ltag) && held_context[q] != context_id[p])
              fail(
                  $sformatf(
                  "tag %0d given to port %0d is held by port %0d for another context", rv_ltag, p, q
                  ));
          end
          request[p] <= 1'b0;
          held[p] <= 1'b1;
          held_tag[p] <= int'(rv_ltag);
          held_context[p] <= context_id[p];
          idle[p] <= $urandom_range(40, 0);
          ack_cycle[p] <= cycle;
          acks <= acks + 1;
          if (waited[p] > worst_wait) worst_wait <= waited[p];
        end else begin
          if (held[p] && ret_mask[held_tag[p]]) held[p] <= 1'b0;
          if (request[p]) begin
            if (!hold_wait) waited[p] <= waited[p] + 1;
            if (!hold_wait && waited[p] == ACK_BOUND)
              fail($sformatf("port %0d waits more than %0d cycles for a tag", p, ACK_BOUND));
          end else if (idle[p] > 0) begin
            idle[p] <= idle[p] - 1;
          end else if (traffic && $urandom_range(3, 0) == 0) begin
            // A context switch drops the old tag and resolves the new one
            request[p] <= 1'b1;
            context_id[p] <= $urandom_range(CONTEXTS - 1, 0);
            held[p] <= 1'b0;
            waited[p] <= 0;
          end
        end
      end
    end
  end

  // Scrubber model: a sweep takes the tags that need one and returns them
  // SWEEP_CYCLES later
  bit sweep_busy;
  int sweep_left;
  logic [NTAG-1:0] sweep_taken;

  assign sweep_done = sweep_busy && sweep_left == 0;
  assign sweep_mask = sweep_busy ? sweep_taken : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy <= 1'b0;
    end else if (!sweep_busy && sweep_need != '0) begin
      sweep_busy  <= 1'b1;
      sweep_left  <= SWEEP_CYCLES;
      sweep_taken <= sweep_need;
    end else if (sweep_busy) begin
      if (sweep_left == 0) sweep_busy <= 1'b0;
      else sweep_left <= sweep_left - 1;
    end
  end

  // Engine retirements and short holds by lookups and misses
  always @(posedge clk) begin
    rt_valid <= 1'b0;
    rt_mask <= '0;
    miss_hold <= pinned;
    slice_hold <= '0;
    if (rst_n && retire_tag >= 0) begin
      rt_mask[retire_tag] <= 1'b1;
      rt_valid <= 1'b1;
      retire_tag <= -1;
    end else if (rst_n && engine_rate != 0 && $urandom_range(999, 0) < engine_rate) begin
      int t = $urandom_range(NTAG - 1, 0);
      if (ltag_active[t]) begin
        rt_mask[t] <= 1'b1;
        rt_valid   <= $urandom_range(1, 0) == 1;
      end
    end
    if (rst_n && traffic) begin
      for (int t = 0; t < NTAG; t++) begin
        if ((ltag_active[t] || pinned[t]) && $urandom_range(15, 0) == 0) miss_hold[t] <= 1'b1;
        if ((ltag_active[t] || slice_hold[t]) && $urandom_range(7, 0) == 0) slice_hold[t] <= 1'b1;
      end
    end
  end

  task automatic reset_all();
    rst_n = 1'b0;
    traffic = 1'b0;
    engine_rate = 0;
    pinned = '0;
    retire_tag = -1;
    for (int p = 0; p < NPORT; p++) begin
      request[p] = 1'b0;
      context_id[p] = 0;
      held[p] = 1'b0;
      waited[p] = 0;
      idle[p] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic resolve(int port, int id);
    @(negedge clk);
    context_id[port] = id;
    held[port] = 1'b0;
    waited[port] = 0;
    request[port] = 1'b1;
    while (request[port]) @(negedge clk);
  endtask

  // Port 0 retires a tag for a new context while every tag is ACTIVE, and
  // port 1 asks for another new context around the cycle the sweep frees it.
  // Both must be answered, the second after one more sweep.
  task automatic freed_tag_race(int offset);
    reset_all();
    for (int id = 0; id < NTAG; id++) resolve(0, 100 + id);
    @(negedge clk);
    held[0] = 1'b0;
    context_id[0] = 999;
    waited[0] = 0;
    request[0] = 1'b1;
    wait (sweep_done);
    repeat (offset) @(negedge clk);
    context_id[1] = 777;
    waited[1] = 0;
    request[1] = 1'b1;
    repeat (RACE_BOUND) @(negedge clk);
    if (request[0] || request[1])
      fail($sformatf(
           "freed tag race at offset %0d: port 0 waits %0d, port 1 waits %0d",
           offset,
           request[0],
           request[1]
           ));
  endtask

  // Every tag is ACTIVE and the ports ask for new contexts one after another,
  // from the last port to the first, against the round-robin order. Freed
  // tags must reach them in the order they asked.
  task automatic claim_order();
    int order[$];
    reset_all();
    for (int id = 0; id < NTAG; id++) resolve(0, 100 + id);
    @(negedge clk);
    for (int p = NPORT - 1; p >= 0; p--) begin
      held[p] = 1'b0;
      context_id[p] = 300 + p;
      waited[p] = 0;
      request[p] = 1'b1;
      order.push_back(p);
      repeat (ORDER_GAP) @(negedge clk);
    end
    repeat (ACK_BOUND) @(negedge clk);
    for (int i = 0; i < NPORT; i++) begin
      if (request[order[i]]) fail($sformatf("claim order: port %0d never answered", order[i]));
      else if (i > 0 && ack_cycle[order[i]] <= ack_cycle[order[i-1]])
        fail($sformatf(
             "claim order: port %0d answered in cycle %0d, not after port %0d (cycle %0d)",
             order[i],
             ack_cycle[order[i]],
             order[i-1],
             ack_cycle[order[i-1]]
             ));
    end
  endtask

  // Port 0 fills every tag, and a miss then holds the first one, which is
  // the least recently used
  task automatic fill_and_pin_oldest(output int oldest);
    reset_all();
    for (int id = 0; id < NTAG; id++) begin
      resolve(0, 100 + id);
      if (id == 0) oldest = held_tag[0];
    end
    pinned[oldest] = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // The least recently used tag has a miss outstanding. A port that needs a
  // tag must retire one that nothing holds.
  task automatic evict_unheld();
    int lru_tag;
    fill_and_pin_oldest(lru_tag);
    held[1] = 1'b0;
    context_id[1] = 400;
    waited[1] = 0;
    request[1] = 1'b1;
    while (ret_mask == '0 && waited[1] < ACK_BOUND) @(negedge clk);
    if (ret_mask[lru_tag]) fail($sformatf("held tag %0d retired for a new context", lru_tag));
    if (ret_mask == '0) fail("no tag retired for a new context");
    while (request[1] && waited[1] < ACK_BOUND) @(negedge clk);
    pinned = '0;
  endtask

  // A miss holds a tag when the engine retires it, just after a port retired
  // another for a new context. The port must be answered in time while the
  // held tag stays RETIRED. The miss keeps the tag for longer than the
  // checker's 600-cycle limit, which must still see a port left waiting.
  task automatic hold_elsewhere();
    int held_tag_id;
    fill_and_pin_oldest(held_tag_id);
    context_id[1] = 500;
    waited[1] = 0;
    request[1] = 1'b1;
    while (ret_mask == '0 && request[1]) @(negedge clk);
    repeat (2) @(negedge clk);
    retire_tag = held_tag_id;
    repeat (ACK_BOUND) @(negedge clk);
    if (request[1]) fail("a held tag retired by the engine kept a new context waiting");
    repeat (HOLD_CYCLES - ACK_BOUND) @(negedge clk);
    pinned = '0;
  endtask

  // Every tag is held by a miss, so the port retires a held one, which stays
  // RETIRED after its sweep until the miss lets go
  task automatic hold_all();
    reset_all();
    for (int id = 0; id < NTAG; id++) resolve(0, 100 + id);
    pinned = '1;
    repeat (2) @(negedge clk);
    context_id[2] = 600;
    waited[2] = 0;
    request[2] = 1'b1;
    repeat (HOLD_CYCLES) @(negedge clk);
    if (!request[2]) fail("a port got a tag while every tag was held");
    pinned = '0;
    while (request[2] && waited[2] < ACK_BOUND) @(negedge clk);
  endtask

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    acks = 0;
    worst_wait = 0;
    for (int offset = 0; offset < RACE_OFFSETS; offset++) freed_tag_race(offset);
    claim_order();
    evict_unheld();
    hold_elsewhere();
    hold_all();

    // Eight ports switching among more contexts than tags, with retirements
    reset_all();
    traffic = 1'b1;
    if (!$value$plusargs("engine=%d", engine_rate)) engine_rate = 20;
    repeat (RANDOM_CYCLES) @(posedge clk);
    traffic = 1'b0;
    repeat (ACK_BOUND + 8) @(posedge clk);
    for (int p = 0; p < NPORT; p++) if (request[p]) fail($sformatf("port %0d never answered", p));

    $display("FIGURE ltag_map worst tag wait %0d cycles over %0d answers (bound %0d)", worst_wait,
             acks, ACK_BOUND);
    if (failures.size() == 0) begin
      $display("TEST PASS %s", NAME);
      $finish;
    end else begin
      $display("TEST FAIL %s: %s%s", NAME, failures[0], failures.size() > 1 ? $sformatf
               (" (and %0d more)", failures.size() - 1) : "");
      exit(1);
    end
  end

endmodule
