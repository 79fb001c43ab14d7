// Valid/ready FIFO in flops with an occupancy count
module abt_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [PTR_W:0] count
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam [PTR_W:0] FULL = FULL_COUNT[PTR_W:0];

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W:0] count_reg;
  wire push;
  wire pop;

  // A full FIFO refuses a push even in a pop cycle, so s_ready depends on
  // the count alone and never on m_ready.
  assign s_ready = rst_n && count_reg != FULL;
  assign m_valid = rst_n && count_reg != {(PTR_W + 1) {1'b0}};
  assign m_data = mem_reg[rd_ptr_reg];
  assign count = count_reg;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;

  // pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Storage. The free slot under the write pointer takes s_data in every
  // cycle with room, so a late s_valid only reaches the pointers and the
  // count, not the enables of every data flop.
  always @(posedge clk) begin
    if (s_ready) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

endmodule
