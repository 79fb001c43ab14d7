// Remote cluster on the invalidation link

localparam int LINK_DRAIN = 0;
localparam int LINK_WAIT = 1;
localparam int LINK_RUN = 2;
localparam int LINK_DRAIN_CYCLES = 1024;

class abt_remote;
  virtual abt_tb_if vif;
  abt_model model;
  abt_reg_model regs;

  typedef struct {
    abt_cmd_t cmd;
    int tag;
  } sent_t;

  typedef struct {
    int tag;
    longint due;
    bit counts;
  } owed_t;

  // Own restart state
  int phase;
  int drain_left;
  bit sync_queued;
  bit own_sync_out;
  bit sync_ack_due;

  // Commands this side sends
  abt_cmd_t commands[$];
  sent_t unacked[$];
  sent_t resend[$];
  bit [63:0] tx_queue[$];
  bit tx_busy;
  bit [63:0] tx_flit;
  bit hdr_out;
  bit [1:0] hdr_tag;
  int tx_gap_pct = 30;
  int next_tag;

  // Commands the block sends
  int ready_pct = 70;
  bit have_header;
  bit [63:0] header;
  owed_t owed[$];
  int ack_delay_max = 16;
  bit hold_acks;
  bit answer_sync;
  int expect_tag;
  int link_acked;
  int link_received;
  int block_outstanding;
  bit block_holds;

  // What this side knows of the block's phase
  bit block_run;
  bit block_sync_seen;

  // Own reset with its length, and the block's flit in the first cycle after it
  int reset_left;
  longint reset_over = -1;
  bit offer_waiting;
  int first_cycle_offers;
  int first_cycle_takes;
  int resent;
  int received_high;

  int received;
  int sent_count;
  int acked_count;
  int restarts;
  longint first_flit_after_reset = -1;
  bit trace;

  function new(virtual abt_tb_if vif, abt_model model, abt_reg_model regs);
    this.vif = vif;
    this.model = model;
    this.regs = regs;
    restart();
    restarts = 0;
  endfunction

  static function bit [63:0] header_flit(abt_cmd_t c, int tag);
    bit [63:0] f = '0;
    f[63:61] = `ABT_FLIT_CMD_HDR;
    f[60:59] = tag[1:0];
    f[58:57] = c.stage;
    f[56] = c.addr_en;
    f[55] = c.asid_en;
    f[54] = c.vmid_en;
    f[53:38] = c.asid;
    f[37:24] = c.vmid;
    f[23:8] = c.pages;
    return f;
  endfunction

  static function bit [63:0] address_flit(abt_cmd_t c);
    bit [63:0] f = '0;
    f[63:61] = `ABT_FLIT_CMD_ADDR;
    f[37:0] = c.vpn;
    return f;
  endfunction

  static function abt_cmd_t decode(bit [63:0] h, bit [63:0] a);
    abt_cmd_t c;
    c.stage = h[58:57];
    c.addr_en = h[56];
    c.asid_en = h[55];
    c.vmid_en = h[54];
    c.asid = h[53:38];
    c.vmid = h[37:24];
    c.pages = h[23:8];
    c.vpn = a[37:0];
    return c;
  endfunction

  static function bit [63:0] control_flit(bit [2:0] kind);
    bit [63:0] f = '0;
    f[63:61] = kind;
    return f;
  endfunction

  // The remote cluster resets on its own and forgets what it had sent
  function void restart();
    phase = LINK_DRAIN;
    drain_left = LINK_DRAIN_CYCLES;
    sync_queued = 0;
    own_sync_out = 0;
    sync_ack_due = 0;
    tx_queue.delete();
    tx_busy = 0;
    hdr_out = 0;
    unacked.delete();
    resend.delete();
    owed.delete();
    have_header = 0;
    answer_sync = 0;
    next_tag = 0;
    expect_tag = link_acked % 4;
    link_received = link_acked;
    block_outstanding = 0;
    restarts++;
  endfunction

  // A reset of some cycles, in which this side neither takes nor sends anything
  function void begin_reset(int cycles);
    restart();
    reset_left = cycles;
  endfunction

  // The block was reset: what it had sent is gone, and it drops our flits until it runs again
  function void block_reset();
    link_acked = 0;
    link_received = 0;
    received_high = 0;
    block_outstanding = 0;
    block_run = 0;
    block_sync_seen = 0;
    first_flit_after_reset = -1;
    model.link_synced = 0;
    block_holds = 0;
    expect_tag = 0;
    foreach (owed[i]) owed[i].counts = 0;
  endfunction

  function void send(abt_cmd_t c);
    commands.push_back(c);
  endfunction

  function bit idle();
    return commands.size() == 0 && unacked.size() == 0 && resend.size() == 0 && tx_queue.size() == 0 && !tx_busy &&
        owed.size() == 0 && !answer_sync && phase == LINK_RUN && block_run;
  endfunction

  function void drive(bit block_in_reset, longint now);
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) reset_over = now + 1;
      vif.rx_ack_valid = 0;
      vif.rx_ack_tag = 0;
      vif.rx_valid = 0;
      vif.rx_data = 0;
      vif.tx_ready = 0;
      return;
    end

    // Acknowledges owed to the block
    vif.rx_ack_valid = 0;
    vif.rx_ack_tag = 2'($urandom);
    if (owed.size() != 0 && owed[0].due <= now && !hold_acks) begin
      owed_t o = owed.pop_front();
      vif.rx_ack_valid = 1;
      vif.rx_ack_tag = o.tag[1:0];
      if (o.counts) begin
        link_acked++;
        block_outstanding--;
        regs.global_acked++;
      end
    end

    // Flits to the block
    if (phase == LINK_DRAIN) begin
      if (drain_left > 0) drain_left--;
      else phase = LINK_WAIT;
    end
    if (phase == LINK_WAIT && !sync_queued) begin
      tx_queue.push_back(control_flit(`ABT_FLIT_SYNC));
      sync_queued = 1;
    end
    if (answer_sync && owed.size() == 0 && !hdr_out && !(tx_busy && tx_flit[63:61] == `ABT_FLIT_CMD_HDR)) begin
      tx_queue.push_back(control_flit(`ABT_FLIT_SYNC_ACK));
      answer_sync = 0;
      while (resend.size() != 0) begin
        sent_t s = resend.pop_front();
        tx_queue.push_back(header_flit(s.cmd, s.tag));
        tx_queue.push_back(address_flit(s.cmd));
        unacked.push_back(s);
      end
    end
    if (phase == LINK_RUN && !answer_sync && tx_queue.size() == 0 && !tx_busy && commands.size() != 0 &&
        unacked.size() < `ABT_LINK_MAX_OUT) begin
      sent_t s;
      s.cmd = commands.pop_front();
      s.tag = next_tag;
      next_tag = (next_tag + 1) % 4;
      tx_queue.push_back(header_flit(s.cmd, s.tag));
      tx_queue.push_back(address_flit(s.cmd));
      unacked.push_back(s);
    end
    if (phase != LINK_DRAIN && !tx_busy && tx_queue.size() != 0 && (hdr_out || $urandom_range(99) >= tx_gap_pct)) begin
      tx_flit = tx_queue.pop_front();
      tx_busy = 1;
    end
    vif.rx_valid = tx_busy;
    vif.rx_data = tx_busy ? tx_flit : {$urandom, $urandom};
    vif.tx_ready = phase == LINK_DRAIN || $urandom_range(99) < ready_pct;
  endfunction

  // A SYNC from the block while running: finish the command on the wire, answer after the owed
  // acknowledges, then send again what the block had not acknowledged
  function void block_sync();
    bit [63:0] keep[$];
    have_header = 0;
    answer_sync = 1;
    if (tx_busy && tx_flit[63:61] == `ABT_FLIT_CMD_HDR || hdr_out)
      foreach (tx_queue[i])
        if (tx_queue[i][63:61] == `ABT_FLIT_CMD_ADDR) begin
          keep.push_back(tx_queue[i]);
          break;
        end
    tx_queue = keep;
    foreach (unacked[i]) resend.push_back(unacked[i]);
    unacked.delete();
  endfunction

  function void sample(bit block_in_reset, bit check_outputs, longint now);
    if (block_in_reset) begin
      if (vif.rx_valid && vif.rx_ready) model.error("link flit accepted while the block is in reset");
      if (check_outputs && (vif.tx_valid || vif.tx_ack_valid)) model.error("link output valid while the block is in reset");
      return;
    end

    // The block's inbound register is free again in the cycle after the
    // engine starts the command it held
    if (block_holds && vif.rx_ready) begin
      model.remote_start(now - 1);
      block_holds = 0;
    end

    // The block holds a flit it offered across our reset
    if (now == reset_over) begin
      if (vif.tx_valid) first_cycle_offers++;
      if (vif.tx_valid && vif.tx_ready) first_cycle_takes++;
    end
    offer_waiting = vif.tx_valid && !vif.tx_ready;

    // Our flit taken by the block
    if (tx_busy && vif.rx_ready) begin
      tx_busy = 0;
      if (first_flit_after_reset < 0) first_flit_after_reset = now;
      if (trace) $display("[%0d] link in  %h%s", now, tx_flit, block_run ? "" : " (block not running)");
      case (tx_flit[63:61])
        `ABT_FLIT_CMD_HDR: begin
          hdr_out = 1;
          hdr_tag = tx_flit[60:59];
        end
        `ABT_FLIT_CMD_ADDR: begin
          hdr_out = 0;
          if (block_run) begin
            sent_t s = unacked[0];
            // Two outstanding commands can share an address, so the tag of
            // the header taken just before picks the command
            foreach (unacked[i])
              if (address_flit(unacked[i].cmd) == tx_flit && unacked[i].tag[1:0] == hdr_tag) s = unacked[i];
            void'(model.remote_command(s.cmd, s.tag));
            block_holds = 1;
            sent_count++;
          end
        end
        `ABT_FLIT_SYNC: begin
          own_sync_out = 1;
          if (block_sync_seen) begin
            block_run = 1;
            model.link_synced = 1;
          end
        end
        `ABT_FLIT_SYNC_ACK: begin
          block_run = 1;
          model.link_synced = 1;
        end
        default: ;
      endcase
    end

    // Acknowledge of one of our commands, taken before a flit of the same cycle
    if (vif.rx_ack_valid && trace) $display("[%0d] link ack to block, tag %0d", now, vif.rx_ack_tag);
    if (vif.tx_ack_valid) begin
      if (trace) $display("[%0d] link ack from block, tag %0d", now, vif.tx_ack_tag);
      model.remote_ack(vif.tx_ack_tag);
      if (phase == LINK_RUN) begin
        if (unacked.size() == 0) model.error("link acknowledge with nothing outstanding");
        else begin
          if (vif.tx_ack_tag != unacked[0].tag[1:0])
            model.error($sformatf("link acknowledge tag %0d, oldest outstanding %0d", vif.tx_ack_tag, unacked[0].tag));
          void'(unacked.pop_front());
          acked_count++;
        end
      end
    end

    // Flit from the block
    if (vif.tx_valid && vif.tx_ready) begin
      bit [63:0] f = vif.tx_data;
      if (trace) $display("[%0d] link out %h", now, f);
      // The block's own SYNC is out even when this side drops it
      if (f[63:61] == `ABT_FLIT_SYNC) block_sync_seen = 1;
      if (phase == LINK_DRAIN) return;
      case (f[63:61])
        `ABT_FLIT_SYNC: begin
          if (phase == LINK_RUN) begin
            block_sync();
          end else begin
            answer_sync = 1;
            if (own_sync_out) begin
              phase = LINK_RUN;
              sync_ack_due = 1;
            end
          end
        end
        `ABT_FLIT_SYNC_ACK: begin
          if (phase == LINK_WAIT) phase = LINK_RUN;
          else if (sync_ack_due) sync_ack_due = 0;
          else model.error("link SYNC_ACK in RUN that answers no SYNC");
        end
        `ABT_FLIT_CMD_HDR: begin
          if (phase == LINK_RUN) begin
            if (have_header) model.error("link header flit while a command is half received");
            if (f[60:59] != expect_tag[1:0])
              model.error($sformatf("link command tag %0d, expected %0d", f[60:59], expect_tag));
            have_header = 1;
            header = f;
          end
        end
        `ABT_FLIT_CMD_ADDR: begin
          if (phase == LINK_RUN) begin
            if (!have_header) begin
              model.error("link address flit without a header");
            end else begin
              abt_cmd_t c = decode(header, f);
              owed_t o;
              received++;
              if (link_received < received_high) resent++;
              if (link_received >= model.global_link.size())
                model.error($sformatf("link command %s with no global command pushed", cmd_str(c)));
              else if (!abt_model::same_broadcast(model.global_link[link_received], c))
                model.error($sformatf("link command %s, expected %s", cmd_str(c),
                                      cmd_str(model.global_link[link_received])));
              link_received++;
              if (link_received > received_high) received_high = link_received;
              block_outstanding++;
              if (block_outstanding > `ABT_LINK_MAX_OUT)
                model.error($sformatf("block has %0d link commands outstanding", block_outstanding));
              o.tag = header[60:59];
              o.due = now + 1 + $urandom_range(ack_delay_max);
              o.counts = 1;
              owed.push_back(o);
              expect_tag = (header[60:59] + 1) % 4;
            end
            have_header = 0;
          end
        end
        default: model.error($sformatf("link flit of unknown type %0d", f[63:61]));
      endcase
    end
  endfunction
endclass
