// Cross-cluster invalidation link. Global commands leave as a header and an
// address flit with tags 0 to 3 in turn, stay in a four-entry buffer until the
// peer acknowledges them in order, and are sent again when the peer restarts.
// A remote command's address flit is taken into a one-command inbound
// register, the engine starts the command from there, and the command is
// acknowledged with its tag when the engine is done. After reset we ignore
// the link for 1,024 cycles, then restart it with SYNC and SYNC_ACK.
`include "abt_defs.vh"

module abt_xlink #(
    parameter XLINK_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // outbound flits
    output wire m_xlink_valid,
    input wire m_xlink_ready,
    output wire [63:0] m_xlink_data,

    // inbound flits
    input wire s_xlink_valid,
    output wire s_xlink_ready,
    input wire [63:0] s_xlink_data,

    // acknowledge of remote commands we applied
    output wire m_xlink_ack_valid,
    output wire [`ABT_LINK_TAG_W-1:0] m_xlink_ack_tag,

    // acknowledge of our commands from the remote side
    input wire s_xlink_ack_valid,
    input wire [`ABT_LINK_TAG_W-1:0] s_xlink_ack_tag,

    // remote commands to the engine
    output wire lr_valid,
    input wire lr_ready,
    output wire [`ABT_CMD_W-1:0] lr_cmd,
    input wire lr_done,

    // global commands to send
    input wire ls_valid,
    output wire ls_ready,
    input wire [`ABT_CMD_W-1:0] ls_cmd,
    output wire ls_acked,

    // status
    output wire synced,
    output wire [2:0] tx_outstanding
);

  localparam TAG_W = `ABT_LINK_TAG_W;
  localparam MAX_OUT = `ABT_LINK_MAX_OUT;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] OUT_FULL = MAX_OUT;

  generate
    if (XLINK_EN != 0) begin : g_link

      // The peer must answer a SYNC, and acknowledge every command it has
      // fully received, within this many cycles of our reset. Anything that
      // arrives earlier may answer a SYNC sent before the reset, so it is
      // dropped.
      localparam DRAIN_W = 10;
      localparam [DRAIN_W-1:0] DRAIN_LAST = 10'd1023;

      localparam [1:0] PHASE_DRAIN = 2'd0;
      localparam [1:0] PHASE_WAIT = 2'd1;
      localparam [1:0] PHASE_RUN = 2'd2;

      localparam HDR_W = 51;

      // Restart state
      reg [1:0] phase_reg;
      reg [1:0] phase_next;
      reg [DRAIN_W-1:0] drain_count_reg;
      reg [DRAIN_W-1:0] drain_count_next;
      reg need_sync_reg;
      reg need_sync_next;
      reg sack_expected_reg;
      reg sack_expected_next;
      reg need_sack_reg;
      reg need_sack_next;

      // Outbound buffer, indexed by tag
      reg [`ABT_CMD_W-1:0] cmd_buf_reg[0:MAX_OUT-1];
      reg [TAG_W-1:0] out_head_reg;
      reg [COUNT_W-1:0] out_count_reg;
      reg [COUNT_W-1:0] out_count_next;
      reg [COUNT_W-1:0] sent_count_reg;
      reg [COUNT_W-1:0] sent_count_next;
      reg half_reg;
      reg half_next;

      // Output flit register
      reg tx_valid_reg;
      reg tx_valid_next;
      reg [63:0] tx_data_reg;
      reg [63:0] tx_data_next;

      // Inbound header waiting for its address flit
      reg rx_half_reg;
      reg rx_half_next;
      reg [TAG_W-1:0] rx_tag_reg;
      reg [HDR_W-1:0] rx_hdr_reg;

      // Inbound command for the engine. The header stays in rx_hdr_reg,
      // because no flit is taken while a command is held.
      reg hold_valid_reg;
      reg hold_valid_next;
      reg [`ABT_VPN_W-1:0] hold_vpn_reg;

      // Tags of commands the engine holds, oldest first
      reg [TAG_W-1:0] owed_tag_reg[0:MAX_OUT-1];
      reg [TAG_W-1:0] owed_head_reg;
      reg [COUNT_W-1:0] owed_count_reg;
      reg [COUNT_W-1:0] owed_count_next;

      reg ack_valid_reg;
      reg [TAG_W-1:0] ack_tag_reg;
      reg ls_acked_reg;

      wire running = phase_reg == PHASE_RUN;

      // Handshakes
      wire ls_ready_int = running && (out_count_reg < OUT_FULL);
      wire ls_fire = ls_valid && ls_ready_int;
      wire tx_load = !tx_valid_reg || m_xlink_ready;

      // Inbound flit decode. Every flit waits while a command is held, so
      // the ready comes from a flop and a SYNC never overtakes the held
      // command.
      wire [2:0] rx_type = s_xlink_data[`ABT_FLIT_TYPE_R];
      wire s_ready_int = !hold_valid_reg;
      wire rx_fire = s_xlink_valid && s_ready_int;
      wire rx_complete = running && rx_half_reg && (rx_type == `ABT_FLIT_CMD_ADDR);
      wire hold_load = rx_fire && rx_complete;
      wire lr_fire = hold_valid_reg && lr_ready;
      wire rx_hdr = rx_fire && (rx_type == `ABT_FLIT_CMD_HDR);
      wire rx_addr = rx_fire && (rx_type == `ABT_FLIT_CMD_ADDR);
      wire rx_sync = rx_fire && (rx_type == `ABT_FLIT_SYNC);
      wire rx_sack = rx_fire && (rx_type == `ABT_FLIT_SYNC_ACK);

      // Acknowledge of our oldest command. Acknowledges are dropped until
      // the restart finishes.
      wire ack_take = running && s_xlink_ack_valid;
      wire ack_in_order = (sent_count_reg != 0) && (s_xlink_ack_tag == out_head_reg);
      wire ack_ok = ack_take && ack_in_order;

      // Flit choice: SYNC, then SYNC_ACK at a command boundary once every
      // owed acknowledge has left, then the address of a half-sent command,
      // then the next header.
      wire send_sync = tx_load && need_sync_reg;
      wire send_sack = tx_load && !need_sync_reg && need_sack_reg && !half_reg && !hold_valid_reg &&
          (owed_count_reg == 0);
      wire send_addr = tx_load && !need_sync_reg && running && half_reg;
      wire send_hdr = tx_load && !need_sync_reg && running && !need_sack_reg && !half_reg &&
          (sent_count_reg < out_count_reg);

      wire [TAG_W-1:0] tx_tag = out_head_reg + sent_count_reg[TAG_W-1:0];
      wire [`ABT_CMD_W-1:0] tx_cmd = cmd_buf_reg[tx_tag];

      // Flit formats
      wire [63:0] hdr_flit = {
        `ABT_FLIT_CMD_HDR,
        tx_tag,
        tx_cmd[`ABT_CMD_STAGE_R],
        tx_cmd[`ABT_CMD_ADDR_EN],
        tx_cmd[`ABT_CMD_ASID_EN],
        tx_cmd[`ABT_CMD_VMID_EN],
        tx_cmd[`ABT_CMD_ASID_R],
        tx_cmd[`ABT_CMD_VMID_R],
        tx_cmd[`ABT_CMD_PAGES_R],
        8'd0
      };
      wire [63:0] addr_flit = {`ABT_FLIT_CMD_ADDR, 23'd0, tx_cmd[`ABT_CMD_VPN_R]};
      wire [63:0] sync_flit = {`ABT_FLIT_SYNC, 61'd0};
      wire [63:0] sack_flit = {`ABT_FLIT_SYNC_ACK, 61'd0};

      // Output register
      always @(*) begin
        tx_valid_next = tx_valid_reg;
        tx_data_next  = tx_data_reg;
        if (tx_load) begin
          tx_valid_next = send_sync || send_sack || send_addr || send_hdr;
          if (send_sync) begin
            tx_data_next = sync_flit;
          end else if (send_sack) begin
            tx_data_next = sack_flit;
          end else if (send_addr) begin
            tx_data_next = addr_flit;
          end else if (send_hdr) begin
            tx_data_next = hdr_flit;
          end
        end
      end

      // Outbound counters. SYNC_ACK rewinds the send pointer, so every
      // unacknowledged command goes out again behind it.
      always @(*) begin
        out_count_next = out_count_reg + {2'd0, ls_fire} - {2'd0, ack_ok};
        if (send_sack) begin
          sent_count_next = 3'd0;
        end else begin
          sent_count_next = sent_count_reg + {2'd0, send_addr} - {2'd0, ack_ok};
        end
        half_next = half_reg;
        if (send_hdr) begin
          half_next = 1'b1;
        end else if (send_addr) begin
          half_next = 1'b0;
        end
      end

      // Restart
      always @(*) begin
        phase_next = phase_reg;
        drain_count_next = drain_count_reg;
        need_sync_next = need_sync_reg;
        sack_expected_next = sack_expected_reg;
        need_sack_next = need_sack_reg;

        if (send_sync) begin
          need_sync_next = 1'b0;
          sack_expected_next = 1'b1;
        end
        if (send_sack) begin
          need_sack_next = 1'b0;
        end

        case (phase_reg)
          PHASE_DRAIN: begin
            drain_count_next = drain_count_reg - 1'b1;
            if (drain_count_reg == 0) begin
              phase_next = PHASE_WAIT;
              need_sync_next = 1'b1;
            end
          end
          PHASE_WAIT: begin
            if (rx_sack) begin
              phase_next = PHASE_RUN;
              sack_expected_next = 1'b0;
            end
            // A waiting peer owes us nothing, so its SYNC also answers ours
            if (rx_sync) begin
              need_sack_next = 1'b1;
              if (!need_sync_reg) begin
                phase_next = PHASE_RUN;
              end
            end
          end
          default: begin
            if (rx_sack) begin
              sack_expected_next = 1'b0;
            end
            if (rx_sync) begin
              need_sack_next = 1'b1;
            end
          end
        endcase
      end

      // Inbound command
      always @(*) begin
        rx_half_next = rx_half_reg;
        if (running) begin
          if (rx_hdr) begin
            rx_half_next = 1'b1;
          end else if (rx_addr || rx_sync) begin
            rx_half_next = 1'b0;
          end
        end
      end

      always @(*) begin
        hold_valid_next = hold_valid_reg;
        if (hold_load) begin
          hold_valid_next = 1'b1;
        end else if (lr_fire) begin
          hold_valid_next = 1'b0;
        end
        owed_count_next = owed_count_reg + {2'd0, lr_fire} - {2'd0, lr_done};
      end

      // Control registers
      always @(posedge clk) begin
        if (!rst_n) begin
          phase_reg <= PHASE_DRAIN;
          drain_count_reg <= DRAIN_LAST;
          need_sync_reg <= 1'b0;
          sack_expected_reg <= 1'b0;
          need_sack_reg <= 1'b0;
          out_head_reg <= {TAG_W{1'b0}};
          out_count_reg <= {COUNT_W{1'b0}};
          sent_count_reg <= {COUNT_W{1'b0}};
          half_reg <= 1'b0;
          tx_valid_reg <= 1'b0;
          rx_half_reg <= 1'b0;
          hold_valid_reg <= 1'b0;
          owed_head_reg <= {TAG_W{1'b0}};
          owed_count_reg <= {COUNT_W{1'b0}};
          ack_valid_reg <= 1'b0;
          ls_acked_reg <= 1'b0;
        end else begin
          phase_reg <= phase_next;
          drain_count_reg <= drain_count_next;
          need_sync_reg <= need_sync_next;
          sack_expected_reg <= sack_expected_next;
          need_sack_reg <= need_sack_next;
          out_head_reg <= out_head_reg + {{(TAG_W - 1) {1'b0}}, ack_ok};
          out_count_reg <= out_count_next;
          sent_count_reg <= sent_count_next;
          half_reg <= half_next;
          tx_valid_reg <= tx_valid_next;
          rx_half_reg <= rx_half_next;
          hold_valid_reg <= hold_valid_next;
          owed_head_reg <= owed_head_reg + {{(TAG_W - 1) {1'b0}}, lr_done};
          owed_count_reg <= owed_count_next;
          ack_valid_reg <= lr_done;
          ls_acked_reg <= ack_ok;
        end
      end

      // Data registers
      always @(posedge clk) begin
        tx_data_reg <= tx_data_next;
        ack_tag_reg <= owed_tag_reg[owed_head_reg];
        if (ls_fire) begin
          cmd_buf_reg[out_head_reg+out_count_reg[TAG_W-1:0]] <= ls_cmd;
        end
        if (rx_hdr) begin
          rx_tag_reg <= s_xlink_data[`ABT_FLIT_TAG_R];
          rx_hdr_reg <= s_xlink_data[HDR_W+7:8];
        end
        if (hold_load) begin
          hold_vpn_reg <= s_xlink_data[`ABT_FLIT_VPN_R];
        end
        if (lr_fire) begin
          owed_tag_reg[owed_head_reg+owed_count_reg[TAG_W-1:0]] <= rx_tag_reg;
        end
      end

      // verilator lint_off UNUSEDSIGNAL
      // The low byte of a header flit is reserved.
      wire unused_reserved = &{1'b0, s_xlink_data[7:0]};
      // verilator lint_on UNUSEDSIGNAL

      // Remote command record
      wire [`ABT_CMD_W-1:0] rx_cmd;
      assign rx_cmd[`ABT_CMD_STAGE_R] = rx_hdr_reg[HDR_W-1:HDR_W-2];
      assign rx_cmd[`ABT_CMD_ADDR_EN] = rx_hdr_reg[HDR_W-3];
      assign rx_cmd[`ABT_CMD_ASID_EN] = rx_hdr_reg[HDR_W-4];
      assign rx_cmd[`ABT_CMD_VMID_EN] = rx_hdr_reg[HDR_W-5];
      assign rx_cmd[`ABT_CMD_ASID_R] = rx_hdr_reg[45:30];
      assign rx_cmd[`ABT_CMD_VMID_R] = rx_hdr_reg[29:16];
      assign rx_cmd[`ABT_CMD_PAGES_R] = rx_hdr_reg[15:0];
      assign rx_cmd[`ABT_CMD_VPN_R] = hold_vpn_reg;

      assign m_xlink_valid = rst_n && tx_valid_reg;
      assign m_xlink_data = tx_data_reg;
      assign s_xlink_ready = rst_n && s_ready_int;
      assign m_xlink_ack_valid = rst_n && ack_valid_reg;
      assign m_xlink_ack_tag = ack_tag_reg;
      assign lr_valid = rst_n && hold_valid_reg;
      assign lr_cmd = rx_cmd;
      assign ls_ready = rst_n && ls_ready_int;
      assign ls_acked = rst_n && ls_acked_reg;
      assign synced = running;
      assign tx_outstanding = out_count_reg;

    end else begin : g_no_link

      // Global commands complete locally
      reg ls_acked_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          ls_acked_reg <= 1'b0;
        end else begin
          ls_acked_reg <= ls_valid;
        end
      end

      // verilator lint_off UNUSEDSIGNAL
      // Inputs of a build without the link are left unconnected inside.
      wire unused_inputs = &{
        1'b0,
        m_xlink_ready,
        s_xlink_valid,
        s_xlink_data,
        s_xlink_ack_valid,
        s_xlink_ack_tag,
        lr_ready,
        lr_done,
        ls_cmd
      };
      // verilator lint_on UNUSEDSIGNAL

      assign m_xlink_valid = 1'b0;
      assign m_xlink_data = 64'd0;
      assign s_xlink_ready = 1'b0;
      assign m_xlink_ack_valid = 1'b0;
      assign m_xlink_ack_tag = {TAG_W{1'b0}};
      assign lr_valid = 1'b0;
      assign lr_cmd = {`ABT_CMD_W{1'b0}};
      assign ls_ready = rst_n;
      assign ls_acked = rst_n && ls_acked_reg;
      assign synced = 1'b0;
      assign tx_outstanding = 3'd0;

    end
  endgenerate

endmodule
