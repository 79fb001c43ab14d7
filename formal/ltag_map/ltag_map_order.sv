`include "abt_defs.vh"

// Claim order of the local tag map, bound into abt_ltag_map. The checker
// keeps its own record of the order in which claims began and checks that a
// FREE tag goes to the oldest live claim, and soon.
module ltag_map_order (
    input wire clk,
    input wire rst_n,
    input wire [`ABT_NCORE-1:0] rv_req,
    input wire [`ABT_NCORE-1:0] rv_ack,
    input wire [`ABT_NCORE-1:0] claim_reg,
    input wire [`ABT_NCORE-1:0] sel_port_reg,
    input wire sel_claim,
    input wire miss_free,
    input wire sel_live,
    input wire hit,
    input wire ack,
    input wire [`ABT_NLTAG-1:0] free_vec,
    input wire [`ABT_NLTAG-1:0] rt_mask
);

  localparam integer NPORT = `ABT_NCORE;
  localparam integer NTAG = `ABT_NLTAG;

  // A FREE tag reaches the oldest claim within this many cycles
  localparam integer SERVE_LIMIT = 3;

  // before_reg[p*NPORT+q] is set when the claim of port p began before the
  // claim of port q. A claim begins in the cycle claim_reg rises.
  reg [NPORT*NPORT-1:0] before_reg;
  reg [NPORT*NPORT-1:0] before_now;
  reg [NPORT-1:0] claim_last;
  reg [NPORT-1:0] req_last;
  reg [NPORT-1:0] ack_last;
  reg alloc_last;
  reg [2:0] serve_count;
  reg past_valid = 1'b0;
  wire [NPORT-1:0] rise;
  wire [NPORT-1:0] live;
  reg older_live;
  wire serve_wait;
  wire dropped;
  integer p;
  integer q;

  assign rise = claim_reg & ~claim_last;
  assign live = claim_reg & rv_req;

  always @(*) begin
    for (p = 0; p < NPORT; p = p + 1) begin
      for (q = 0; q < NPORT; q = q + 1) begin
        if (rise[q]) before_now[p*NPORT+q] = claim_reg[p] & ~rise[p];
        else if (rise[p]) before_now[p*NPORT+q] = 1'b0;
        else before_now[p*NPORT+q] = before_reg[p*NPORT+q];
      end
    end
  end

  // a live claim that began before the selected port's
  always @(*) begin
    older_live = 1'b0;
    for (p = 0; p < NPORT; p = p + 1) begin
      for (q = 0; q < NPORT; q = q + 1) begin
        if (sel_port_reg[q] && live[p] && p != q && before_now[p*NPORT+q]) older_live = 1'b1;
      end
    end
  end

  // Cycles in which a claim waits while a tag is FREE and no claim gets it.
  // A dropped request ends the count, and so does an answer refused because
  // the matching tag retires.
  assign serve_wait = live != {NPORT{1'b0}} && free_vec != {NTAG{1'b0}} && !(miss_free && sel_claim)
      && rv_ack == {NPORT{1'b0}} && rt_mask == {NTAG{1'b0}} && !(sel_live && hit && !ack);

  // A core port drops its request when its context changes, but here the
  // keys are free. A port that allocates twice in a row has changed its key
  // under a standing request, which counts as a drop too.
  assign dropped = (req_last & ~ack_last & ~rv_req) != {NPORT{1'b0}} || (alloc_last && miss_free);

  always @(posedge clk) begin
    past_valid <= 1'b1;
    claim_last <= rst_n ? claim_reg : {NPORT{1'b0}};
    req_last   <= rst_n ? rv_req : {NPORT{1'b0}};
    ack_last   <= rst_n ? rv_ack : {NPORT{1'b0}};
    alloc_last <= rst_n && miss_free;
    before_reg <= rst_n ? before_now : {(NPORT * NPORT) {1'b0}};
    if (!rst_n || !serve_wait || dropped) serve_count <= 3'd0;
    else if (serve_count != 3'd7) serve_count <= serve_count + 3'd1;
  end

  always @(posedge clk) begin
    if (past_valid && rst_n) begin
      // claims begin one at a time
      assert ((rise & (rise - 1'b1)) == {NPORT{1'b0}});
      // a FREE tag goes to the oldest live claim
      assert (!(miss_free && sel_claim) || !older_live);
      // and within the limit
      assert (serve_count <= SERVE_LIMIT);
    end
  end

endmodule

bind abt_ltag_map ltag_map_order u_order (.*);
