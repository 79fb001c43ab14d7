// Checker for abt_fifo
module abt_fifo_sva #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [PTR_W:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // occupancy
  a_count_range :
  assert property (count <= DEPTH);
  a_no_overflow :
  assert property (!(push && count == DEPTH));
  a_no_underflow :
  assert property (!(pop && count == 0));
  a_valid_count :
  assert property (m_valid == (count != 0));
  a_ready_count :
  assert property (s_ready == (count != DEPTH));
  a_count_step :
  assert property (##1 count == $past(count) + $past(push) - $past(pop));

  // data order against a plain queue
  logic [WIDTH-1:0] model_q[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop) begin
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(s_data);
      end
    end
  end

  a_data_order :
  assert property (m_valid |-> model_q.size() != 0 && m_data == model_q[0]);

  // head stays put until taken
  a_head_stable :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));

  // nothing moves in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_ready && !m_valid);

  // no item lost or duplicated
  a_model_size :
  assert property (model_q.size() == int'(count));
  a_push_room :
  assert property (push |-> model_q.size() < DEPTH);

endmodule

bind abt_fifo abt_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_fifo_sva (.*);
