// Transaction-level reference model of the switch, port control blocks and scoreboard.
package tb_tls_model_pkg;
  import tb_tls_tlp_pkg::*;

`ifndef TLS_NUM_DSP
  `define TLS_NUM_DSP 4
`endif
`ifndef TLS_MPS
  `define TLS_MPS 256
`endif

  // BUILD
  localparam int unsigned NUM_DSP = `TLS_NUM_DSP;
  localparam int unsigned NUM_PORTS = NUM_DSP + 1;
  localparam int unsigned MPS_BYTES = `TLS_MPS;
  localparam int unsigned MAX_PORTS = 9;
  localparam int unsigned GEN_SRC = 99;  // ordering source of TLPs built by the switch
  localparam int unsigned EXIT_BOUND = 12;  // cycles from a held TLP to pm_exit
  localparam int unsigned PME_RACE_WINDOW = 16;  // cycles in which a PME_Turn_Off may join or not
  localparam int unsigned FAILED_START_BOUND = 3;  // cycles from a failing last beat to a start
  localparam int unsigned CFG_SEEN_BOUND = 17;  // cycles from a configuration write to TLPs below

  localparam bit [15:0] SWITCH_VENDOR = 16'h1d0f;
  localparam bit [15:0] SWITCH_DEVICE = 16'h7e50;
  localparam bit [7:0] SWITCH_REVISION = 8'h01;

  localparam int unsigned LINK_DOWN = 0;
  localparam int unsigned LINK_L0 = 1;
  localparam int unsigned LINK_L0S = 2;
  localparam int unsigned LINK_L1 = 3;
  localparam int unsigned LINK_RECOVERY = 4;
  localparam int unsigned LINK_HOT_RESET = 5;

  typedef enum int {
    E_NONE = 0,
    E_MALFORMED,
    E_UR,
    E_ACS,
    E_OVERFLOW,
    E_UNEXPECTED,
    E_POISONED,
    E_CA
  } tb_err_e;

  longint unsigned cycle;  // core clock cycles since time 0

  // Handshakes of a port whose stalls the link BFM records
  typedef enum int {
    STALL_RX,  // rx_valid with rx_ready low
    STALL_TX,  // tx_valid with tx_ready low
    STALL_FC,  // fc_out_valid with fc_out_ready low
    STALL_PM,  // pm_req up without an answer
    STALL_KINDS
  } tb_stall_e;

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  // ADVERTISED CREDITS
  // Computed from the flow-control table of the interface specification.
  function automatic int unsigned spec_credit(int unsigned port, int unsigned cls, bit data);
    if (cls == 1) return data ? 4 : ((port == 0) ? 16 : 8);
    if (data) return (port == 0) ? 1024 : 512;
    return (port == 0) ? 112 : 56;
  endfunction

  // PORT CONTROL
  // Knobs set by tests and state published by the link BFM of one port.
  class tb_port_ctl;
    int unsigned index;
    tb_tlp send_q[$];

    // stimulus knobs
    int unsigned idle_pct;
    int unsigned err_pct;
    int unsigned ready_pct;
    int unsigned fc_ready_pct;
    bit partner_infinite;
    int unsigned partner_hdr[3];
    int unsigned partner_data[3];
    int unsigned return_delay_max;  // cycles before a received TLP returns its credits
    longint unsigned hold_until;  // keep every received TLP's credits until this cycle
    bit np_hold;  // keep non-posted credits only
    int unsigned pm_accept_pct;
    int unsigned pm_delay_min;
    int unsigned pm_delay_max;
    int unsigned exit_delay_max;
    bit wake;  // the partner leaves L0s or L1 with nothing to send
    bit link_enable;
    bit eager;  // offer the next TLP at once, held across the end of a reset
    bit hot_reset_drive;  // port 0: hot reset from the root; downstream: the link in hot reset
    int unsigned hold_beat;  // stop a TLP before this beat until cleared, zero for none
    int unsigned rate_num;  // link rate: rate_num of every rate_den cycles carry a beat
    int unsigned rate_den;  // zero for no pacing
    int unsigned fc_delay;  // cycles each UpdateFC of the switch takes to reach the sender
    bit replay_hold;  // keep replays of TLPs ended with rx_err in replay_q until released
    tb_tlp replay_q[$];
    bit overflow_next;  // send the next TLP whatever the switch's credits, and count nothing
    bit stop_on_poison;  // hold tx_ready low from the first TLP that ends with tx_poison
    int unsigned tx_stop_beat;  // hold tx_ready low before this beat of a TLP, zero for none
    bit quick_train;  // the link comes up in the first cycle link_enable is set again
    bit quick_hot_exit;  // the link leaves hot reset in the first cycle it is not driven
    int unsigned hot_reset_mode;  // port 0: 0 hot_reset and its link state, 1 hot_reset, 2 state

    // published state
    bit link_up;
    int unsigned link_state;
    bit fc_init_ready;
    bit in_reset;
    bit rx_busy;  // a TLP is being sent into the switch
    bit rx_open;  // rx_ready of the switch in the last cycle
    tb_tlp tx_current;  // TLP whose first beat the DLL has taken and whose last it has not
    tb_tlp abandoned_q[$];  // beats of TLPs cut off in transmission by a reset
    bit tx_busy;  // a TLP has been offered on the transmit stream and has not ended
    longint unsigned rate_slots;  // paced beat slots while the sender had something to send
    bit pm_exit;
    int unsigned pm_req;
    longint unsigned rest_cycle;  // last cycle the link was in L1 or down
    longint unsigned low_since;  // cycle the link last entered L0s or L1
    longint unsigned reset_rise;  // last cycle the port began to show a reset
    bit rx_first_wait;  // a first beat was offered and not taken in the last cycle
    longint unsigned rx_sample;  // cycle of that sample
    longint unsigned tx_offer_cycle;  // cycle the last TLP's first beat was first offered
    bit [31:0] tx_offer_head[3];  // its first three dwords
    int unsigned tx_beats;  // beats of the TLP in transmission that the DLL has taken
    bit tx_waiting;  // a transmit beat was offered and not taken in the last cycle
    bit hot_reset_out;  // hot_reset_out of the switch in the last cycle
    longint unsigned cond_last;  // last cycle the port's link showed a reset condition
    longint unsigned core_rst_last;  // last cycle rst_ni was low
    bit rx_valid_now;  // handshake signals of the cycle in progress, set before each tick
    bit rx_ready_now;
    bit tx_valid_now;
    bit tx_ready_now;
    bit closed;  // the port showed a reset or fc_init_ready low in the last cycle
    longint unsigned close_rise;  // last cycle the port began to show that
    longint unsigned stall_since[STALL_KINDS];  // first cycle of the latest run of stalls
    longint unsigned stall_last[STALL_KINDS];  // last cycle of that run

    // credits of the switch at this port
    int unsigned sw_values_seen;
    bit sw_init[3];
    int unsigned sw_init_hdr[3];
    int unsigned sw_init_data[3];
    int unsigned sw_alloc_hdr[3];
    int unsigned sw_alloc_data[3];
    int unsigned sw_cons_hdr[3];
    int unsigned sw_cons_data[3];

    // statistics
    longint unsigned rx_offered;
    longint unsigned rx_taken;
    longint unsigned tlps_in;
    longint unsigned tlps_out;
    longint unsigned errs_injected;
    longint unsigned poisoned_out;
    longint unsigned credit_wait;
    longint unsigned l1_entries;
    longint unsigned l0s_entries;
    longint unsigned refusals;

    function new(int unsigned port);
      index = port;
      idle_pct = 0;
      err_pct = 0;
      ready_pct = 100;
      fc_ready_pct = 100;
      partner_infinite = 1;
      for (int c = 0; c < 3; c++) begin
        partner_hdr[c]  = 0;
        partner_data[c] = 0;
      end
      return_delay_max = 0;
      hold_until = 0;
      np_hold = 0;
      pm_accept_pct = 100;
      pm_delay_min = 0;
      pm_delay_max = 2;
      exit_delay_max = 4;
      wake = 0;
      link_enable = 1;
      eager = 0;
      hot_reset_drive = 0;
      hold_beat = 0;
      rate_num = 0;
      rate_den = 0;
      fc_delay = 0;
      replay_hold = 0;
      overflow_next = 0;
      stop_on_poison = 0;
      tx_stop_beat = 0;
      quick_train = 0;
      quick_hot_exit = 0;
      hot_reset_mode = 0;
      link_up = 0;
      link_state = LINK_DOWN;
      fc_init_ready = 0;
      in_reset = 1;
      rx_busy = 0;
      rx_open = 0;
      tx_current = null;
      tx_busy = 0;
      rate_slots = 0;
      pm_exit = 0;
      pm_req = 0;
      rest_cycle = 0;
      low_since = 0;
      reset_rise = 0;
      rx_first_wait = 0;
      rx_sample = 0;
      tx_offer_cycle = 0;
      foreach (tx_offer_head[i]) tx_offer_head[i] = 0;
      tx_beats = 0;
      tx_waiting = 0;
      hot_reset_out = 0;
      cond_last = 0;
      core_rst_last = 0;
      rx_valid_now = 0;
      rx_ready_now = 0;
      tx_valid_now = 0;
      tx_ready_now = 0;
      closed = 1;
      close_rise = 0;
      foreach (stall_since[k]) begin
        stall_since[k] = 0;
        stall_last[k]  = 0;
      end
      clear_switch_credits();
      rx_offered = 0;
      rx_taken = 0;
      tlps_in = 0;
      tlps_out = 0;
      errs_injected = 0;
      poisoned_out = 0;
      credit_wait = 0;
      l1_entries = 0;
      l0s_entries = 0;
      refusals = 0;
    endfunction

    function void clear_switch_credits();
      sw_values_seen = 0;
      for (int c = 0; c < 3; c++) begin
        sw_init[c] = 0;
        sw_init_hdr[c] = 0;
        sw_init_data[c] = 0;
        sw_alloc_hdr[c] = 0;
        sw_alloc_data[c] = 0;
        sw_cons_hdr[c] = 0;
        sw_cons_data[c] = 0;
      end
    endfunction

    // Finite partner credits for every type
    function void set_partner_credits(int unsigned ph, int unsigned pd, int unsigned nph,
                                      int unsigned npd, int unsigned cplh, int unsigned cpld);
      partner_infinite = 0;
      partner_hdr[0]   = ph;
      partner_data[0]  = pd;
      partner_hdr[1]   = nph;
      partner_data[1]  = npd;
      partner_hdr[2]   = cplh;
      partner_data[2]  = cpld;
    endfunction

    function void note_stall(tb_stall_e kind, bit stalled, longint unsigned now);
      if (!stalled) return;
      if (stall_last[kind] + 1 != now) stall_since[kind] = now;
      stall_last[kind] = now;
    endfunction

    // The handshake was stalled from at least two cycles before cycle when to the cycle before it
    function bit stalled_into(tb_stall_e kind, longint unsigned when);
      return stall_since[kind] + 2 <= when && stall_last[kind] + 1 >= when;
    endfunction

    function void send(tb_tlp t);
      t.src = index;
      send_q.push_back(t);
    endfunction

    function bit idle();
      return (send_q.size() == 0) && (replay_q.size() == 0) && !rx_busy;
    endfunction

    // Held replays go first, in the order their first copies failed
    function void release_replays();
      replay_hold = 0;
      while (replay_q.size() != 0) send_q.push_front(replay_q.pop_back());
    endfunction
  endclass

  // BRIDGE REGISTERS
  // Mirror of one bridge's configuration space, laid out as the register section states.
  class tb_bridge;
    int unsigned port;
    bit up;
    bit [31:0] regs[int];
    bit [7:0] captured_bus;
    bit [4:0] captured_dev;
    bit log_dw3_unknown;  // a TLP shorter than four dwords leaves the wire content there
    bit [31:0] unknown[int];  // bits of sticky dwords that a whole-switch reset may have torn

    function new(int unsigned p);
      port = p;
      up   = (p == 0);
      reset(1);
    endfunction

    function bit sticky(int r);
      return (r >= 65 && r <= 74);
    endfunction

    // Reset values of every listed dword
    function bit [31:0] reset_value(int r);
      case (r)
        0: return {SWITCH_DEVICE, SWITCH_VENDOR};
        1: return 32'h0010_0000;
        2: return {24'h060400, SWITCH_REVISION};
        3: return 32'h0001_0000;
        7: return 32'h0000_0101;
        9: return 32'h0001_0001;
        13: return 32'h0000_0040;
        16: return 32'h0003_4801;
        17: return 32'h0000_0008;
        18: return up ? 32'h0052_8410 : 32'h0162_8410;
        19: return 32'h0000_8020 | $clog2(MPS_BYTES / 128);
        20: return 32'h0000_2810;
        21: return up ? 32'h0041_3c84 : {port[7:0], 24'h51_3c44};
        23: return up ? 32'h0 : 32'h0004_0060 | (32'(port) << 19);
        29: return 32'h0000_001e;
        30: return 32'h0000_0004;
        33: return 32'h0080_0005;
        64: return 32'h1402_0001;
        67: return 32'h0006_0000;
        69: return 32'h0000_2000;
        80: return 32'h0001_000b;
        81: return 32'h0241_0001;
        82: return up ? 32'h0110_0c10 : 32'h0110_0810;
        83: return weight_reset(0);
        84: return weight_reset(1);
        86: return credit_word(0);
        87: return credit_word(1);
        88: return credit_word(2);
        default: return 32'h0;
      endcase
    endfunction

    function bit [31:0] credit_word(int unsigned cls);
      bit [31:0] hdr = spec_credit(port, cls, 0);
      bit [31:0] data = spec_credit(port, cls, 1);
      return {12'h0, data[11:0], hdr[7:0]};
    endfunction

    // Weight nibbles of the implemented sources 0 to N
    function bit [31:0] weight_mask(int unsigned high_word);
      bit [31:0] m = '0;
      for (int s = 0; s < NUM_PORTS; s++) begin
        if (high_word == 0 && s < 8) m[4*s+:4] = 4'hf;
        if (high_word == 1 && s == 8) m[3:0] = 4'hf;
      end
      return m;
    endfunction

    function bit [31:0] weight_reset(int unsigned high_word);
      bit [31:0] m = weight_mask(high_word);
      return m & 32'h1111_1111;
    endfunction

    function bit [31:0] rw_mask(int r);
      case (r)
        1: return 32'h0000_0547;
        3: return 32'h0000_00ff;
        6: return 32'h00ff_ffff;
        7: return 32'h0000_f0f0;
        8: return 32'hfff0_fff0;
        9: return 32'hfff0_fff0;
        10, 11, 12: return 32'hffff_ffff;
        15: return 32'h0043_00ff;
        17: return 32'h0000_0103;
        20: return 32'h0000_79ff;
        22: return 32'h0000_00c3;
        24: return up ? 32'h0 : 32'h0000_1020;
        30: return 32'h0000_000f;
        33: return 32'h0071_0000;
        34: return 32'hffff_fffc;
        35: return 32'hffff_ffff;
        36: return 32'h0000_ffff;
        66, 67: return 32'h0037_9000;
        69: return 32'h0000_2000;
        82: return 32'h01ff_ffff;
        83: return weight_mask(0);
        84: return weight_mask(1);
        85: return 32'h0000_0007;
        default: return 32'h0;
      endcase
    endfunction

    function bit [31:0] rw1c_mask(int r);
      case (r)
        1: return 32'hc900_0000;
        7: return 32'hc900_0000;
        20: return 32'h000f_0000;
        24: return up ? 32'h0 : 32'h0100_0000;
        65: return 32'h0037_9000;
        68: return 32'h0000_2000;
        default: return 32'h0;
      endcase
    endfunction

    function void reset(bit with_sticky);
      bit [31:0] keep[int];
      for (int r = 65; r <= 74; r++) if (regs.exists(r)) keep[r] = regs[r];
      if (with_sticky) begin
        log_dw3_unknown = 0;
        unknown.delete();
      end
      regs.delete();
      for (int r = 0; r < 96; r++) regs[r] = reset_value(r);
      if (!with_sticky) foreach (keep[r]) regs[r] = keep[r];
    endfunction

    function void reset_non_sticky();
      reset(0);
    endfunction

    function void write(int r, bit [3:0] be, bit [31:0] data);
      bit [31:0] byte_mask;
      bit [31:0] rw;
      bit [31:0] w1c;
      bit [ 1:0] old_state;
      if (!regs.exists(r)) return;
      for (int i = 0; i < 4; i++) byte_mask[8*i+:8] = be[i] ? 8'hff : 8'h00;
      rw = rw_mask(r) & byte_mask;
      w1c = rw1c_mask(r) & byte_mask;
      old_state = regs[r][1:0];
      regs[r] = (regs[r] & ~rw) | (data & rw);
      regs[r] = regs[r] & ~(data & w1c);
      if (r == 17 && be[0] && (data[1:0] == 2'b01 || data[1:0] == 2'b10)) regs[r][1:0] = old_state;
    endfunction

    // DECODED FIELDS
    function bit io_en();
      return regs[1][0];
    endfunction
    function bit mem_en();
      return regs[1][1];
    endfunction
    function bit bus_master();
      return regs[1][2];
    endfunction
    function bit serr_en();
      return regs[15][17];
    endfunction
    function bit [7:0] pri_bus();
      return regs[6][7:0];
    endfunction
    function bit [7:0] sec_bus();
      return regs[6][15:8];
    endfunction
    function bit [7:0] sub_bus();
      return regs[6][23:16];
    endfunction
    function bit [63:0] mem_base();
      return {32'h0, regs[8][15:4], 20'h00000};
    endfunction
    function bit [63:0] mem_limit();
      return {32'h0, regs[8][31:20], 20'hfffff};
    endfunction
    function bit [63:0] pref_base();
      return {regs[10], regs[9][15:4], 20'h00000};
    endfunction
    function bit [63:0] pref_limit();
      return {regs[11], regs[9][31:20], 20'hfffff};
    endfunction
    function bit [63:0] io_base();
      return {32'h0, regs[12][15:0], regs[7][7:4], 12'h000};
    endfunction
    function bit [63:0] io_limit();
      return {32'h0, regs[12][31:16], regs[7][15:12], 12'hfff};
    endfunction
    function bit sbr();
      return regs[15][22];
    endfunction
    function int unsigned mps();
      return 128 << regs[20][7:5];
    endfunction
    function bit [1:0] aspm();
      return regs[22][1:0];
    endfunction
    function bit d3hot();
      return regs[17][1:0] == 2'b11;
    endfunction
    function bit acs_src_valid();
      return regs[85][0];
    endfunction
    function bit acs_req_redirect();
      return regs[85][1];
    endfunction
    function bit acs_cpl_redirect();
      return regs[85][2];
    endfunction

    function bit mem_hit(bit [63:0] addr);
      return (addr >= mem_base() && addr <= mem_limit()) ||
          (addr >= pref_base() && addr <= pref_limit());
    endfunction

    function bit io_hit(bit [63:0] addr);
      return addr >= io_base() && addr <= io_limit();
    endfunction

    // A secondary bus of zero, or one above the subordinate bus, claims no bus.
    function bit claims_bus();
      return sec_bus() != 0 && sec_bus() <= sub_bus();
    endfunction

    function bit bus_in_range(bit [7:0] bus);
      return claims_bus() && bus >= sec_bus() && bus <= sub_bus();
    endfunction
  endclass

  // EXPECTED TLP
  class tb_expect;
    tb_tlp tlp;
    bit [31:0] mask[$];  // per dword, empty for an exact compare
    int unsigned src;  // ordering source, GEN_SRC for free order
    int unsigned egress;
    tb_cls_e cls;
    bit ro;
    bit ido;
    bit [15:0] order_id;  // requester ID, or completer ID of a completion
    bit behind_only;  // collected message: later TLPs of its source may pass it
    bit optional;  // may be lost to a reset
    bit seen;  // matched at its egress
    bit forbid;  // answer of a request cut off in transmission, which must not appear
    tb_expect after[$];  // TLPs at the same egress that must leave before this one
    int alt_group;  // one of several egresses a TLP decoded in an update window may take, or -1
    longint unsigned sop_cycle;
    longint unsigned head_cycle;
    longint unsigned eop_cycle;
  endclass

  // Non-posted request dropped from the queue of a resetting port, and its UR at the source
  class tb_reset_np;
    tb_expect req;
    tb_expect answer;
    int unsigned port;  // the port that reset
    bit reset_seen;  // the port has shown in_reset or fc_init_ready low since
    bit discarded;  // the source port reset before the answer left
  endclass

  // MSI withdrawn before it was sent, and the answer to the write that withdrew it
  class tb_msi_withdrawn;
    int unsigned port;
    longint unsigned withdraw_cycle;
    tb_expect answer;  // null until the write's completion is predicted
  endclass

  // Bridge registers as they were before one configuration write
  class tb_reg_state;
    longint unsigned write_cycle;  // cycle of the write's last beat at port 0
    bit [31:0] regs[MAX_PORTS][int];
  endclass

  // TLP decoded after a wait for buffer room, whose outcome depends on the register state it met
  class tb_late;
    tb_tlp tlp;
    int alt_group;  // its forward alternatives
    tb_reg_state regs;  // state that gives the other outcome
  endclass

  // REFERENCE MODEL AND SCOREBOARD
  class tb_model;
    tb_bridge bridge[MAX_PORTS];
    tb_port_ctl port[MAX_PORTS];
    tb_expect pend[MAX_PORTS][$];
    bit intx_port[MAX_PORTS][4];
    bit intx_up[4];
    bit ack_owed[MAX_PORTS];
    bit ack_pending;
    tb_expect ack_after[$];  // posted TLPs to port 0 ahead of each returned PME_TO_Ack
    // Collections whose order against a PME_Turn_Off the model cannot see
    tb_expect ack_last;  // the last PME_TO_Ack requested
    longint unsigned ack_cycle;  // cycle it was requested
    longint unsigned join_cycle;  // cycle a PME_Turn_Off last joined a collection, 0 for none
    bit join_owed[MAX_PORTS];  // ports that owed before that PME_Turn_Off joined
    tb_expect copy_unsure[MAX_PORTS];  // copy to a port whose liveness was changing at routing
    // Reset effects (INTx release and PME_TO_Ack answer) queued behind a port's posted TLPs
    tb_expect effects_after[MAX_PORTS][$];  // posted TLPs to port 0 ahead of the last effects
    bit effects_due[MAX_PORTS];  // a reset's effects wait for those of the previous reset
    longint unsigned effects_free[MAX_PORTS];  // cycle the previous effects were seen applied
    int unsigned drops[tb_err_e];
    longint unsigned matched;
    longint unsigned generated;
    longint unsigned lat_count;
    longint unsigned lat_sum;
    longint unsigned lat_max;
    longint unsigned lat_min;
    longint unsigned lat_over;  // uncontended samples above the target
    int unsigned lat_limit;  // fail on a sample above this, zero to only report
    bit verbose;
    bit dry;  // record outcomes only, for the decode-window check
    bit live_prev[MAX_PORTS];
    longint unsigned live_change[MAX_PORTS];  // last cycle a downstream port went down or up
    string dry_outcome;
    bit link_prev[MAX_PORTS];  // link_up one cycle earlier, zero during the core reset
    bit msi_cond[MAX_PORTS];
    longint unsigned msis;
    tb_msi_withdrawn msi_withdrawn[$];
    int dry_egress[$];  // egresses of the expectations a dry run made
    bit dry_other;  // the dry run also logged, collected or dropped something
    // Register state before each recent write, for TLPs entering downstream ports.
    tb_reg_state history[$];
    longint unsigned write_cycle;
    bit [31:0] kept_fields[MAX_PORTS][int];
    // Lock of each egress by an MRdLk from port 0
    bit locked[MAX_PORTS];
    // Port resets followed from the link signals rather than from the test
    bit follow_resets;
    bit reset_prev[MAX_PORTS];
    // TLPs queued for a port when it reset, never to be sent afterwards
    tb_expect stale[MAX_PORTS][$];
    // Last port reset of each downstream port, and requests whose outcome waits on one
    longint unsigned reset_cycle[MAX_PORTS];
    longint unsigned reset_start[MAX_PORTS];  // first cycle the model saw the last reset
    bit reset_open[MAX_PORTS];  // that reset has not yet ended at the port
    tb_reset_np cut[$];
    longint unsigned not_ready[MAX_PORTS];  // last cycle a port showed fc_init_ready low
    // Alternatives of TLPs decoded in an update window
    int alt_next;
    bit alt_done[int];
    // TLPs that failed at ingress, which an egress that had started them ends poisoned
    tb_tlp failed[$];
    longint unsigned failed_cycle[$];  // cycle its failing last beat was taken
    bit [MAX_PORTS-1:0] failed_out[$];
    tb_tlp overflowed[$];  // TLPs sent beyond the switch's credits, not yet predicted
    // Secondary Bus Reset of a downstream bridge written from port 0
    longint unsigned sbr_write[MAX_PORTS];  // last beat of the write that set it, 0 while clear
    // TLPs waiting ahead of routing for buffer room
    bit room_wait[MAX_PORTS];  // set by a test while the port's buffer is full
    tb_tlp room_q[$];
    tb_late late_q[$];
    // Sources whose TLPs a test holds ahead of routing, and the latest cycle of that routing
    bit route_wait[MAX_PORTS];
    longint unsigned route_bound[MAX_PORTS];  // zero until the test knows it
    // TLPs each port sent while its log was on
    bit keep_sent[MAX_PORTS];
    tb_tlp sent[MAX_PORTS][$];

    function new();
      for (int p = 0; p < MAX_PORTS; p++) begin
        bridge[p] = new(p);
        port[p] = new(p);
        ack_owed[p] = 0;
        join_owed[p] = 0;
        copy_unsure[p] = null;
        effects_due[p] = 0;
        effects_free[p] = 0;
        live_prev[p] = 0;
        live_change[p] = 0;
        link_prev[p] = 0;
        msi_cond[p] = 0;
        locked[p] = 0;
        reset_prev[p] = 1;
        reset_cycle[p] = 0;
        reset_start[p] = 0;
        reset_open[p] = 0;
        not_ready[p] = 0;
        sbr_write[p] = 0;
        room_wait[p] = 0;
        route_wait[p] = 0;
        route_bound[p] = 0;
        keep_sent[p] = 0;
        for (int x = 0; x < 4; x++) intx_port[p][x] = 0;
      end
      for (int x = 0; x < 4; x++) intx_up[x] = 0;
      ack_pending = 0;
      ack_last = null;
      ack_cycle = 0;
      join_cycle = 0;
      msis = 0;
      matched = 0;
      generated = 0;
      lat_count = 0;
      lat_sum = 0;
      lat_max = 0;
      lat_min = 64'hffff_ffff;
      lat_over = 0;
      lat_limit = 0;
      verbose = 0;
      dry = 0;
      dry_outcome = "";
      dry_other = 0;
      write_cycle = 0;
      follow_resets = 0;
      alt_next = 0;
    endfunction

    // IDS
    // Zero until a Type 0 write has been captured
    function bit [15:0] up_id();
      return {bridge[0].captured_bus, bridge[0].captured_dev, 3'b000};
    endfunction

    function bit [15:0] bridge_id(int unsigned p);
      if (p == 0) return up_id();
      return {bridge[0].sec_bus(), 5'(p - 1), 3'b000};
    endfunction

    function bit is_bridge_id(bit [15:0] id);
      for (int p = 0; p < NUM_PORTS; p++) if (bridge_id(p) == id) return 1;
      return 0;
    endfunction

    // Downstream port whose link is up and that is not in reset
    function bit port_live(int unsigned p);
      if (p == 0) return 1;
      return port[p].link_up && !port[p].in_reset && !bridge[p].sbr() && !bridge[0].sbr() &&
          !effects_due[p];
    endfunction

    // WHOLE-SWITCH RESET
    function void reset_switch(bit with_sticky);
      for (int p = 0; p < NUM_PORTS; p++) begin
        bridge[p].reset(with_sticky);
        bridge[p].captured_bus = 0;
        bridge[p].captured_dev = 0;
        ack_owed[p] = 0;
        join_owed[p] = 0;
        copy_unsure[p] = null;
        effects_after[p].delete();
        effects_due[p] = 0;
        link_prev[p] = 0;
        msi_cond[p] = 0;
        locked[p] = 0;
        sbr_write[p] = 0;
        for (int x = 0; x < 4; x++) intx_port[p][x] = 0;
        foreach (pend[p][i]) begin
          pend[p][i].optional = 1;
        end
      end
      for (int x = 0; x < 4; x++) intx_up[x] = 0;
      ack_pending = 0;
      ack_last = null;
      join_cycle = 0;
      ack_after.delete();
      history.delete();
      cut.delete();
      msi_withdrawn.delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        port[p].abandoned_q.delete();
        reset_cycle[p] = 0;
        reset_start[p] = 0;
        reset_open[p] = 0;
      end
    endfunction

    // CONFIGURATION ACCESS TO THE SWITCH
    function bit [31:0] cfg_read(int unsigned p, int r, output bit [31:0] mask);
      bit [31:0] value = bridge[p].regs.exists(r) ? bridge[p].regs[r] : 32'h0;
      mask = 32'hffff_ffff;
      if (r == 74 && bridge[p].log_dw3_unknown) mask = 32'h0;
      if (bridge[p].unknown.exists(r)) mask &= ~bridge[p].unknown[r];
      if (r == 22) begin
        bit up_now = port[p].link_up;
        value[19:16] = up_now ? 4'h4 : 4'h0;
        value[25:20] = up_now ? ((p == 0) ? 6'd8 : 6'd4) : 6'd0;
        value[29] = (p != 0) && up_now;
        mask[27] = 1'b0;
      end
      if (r == 24 && p != 0) value[22] = port[p].link_up;
      return value;
    endfunction

    function void cfg_write(int unsigned p, int r, bit [3:0] be, bit [31:0] data);
      tb_reg_state prior;
      if (dry || (p != 0 && bridge[0].sbr())) return;
      prior = new();
      prior.write_cycle = write_cycle;
      for (int q = 0; q < NUM_PORTS; q++) prior.regs[q] = bridge[q].regs;
      history.push_back(prior);
      if (history.size() > 64) void'(history.pop_front());
      bridge[p].write(r, be, data);
      if (p != 0 && !bridge[p].sbr()) sbr_write[p] = 0;
      else if (p != 0 && sbr_write[p] == 0) sbr_write[p] = write_cycle;
      if (p != 0 && r inside {34, 35, 36}) restage_msi(p);
      if (p == 0 && bridge[0].sbr())
        for (int q = 1; q < NUM_PORTS; q++) bridge[q].reset_non_sticky();
      for (int q = 1; q < NUM_PORTS; q++) update_msi(q);
    endfunction

    // MSI
    // One MSI when the condition of the interrupt section rises, merged with one not yet sent
    function void update_msi(int unsigned p);
      tb_bridge b = bridge[p];
      bit cond = b.regs[33][16] && b.bus_master() && b.regs[17][1:0] == 2'b00 && b.regs[24][5] &&
          b.regs[24][12] && b.regs[24][24];
      if (cond && !msi_cond[p]) begin
        tb_tlp m = msi_tlp(p);
        bit merged = generated_pending(m);
        tb_expect e = expect_tlp(m, 0, GEN_SRC, null, 0);
        e.optional = merged;
        msis++;
      end
      if (!cond && msi_cond[p]) withdraw_msi(p);
      msi_cond[p] = cond;
    endfunction

    // WITHDRAWN MSI
    // An MSI requested and not yet chosen is withdrawn when the AND of its terms falls. The
    // switch may already have chosen it until the configuration write that made the AND fall
    // has been answered, so until that completion has left port 0 the MSI may still appear.
    function void withdraw_msi(int unsigned p);
      tb_expect keep[$];
      bit any = 0;
      foreach (pend[0][i]) begin
        tb_expect e = pend[0][i];
        if (e.src == GEN_SRC && !e.seen && e.tlp.kind() == K_MWR &&
            e.tlp.requester_id() == bridge_id(p))
          any = 1;
        else keep.push_back(e);
      end
      if (!any) return;
      pend[0] = keep;
      begin
        tb_msi_withdrawn w = new();
        w.port = p;
        w.withdraw_cycle = cycle;
        w.answer = null;
        msi_withdrawn.push_back(w);
      end
      if (verbose) $display("[%0d] model: MSI of bridge %0d withdrawn", cycle, p);
    endfunction

    // An MSI of a bridge seen at port 0 with none due: accepted only while it may have been
    // chosen before its withdrawal
    function bit msi_late(tb_tlp t);
      if (t.kind() != K_MWR || t.length() != 1) return 0;
      foreach (msi_withdrawn[i]) begin
        tb_msi_withdrawn w = msi_withdrawn[i];
        if (t.requester_id() != bridge_id(w.port)) continue;
        if (w.answer == null || !w.answer.seen) begin
          msi_withdrawn.delete(i);
          matched++;
          return 1;
        end
        $display("  dwords:%s", t.dump());
        $fatal(1, "[%0d] msi: port 0 sent %s, the MSI of bridge %0d withdrawn at cycle %0d, %s",
               cycle, t.describe(), w.port, w.withdraw_cycle,
               "after the completion of the write that withdrew it had left");
      end
      return 0;
    endfunction

    function tb_tlp msi_tlp(int unsigned p);
      tb_bridge b = bridge[p];
      bit [63:0] addr = {b.regs[35], b.regs[34][31:2], 2'b00};
      bit [15:0] data = b.regs[36][15:0];
      return make_mem(1, addr, 1, 4'hf, 4'h0, bridge_id(p), 10'h0,
                      '{{data[7:0], data[15:8], 16'h0}});
    endfunction

    // An MSI that has not left takes the address and data the registers hold when it is sent
    function void restage_msi(int unsigned p);
      foreach (pend[0][i]) begin
        tb_expect e = pend[0][i];
        if (e.src == GEN_SRC && !e.seen && e.tlp.kind() == K_MWR &&
            e.tlp.requester_id() == bridge_id(p))
          e.tlp = msi_tlp(p);
      end
    endfunction

    // STICKY REGISTERS ACROSS A WHOLE-SWITCH RESET
    // A reset whose condition meets a logging or a write may keep the old or the new content,
    // so a test marks the dwords unknown, reads them back after the reset and adopts them.
    function void forget_sticky(int unsigned p, int r);
      bridge[p].unknown[r] = 32'hffff_ffff;
    endfunction

    function void adopt_sticky(int unsigned p, int r, bit [31:0] value);
      bridge[p].regs[r] = value;
      bridge[p].unknown.delete(r);
      if (r == 74) bridge[p].log_dw3_unknown = 0;
    endfunction

    // ERROR LOGGING
    function int unsigned err_bit(tb_err_e code);
      case (code)
        E_POISONED: return 12;
        E_CA: return 15;
        E_UNEXPECTED: return 16;
        E_OVERFLOW: return 17;
        E_MALFORMED: return 18;
        E_UR: return 20;
        default: return 21;
      endcase
    endfunction

    function void log_error(int unsigned p, tb_err_e code, tb_tlp t);
      tb_bridge b = bridge[p];
      int unsigned n = err_bit(code);
      bit [31:0] status_before = b.regs[65];
      bit severity = b.regs[67][n];
      bit masked = b.regs[66][n];
      bit [4:0] first_ptr = b.regs[70][4:0];
      tb_kind_e k = t.kind();
      bit nonposted = !(k inside {K_MWR, K_MSG, K_MSGD});
      bit advisory;
      bit serr;
      bit send_nonfatal;
      bit send_fatal;
      int unsigned status_reg = (p == 0) ? 1 : 7;
      bit parity_resp = (p == 0) ? b.regs[1][6] : b.regs[15][16];
      if (dry) begin
        dry_outcome = {dry_outcome, $sformatf(" log%0d:%s", p, code.name())};
        dry_other = 1;
        return;
      end
      drops[code]++;
      b.regs[65][n] = 1'b1;
      advisory = !severity && (code inside {E_UNEXPECTED, E_POISONED} ||
                               (code inside {E_UR, E_CA} && nonposted));
      if (advisory) b.regs[20][16] = 1'b1;
      else if (severity) b.regs[20][18] = 1'b1;
      else b.regs[20][17] = 1'b1;
      if (code == E_UR) b.regs[20][19] = 1'b1;
      if (advisory) b.regs[68][13] = 1'b1;
      if (!masked && !status_before[first_ptr]) begin
        b.regs[70][4:0] = 5'(n);
        for (int i = 0; i < 4; i++) b.regs[71+i] = (i < t.dw.size()) ? t.dw[i] : 32'h0;
        b.log_dw3_unknown = (t.dw.size() < 4);
      end
      if (code == E_POISONED) begin
        b.regs[status_reg][31] = 1'b1;
        if (parity_resp) b.regs[status_reg][24] = 1'b1;
      end
      if (code == E_CA || (code == E_ACS && nonposted)) b.regs[status_reg][27] = 1'b1;

      // error messages
      serr = b.regs[1][8];
      if (advisory && !b.regs[69][13] && b.regs[20][0]) gen_err_msg(p, CODE_ERR_COR);
      send_nonfatal = !advisory && !severity && !masked && (b.regs[20][1] || serr) &&
          (code != E_UR || b.regs[20][3]);
      send_fatal = severity && !masked && (b.regs[20][2] || serr) && (code != E_UR || b.regs[20][3]);
      if (send_nonfatal) gen_err_msg(p, CODE_ERR_NONFATAL);
      if (send_fatal) gen_err_msg(p, CODE_ERR_FATAL);
      if ((send_nonfatal || send_fatal) && serr) b.regs[1][30] = 1'b1;
      if (verbose)
        $display("[%0d] model: port %0d logs %s for %s", cycle, p, code.name(), t.describe());
    endfunction

    function void gen_err_msg(int unsigned p, bit [7:0] code);
      tb_tlp m = make_msg(ROUTE_RC, code, bridge_id(p));
      bit merged = generated_pending(m);
      tb_expect e = expect_tlp(m, 0, GEN_SRC, null, 0);
      e.optional = merged;
    endfunction

    // A generated TLP like this one that has not left yet, which a new request may merge into
    function bit generated_pending(tb_tlp t);
      foreach (pend[0][i])
      if (pend[0][i].src == GEN_SRC && !pend[0][i].optional && pend[0][i].tlp.dw == t.dw) return 1;
      return 0;
    endfunction

    // PREDICTIONS
    function tb_expect expect_tlp(tb_tlp t, int unsigned egress, int unsigned src, tb_tlp origin,
                                  bit behind_only);
      tb_expect e = new();
      if (dry) begin
        dry_outcome = {dry_outcome, $sformatf(" to%0d:%s", egress, t.describe())};
        dry_egress.push_back(egress);
        e.tlp = t;
        return e;
      end
      e.tlp = t;
      e.egress = egress;
      e.src = src;
      e.cls = t.cls();
      e.ro = t.ro();
      e.ido = t.ido();
      e.order_id = t.is_cpl() ? t.completer_id() : t.requester_id();
      e.behind_only = behind_only;
      e.optional = 0;
      e.seen = 0;
      e.forbid = 0;
      e.alt_group = -1;
      e.sop_cycle = (origin != null) ? origin.sop_cycle : cycle;
      e.head_cycle = (origin != null) ? origin.head_cycle : cycle;
      e.eop_cycle = cycle;
      if (src == GEN_SRC || behind_only) generated++;
      pend[egress].push_back(e);
      if (verbose) $display("[%0d] model: expect at port %0d: %s", cycle, egress, t.describe());
      return e;
    endfunction

    // Completion built by the switch for a request received at port p
    function tb_tlp switch_cpl(tb_tlp req, int unsigned p, bit [2:0] status_bits, bit with_data,
                               bit [31:0] value, int completer = -1);
      int unsigned count = 4;
      bit [6:0] lower = 0;
      bit [31:0] payload[$];
      tb_tlp c;
      tb_kind_e k = req.kind();
      if (k inside {K_MRD, K_MRDLK}) begin
        int unsigned len = req.length();
        bit [63:0] addr = req.address();
        if (len == 1) begin
          count = (req.first_be() == 0) ? 1 :
              4 - be_lead(req.first_be()) - be_trail(req.first_be());
        end else begin
          count = len * 4 - be_lead(req.first_be()) - be_trail(req.last_be());
        end
        lower = {addr[6:2], 2'(be_lead(req.first_be()))};
      end
      if (with_data) payload.push_back(value);
      c = make_cpl(
          status_bits,
          bridge_id(
              (completer < 0) ? p : completer
          ),
          req.requester_id(),
          req.tag(),
          count,
          lower,
          payload,
          k == K_MRDLK
      );
      c.set_tc(req.tc());
      c.set_attr(req.dw[0][13], req.dw[0][12], req.dw[0][18]);
      return c;
    endfunction

    function void answer(tb_tlp req, int unsigned p, tb_err_e code);
      log_error(p, code, req);
      if (req.cls() == TB_NP) begin
        tb_tlp c = switch_cpl(req, p, (code inside {E_CA, E_ACS}) ? STATUS_CA : STATUS_UR, 0, 0);
        void'(expect_tlp(c, p, GEN_SRC, req, 0));
      end
    endfunction

    // A TLP whose first beat came within a few cycles of the egress port going down or coming
    // back may meet either state, so both of its outcomes are accepted. The end of a port reset
    // shows only as fc_init_ready rising, so a port out of hot reset that has not raised it yet
    // may still be in reset.
    function void forward(tb_tlp t, int unsigned egress, tb_tlp shape = null);
      tb_tlp copy = (shape != null) ? shape : t.copy();
      bit unsure = (egress != 0) && (live_change[egress] + 8 >= t.sop_cycle ||
                                     (port_live(egress) && not_ready[egress] + 8 >= t.sop_cycle));
      tb_expect e;
      if (routed_before_reset(t, egress)) begin
        held_past_reset(t, egress);
        return;
      end
      if (sbr_take(t, egress, copy)) return;
      if (unsure && t.cls() == TB_NP && !dry) begin
        tb_expect u = expect_tlp(switch_cpl(t, t.src, STATUS_UR, 0, 0), t.src, GEN_SRC, t, 0);
        u.optional = 1;
      end
      if (egress != 0 && !port_live(egress)) begin
        if (unsure) drops[E_NONE]++;
        else if (t.cls() == TB_NP) answer(t, t.src, E_UR);
        else if (t.cls() == TB_P) log_error(t.src, E_UR, t);
        else drops[E_NONE]++;
        return;
      end
      e = expect_tlp(copy, egress, t.src, t, 0);
      if (unsure) e.optional = 1;
    endfunction

    // The header was routed to the egress well before its last reset began, and the rest of
    // the TLP arrived after it. Such a TLP may never be sent on the new link.
    function bit routed_before_reset(tb_tlp t, int unsigned egress);
      return egress != 0 && reset_start[egress] != 0 && t.head_cycle + 8 < reset_start[egress];
    endfunction

    // Port 0 wrote Secondary Bus Reset of the egress's bridge. A TLP whose first 256 bits port 0
    // took before the reset showed at the port (hot_reset_out) sees the port live and is dropped
    // with its queue, one taken 8 or more cycles after is ended at ingress, and one in between
    // may be either, so its logging is left open. A non-posted request gets one UR either way.
    function bit sbr_take(tb_tlp t, int unsigned egress, tb_tlp copy);
      longint unsigned shown;
      if (t.src != 0 || egress == 0 || sbr_write[egress] == 0) return 0;
      if (!port[egress].link_up || effects_due[egress] || bridge[0].sbr()) return 0;
      shown = (port[egress].in_reset && port[egress].reset_rise >= sbr_write[egress]) ?
          port[egress].reset_rise : 0;
      if (shown == 0 || t.head_cycle < shown) begin
        if (reset_open[egress] && reset_start[egress] >= sbr_write[egress])
          held_past_reset(t, egress);
        else void'(expect_tlp(copy, egress, t.src, t, 0));
      end else if (t.head_cycle < shown + 8) begin
        held_past_reset(t, egress);
      end else if (t.cls() == TB_NP) begin
        answer(t, t.src, E_UR);
      end else if (t.cls() == TB_P) begin
        log_error(t.src, E_UR, t);
      end else begin
        drops[E_NONE]++;
      end
      return 1;
    endfunction

    // A request among them is answered as if it had been queued, unless the port had started it
    function void held_past_reset(tb_tlp t, int unsigned egress);
      tb_expect stub;
      if (dry) begin
        dry_outcome = {dry_outcome, $sformatf(" held%0d", egress)};
        return;
      end
      drops[E_NONE]++;
      if (t.cls() != TB_NP) return;
      stub = new();
      stub.tlp = t.copy();
      stub.src = t.src;
      stub.egress = egress;
      stub.cls = TB_NP;
      stub.eop_cycle = cycle;
      queue_reset_answer(stub, egress);
      cut[$].reset_seen = 1;
    endfunction

    // Called every cycle to note when a downstream port goes down or comes back
    function void track_liveness();
      for (int p = 1; p < NUM_PORTS; p++) begin
        // a change while the upstream Secondary Bus Reset holds the bridge is lost
        if (port[p].link_up != link_prev[p] && !bridge[0].sbr()) begin
          bridge[p].regs[24][24] = 1'b1;
          update_msi(p);
        end
        link_prev[p] = port[p].link_up;
      end
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (effects_due[p]) queue_effects(p);
      end
      for (int p = 1; p < NUM_PORTS; p++) begin
        bit live = port_live(p);
        bit in_reset = port[p].in_reset;
        if (live != live_prev[p]) begin
          live_change[p] = cycle;
          live_prev[p]   = live;
        end
        if (follow_resets && in_reset && !reset_prev[p] && port[0].link_up && !port[0].in_reset)
          port_reset(p);
        reset_prev[p] = in_reset;
        if (!port[p].fc_init_ready) not_ready[p] = cycle;
        if (reset_open[p] && port[p].fc_init_ready && !in_reset && cycle > reset_start[p] + 2)
          reset_open[p] = 0;
      end
      resolve_resets();
    endfunction

    function bit malformed(tb_tlp t, int unsigned s);
      tb_kind_e k = t.kind();
      if (k == K_RESERVED) return 1;
      if (t.dw.size() != t.wire_dws()) return 1;
      if (t.has_data() && t.payload_dws() * 4 > bridge[s].mps()) return 1;
      if (k inside {K_MRD, K_MRDLK, K_MWR}) begin
        bit [63:0] addr = t.address();
        if (addr[11:0] + t.length() * 4 > 4096) return 1;
        if (t.length() == 1 && t.last_be() != 0) return 1;
        if (t.length() > 1 && (t.first_be() == 0 || t.last_be() == 0)) return 1;
      end
      if (t.is_io() || t.is_cfg()) begin
        if (t.length_field() != 1 || t.tc() != 0 || t.last_be() != 0 || t.attr() != 0) return 1;
      end
      if (t.is_msg() && t.msg_route() inside {3'b110, 3'b111}) return 1;
      return 0;
    endfunction

    // Downstream port whose windows hold the address, zero for none
    function int unsigned window_port(tb_tlp t, int unsigned skip);
      bit [63:0] addr = t.address();
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (p == skip) continue;
        if (t.is_io() ? bridge[p].io_hit(addr) : bridge[p].mem_hit(addr)) return p;
      end
      return 0;
    endfunction

    function bit space_en(tb_tlp t, int unsigned p);
      return t.is_io() ? bridge[p].io_en() : bridge[p].mem_en();
    endfunction

    function void route_address(tb_tlp t);
      int unsigned s = t.src;
      int unsigned p;
      if (s == 0) begin
        p = window_port(t, 0);
        if (p == 0 || !space_en(t, 0) || !space_en(t, p) || bridge[0].d3hot() || bridge[p].d3hot())
          answer(t, 0, E_UR);
        else forward(t, p);
        return;
      end
      if (t.kind() == K_MRDLK) begin
        answer(t, s, E_UR);
        return;
      end
      if (bridge[s].acs_src_valid() && !bridge[s].bus_in_range(t.requester_id() >> 8)) begin
        answer(t, s, E_ACS);
        return;
      end
      if (!bridge[s].bus_master() || bridge[s].d3hot()) begin
        answer(t, s, E_UR);
        return;
      end
      p = window_port(t, s);
      if (p != 0) begin
        // A redirected request crosses the upstream bridge, so that bridge's D3hot and Bus
        // Master Enable apply to it as to any request for port 0
        if (bridge[s].acs_req_redirect()) begin
          if (!bridge[0].bus_master() || bridge[0].d3hot()) answer(t, s, E_UR);
          else forward(t, 0);
        end else if (!space_en(t, p) || bridge[p].d3hot()) answer(t, s, E_UR);
        else forward(t, p);
        return;
      end
      if (t.is_io() ? bridge[s].io_hit(t.address()) : bridge[s].mem_hit(t.address())) begin
        answer(t, s, E_UR);
        return;
      end
      if (t.is_io() ? bridge[0].io_hit(t.address()) : bridge[0].mem_hit(t.address())) begin
        answer(t, s, E_UR);
        return;
      end
      if (!bridge[0].bus_master() || bridge[0].d3hot()) answer(t, s, E_UR);
      else forward(t, 0);
    endfunction

    function void route_cfg(tb_tlp t);
      bit [15:0] target = t.cfg_target();
      bit [7:0] bus = target[15:8];
      bit [4:0] dev = target[7:3];
      bit [2:0] fn = target[2:0];
      bit write = (t.kind() inside {K_CFGWR0, K_CFGWR1});
      int unsigned r = t.cfg_reg();
      if (t.src != 0) begin
        answer(t, t.src, E_UR);
        return;
      end
      if (t.kind() inside {K_CFGRD0, K_CFGWR0}) begin
        if (fn != 0) answer(t, 0, E_UR);
        else begin
          if (write && !t.ep()) begin
            bridge[0].captured_bus = bus;
            bridge[0].captured_dev = dev;
          end
          complete_cfg(t, 0, write, r);
        end
        return;
      end
      if (bus == bridge[0].sec_bus()) begin
        if (dev < NUM_DSP && fn == 0) complete_cfg(t, dev + 1, write, r);
        else answer(t, 0, E_UR);
        return;
      end
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (bridge[p].claims_bus() && bus == bridge[p].sec_bus()) begin
          if (dev == 0) begin
            tb_tlp conv = t.copy();
            conv.dw[0][24] = 1'b0;
            forward(t, p, conv);
          end else answer(t, 0, E_UR);
          return;
        end
      end
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (bridge[p].claims_bus() && bus > bridge[p].sec_bus() && bus <= bridge[p].sub_bus()) begin
          forward(t, p);
          return;
        end
      end
      answer(t, 0, E_UR);
    endfunction

    function void complete_cfg(tb_tlp t, int unsigned func, bit write, int unsigned r);
      tb_tlp c;
      tb_expect e;
      bit [31:0] mask;
      bit [31:0] value;
      if (write && t.ep()) begin
        answer(t, 0, E_UR);
      end else if (write) begin
        write_cycle = t.sop_cycle;
        cfg_write(func, r, t.first_be(), byte_swap(t.data(0)));
        c = switch_cpl(t, 0, STATUS_SC, 0, 0, func);
        e = expect_tlp(c, 0, GEN_SRC, t, 0);
        foreach (msi_withdrawn[i]) if (msi_withdrawn[i].answer == null) msi_withdrawn[i].answer = e;
      end else begin
        value = cfg_read(func, r, mask);
        c = switch_cpl(t, 0, STATUS_SC, 1, byte_swap(value), func);
        e = expect_tlp(c, 0, GEN_SRC, t, 0);
        for (int i = 0; i < 3; i++) e.mask.push_back(32'hffff_ffff);
        e.mask.push_back(byte_swap(mask));
      end
    endfunction

    // Completions and ID-routed messages
    function void route_id(tb_tlp t);
      int unsigned s = t.src;
      bit [15:0] target = t.is_cpl() ? t.requester_id() : t.dw[2][31:16];
      bit [7:0] bus = target[15:8];
      tb_err_e miss = t.is_cpl() ? E_UNEXPECTED : E_UR;
      if (s == 0) begin
        for (int p = 1; p < NUM_PORTS; p++) begin
          if (bridge[p].bus_in_range(bus)) begin
            forward(t, p);
            return;
          end
        end
        log_error(0, miss, t);
        return;
      end
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (p != s && bridge[p].bus_in_range(bus)) begin
          if (bridge[s].acs_cpl_redirect() && !t.ro()) forward(t, 0);
          else forward(t, p);
          return;
        end
      end
      if (is_bridge_id(target) || bridge[s].bus_in_range(bus)) begin
        log_error(s, t.is_cpl() ? E_UNEXPECTED : E_UNEXPECTED, t);
        return;
      end
      forward(t, 0);
    endfunction

    function void route_msg(tb_tlp t);
      int unsigned s = t.src;
      bit [7:0] code = t.msg_code();
      case (t.msg_route())
        ROUTE_RC: begin
          if (s == 0) log_error(0, E_UR, t);
          else begin
            if (code inside {CODE_ERR_NONFATAL, CODE_ERR_FATAL} && t.fmt() == 3'b001 && !t.ep() &&
                !dry)
              bridge[s].regs[7][30] = 1'b1;
            if (code inside {CODE_ERR_COR, CODE_ERR_NONFATAL, CODE_ERR_FATAL} &&
                !bridge[s].serr_en())
              drops[E_NONE]++;
            else forward(t, 0);
          end
        end
        ROUTE_ADDR: route_address(t);
        ROUTE_ID: route_id(t);
        ROUTE_BCAST: begin
          if (s != 0) log_error(s, E_UR, t);
          else begin
            bit any = 0;
            bit collecting = ack_pending;
            // A PME_Turn_Off longer than the first 256 bits is broadcast but opens no collection
            bit collect = (code == CODE_PME_TURN_OFF) && t.dw.size() <= 8;
            if (collect && collecting && !dry) begin
              join_cycle = cycle;
              for (int p = 1; p < NUM_PORTS; p++) join_owed[p] = ack_owed[p];
            end
            for (int p = 1; p < NUM_PORTS; p++) begin
              bit unsure = collect && copy_may_meet_either(p, t);
              if (port_live(p) || unsure) begin
                tb_expect c = expect_tlp(t.copy(), p, 0, t, 0);
                if (collect && unsure) begin
                  c.optional = 1;
                  copy_unsure[p] = c;
                end else if (collect) begin
                  ack_owed[p] = 1;
                  any = 1;
                end
              end
            end
            // with no port owing, an outstanding collection answers this one as well
            if (collect) begin
              ack_pending = 1;
              if (!any && !collecting) send_ack(GEN_SRC);
              else if (!collecting && ack_last != null && cycle <= ack_cycle + PME_RACE_WINDOW)
                ack_last.optional = 1;
            end
          end
        end
        ROUTE_LOCAL: begin
          if (dry) begin
            dry_outcome = {dry_outcome, " local"};
            dry_other = 1;
          end
          else if (s != 0 && code >= CODE_ASSERT_INTA && code <= CODE_DEASSERT_INTA + 3) begin
            intx_port[s][code[1:0]] = (code < CODE_DEASSERT_INTA);
            update_intx(s);
          end else drops[E_NONE]++;
        end
        ROUTE_GATHER: begin
          if (dry) begin
            dry_outcome = {dry_outcome, " gather"};
            dry_other = 1;
          end
          else if (s != 0 && code == CODE_PME_TO_ACK) begin
            if (ack_owed[s]) begin
              ack_owed[s] = 0;
              join_owed[s] = 0;
              hold_ack_behind(s);
              check_acks(s);
              if (ack_pending) answer_before_join(s);
            end
          end else log_error(s, E_UR, t);
        end
        default: log_error(s, E_MALFORMED, t);
      endcase
    endfunction

    // Just after a PME_Turn_Off joined a collection, a PME_TO_Ack that clears the last port
    // owing from before may have been taken ahead of the new copies. The earlier collection
    // then ends on its own, so its PME_TO_Ack may leave as well.
    function void answer_before_join(int unsigned s);
      tb_expect e;
      if (join_cycle == 0 || cycle > join_cycle + PME_RACE_WINDOW) return;
      for (int p = 1; p < NUM_PORTS; p++) if (join_owed[p]) return;
      e = expect_tlp(make_msg(ROUTE_GATHER, CODE_PME_TO_ACK, up_id()), 0, s, null, 1);
      e.after = ack_after;
      e.optional = 1;
      join_cycle = 0;
    endfunction

    // A copy of PME_Turn_Off to a port whose link is up and whose liveness changed just before,
    // or whose reset effects are about to be queued, may be queued or not. The port owes from
    // the copy's arrival there, so a test that needs this keeps another port owing meanwhile.
    function bit copy_may_meet_either(int unsigned p, tb_tlp t);
      if (dry || !port[p].link_up || port[p].in_reset || bridge[p].sbr() || bridge[0].sbr())
        return 0;
      if (live_change[p] + 8 >= t.sop_cycle || effects_free[p] != 0) return 1;
      return effects_due[p] && effects_waiting(p) <= 1;
    endfunction

    // TLPs still due at port 0 ahead of the port's last reset effects. The switch may release
    // the held effects as it starts the last of them, before the model sees it leave.
    function int unsigned effects_waiting(int unsigned p);
      int unsigned n = 0;
      foreach (effects_after[p][k])
      foreach (pend[0][i]) if (pend[0][i] == effects_after[p][k] && !pend[0][i].optional) n++;
      return n;
    endfunction

    function void check_acks(int unsigned s);
      if (!ack_pending) return;
      for (int p = 1; p < NUM_PORTS; p++) if (ack_owed[p]) return;
      send_ack(s);
    endfunction

    // The upstream PME_TO_Ack follows the posted TLPs each port sent to port 0 before its own.
    function void hold_ack_behind(int unsigned s);
      foreach (pend[0][i])
      if (pend[0][i].src == s && pend[0][i].cls == TB_P && !pend[0][i].behind_only &&
          !pend[0][i].optional)
        ack_after.push_back(pend[0][i]);
    endfunction

    function void send_ack(int unsigned s);
      tb_tlp m = make_msg(ROUTE_GATHER, CODE_PME_TO_ACK, up_id());
      bit merged = ack_unsent();
      tb_expect e;
      ack_pending = 0;
      e = expect_tlp(m, 0, s, null, s != GEN_SRC);
      e.after = ack_after;
      e.optional = merged;
      ack_after.delete();
      ack_last  = e;
      ack_cycle = cycle;
      join_cycle = 0;
    endfunction

    // A collection that completes before the previous PME_TO_Ack has left may be answered by it.
    // Whether it is depends on cycle timing, so the tests that need one count it themselves.
    function bit ack_unsent();
      foreach (pend[0][i]) begin
        tb_tlp t = pend[0][i].tlp;
        if (!pend[0][i].optional && t.is_msg() && t.msg_route() == ROUTE_GATHER &&
            t.msg_code() == CODE_PME_TO_ACK)
          return 1;
      end
      return 0;
    endfunction

    // The posted TLPs of port p still due at port 0 go ahead of its reset effects
    function void note_effects(int unsigned p);
      effects_after[p].delete();
      foreach (pend[0][i])
      if (pend[0][i].src == p && pend[0][i].cls == TB_P && !pend[0][i].behind_only &&
          !pend[0][i].optional)
        effects_after[p].push_back(pend[0][i]);
    endfunction

    // The last reset's effects have reached port 0 once every TLP queued ahead of them has left
    function bit effects_applied(int unsigned p);
      foreach (effects_after[p][k]) begin
        foreach (pend[0][i]) if (pend[0][i] == effects_after[p][k] && !pend[0][i].optional) return 0;
      end
      return 1;
    endfunction

    // Effects held back by those of the previous reset are queued once the previous ones have
    // been applied and their entry is free again. The switch needs a few cycles for that, so
    // the port counts as live only 8 cycles later, and TLPs routed to it around then may meet
    // either state.
    function void queue_effects(int unsigned p);
      if (effects_free[p] == 0) begin
        if (!effects_applied(p)) return;
        effects_free[p] = cycle;
        live_change[p]  = cycle;
      end
      if (cycle < effects_free[p] + 8) return;
      effects_due[p]  = 0;
      effects_free[p] = 0;
      note_effects(p);
    endfunction

    // Upstream virtual wires, OR over ports with the swizzle of the interrupts section
    function void update_intx(int unsigned s);
      for (int u = 0; u < 4; u++) begin
        bit level = 0;
        for (int p = 1; p < NUM_PORTS; p++)
        for (int x = 0; x < 4; x++) if (intx_port[p][x] && ((x + p - 1) % 4) == u) level = 1;
        if (level != intx_up[u]) begin
          tb_tlp m = make_msg(
              ROUTE_LOCAL, level ? (CODE_ASSERT_INTA + u) : (CODE_DEASSERT_INTA + u), up_id()
          );
          intx_cancel(u);
          intx_up[u] = level;
          void'(expect_tlp(m, 0, s, null, 1));
        end
      end
    endfunction

    // A third change of an upstream wire cancels the two still waiting, so those may not appear
    function void intx_cancel(int unsigned u);
      int waiting[$];
      foreach (pend[0][i]) begin
        tb_tlp t = pend[0][i].tlp;
        if (!pend[0][i].optional && t.is_msg() && t.msg_route() == ROUTE_LOCAL &&
            (t.msg_code() == CODE_ASSERT_INTA + 8'(u) || t.msg_code() == CODE_DEASSERT_INTA + 8'(u)))
          waiting.push_back(i);
      end
      if (waiting.size() >= 2) begin
        pend[0][waiting[0]].optional = 1;
        pend[0][waiting[1]].optional = 1;
      end
    endfunction

    // Port reset of a downstream port as the model sees it
    // TLPs queued for the port are dropped and may never be sent on the new link. An optional
    // entry whose header came within 8 cycles before the reset, or during it, met the reset in
    // its decode window and keeps its freedom, and so does one of several egresses of a
    // register update window. A completion built by the switch for this port is dropped
    // whatever its state, because it would reach the device that came up after the reset.
    function void port_reset(int unsigned p);
      tb_expect keep[$];
      reset_cycle[p] = cycle;
      if (!reset_open[p]) begin
        reset_open[p]  = 1;
        reset_start[p] = cycle;
      end
      foreach (pend[p][i]) begin
        tb_expect e = pend[p][i];
        if (e.optional && e.src != GEN_SRC &&
            (e.alt_group >= 0 || e.head_cycle + 8 >= reset_start[p]))
        begin
          keep.push_back(e);
          continue;
        end
        stale[p].push_back(e);
        if (e.cls == TB_NP && e.src != GEN_SRC && !e.optional && !source_reset_since(e))
          queue_reset_answer(e, p);
      end
      pend[p] = keep;
      foreach (cut[i]) if (cut[i].answer.egress == p && !cut[i].answer.seen) cut[i].discarded = 1;
      locked[p] = 0;
      copy_unsure[p] = null;

      // A reset before the previous effects were queued adds none. The port has one entry for
      // its reset effects, so while the previous ones wait at port 0 the new ones wait too.
      if (effects_due[p]) return;
      if (effects_applied(p)) note_effects(p);
      else effects_due[p] = 1;
      for (int x = 0; x < 4; x++) intx_port[p][x] = 0;
      update_intx(p);
      if (ack_owed[p]) begin
        ack_owed[p] = 0;
        join_owed[p] = 0;
        hold_ack_behind(p);
        check_acks(p);
      end
    endfunction

    // The source port has been reset since the switch received the request. A reset noted in
    // the cycle the request was predicted came after its last beat was taken.
    function bit source_reset_since(tb_expect e);
      if (e.src == 0 || e.src >= NUM_PORTS) return 0;
      return reset_cycle[e.src] != 0 && reset_cycle[e.src] >= e.eop_cycle;
    endfunction

    // The request's UR is owed unless the DLL had taken its first beat, which is known only
    // once the port's transmit side has settled, so the answer stays optional until then.
    function void queue_reset_answer(tb_expect e, int unsigned p);
      tb_reset_np r = new();
      r.req = e;
      r.port = p;
      r.reset_seen = 0;
      r.discarded = 0;
      r.answer = expect_tlp(switch_cpl(e.tlp, e.src, STATUS_UR, 0, 0), e.src, GEN_SRC, null, 0);
      r.answer.optional = 1;
      cut.push_back(r);
    endfunction

    // Beats of a TLP this port abandoned whose header is the request's
    function bit take_abandoned(int unsigned p, tb_tlp t);
      foreach (port[p].abandoned_q[i]) begin
        tb_tlp a = port[p].abandoned_q[i];
        bit same = a.dw.size() != 0;
        for (int k = 0; k < t.hdr_dws() && k < a.dw.size() && same; k++)
        if (a.dw[k] != t.dw[k]) same = 0;
        if (same) begin
          port[p].abandoned_q.delete(i);
          return 1;
        end
      end
      return 0;
    endfunction

    function void settle_reset_answer(tb_reset_np r);
      bit started = take_abandoned(r.port, r.req.tlp);
      if (started && r.answer.seen)
        $fatal(1, "[%0d] reset: %s was cut off in transmission at port %0d and also answered UR",
               cycle, r.req.tlp.describe(), r.port);
      if (started) r.answer.forbid = 1;
      else if (!r.discarded && !r.answer.seen) begin
        r.answer.optional   = 0;
        r.answer.head_cycle = cycle;
      end
      if (verbose) begin
        string outcome = "owes a UR";
        if (started) outcome = "was cut off, no answer";
        else if (r.discarded) outcome = "has no answer";
        $display("[%0d] model: %s at port %0d %s", cycle, r.req.tlp.describe(), r.port, outcome);
      end
    endfunction

    // Called every cycle: an outcome is settled once the port has shown its reset and holds no
    // TLP in transmission.
    function void resolve_resets();
      tb_reset_np open[$];
      foreach (cut[i]) begin
        tb_reset_np r = cut[i];
        tb_port_ctl c = port[r.port];
        if (c.in_reset || !c.fc_init_ready) r.reset_seen = 1;
        if (r.reset_seen && c.tx_current == null) settle_reset_answer(r);
        else open.push_back(r);
      end
      cut = open;
    endfunction

    function int unsigned reset_answers_open();
      return cut.size();
    endfunction

    // Every TLP taken completely at an ingress, in arrival order per port
    function void predict(tb_tlp t);
      int unsigned s = t.src;
      if (verbose && !dry) $display("[%0d] model: in at port %0d: %s", cycle, s, t.describe());
      foreach (overflowed[i]) begin
        if (overflowed[i] != t) continue;
        if (!dry) overflowed.delete(i);
        log_error(s, E_OVERFLOW, t);
        return;
      end
      if (malformed(t, s)) begin
        if (!dry && t.dw.size() != t.wire_dws()) note_failed(t, t.dw, cycle - 1);
        log_error(s, E_MALFORMED, t);
        return;
      end
      if (t.ep()) log_error(s, E_POISONED, t);
      if (t.is_mem() || t.is_io()) route_address(t);
      else if (t.is_cfg()) route_cfg(t);
      else if (t.is_cpl()) route_id(t);
      else route_msg(t);
    endfunction

    // REGISTER UPDATE WINDOW
    // Routing fields of every bridge: whole dwords, and the control half of command, I/O
    // base and Device Control, whose other half holds status bits that logging sets.
    function bit [31:0] routing_mask(int r);
      case (r)
        6, 8, 9, 10, 11, 12, 15, 17, 85: return 32'hffff_ffff;
        1, 7, 20: return 32'h0000_ffff;
        default: return 32'h0;
      endcase
    endfunction

    // Routing fields as they were before history entry k, or as they are for k past the end
    function void use_state(int k);
      use_regs((k < history.size()) ? history[k] : null);
    endfunction

    // Routing fields of a saved state, or the current ones for null
    function void use_regs(tb_reg_state state);
      int fields[$] = '{1, 6, 7, 8, 9, 10, 11, 12, 15, 17, 20, 85};
      for (int q = 0; q < NUM_PORTS; q++)
      foreach (fields[i]) begin
        int r = fields[i];
        bit [31:0] m = routing_mask(r);
        kept_fields[q][r] = bridge[q].regs[r];
        if (state != null)
          bridge[q].regs[r] = (bridge[q].regs[r] & ~m) | (state.regs[q][r] & m);
      end
    endfunction

    function void restore_state();
      for (int q = 0; q < NUM_PORTS; q++)
      foreach (kept_fields[q][r]) begin
        bit [31:0] m = routing_mask(r);
        bridge[q].regs[r] = (bridge[q].regs[r] & ~m) | (kept_fields[q][r] & m);
      end
    endfunction

    // A TLP entering a downstream port sees a configuration write when its first 256 bits
    // were complete CFG_SEEN_BOUND or more cycles after the write's beat, misses it when they were complete
    // before that beat, and may do either in between. Each register state it may have seen is
    // tried in a dry run. Outcomes that differ only in the egress become alternatives, and any
    // other disagreement makes the test itself ambiguous.
    function void predict_checked(tb_tlp t);
      int seen_min;
      int seen_max;
      string outcome[$];
      int egress[$];
      bit forwards_only = 1;
      bit same = 1;
      if (t.src == 0) begin
        predict(t);
        return;
      end
      if (!dry && room_wait[t.src]) begin
        room_q.push_back(t);
        return;
      end
      seen_min = history.size();
      seen_max = history.size();
      for (int i = history.size() - 1; i >= 0; i--) begin
        if (history[i].write_cycle + CFG_SEEN_BOUND > t.head_cycle) seen_min = i;
        if (history[i].write_cycle > t.head_cycle) seen_max = i;
      end
      if (seen_min == seen_max) begin
        use_state(seen_max);
        predict(t);
        restore_state();
        return;
      end
      dry = 1;
      for (int k = seen_min; k <= seen_max; k++) begin
        dry_predict(t, k);
        outcome.push_back(dry_outcome);
        if (dry_other || dry_egress.size() != 1) forwards_only = 0;
        else egress.push_back(dry_egress[0]);
        if (dry_outcome != outcome[0]) same = 0;
      end
      dry = 0;
      if (same) begin
        use_state(seen_max);
        predict(t);
        restore_state();
        return;
      end
      if (!forwards_only) begin
        foreach (outcome[i]) $display("  outcome %0d:%s", i, outcome[i]);
        $fatal(
            1,
            "[%0d] testbench: port %0d TLP decoded inside a register update window: %s",
            cycle,
            t.src,
            t.describe()
        );
      end
      begin
        int unsigned taken = expect_alternatives(t, egress);
        if (verbose) $display("[%0d] model: %s may take %0d egresses", cycle, t.describe(), taken);
        alt_next++;
      end
    endfunction

    // One dry run of t with the routing fields before history entry k
    function void dry_predict(tb_tlp t, int k);
      dry_outcome = "";
      dry_other = 0;
      dry_egress.delete();
      use_state(k);
      predict(t);
      restore_state();
    endfunction

    // t may leave at any one of these egresses, as alternatives of group alt_next. Returns
    // how many egresses that makes.
    function int unsigned expect_alternatives(tb_tlp t, int egress[$]);
      bit taken[int];
      foreach (egress[i]) begin
        tb_expect e;
        if (taken.exists(egress[i])) continue;
        taken[egress[i]] = 1;
        e = expect_tlp(t.copy(), egress[i], t.src, t, 0);
        e.optional = 1;
        e.alt_group = alt_next;
      end
      return taken.size();
    endfunction

    // WAIT FOR BUFFER ROOM
    // A TLP that waits ahead of routing for buffer room is decoded when the wait ends, so it
    // may see any register state from the one its take could see to the one at the end of the
    // wait. A test sets room_wait while the port's buffer is full and calls end_room_wait just
    // before it frees the buffer. Outcomes that differ in the egress become alternatives. One
    // outcome that forwards nothing and only logs (a posted request) is taken by settle_late
    // if no alternative has left by then.
    function void end_room_wait(int unsigned s);
      tb_tlp keep[$];
      room_wait[s] = 0;
      foreach (room_q[i]) begin
        if (room_q[i].src == s) predict_late(room_q[i]);
        else keep.push_back(room_q[i]);
      end
      room_q = keep;
    endfunction

    function void predict_late(tb_tlp t);
      int first = history.size();
      int other = -1;
      bit same = 1;
      string outcome[$];
      int egress[$];
      int unsigned taken;
      tb_late late;
      for (int i = history.size() - 1; i >= 0; i--)
      if (history[i].write_cycle + CFG_SEEN_BOUND > t.head_cycle) first = i;
      dry = 1;
      for (int k = first; k <= history.size(); k++) begin
        dry_predict(t, k);
        outcome.push_back(dry_outcome);
        if (dry_outcome != outcome[0]) same = 0;
        if (!dry_other && dry_egress.size() == 1) egress.push_back(dry_egress[0]);
        else if (dry_other && dry_egress.size() == 0 &&
                 (other < 0 || dry_outcome == outcome[other - first]))
          other = k;
        else begin
          dry = 0;
          foreach (outcome[i]) $display("  outcome %0d:%s", i, outcome[i]);
          $fatal(1, "[%0d] testbench: outcomes of %s after a wait for buffer room not supported",
                 cycle, t.describe());
        end
      end
      dry = 0;
      if (same) begin
        predict(t);
        return;
      end
      taken = expect_alternatives(t, egress);
      if (other >= 0) begin
        late = new();
        late.tlp = t;
        late.alt_group = alt_next;
        late.regs = (other < history.size()) ? history[other] : current_regs();
        late_q.push_back(late);
      end
      if (verbose)
        $display("[%0d] model: %s may take %0d egresses%s", cycle, t.describe(), taken,
                 (other >= 0) ? " or be ended at ingress" : "");
      alt_next++;
    endfunction

    function tb_reg_state current_regs();
      tb_reg_state state = new();
      state.write_cycle = cycle;
      for (int q = 0; q < NUM_PORTS; q++) state.regs[q] = bridge[q].regs;
      return state;
    endfunction

    // Late TLPs none of whose alternatives has left take their other outcome now. Returns how
    // many did.
    function int unsigned settle_late();
      int unsigned ended = 0;
      foreach (late_q[i]) begin
        tb_late late = late_q[i];
        if (alt_done.exists(late.alt_group)) continue;
        alt_done[late.alt_group] = 1;
        for (int q = 0; q < NUM_PORTS; q++) begin
          tb_expect keep[$];
          foreach (pend[q][k])
          if (pend[q][k].alt_group != late.alt_group) keep.push_back(pend[q][k]);
          pend[q] = keep;
        end
        use_regs(late.regs);
        predict(late.tlp);
        restore_state();
        ended++;
      end
      late_q.delete();
      return ended;
    endfunction

    // POISONED ENDS
    // Header dwords of a TLP that failed at ingress, as the switch received them
    function void note_failed(tb_tlp t, bit [31:0] sent[$], longint unsigned when);
      tb_tlp f = new();
      f.dw = sent;
      f.src = t.src;
      failed.push_back(f);
      failed_cycle.push_back(when);
      failed_out.push_back('0);
    endfunction

    // A TLP ended with tx_poison must be a failed one, at most once per egress, and this egress
    // must have offered its first beat by the third cycle after the failing beat was taken.
    // Type bit 0 may differ after a Type 1 conversion, and EP is not compared.
    function void observe_poisoned(int unsigned egress, tb_tlp t, longint unsigned first_cycle);
      int late = -1;
      foreach (failed[i]) begin
        bit same = (failed[i].dw.size() >= 3 && t.dw.size() >= 3);
        for (int k = 0; k < 4 && same; k++) begin
          bit [31:0] m = (k == 0) ? 32'hfeff_bfff : 32'hffff_ffff;
          if (k >= failed[i].hdr_dws() || k >= t.dw.size() || k >= failed[i].dw.size()) break;
          if (((failed[i].dw[k] ^ t.dw[k]) & m) != 0) same = 0;
        end
        if (!same || failed_out[i][egress] || failed[i].src == egress) continue;
        if (first_cycle > failed_cycle[i] + FAILED_START_BOUND) begin
          late = i;
          continue;
        end
        failed_out[i][egress] = 1;
        if (verbose) $display("[%0d] model: port %0d poisoned %s", cycle, egress, t.describe());
        return;
      end
      $display("  dwords:%s", t.dump());
      if (late >= 0)
        $fatal(1, "[%0d] poison: port %0d started %s %0d cycles after it failed at ingress", cycle,
               egress, t.describe(), first_cycle - failed_cycle[late]);
      $fatal(1, "[%0d] poison: port %0d ended %s with tx_poison, and no TLP failed for it", cycle,
             egress, t.describe());
    endfunction

    // ORDERING
    // True when a later TLP x may pass an earlier TLP y from the same source to one egress.
    function bit may_pass(tb_expect x, tb_expect y);
      if (y.behind_only) return !(x.behind_only && same_wire(x, y));
      case (x.cls)
        TB_P: return y.cls != TB_P;
        TB_NP: begin
          if (y.cls != TB_P) return 1;
          return x.ido && (x.order_id != y.order_id);
        end
        default: begin
          if (y.cls == TB_NP) return 1;
          if (y.cls == TB_CPL) return 0;
          if (x.ro) return 1;
          return x.ido && (y.order_id != x.order_id);
        end
      endcase
    endfunction

    // Two changes of one upstream INTx wire keep their order.
    function bit same_wire(tb_expect x, tb_expect y);
      bit [7:0] cx = x.tlp.msg_code();
      bit [7:0] cy = y.tlp.msg_code();
      if (!x.tlp.is_msg() || !y.tlp.is_msg()) return 0;
      if (!(cx inside {[CODE_ASSERT_INTA : CODE_DEASSERT_INTA + 3]})) return 0;
      if (!(cy inside {[CODE_ASSERT_INTA : CODE_DEASSERT_INTA + 3]})) return 0;
      return cx[1:0] == cy[1:0];
    endfunction

    function bit left_before(int unsigned egress, int index, tb_expect a);
      if (a.optional) return 1;
      for (int i = 0; i < index; i++) if (pend[egress][i] == a) return 0;
      return 1;
    endfunction

    function bit tlp_match(tb_expect e, tb_tlp t);
      if (e.tlp.dw.size() != t.dw.size()) return 0;
      foreach (t.dw[i]) begin
        bit [31:0] m = (i < e.mask.size()) ? e.mask[i] : 32'hffff_ffff;
        if (((e.tlp.dw[i] ^ t.dw[i]) & m) != 0) return 0;
      end
      return 1;
    endfunction

    function bit order_ok(int unsigned egress, int index);
      tb_expect x = pend[egress][index];
      foreach (x.after[k]) if (!left_before(egress, index, x.after[k])) return 0;
      if (x.src == GEN_SRC) return 1;
      for (int i = 0; i < index; i++) begin
        tb_expect y = pend[egress][i];
        if (y.src == x.src && !y.optional && !may_pass(x, y)) return 0;
      end
      return 1;
    endfunction

    // A TLP seen complete at an egress, first beat offered at first_cycle
    function void observe(int unsigned egress, tb_tlp t, longint unsigned first_cycle,
                          bit uncontended);
      int found = -1;
      int found_bad_order = -1;
      tb_expect e;
      if (keep_sent[egress]) sent[egress].push_back(t);
      foreach (pend[egress][i]) begin
        if (tlp_match(pend[egress][i], t)) begin
          if (order_ok(egress, i)) begin
            found = i;
            break;
          end else if (found_bad_order < 0) found_bad_order = i;
        end
      end
      // an optional TLP identical to a required one is kept for the case that only one leaves
      if (found >= 0 && pend[egress][found].optional) begin
        for (int i = found + 1; i < pend[egress].size(); i++) begin
          tb_expect x = pend[egress][found];
          tb_expect y = pend[egress][i];
          bit same = !y.optional && (y.src == x.src || (x.behind_only && y.behind_only)) &&
              y.tlp.dw == x.tlp.dw;
          if (same && order_ok(egress, i)) begin
            found = i;
            break;
          end
        end
      end
      if (found < 0 && found_bad_order >= 0) begin
        e = pend[egress][found_bad_order];
        for (int i = 0; i < found_bad_order; i++) begin
          tb_expect y = pend[egress][i];
          if (y.src == e.src && !y.optional && !may_pass(e, y))
            $display("  passed earlier: %s", y.tlp.describe());
        end
        foreach (e.after[k])
        if (!left_before(egress, found_bad_order, e.after[k]))
          $display("  passed earlier (port %0d): %s", e.after[k].src, e.after[k].tlp.describe());
        $fatal(1, "[%0d] ordering: port %0d sent %s from port %0d ahead of an earlier TLP", cycle,
               egress, t.describe(), e.src);
      end
      if (found < 0 && egress == 0 && msi_late(t)) return;
      if (found < 0) begin
        foreach (stale[egress][i])
        if (tlp_match(stale[egress][i], t))
          $fatal(1, "[%0d] reset: port %0d sent %s, queued for it before its reset", cycle, egress,
                 t.describe());
        $display("  dwords:%s", t.dump());
        foreach (pend[egress][i])
        $display("  pending: %s:%s", pend[egress][i].tlp.describe(), pend[egress][i].tlp.dump());
        $fatal(1, "[%0d] scoreboard: unexpected TLP at port %0d: %s", cycle, egress, t.describe());
      end
      e = pend[egress][found];
      pend[egress].delete(found);
      matched++;
      e.seen = 1;
      if (egress != 0 && e == copy_unsure[egress]) begin
        if (ack_pending) ack_owed[egress] = 1;
        copy_unsure[egress] = null;
      end
      if (e.forbid)
        $fatal(1, "[%0d] reset: port %0d sent %s for a request cut off in transmission", cycle,
               egress, t.describe());
      if (e.alt_group >= 0) begin
        alt_done[e.alt_group] = 1;
        for (int q = 0; q < NUM_PORTS; q++) begin
          tb_expect keep[$];
          foreach (pend[q][i]) if (pend[q][i].alt_group != e.alt_group) keep.push_back(pend[q][i]);
          pend[q] = keep;
        end
      end

      // An MRdLk from port 0 locks its egress to port 0 until an Unlock passes it. What the
      // switch builds for the locked port waits for the Unlock too.
      if (egress != 0) begin
        if (locked[egress] && e.src == GEN_SRC)
          $fatal(1, "[%0d] lock: port %0d sent %s, built by the switch, while locked", cycle,
                 egress, t.describe());
        if (locked[egress] && e.src != 0 && e.src != GEN_SRC)
          $fatal(1, "[%0d] lock: port %0d sent %s from port %0d while locked", cycle, egress,
                 t.describe(), e.src);
        if (e.src == 0 && t.kind() == K_MRDLK) locked[egress] = 1;
        if (e.src == 0 && t.is_msg() && t.msg_route() == ROUTE_BCAST && t.msg_code() == 8'h00)
          locked[egress] = 0;
      end
      if (e.src != GEN_SRC && !e.behind_only) begin
        longint unsigned latency = first_cycle - e.sop_cycle;
        if (uncontended) begin
          lat_count++;
          lat_sum += latency;
          if (latency > lat_max) lat_max = latency;
          if (latency < lat_min) lat_min = latency;
          if (lat_limit != 0 && latency > lat_limit) begin
            lat_over++;
            $display("[%0d] latency: %0d cycles from port %0d to port %0d for %s", cycle, latency,
                     e.src, egress, t.describe());
          end
        end
      end
      if (verbose) $display("[%0d] scoreboard: port %0d matched %s", cycle, egress, t.describe());
    endfunction

    function int unsigned pending_count(int unsigned egress, bit with_optional);
      int unsigned n = 0;
      foreach (pend[egress][i]) begin
        tb_expect e = pend[egress][i];
        if (with_optional || !e.optional || (e.alt_group >= 0 && !alt_done.exists(e.alt_group)))
          n++;
      end
      return n;
    endfunction

    // A held TLP whose first 256 bits entered more than the exit bound ago
    // A TLP that met an outstanding request may see the state entered first, and then the port
    // leaves it at once, which is taken as within four cycles of the entry.
    // A TLP held ahead of routing counts from the routing bound the test gives.
    function tb_expect wake_overdue(int unsigned egress);
      longint unsigned entry_limit = port[egress].low_since + 4;
      foreach (pend[egress][i]) begin
        tb_expect e = pend[egress][i];
        longint unsigned from = e.head_cycle;
        if (e.src < MAX_PORTS && route_wait[e.src]) begin
          if (route_bound[e.src] == 0) continue;
          if (route_bound[e.src] > from) from = route_bound[e.src];
        end
        if (!e.optional && cycle > from + EXIT_BOUND && cycle > entry_limit) return e;
      end
      return null;
    endfunction

    // Every request dropped by a port reset has its outcome: cut off in transmission with no
    // answer, or exactly one UR, unless its own port reset first.
    function void check_reset_answers();
      foreach (cut[i]) begin
        tb_reset_np r = cut[i];
        bit started = take_abandoned(r.port, r.req.tlp);
        if (!started && !r.discarded && !r.answer.seen)
          $fatal(1, "[%0d] reset: %s queued for port %0d got no UR completion", cycle,
                 r.req.tlp.describe(), r.port);
        if (started && r.answer.seen)
          $fatal(1, "[%0d] reset: %s was cut off in transmission at port %0d and also answered UR",
                 cycle, r.req.tlp.describe(), r.port);
      end
      cut.delete();
      for (int p = 0; p < NUM_PORTS; p++) port[p].abandoned_q.delete();
    endfunction

    function void drop_optional();
      check_reset_answers();
      for (int p = 0; p < NUM_PORTS; p++)
      foreach (pend[p][i])
      if (pend[p][i].alt_group >= 0 && !alt_done.exists(pend[p][i].alt_group))
        $fatal(1, "[%0d] scoreboard: %s (src %0d) left at none of its egresses", cycle,
               pend[p][i].tlp.describe(), pend[p][i].src);
      for (int p = 0; p < NUM_PORTS; p++) begin
        tb_expect keep[$];
        foreach (pend[p][i]) if (!pend[p][i].optional) keep.push_back(pend[p][i]);
        pend[p] = keep;
      end
    endfunction

    function void report_lost();
      int unsigned lost = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (pend[p][i]) begin
          if (!pend[p][i].optional) begin
            lost++;
            if (lost <= 10)
              $display(
                  "  lost at port %0d: %s (src %0d)", p, pend[p][i].tlp.describe(), pend[p][i].src
              );
          end
        end
      end
      if (lost != 0)
        $fatal(1, "[%0d] scoreboard: %0d expected TLPs never left the switch", cycle, lost);
    endfunction
  endclass

endpackage
