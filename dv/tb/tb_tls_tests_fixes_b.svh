    // TRANSMIT TAILS, WITHDRAWN MSI, RESETS BELOW AND AFTER A WHOLE-SWITCH RESET, RUN LENGTHS

    // Dwords of the bridge registers these tests touch
    localparam int unsigned COMMAND_DW = 1;
    localparam int unsigned BRIDGE_CONTROL_DW = 15;
    localparam int unsigned POWER_STATE_DW = 17;
    localparam int unsigned SLOT_DW = 24;
    localparam int unsigned MSI_CONTROL_DW = 33;
    localparam int unsigned MSI_ADDRESS_DW = 34;
    localparam int unsigned MSI_UPPER_DW = 35;
    localparam int unsigned MSI_DATA_DW = 36;
    localparam int unsigned AER_STATUS_DW = 65;  // first of the ten sticky AER dwords
    localparam int unsigned AER_MASK_DW = 66;
    localparam int unsigned AER_POINTER_DW = 70;
    localparam int unsigned AER_LOG_DW = 71;
    localparam int unsigned WEIGHTS_DW = 83;
    localparam bit [31:0] AER_IMPLEMENTED = 32'h0037_9000;
    localparam bit [31:0] SECONDARY_RESET = 32'h0040_0000;

    // First beat after a whole-switch reset, in clock edges up to the one at which the port takes
    // the beat, counting the first edge at which the condition is gone as the first (interface
    // specification, Resets)
    localparam int unsigned OPEN_UP_AFTER_RST = 7;
    localparam int unsigned OPEN_DOWN_AFTER_RST = 8;
    localparam int unsigned OPEN_UP_AFTER_LINK = 5;
    localparam int unsigned OPEN_DOWN_AFTER_LINK = 6;

    // Partner credits chosen before the links train
    function void fixes_b_pre_reset();
      case (test_name)
        "msi_withdraw": model.port[0].set_partner_credits(4, 64, 4, 4, 8, 128);
        default: ;
      endcase
    endfunction

    // TAIL OF A TLP CUT BY A DOWNSTREAM LINK DROP
    // A write from port 0 stalls at port e's DLL under one of its first four beats, then the
    // link drops for a few cycles and comes back in L0 with tx_ready high. The port checks in
    // every cycle that nothing is offered while it is closed and that every TLP starts with
    // tx_sop, and the model that nothing of the cut write reaches the new device.
    task drop_tail_round(int unsigned e, int unsigned beat, int unsigned stall, int unsigned down);
      int unsigned len = (MPS_BYTES / 4 < 64) ? MPS_BYTES / 4 : 64;
      int unsigned waited = 0;
      int unsigned low = 0;
      bit [31:0] payload[$];
      tb_tlp t;
      string what = $sformatf("%s: stall under beat %0d for %0d, link down %0d", test_name, beat,
                              stall, down);

      for (int k = 0; k < len; k++) payload.push_back(random_dw());
      model.port[e].tx_stop_beat = beat;
      t = make_mem(1, bar0[e] + 64'h1_0000 + 64'h400 * rand_range(0, 63), len, 4'hf, 4'hf, ROOT_ID,
                   0, payload);
      model.port[0].send(t);

      // the beat waits at the DLL
      while (!(model.port[e].tx_waiting && model.port[e].tx_beats == beat - 1)) begin
        if (waited++ > 2000) $fatal(1, "[%0d] %s: the beat was never offered", cycle, what);
        @(tick);
      end
      wait_cycles(stall - 1);
      if (!model.port[e].tx_waiting || model.port[e].tx_beats != beat - 1)
        $fatal(1, "[%0d] %s: case not reached, the beat no longer waits", cycle, what);

      // down for the given cycles, then L0 with tx_ready high
      model.port[e].link_enable = 0;
      fork
        catch_resets(MAX_PORTS'(1) << e);
        begin
          for (int k = 1; k <= down; k++) begin
            @(tick);
            if (k > 1 && !model.port[e].link_up) low++;
          end
          env.ep[e].reset();
          model.port[e].tx_stop_beat = 0;
          model.port[e].link_enable = 1;
          @(tick);
          if (!model.port[e].link_up) low++;
          @(tick);
          if (low != down || !model.port[e].link_up)
            $fatal(1, "[%0d] %s: testbench kept the link down %0d cycles", cycle, what, low);
        end
      join

      // a new write reaches the new device whole
      wait_ports_ready(MAX_PORTS'(1) << e, what);
      mem_write(0, ROOT_ID, bar0[e] + 64'h2_0000 + 64'h100 * down, 4 * rand_range(1, 16));
      wait_outcomes();
      drain();
    endtask

    task test_reset_drop_tail();
      int unsigned e = NUM_DSP;
      enumerate();
      settle();
      model.port[e].quick_train = 1;
      for (int beat = 1; beat <= 4; beat++)
      for (int stall = 1; stall <= 3; stall++)
      for (int down = 1; down <= 12; down++) drop_tail_round(e, beat, stall, down);
      model.port[e].quick_train = 0;
      $display("%s: 144 link drops at port %0d under a stalled beat, no fragment sent", test_name,
               e);
    endtask

    // MSI WITHDRAWN WHEN ITS ENABLES FALL
    // Bridge 1's slot event waits with its MSI enabled while port 0's partner keeps its posted
    // credits. Then one of its terms is cleared, or the upstream bridge sets Secondary Bus
    // Reset, before the credits return. No memory write with a bridge's ID may reach port 0.
    typedef enum int {
      WITHDRAW_MSI_ENABLE,
      WITHDRAW_BUS_MASTER,
      WITHDRAW_D3HOT,
      WITHDRAW_ENABLE_ADDRESS,
      WITHDRAW_UPSTREAM_SBR
    } withdraw_e;

    function bit msi_waiting(int unsigned p);
      foreach (model.pend[0][i]) begin
        tb_expect e = model.pend[0][i];
        if (e.src == GEN_SRC && e.tlp.kind() == K_MWR && e.tlp.requester_id() == model.bridge_id(p))
          return 1;
      end
      return 0;
    endfunction

    // Memory writes sent at port 0 with the ID of a downstream bridge, from entry first of the log
    function int unsigned bridge_writes(int unsigned first);
      int unsigned n = 0;
      for (int i = first; i < model.sent[0].size(); i++) begin
        tb_tlp t = model.sent[0][i];
        if (t.kind() != K_MWR) continue;
        for (int q = 1; q < NUM_PORTS; q++) if (t.requester_id() == bridge_rid(q)) n++;
      end
      return n;
    endfunction

    task msi_withdraw_round(withdraw_e how);
      int unsigned p = 1;
      int unsigned filler = 2;
      int unsigned first;
      bit [63:0] addr = 64'hfee0_0000;
      bit [31:0] value;
      bit [31:0] control;
      longint unsigned msis;
      string what = $sformatf("%s: %s", test_name, how.name());

      // the slot event pending, with MSI Enable still clear
      bridge_wr(p, SLOT_DW, 32'h0100_0000);
      bridge_wr(p, MSI_CONTROL_DW, 32'h0000_0000, 4'b0100);
      bridge_wr(p, MSI_ADDRESS_DW, addr[31:0]);
      bridge_wr(p, MSI_UPPER_DW, addr[63:32]);
      bridge_wr(p, MSI_DATA_DW, {16'h0, 16'(random_dw())});
      bridge_wr(p, SLOT_DW, 32'h0000_1020);
      toggle_link(p);
      enumerate();
      settle();
      bridge_rd(p, SLOT_DW, value);
      if (!value[24]) $fatal(1, "[%0d] %s: Data Link Layer State Changed not set", cycle, what);

      // port 0's partner keeps its four posted credits once writes from another port use them
      model.port[0].hold_until = cycle + 64'd100_000_000;
      for (int w = 0; w < 4; w++)
      mem_write(filler, agent_rid(filler), HOST_LOW + 64'h2_0000 + 64'h100 * w, 64);
      wait_cycles(200);
      if (pending_posted(0) != 0)
        $fatal(1, "[%0d] %s: the writes did not use port 0's credits", cycle, what);

      // MSI Enable last: the MSI is requested and waits
      for (int b = 0; b < 4; b++) begin
        root.mem.bytes[addr+b] = 8'h5a;
        root.mem.bytes[64'h0+b] = 8'h5a;
      end
      first = model.sent[0].size();
      msis = model.msis;
      bridge_wr(p, MSI_CONTROL_DW, 32'h0001_0000, 4'b0100);
      wait_cycles(50);
      if (model.msis != msis + 1 || !msi_waiting(p))
        $fatal(1, "[%0d] %s: case not reached, no MSI waits (%0d requested)", cycle, what,
               model.msis - msis);

      // the AND falls while the MSI waits
      case (how)
        WITHDRAW_MSI_ENABLE: bridge_wr(p, MSI_CONTROL_DW, 32'h0000_0000, 4'b0100);
        WITHDRAW_BUS_MASTER: bridge_wr(p, COMMAND_DW, 32'h0000_0003);
        WITHDRAW_D3HOT: bridge_wr(p, POWER_STATE_DW, 32'h0000_0003);
        WITHDRAW_ENABLE_ADDRESS: begin
          bridge_wr(p, MSI_CONTROL_DW, 32'h0000_0000, 4'b0100);
          bridge_wr(p, MSI_ADDRESS_DW, 32'h0);
        end
        default: begin
          bridge_rd(0, BRIDGE_CONTROL_DW, control);
          fork
            catch_resets(downstream_ports());
            bridge_wr(0, BRIDGE_CONTROL_DW, control | SECONDARY_RESET);
          join
          wait_cycles(20);
          bridge_wr(0, BRIDGE_CONTROL_DW, control);
        end
      endcase
      wait_cycles(50);
      if (msi_waiting(p)) $fatal(1, "[%0d] %s: the model still expects the MSI", cycle, what);
      if (bridge_writes(first) != 0)
        $fatal(1, "[%0d] %s: an MSI left without posted credits", cycle, what);

      // the credits return, and no MSI may follow
      model.port[0].hold_until = 0;
      quiet();
      wait_cycles(200);
      quiet();
      if (bridge_writes(first) != 0 || root.mem.read_byte(addr) != 8'h5a ||
          root.mem.read_byte(64'h0) != 8'h5a)
        $fatal(1, "[%0d] %s: %0d memory writes with a bridge's ID reached port 0", cycle, what,
               bridge_writes(first));
      $display("[%0d] %s: the waiting MSI was withdrawn", cycle, what);

      // back to a clean slot and the enumeration's enables
      if (how == WITHDRAW_UPSTREAM_SBR) begin
        bring_back(downstream_ports());
      end else begin
        bridge_wr(p, SLOT_DW, 32'h0100_0000);
        bridge_wr(p, MSI_CONTROL_DW, 32'h0000_0000, 4'b0100);
        bridge_wr(p, POWER_STATE_DW, 32'h0000_0000);
        bridge_wr(p, COMMAND_DW, 32'h0000_0007);
        quiet();
      end
    endtask

    task test_msi_withdraw();
      enumerate();
      settle();
      model.keep_sent[0] = 1;
      for (int k = 0; k <= int'(WITHDRAW_UPSTREAM_SBR); k++) msi_withdraw_round(withdraw_e'(k));
      model.keep_sent[0] = 0;
    endtask

    // HOT RESET BELOW AN UPSTREAM LINK DROP
    // The switch is idle with every downstream link up, and the upstream link is down for a
    // number of cycles. Every downstream port must show hot_reset_out before it opens again,
    // and within 40 cycles of the link's return.
    task up_hot_below_round(int unsigned down);
      bit seen[MAX_PORTS];
      bit closed[MAX_PORTS];
      string what = $sformatf("%s: upstream link down %0d cycles", test_name, down);
      drain();
      for (int p = 0; p < MAX_PORTS; p++) begin
        seen[p]   = 0;
        closed[p] = 0;
      end

      model.port[0].link_enable = 0;
      for (int k = 1; k <= down + 40; k++) begin
        @(tick);
        if (k == 1) begin
          for (int p = 0; p < NUM_PORTS; p++) forget_port(p);
          model.reset_switch(0);
        end
        if (k == down) model.port[0].link_enable = 1;
        for (int p = 1; p < NUM_PORTS; p++) begin
          if (model.port[p].hot_reset_out) seen[p] = 1;
          if (!model.port[p].fc_init_ready) closed[p] = 1;
          if (closed[p] && model.port[p].fc_init_ready && !seen[p])
            $fatal(1, "[%0d] %s: port %0d opened again without hot_reset_out", cycle, what, p);
        end
      end
      for (int p = 1; p < NUM_PORTS; p++)
      if (!seen[p])
        $fatal(1, "[%0d] %s: hot_reset_out of port %0d stayed low until %s", cycle, what, p,
               "40 cycles after the link returned");

      // the devices below were reset, and the switch comes back with traffic both ways
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].reset();
      wait_ready(4000);
      test_smoke();
      drain();
      enumerate();
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        mem_write(0, ROOT_ID, bar0[p] + 64'h5000 + 64'h100 * down, 64);
        mem_read(p, env.ep[p].req, HOST_LOW + 64'h1_0000 * p + 64'h5000, 32, 1, 0);
      end
      for (int p = 1; p < NUM_PORTS; p++) wait_reads(env.ep[p].req);
      $display("[%0d] %s: hot_reset_out seen at every downstream port", cycle, what);
    endtask

    task test_reset_up_hot_below();
      enumerate();
      settle();
      model.port[0].quick_train = 1;
      for (int down = 1; down <= 20; down++) up_hot_below_round(down);
      model.port[0].quick_train = 0;
    endtask

    // STICKY AER REGISTERS ACROSS A WHOLE-SWITCH RESET
    // Hot reset or an upstream link drop lands from one cycle before to 20 cycles after the
    // last beat of a malformed write (4 KB crossing) at a downstream port or at port 0, or of a
    // configuration write to the Uncorrectable Error Mask. After the reset the sticky dwords
    // must show either nothing of it, or the status bit with First Error Pointer naming it and
    // the header log holding the write's header, and the mask either its old or its new value.
    typedef enum int {
      TEAR_DOWN_ERROR,
      TEAR_UP_ERROR,
      TEAR_MASK
    } tear_kind_e;

    typedef enum int {
      TEAR_HOT_RESET,
      TEAR_LINK_DOWN
    } tear_cause_e;

    int unsigned tear_old[2][3];  // rounds that kept the old content
    int unsigned tear_new[2][3];  // rounds that show the new content

    task tear_condition(tear_cause_e cause, bit on);
      if (cause == TEAR_HOT_RESET) model.port[0].hot_reset_drive = on;
      else model.port[0].link_enable = !on;
    endtask

    // A write crossing a 4 KB boundary that takes four beats at port s
    function tb_tlp tear_write(int unsigned s);
      int unsigned len = (s == 0) ? 24 : 10;
      bit [63:0] page = (s == 0) ? bar0[1] : HOST_LOW + 64'h1_0000 * s;
      bit [63:0] addr = page + 64'h1000 * rand_range(1, 8) - 4 * rand_range(1, len - 1);
      bit [31:0] payload[$];
      for (int k = 0; k < len; k++) payload.push_back(random_dw());
      return make_mem(1, addr, len, 4'hf, 4'hf, agent_rid(s), 0, payload);
    endfunction

    task tear_round(tear_cause_e cause, tear_kind_e kind, int offset);
      int unsigned s = (kind == TEAR_DOWN_ERROR) ? rand_range(1, NUM_DSP) : 0;
      int unsigned b = (kind == TEAR_MASK) ? rand_range(0, NUM_DSP) : s;
      int unsigned beats = (kind == TEAR_MASK) ? 1 : 4;
      bit [31:0] earlier[10];
      bit [31:0] later[10];
      bit [31:0] old_mask = random_dw() & AER_IMPLEMENTED;
      bit [31:0] new_mask = ~old_mask & AER_IMPLEMENTED;
      bit [31:0] others = '0;
      longint last_edge;
      longint drop_edge;
      longint unsigned in_before;
      int unsigned waited = 0;
      bit is_new;
      tb_tlp t;
      string what = $sformatf("%s: %s at offset %0d, %s at bridge %0d", test_name, cause.name(),
                              offset, kind.name(), b);

      // status clear, the mask known
      bridge_wr(b, AER_STATUS_DW, 32'hffff_ffff);
      bridge_wr(b, AER_MASK_DW, (kind == TEAR_MASK) ? old_mask : 32'h0);
      for (int r = 0; r < 10; r++) bridge_rd(b, AER_STATUS_DW + r, earlier[r]);
      wait_cycles(10);

      // the write, and the edge of its last beat
      in_before = model.port[s].tlps_in;
      if (kind == TEAR_MASK) begin
        int unsigned tag;
        get_tag(root.req, tag);
        t = make_cfg(1, b != 0, (b == 0) ? up_target() : dn_target(b), AER_MASK_DW, 4'hf, ROOT_ID,
                     10'(tag), byte_swap(new_mask));
        model.port[0].send(t);
        last_edge = longint'(cycle) + 1;
      end else begin
        t = tear_write(s);
        model.port[s].send(t);
        while (t.sop_cycle == 0) begin
          if (waited++ > 2000) $fatal(1, "[%0d] %s: the write was never taken", cycle, what);
          @(tick);
        end
        last_edge = longint'(t.sop_cycle) + beats - 1;
      end

      // the condition appears right after the edge last_edge + offset
      drop_edge = last_edge + longint'(offset);
      while (longint'(cycle) < drop_edge) @(tick);
      if (longint'(cycle) != drop_edge)
        $fatal(1, "[%0d] %s: case not reached, the last beat was taken early", cycle, what);
      tear_condition(cause, 1);
      @(tick);
      if (offset >= 0 && model.port[s].tlps_in != in_before + 1)
        $fatal(1, "[%0d] %s: case not reached, the last beat was not taken at %0d", cycle, what,
               last_edge);
      if (offset < 0 && model.port[s].tlps_in != in_before)
        $fatal(1, "[%0d] %s: case not reached, the write was taken before the reset", cycle, what);
      for (int p = 0; p < NUM_PORTS; p++) forget_port(p);
      model.reset_switch(0);
      for (int r = 0; r < 10; r++) model.forget_sticky(b, AER_STATUS_DW + r);
      wait_cycles(rand_range(8, 16));
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].reset();
      tear_condition(cause, 0);
      wait_ready(4000);
      open_switch_bus();

      // one of the two contents, whole
      for (int r = 0; r < 10; r++) begin
        bridge_rd(b, AER_STATUS_DW + r, later[r]);
        model.adopt_sticky(b, AER_STATUS_DW + r, later[r]);
      end
      if (kind == TEAR_MASK) begin
        is_new = later[1] == new_mask;
        if (later[1] != old_mask && !is_new)
          $fatal(1, "[%0d] %s: mask %08h, neither the old %08h nor the new %08h", cycle, what,
                 later[1], old_mask, new_mask);
        for (int r = 0; r < 10; r++)
        if (r != 1 && later[r] != earlier[r])
          $fatal(1, "[%0d] %s: sticky dword %0d changed from %08h to %08h", cycle, what,
                 AER_STATUS_DW + r, earlier[r], later[r]);
      end else begin
        is_new = later[0][18];
        others = later[0] & ~(32'h1 << 18);
        if (others != 0)
          $fatal(1, "[%0d] %s: status %08h shows another error", cycle, what, later[0]);
        if (later[1] != 32'h0)
          $fatal(1, "[%0d] %s: mask %08h changed", cycle, what, later[1]);
        for (int r = 5; r < 10; r++) begin
          bit [31:0] want = earlier[r];
          if (is_new) want = (r == 5) ? 32'd18 : t.dw[r-6];
          if (r == 5) begin
            if (later[r][4:0] != want[4:0])
              $fatal(1, "[%0d] %s: status %08h with First Error Pointer %0d, expected %0d",
                     cycle, what, later[0], later[r][4:0], want[4:0]);
          end else if (later[r] != want) begin
            $fatal(1, "[%0d] %s: status %08h with header log dword %0d %08h, expected %08h",
                   cycle, what, later[0], r - 6, later[r], want);
          end
        end
      end
      if (is_new) tear_new[cause][kind]++;
      else tear_old[cause][kind]++;
    endtask

    task test_reset_aer_tear();
      open_switch_bus();
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < 3; k++) begin
          tear_cause_e cause = tear_cause_e'(c);
          tear_kind_e kind = tear_kind_e'(k);
          tear_old[c][k] = 0;
          tear_new[c][k] = 0;
          for (int offset = -1; offset <= 20; offset++) tear_round(cause, kind, offset);
          $display("%s: %s, %s: %0d rounds kept the old content, %0d show the new", test_name,
                   cause.name(), kind.name(), tear_old[c][k], tear_new[c][k]);
          if (tear_old[c][k] == 0 || tear_new[c][k] == 0)
            $fatal(1, "%s: case not reached, the sweep of %s did not cross the update", test_name,
                   kind.name());
        end
      end
      enumerate();
      settle();
      traffic_after_reset(1, NUM_DSP);
    endtask

    // FIRST BEAT AFTER A WHOLE-SWITCH RESET
    // Each port holds a beat on rx_valid across the end of rst_ni, of hot_reset alone, of
    // upstream link_up low and of the hot reset link state alone. The cycles from the end of
    // the condition to the edge that takes the beat must be the figures above. The downstream
    // links leave their own hot reset one cycle after hot_reset_out falls. Both rounds of a
    // condition are printed before the test fails on a difference.
    typedef enum int {
      OPEN_RST,
      OPEN_HOT_RESET,
      OPEN_LINK_DOWN,
      OPEN_HOT_STATE
    } open_cause_e;

    int unsigned open_wrong;

    task open_condition(open_cause_e cause, bit on);
      case (cause)
        OPEN_RST: core_rst_n = !on;
        OPEN_HOT_RESET: begin
          model.port[0].hot_reset_mode = 1;
          model.port[0].hot_reset_drive = on;
        end
        OPEN_HOT_STATE: begin
          model.port[0].hot_reset_mode = 2;
          model.port[0].hot_reset_drive = on;
        end
        default: model.port[0].link_enable = !on;
      endcase
    endtask

    task open_cycle_round(open_cause_e cause);
      tb_tlp first[MAX_PORTS];
      longint unsigned gone;
      int unsigned tag;
      int unsigned waited = 0;
      bit wrong = 0;
      bit taken;
      drain();
      for (int p = 0; p < NUM_PORTS; p++) model.port[p].quick_hot_exit = 1;
      model.port[0].quick_train = 1;

      open_condition(cause, 1);
      @(tick);
      for (int p = 0; p < NUM_PORTS; p++) forget_port(p);
      model.reset_switch(cause == OPEN_RST);
      wait_cycles(rand_range(8, 16));
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].reset();

      // a beat held at every port across the end of the condition
      get_tag(root.req, tag);
      first[0] = make_cfg(0, 0, up_target(), 0, 4'hf, ROOT_ID, 10'(tag));
      model.port[0].send(first[0]);
      model.port[0].eager = 1;
      fork
        begin
          automatic int unsigned mine = tag;
          wait_tag(root.req, mine);
          root.req.free_tag(mine);
        end
      join_none
      for (int p = 1; p < NUM_PORTS; p++) begin
        first[p] = make_mem(1, HOST_LOW + 64'h1_0000 * p + 64'h40, 4, 4'hf, 4'hf, 16'h0000, 0,
                            '{random_dw(), random_dw(), random_dw(), random_dw()});
        model.port[p].send(first[p]);
        model.port[p].eager = 1;
      end
      wait_cycles(4);
      open_condition(cause, 0);
      wait_ready(4000);
      do begin
        taken = 1;
        for (int p = 0; p < NUM_PORTS; p++) if (first[p].sop_cycle == 0) taken = 0;
        if (waited++ > 4000) $fatal(1, "[%0d] %s: the held beats were never taken", cycle,
                                    test_name);
        if (!taken) @(tick);
      end while (!taken);

      gone = ((cause == OPEN_RST) ? model.port[0].core_rst_last : model.port[0].cond_last) + 1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint unsigned from = gone;
        int unsigned want = (cause == OPEN_RST) ?
            ((p == 0) ? OPEN_UP_AFTER_RST : OPEN_DOWN_AFTER_RST) :
            ((p == 0) ? OPEN_UP_AFTER_LINK : OPEN_DOWN_AFTER_LINK);
        longint took;
        // A link down or hot reset state upstream sends a hot reset below that outlasts the
        // condition, so a downstream port then opens later than the table gives.
        bit later = p != 0 && (cause == OPEN_LINK_DOWN || cause == OPEN_HOT_STATE);
        took = longint'(first[p].sop_cycle) - longint'(from) + 1;
        $display("%s: %s ends at cycle %0d, port %0d takes its first beat in cycle %0d, %s %s%0d",
                 test_name, cause.name(), from, p, took, "the specification gives",
                 later ? "later than " : "", want);
        if (later ? (took <= longint'(want)) : (took != longint'(want))) wrong = 1;
      end
      if (wrong) open_wrong++;
      for (int p = 0; p < NUM_PORTS; p++) model.port[p].quick_hot_exit = 0;
      model.port[0].quick_train = 0;
      model.port[0].hot_reset_mode = 0;
      drain();
    endtask

    task test_reset_open_cycle();
      for (int c = 0; c <= int'(OPEN_HOT_STATE); c++) begin
        open_cause_e cause = open_cause_e'(c);
        open_wrong = 0;
        open_cycle_round(cause);
        open_cycle_round(cause);
        if (open_wrong != 0)
          $fatal(1, "%s: after %s a port took its first beat in another cycle than specified",
                 test_name, cause.name());
      end
      enumerate();
      settle();
      traffic_after_reset(1, NUM_DSP);
    endtask

    // WEIGHTED ROUND ROBIN RUNS
    // Egress 0 is stalled while every downstream port queues 50 short writes to the host,
    // then released. While every source still has writes, the sources must leave port 0 in
    // runs of exactly their weights, in round-robin order.
    task test_wrr_runs();
      int unsigned weight[MAX_PORTS];
      int unsigned left[MAX_PORTS];
      int unsigned source[$];
      int unsigned expected[$];
      int unsigned run_start[$];
      int unsigned run_source[$];
      int unsigned checked = 0;
      int unsigned stop;
      bit [31:0] low_word = 32'h0000_0001;
      bit [31:0] high_word = 32'h0;
      int unsigned writes = 50;
      string seen_text = "";
      string want_text = "";
      enumerate();
      settle();

      foreach (weight[s]) weight[s] = 1;
      case (NUM_DSP)
        2: begin
          weight[1] = 1;
          weight[2] = 6;
        end
        8: begin
          int unsigned w8[8] = '{3, 5, 1, 1, 1, 2, 1, 1};
          for (int s = 1; s <= 8; s++) weight[s] = w8[s-1];
        end
        default: begin
          int unsigned w4[4] = '{3, 3, 4, 2};
          for (int s = 1; s <= 4; s++) weight[s] = w4[s-1];
        end
      endcase
      for (int s = 1; s < NUM_PORTS; s++) begin
        if (s < 8) low_word[4*s+:4] = 4'(weight[s]);
        else high_word[3:0] = 4'(weight[s]);
      end
      bridge_wr(0, WEIGHTS_DW, low_word);
      if (NUM_DSP == 8) bridge_wr(0, WEIGHTS_DW + 1, high_word);
      settle();

      // every source queues its writes behind a stalled egress 0
      model.keep_sent[0] = 1;
      model.sent[0].delete();
      model.port[0].ready_pct = 0;
      for (int p = 1; p < NUM_PORTS; p++) begin
        for (int k = 0; k < writes; k++) begin
          int unsigned len = rand_range(1, 4);
          bit [31:0] payload[$];
          for (int i = 0; i < len; i++) payload.push_back(random_dw());
          model.port[p].send(make_mem(1, HOST_LOW + 64'h1_0000 * p + 64'h40 * k, len, 4'hf,
                                      (len > 1) ? 4'hf : 4'h0, env.ep[p].req.id, 0, payload));
        end
      end
      wait_cycles(400);
      for (int p = 1; p < NUM_PORTS; p++)
      if (model.port[p].send_q.size() != 0 || model.port[p].rx_busy)
        $fatal(1, "[%0d] %s: case not reached, port %0d still sends", cycle, test_name, p);
      model.port[0].ready_pct = 100;
      drain();
      model.keep_sent[0] = 0;

      // sources in the order egress 0 sent them
      foreach (model.sent[0][i]) begin
        bit [63:0] offset = model.sent[0][i].address() - HOST_LOW;
        if (model.sent[0][i].kind() == K_MWR && offset < 64'h1_0000 * NUM_PORTS)
          source.push_back(offset[19:16]);
      end
      if (source.size() != writes * NUM_DSP)
        $fatal(1, "%s: %0d writes left port 0, %0d were sent", test_name, source.size(),
               writes * NUM_DSP);
      foreach (source[i])
      if (i == 0 || source[i] != source[i-1]) begin
        run_start.push_back(i);
        run_source.push_back(source[i]);
      end

      // The first run may have begun before the release, so the rule is applied from the
      // second one, up to the first run in which a source sends its last write.
      for (int p = 1; p < NUM_PORTS; p++) left[p] = writes;
      stop = source.size();
      foreach (source[i]) begin
        left[source[i]]--;
        if (left[source[i]] == 0) begin
          stop = i;
          break;
        end
      end
      if (run_start.size() < 2 || stop <= run_start[1])
        $fatal(1, "%s: case not reached, a source ran out in the first run", test_name);
      begin
        int unsigned s = run_source[1];
        while (expected.size() < stop - run_start[1]) begin
          for (int k = 0; k < weight[s]; k++) expected.push_back(s);
          s = (s % NUM_DSP) + 1;
        end
      end
      for (int i = run_start[1]; i < stop && i < run_start[1] + 24; i++) begin
        seen_text = {seen_text, $sformatf(" %0d", source[i])};
        want_text = {want_text, $sformatf(" %0d", expected[i-run_start[1]])};
      end
      $display("%s: sources after the first run:%s", test_name, seen_text);
      $display("%s: the weights give:            %s", test_name, want_text);
      for (int i = run_start[1]; i < stop; i++) begin
        int unsigned j = i - run_start[1];
        if (source[i] != expected[j])
          $fatal(1, "%s: write %0d of the sequence came from port %0d, the weights give port %0d",
                 test_name, j, source[i], expected[j]);
        checked++;
      end
      if (checked < 4 * NUM_DSP)
        $fatal(1, "%s: case not reached, only %0d writes left while every source had more",
               test_name, checked);
      $display("%s: %0d writes in runs of their weights while every source had writes",
               test_name, checked);
    endtask
