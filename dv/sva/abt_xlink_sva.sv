// Checker for abt_xlink
`include "abt_defs.vh"

// The bind connects every port, and some are only watched in one build.
// verilator lint_off UNUSEDSIGNAL

module abt_xlink_sva #(
    parameter XLINK_EN = 1
) (
    input logic clk,
    input logic rst_n,
    input logic m_xlink_valid,
    input logic m_xlink_ready,
    input logic [63:0] m_xlink_data,
    input logic s_xlink_valid,
    input logic s_xlink_ready,
    input logic [63:0] s_xlink_data,
    input logic m_xlink_ack_valid,
    input logic [`ABT_LINK_TAG_W-1:0] m_xlink_ack_tag,
    input logic s_xlink_ack_valid,
    input logic [`ABT_LINK_TAG_W-1:0] s_xlink_ack_tag,
    input logic lr_valid,
    input logic lr_ready,
    input logic [`ABT_CMD_W-1:0] lr_cmd,
    input logic lr_done,
    input logic ls_valid,
    input logic ls_ready,
    input logic [`ABT_CMD_W-1:0] ls_cmd,
    input logic ls_acked,
    input logic synced,
    input logic [2:0] tx_outstanding
);

  localparam TAG_W = `ABT_LINK_TAG_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire ls_fire = ls_valid && ls_ready;
  wire lr_fire = lr_valid && lr_ready;
  wire tx_fire = m_xlink_valid && m_xlink_ready;
  wire rx_fire = s_xlink_valid && s_xlink_ready;
  wire [2:0] tx_type = m_xlink_data[`ABT_FLIT_TYPE_R];
  wire [2:0] rx_type = s_xlink_data[`ABT_FLIT_TYPE_R];
  wire [TAG_W-1:0] tx_tag = m_xlink_data[`ABT_FLIT_TAG_R];
  wire [TAG_W-1:0] rx_tag = s_xlink_data[`ABT_FLIT_TAG_R];

  // nothing is accepted in reset
  a_reset_ready :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_xlink_ready && !ls_ready);
  a_reset_valid :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> !m_xlink_valid && !m_xlink_ack_valid && !lr_valid && !ls_acked);

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !m_xlink_valid && !m_xlink_ack_valid && !lr_valid && !ls_acked);

  // Engine side handshakes. A held command stays until the engine takes it,
  // whatever the remote cluster does.
  a_lr_stable :
  assert property (lr_valid && !lr_ready |=> lr_valid && $stable(lr_cmd));

  generate
    if (XLINK_EN != 0) begin : g_link

      // The drain lasts 1,024 cycles. In it every inbound flit is taken
      // and nothing is sent or started, and the SYNC follows right after.
      int drain_age;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          drain_age <= 0;
        end else if (drain_age < 1026) begin
          drain_age <= drain_age + 1;
        end
      end

      a_drain_quiet :
      assert property (drain_age < 1024 |-> s_xlink_ready && !m_xlink_valid && !lr_valid &&
          !ls_ready && !ls_acked && !synced);
      a_drain_sync :
      assert property (drain_age == 1025 |-> m_xlink_valid && tx_type == `ABT_FLIT_SYNC);

      // outbound bookkeeping: commands taken and not yet acknowledged
      int out_count;
      logic [TAG_W-1:0] oldest_tag;
      logic [TAG_W-1:0] next_hdr_tag;
      logic tx_half;
      int sent_unacked;
      logic sync_out;

      // inbound bookkeeping: header tag of the command being assembled and
      // tags of commands that the engine holds
      logic [TAG_W-1:0] rx_last_tag;
      logic rx_half;
      logic [TAG_W-1:0] owed_q[$];
      logic [TAG_W-1:0] ack_expect;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          out_count <= 0;
          oldest_tag <= '0;
          next_hdr_tag <= '0;
          tx_half <= 1'b0;
          sent_unacked <= 0;
          sync_out <= 1'b0;
          rx_half <= 1'b0;
          rx_last_tag <= '0;
          owed_q.delete();
        end else begin
          out_count <= out_count + int'(ls_fire) - int'(ls_acked);
          if (ls_acked) begin
            oldest_tag <= oldest_tag + 1'b1;
          end
          if (tx_fire && tx_type == `ABT_FLIT_SYNC_ACK) begin
            sent_unacked <= 0;
          end else begin
            sent_unacked <= sent_unacked + int'(tx_fire && tx_type == `ABT_FLIT_CMD_ADDR) -
                int'(s_xlink_ack_valid && synced);
          end
          if (tx_fire && tx_type == `ABT_FLIT_SYNC) begin
            sync_out <= 1'b1;
          end else if (rx_fire && rx_type == `ABT_FLIT_SYNC_ACK) begin
            sync_out <= 1'b0;
          end
          if (tx_fire) begin
            case (tx_type)
              `ABT_FLIT_CMD_HDR: begin
                tx_half <= 1'b1;
                next_hdr_tag <= tx_tag + 1'b1;
              end
              `ABT_FLIT_CMD_ADDR: tx_half <= 1'b0;
              `ABT_FLIT_SYNC_ACK: next_hdr_tag <= oldest_tag + TAG_W'(ls_acked);
              default: ;
            endcase
          end
          if (rx_fire && synced) begin
            case (rx_type)
              `ABT_FLIT_CMD_HDR: begin
                rx_half <= 1'b1;
                rx_last_tag <= rx_tag;
              end
              `ABT_FLIT_CMD_ADDR: rx_half <= 1'b0;
              `ABT_FLIT_SYNC: rx_half <= 1'b0;
              default: ;
            endcase
          end
          if (lr_fire) begin
            owed_q.push_back(rx_last_tag);
          end
          if (lr_done && owed_q.size() != 0) begin
            ack_expect <= owed_q.pop_front();
          end
        end
      end

      // at most four commands outstanding, and the status agrees
      a_out_range :
      assert property (out_count <= `ABT_LINK_MAX_OUT);
      a_out_status :
      assert property (tx_outstanding == 3'(out_count - int'(ls_acked)));
      a_acked_outstanding :
      assert property (ls_acked |-> out_count != 0);
      a_no_command_unsynced :
      assert property (ls_ready |-> synced);

      // acknowledges of our commands are taken in order, one a cycle. An
      // acknowledge in the cycle before is not yet counted in oldest_tag.
      a_acked_in_order :
      assert property (ls_acked |-> $past(
          s_xlink_ack_valid && synced && s_xlink_ack_tag == oldest_tag + TAG_W'(ls_acked)
      ));

      // once synced, every acknowledge is for the oldest command sent since
      // our last SYNC_ACK
      a_ack_expected :
      assert property (s_xlink_ack_valid && synced |-> sent_unacked > 0 && s_xlink_ack_tag == oldest_tag + TAG_W'(ls_acked));

      // outbound flits: valid holds, known types, headers in tag order, and
      // the address flit follows its header with nothing in between
      a_tx_stable :
      assert property (m_xlink_valid && !m_xlink_ready |=> m_xlink_valid && $stable(m_xlink_data));
      a_tx_type :
      assert property (m_xlink_valid |-> tx_type inside {
        `ABT_FLIT_CMD_HDR, `ABT_FLIT_CMD_ADDR, `ABT_FLIT_SYNC, `ABT_FLIT_SYNC_ACK});
      a_tx_addr_after_hdr :
      assert property (tx_fire && tx_half |-> tx_type == `ABT_FLIT_CMD_ADDR);
      a_tx_addr_needs_hdr :
      assert property (tx_fire && tx_type == `ABT_FLIT_CMD_ADDR |-> tx_half);
      a_tx_hdr_order :
      assert property (tx_fire && tx_type == `ABT_FLIT_CMD_HDR |-> tx_tag == next_hdr_tag);
      a_tx_hdr_synced :
      assert property (tx_fire && tx_type == `ABT_FLIT_CMD_HDR |-> synced);

      // inbound flits are all taken until the restart finishes
      a_rx_drop_unsynced :
      assert property (!synced |-> s_xlink_ready);

      // the peer keeps the two-flit framing
      a_rx_addr_needs_hdr :
      assert property (rx_fire && synced && rx_type == `ABT_FLIT_CMD_ADDR |-> rx_half);
      a_rx_hdr_not_half :
      assert property (rx_fire && synced && rx_type == `ABT_FLIT_CMD_HDR |-> !rx_half);
      a_rx_type :
      assert property (rx_fire && synced |-> rx_type inside {
        `ABT_FLIT_CMD_HDR, `ABT_FLIT_CMD_ADDR, `ABT_FLIT_SYNC, `ABT_FLIT_SYNC_ACK});
      a_rx_sack_answers :
      assert property (rx_fire && synced && rx_type == `ABT_FLIT_SYNC_ACK |-> sync_out);

      // A remote command is accepted with its address flit and offered to
      // the engine from the next cycle, from flops only. No flit is taken
      // while it is held.
      logic rx_addr_fire;
      logic [`ABT_VPN_W-1:0] rx_addr_vpn;

      always_ff @(posedge clk) begin
        rx_addr_fire <= rx_fire && synced && rx_type == `ABT_FLIT_CMD_ADDR && rx_half;
        rx_addr_vpn  <= s_xlink_data[`ABT_FLIT_VPN_R];
      end

      a_lr_is_addr :
      assert property (lr_valid && !$past(lr_valid) |-> rx_addr_fire);
      a_lr_after_addr :
      assert property (rx_addr_fire |-> lr_valid && lr_cmd[`ABT_CMD_VPN_R] == rx_addr_vpn);
      a_rx_wait_hold :
      assert property (lr_valid |-> !s_xlink_ready);

      // acknowledges of remote commands: one per engine completion, in order
      a_done_owed :
      assert property (lr_done |-> owed_q.size() != 0);
      a_ack_follows_done :
      assert property (m_xlink_ack_valid == $past(lr_done));
      a_ack_in_order :
      assert property (m_xlink_ack_valid |-> m_xlink_ack_tag == ack_expect);

      // Inbound commands reach the engine in tag order, each once. Only our
      // SYNC_ACK or our reset starts a new sequence, because the peer sends
      // nothing new between its SYNC and our answer.
      logic lr_seen;
      logic [TAG_W-1:0] lr_last_tag;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          lr_seen <= 1'b0;
        end else begin
          if (tx_fire && tx_type == `ABT_FLIT_SYNC_ACK) lr_seen <= 1'b0;
          if (lr_fire) begin
            lr_seen <= 1'b1;
            lr_last_tag <= rx_last_tag;
          end
        end
      end

      a_rx_tag_order :
      assert property (lr_fire && lr_seen |-> rx_last_tag == lr_last_tag + 1'b1);

      // With the peer ready and no new command, the backlog leaves within
      // two flits per command plus the output register.
      logic sack_owed;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          sack_owed <= 1'b0;
        end else if (rx_fire && synced && rx_type == `ABT_FLIT_SYNC) begin
          sack_owed <= 1'b1;
        end else if (tx_fire && tx_type == `ABT_FLIT_SYNC_ACK) begin
          sack_owed <= 1'b0;
        end
      end

      // A SYNC_ACK that answers the SYNC of a reset peer leaves after the
      // acknowledge of every command we took, held ones included
      a_sack_after_acks :
      assert property (tx_fire && tx_type == `ABT_FLIT_SYNC_ACK && sack_owed |-> !lr_valid && owed_q.size() == 0);

      a_tx_backlog_sent :
      assert property ((synced && !sack_owed && !ls_valid && m_xlink_ready)
          [* 2 * `ABT_LINK_MAX_OUT + 2] |-> sent_unacked >= out_count - int'(ls_acked));

    end else begin : g_no_link

      // no link: outputs stay zero and global commands complete at once
      a_quiet :
      assert property (!m_xlink_valid && m_xlink_data == '0 && !s_xlink_ready && !m_xlink_ack_valid &&
                       m_xlink_ack_tag == '0 && !lr_valid && lr_cmd == '0 && !synced &&
                       tx_outstanding == '0);
      a_ls_ready :
      assert property (ls_ready);
      a_ls_local :
      assert property (##1 ls_acked == $past(ls_fire));

    end
  endgenerate

endmodule
// verilator lint_on UNUSEDSIGNAL

bind abt_xlink abt_xlink_sva #(.XLINK_EN(XLINK_EN)) u_xlink_sva (.*);
