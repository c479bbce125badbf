    // LOOK-ALIKE CONFIGURATION TARGETS, PME_TO_ACK CODE, UPSTREAM BRIDGE STATE, LONG BROADCASTS

    localparam int unsigned REG_CACHE_LINE = 3;
    localparam bit [63:0] LOOKALIKE_WINDOW_BYTES = 64'h100_0000;
    localparam bit [31:0] LOOKALIKE_DATA = 32'h6600_0000;  // 0x66 in register bits 7:0
    localparam bit [15:0] LOOKALIKE_VENDOR = 16'h000c;  // puts register 3 in dword 2 bits 7:2
    localparam bit [7:0] CODE_PME_TO_ACK_PACKAGE = 8'h1a;  // cocotbext-pcie's PME_TO_Ack
    localparam int unsigned LONG_MSG_DATA_DWS = 6;  // ten dwords with the header

    // The specification gives no cycle count for the PME_TO_Ack, so a generous window stands in
    // for one. 600 cycles lets every copy reach its device, the answers cross port 0 under
    // backpressure and the switch send its own, many times over.
    localparam int unsigned ACK_WINDOW = 600;

    // COMMON STEPS
    // Memory address whose low dword reads as a Type 1 target: bus, device, function 0, register
    function bit [63:0] cfg_lookalike(bit [7:0] bus, int unsigned dev, int unsigned reg_num);
      return {32'h0, bus, 5'(dev), 3'd0, 8'h00, 6'(reg_num), 2'b00};
    endfunction

    // Port p's memory window moves here, so its addresses read as targets on the secondary bus
    // of bridge p-1 (the upstream bridge's for port 1)
    function bit [63:0] lookalike_base(int unsigned p);
      return {32'h0, 8'(SWITCH_BUS + p - 1), 24'h0};
    endfunction

    function bit [7:0] cache_line_mark(int unsigned p);
      return 8'h40 + 8'(p);
    endfunction

    // AtomicOp Swap of one or two dwords
    function tb_tlp make_swap(bit [63:0] addr, int unsigned len, bit [15:0] rid,
                              bit [9:0] tag_bits);
      bit [31:0] payload[$];
      tb_tlp t;
      for (int k = 0; k < len; k++) payload.push_back(random_dw());
      t = make_mem(1, addr, len, 4'hf, (len > 1) ? 4'hf : 4'h0, rid, tag_bits, payload);
      t.dw[0][28:24] = 5'b01101;
      return t;
    endfunction

    function tb_tlp long_msg(bit [7:0] code, int unsigned data_dws);
      bit [31:0] payload[$];
      for (int k = 0; k < data_dws; k++) payload.push_back(random_dw());
      return make_msg(ROUTE_BCAST, code, ROOT_ID, 0, 0, payload);
    endfunction

    // Enumeration probes empty device numbers, which logs UR at the upstream bridge, so every
    // bridge's error status is cleared before a test reads it
    task enumerate_clean();
      enumerate();
      for (int p = 0; p < NUM_PORTS; p++) clear_errors(p);
    endtask

    task mark_cache_lines();
      for (int p = 0; p < NUM_PORTS; p++)
        bridge_wr(p, REG_CACHE_LINE, {24'h0, cache_line_mark(p)}, 4'b0001);
    endtask

    // Every bridge's Cache Line Size still holds the test's mark
    task check_cache_lines(string what);
      bit [31:0] value;
      for (int p = 0; p < NUM_PORTS; p++) begin
        bridge_rd(p, REG_CACHE_LINE, value);
        check_value($sformatf("%s: Cache Line Size of bridge %0d", what, p), value,
                    {24'h0, cache_line_mark(p)}, 32'h0000_00ff);
      end
    endtask

    task root_swap(bit [63:0] addr, int unsigned len, string what);
      int unsigned tag;
      get_tag(root.req, tag);
      model.port[0].send(make_swap(addr, len, ROOT_ID, 10'(tag)));
      expect_status(root.req, tag, STATUS_SC, what);
    endtask

    // One dword of LOOKALIKE_DATA from the root, then read back through the switch
    task root_write_read(bit [63:0] addr);
      tb_tlp t = make_mem(1, addr, 1, 4'hf, 4'h0, ROOT_ID, 0, '{LOOKALIKE_DATA});
      shadow.write_tlp(t);
      model.port[0].send(t);
      mem_read(0, root.req, addr, 4);
    endtask

    task root_read_ur(bit [63:0] addr, string what);
      int unsigned tag;
      get_tag(root.req, tag);
      model.port[0].send(make_mem(0, addr, 1, 4'hf, 4'h0, ROOT_ID, 10'(tag)));
      expect_status(root.req, tag, STATUS_UR, what);
    endtask

    task port_read_status(int unsigned s, bit [63:0] addr, int unsigned len, bit [2:0] status,
                          string what);
      tb_requester r = env.ep[s].req;
      int unsigned tag;
      get_tag(r, tag);
      model.port[s].send(make_mem(0, addr, len, 4'hf, (len > 1) ? 4'hf : 4'h0, r.id, 10'(tag)));
      expect_status(r, tag, status, what);
    endtask

    task expect_status_bit(int unsigned p, int unsigned number, bit want, string what);
      bit [31:0] value;
      bridge_rd(p, REG_UNC_STATUS, value);
      if (value[number] != want)
        $fatal(1, "[%0d] %s: bridge %0d Uncorrectable Error Status %08h, bit %0d should be %0d",
               cycle, what, p, value, number, want);
    endtask

    // CONFIGURATION LOOK-ALIKES
    // Requests from the root in each downstream window, placed so that dword 2 reads as a Type 1
    // target: a bridge on the upstream bridge's secondary bus (port 1), or device 0 and 1 behind
    // the previous bridge (other ports). Each must leave unchanged, and no register may change.
    task test_cfg_decode_type();
      enumerate_clean();
      for (int p = 1; p < NUM_PORTS; p++) begin
        bit [63:0] base = lookalike_base(p);
        bridge_wr(p, 8, window_reg(base, base + LOOKALIKE_WINDOW_BYTES - 1));
        env.ep[p].req.foreign_ok = 1;
      end
      mark_cache_lines();
      settle();

      for (int p = 1; p < NUM_PORTS; p++) begin
        bit [7:0] bus = SWITCH_BUS + 8'(p - 1);
        int unsigned devices = (p == 1) ? NUM_DSP : 2;
        int unsigned tag;
        for (int dev = 0; dev < devices; dev++) begin
          root_swap(cfg_lookalike(bus, dev, 16), 1, "Swap of one dword");
          root_swap(cfg_lookalike(bus, dev, 18), 2, "Swap of two dwords");
          root_write_read(cfg_lookalike(bus, dev, REG_CACHE_LINE));
        end

        // MRdLk, then the Unlock that frees the egress
        mem_read_locked(0, root.req, cfg_lookalike(bus, 0, 32), 1, tag);
        wait_reads(root.req);
        model.port[0].send(make_msg(ROUTE_BCAST, 8'h00, ROOT_ID));
        drain();
        if (model.locked[p]) $fatal(1, "cfg_decode_type: port %0d is still locked", p);

        // completions whose dword 2 reads as a Type 1 target behind bridge p
        model.port[0].send(make_cpl(STATUS_SC, ROOT_ID, ep_target(p), 10'h0, 4,
                                    7'(4 * REG_CACHE_LINE), '{LOOKALIKE_DATA}));
        model.port[0].send(make_cpl(STATUS_SC, ROOT_ID, ep_target(p), 10'h0, 4,
                                    7'(4 * REG_CACHE_LINE), '{LOOKALIKE_DATA}, 1));
        drain();
        if (env.ep[p].req.foreign != 2)
          $fatal(1, "cfg_decode_type: endpoint %0d took %0d of 2 completions", p,
                 env.ep[p].req.foreign);
        env.ep[p].req.foreign = 0;
      end
      check_cache_lines("cfg_decode_type");
      for (int p = 0; p < NUM_PORTS; p++) expect_status_bit(p, 20, 0, "cfg_decode_type");
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].req.foreign_ok = 0;
    endtask

    // Requests, an ID-routed message and a completion from the root whose dword 2 reads as a
    // target on the upstream bridge's secondary bus, outside every window. Writes and messages
    // are logged as UR, reads get UR, completions are logged as unexpected, and nothing reaches
    // a register.
    task test_cfg_decode_hole();
      enumerate_clean();
      mark_cache_lines();
      settle();
      for (int dev = 0; dev <= NUM_DSP; dev++) begin
        bit [63:0] addr = cfg_lookalike(SWITCH_BUS, dev, REG_CACHE_LINE);
        bit [15:0] target = {SWITCH_BUS, 5'(dev), 3'd0};
        bit [63:0] wide = {addr[31:0], 32'h0};  // the upper address dword reads as the target
        model.port[0].send(make_mem(1, addr, 1, 4'hf, 4'h0, ROOT_ID, 0, '{LOOKALIKE_DATA}));
        root_read_ur(addr, "cfg_decode_hole: read outside the windows");
        model.port[0].send(make_mem(1, wide, 1, 4'hf, 4'h0, ROOT_ID, 0, '{LOOKALIKE_DATA}));
        root_read_ur(wide, "cfg_decode_hole: 64-bit read outside the windows");
        model.port[0].send(make_msg(ROUTE_ID, CODE_VENDOR0, ROOT_ID, {target, LOOKALIKE_VENDOR},
                                    0, '{LOOKALIKE_DATA}));
        model.port[0].send(make_cpl(STATUS_SC, ROOT_ID, target, 10'h0, 4, 7'(4 * REG_CACHE_LINE),
                                    '{LOOKALIKE_DATA}));
        quiet();
      end
      check_cache_lines("cfg_decode_hole");
      expect_status_bit(0, 20, 1, "cfg_decode_hole");
      expect_status_bit(0, 16, 1, "cfg_decode_hole");
      for (int p = 1; p < NUM_PORTS; p++) expect_status_bit(p, 20, 0, "cfg_decode_hole");
    endtask

    // Right after reset every secondary bus is 0, so a dword 2 of zero reads as a Type 1 target
    // of bridge 1. Vendor-defined broadcasts reach every downstream port, and a write, a read,
    // an ID-routed message and a completion there change no register.
    task test_cfg_decode_reset();
      longint unsigned out_before[MAX_PORTS];
      bit [31:0] value;
      for (int p = 1; p < NUM_PORTS; p++) out_before[p] = model.port[p].tlps_out;
      model.port[0].send(make_msg(ROUTE_BCAST, CODE_VENDOR0, ROOT_ID));
      model.port[0].send(make_msg(ROUTE_BCAST, CODE_VENDOR0, ROOT_ID, 0, 0, '{LOOKALIKE_DATA}));
      quiet();
      for (int p = 1; p < NUM_PORTS; p++)
        if (model.port[p].tlps_out != out_before[p] + 2)
          $fatal(1, "cfg_decode_reset: port %0d sent %0d of the 2 broadcasts", p,
                 model.port[p].tlps_out - out_before[p]);

      model.port[0].send(make_mem(1, 64'(4 * REG_CACHE_LINE), 1, 4'hf, 4'h0, ROOT_ID, 0,
                                  '{LOOKALIKE_DATA}));
      root_read_ur(64'(4 * REG_CACHE_LINE), "cfg_decode_reset: read with no window enabled");
      model.port[0].send(make_msg(ROUTE_ID, CODE_VENDOR0, ROOT_ID, {16'h0, LOOKALIKE_VENDOR}, 0,
                                  '{LOOKALIKE_DATA}));
      model.port[0].send(make_cpl(STATUS_SC, ROOT_ID, 16'h0, 10'h0, 4, 7'(4 * REG_CACHE_LINE),
                                  '{LOOKALIKE_DATA}));
      quiet();

      // the bridges still show their reset values, read on bus 0 as nothing is enumerated
      cfg_rd(up_target(), REG_CACHE_LINE, value, 0);
      check_value("cfg_decode_reset: Cache Line Size of bridge 0", value, 32'h0, 32'h0000_00ff);
      for (int p = 1; p < NUM_PORTS; p++) begin
        cfg_rd({8'h00, 5'(p - 1), 3'd0}, REG_CACHE_LINE, value);
        check_value($sformatf("cfg_decode_reset: Cache Line Size of bridge %0d", p), value, 32'h0,
                    32'h0000_00ff);
      end
    endtask

    // PME_TO_ACK CODE
    // Every device answers PME_Turn_Off with the standard PME_TO_Ack, and the switch sends exactly
    // one, with code 0x1B and the upstream bridge's ID. Then each device first sends the
    // package's code 0x1A, which is an unsupported gather message and answers nothing.
    task pme_ack_round(bit package_code_first, string what);
      int unsigned acks = msg_count(CODE_PME_TO_ACK);
      int unsigned from_bridge = root_msgs(bridge_rid(0), CODE_PME_TO_ACK);
      int unsigned copies[MAX_PORTS];
      longint unsigned answered;
      int unsigned waited = 0;
      for (int p = 1; p < NUM_PORTS; p++) begin
        copies[p] = env.ep[p].turn_offs;
        env.ep[p].ack_turn_off = !package_code_first;
      end
      model.port[0].send(make_msg(ROUTE_BCAST, CODE_PME_TURN_OFF, ROOT_ID));
      for (int p = 1; p < NUM_PORTS; p++) begin
        while (env.ep[p].turn_offs == copies[p]) begin
          if (waited++ > ACK_WINDOW)
            $fatal(1, "[%0d] %s: no PME_Turn_Off reached port %0d", cycle, what, p);
          @(tick);
        end
      end

      if (package_code_first) begin
        for (int p = 1; p < NUM_PORTS; p++)
          model.port[p].send(make_msg(ROUTE_GATHER, CODE_PME_TO_ACK_PACKAGE, env.ep[p].req.id));
        wait_cycles(ACK_WINDOW);
        expect_acks(acks, {what, ": after answers with code 0x1A"});
        for (int p = 1; p < NUM_PORTS; p++)
          model.port[p].send(make_msg(ROUTE_GATHER, CODE_PME_TO_ACK, env.ep[p].req.id));
      end

      // the last answer taken at its port, then one PME_TO_Ack within the window
      waited = 0;
      while (pme_owed_any()) begin
        if (waited++ > ACK_WINDOW) $fatal(1, "[%0d] %s: the answers were never taken", cycle, what);
        @(tick);
      end
      answered = cycle;
      wait_acks(acks + 1, ACK_WINDOW, what);
      $display("%s: PME_TO_Ack %0d cycles after the last answer was taken", what,
               cycle - answered);
      wait_cycles(300);
      expect_acks(acks + 1, what);
      if (root_msgs(bridge_rid(0), CODE_PME_TO_ACK) != from_bridge + 1)
        $fatal(1, "[%0d] %s: the PME_TO_Ack does not carry the upstream bridge's ID %04h", cycle,
               what, bridge_rid(0));
      if (msg_count(CODE_PME_TO_ACK_PACKAGE) != 0)
        $fatal(1, "[%0d] %s: port 0 sent %0d messages with code 0x1A", cycle, what,
               msg_count(CODE_PME_TO_ACK_PACKAGE));
      drain();
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].ack_turn_off = 1;
    endtask

    task test_pme_ack_code();
      enumerate_clean();
      settle();
      pme_ack_round(0, "pme_ack_code: standard answers");
      for (int p = 1; p < NUM_PORTS; p++) expect_status_bit(p, 20, 0, "pme_ack_code");
      pme_ack_round(1, "pme_ack_code: answers with code 0x1A first");
      for (int p = 1; p < NUM_PORTS; p++) expect_status_bit(p, 20, 1, "pme_ack_code");
    endtask

    // UPSTREAM BRIDGE IN D3HOT
    // Memory and I/O requests from every downstream port to the host get UR, and so does a read
    // from the root. Messages, completions and peer requests, which do not need the bridge as a
    // requester, still pass. In D0 the same requests pass again.
    task test_d3hot_upstream();
      int unsigned tag;
      enumerate_clean();
      settle();
      bridge_wr(0, POWER_STATE_DW, 32'h0000_0003);
      root.req.foreign_ok = 1;
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        tb_requester r = env.ep[p].req;
        int unsigned q = (p % NUM_DSP) + 1;
        bit [63:0] low = HOST_LOW + 64'h1_0000 * p;
        bit [63:0] high = HOST_HIGH + 64'h1_0000 * p;
        port_read_status(p, low, 2, STATUS_UR, "d3hot_upstream: read of host memory");
        port_read_status(p, high, 2, STATUS_UR, "d3hot_upstream: 64-bit read of host memory");
        model.port[p].send(make_mem(1, low, 1, 4'hf, 4'h0, r.id, 0, '{random_dw()}));
        model.port[p].send(make_mem(1, high, 2, 4'hf, 4'hf, r.id, 0, '{random_dw(), random_dw()}));
        get_tag(r, tag);
        model.port[p].send(make_io(0, IO_HOST + 32'h100 * p, 4'hf, r.id, 10'(tag)));
        expect_status(r, tag, STATUS_UR, "d3hot_upstream: host I/O read");
        model.port[p].send(make_msg(ROUTE_RC, CODE_PM_PME, r.id));
        model.port[p].send(make_cpl(STATUS_SC, r.id, ROOT_ID, 10'h3c0 + 10'(p), 4, 0,
                                    '{random_dw()}));
        mem_write(p, r.id, bar0[q] + 64'h1_0000 * p, 64);
        mem_read(p, r, bar0[q] + 64'h1_0000 * p, 64);
      end
      root_read_ur(bar0[1] + 64'h100, "d3hot_upstream: read from the root");
      quiet();
      if (root.req.foreign != NUM_DSP)
        $fatal(1, "d3hot_upstream: %0d of %0d completions reached the root", root.req.foreign,
               NUM_DSP);
      for (int p = 1; p < NUM_PORTS; p++) expect_status_bit(p, 20, 1, "d3hot_upstream");
      root.req.foreign_ok = 0;

      bridge_wr(0, POWER_STATE_DW, 32'h0000_0000);
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        tb_requester r = env.ep[p].req;
        mem_write(p, r.id, HOST_LOW + 64'h1_0000 * p + 64'h100, 64);
        mem_read(p, r, HOST_LOW + 64'h1_0000 * p + 64'h100, 64);
        mem_write(p, r.id, HOST_HIGH + 64'h1_0000 * p + 64'h100, 64);
        mem_read(p, r, HOST_HIGH + 64'h1_0000 * p + 64'h100, 64);
      end
      mem_read(0, root.req, bar0[1] + 64'h100, 64);
    endtask

    // P2P REQUEST REDIRECT WITH BUS MASTER ENABLE CLEAR
    // A redirected peer request crosses the upstream bridge, so with that bridge's Bus Master
    // Enable clear it is UR. Peer requests of ports without the redirect still pass.
    task test_acs_redirect_bme();
      enumerate_clean();
      settle();
      for (int s = 1; s < NUM_PORTS; s++) begin
        int unsigned q = (s % NUM_DSP) + 1;
        int unsigned t = q;  // a port without the redirect
        tb_requester r = env.ep[s].req;
        bit [63:0] peer = bar0[q] + 64'h1_0000 * s;
        bridge_wr(s, REG_ACS, 32'h0000_0002);
        bridge_wr(0, REG_COMMAND, COMMAND_ENABLES & ~32'h4);
        settle();
        port_read_status(s, peer, 2, STATUS_UR, "acs_redirect_bme: redirected peer read");
        model.port[s].send(make_mem(1, peer, 1, 4'hf, 4'h0, r.id, 0, '{random_dw()}));
        mem_write(t, env.ep[t].req.id, bar0[s] + 64'h1_0000 * t, 64);
        mem_read(t, env.ep[t].req, bar0[s] + 64'h1_0000 * t, 64);
        quiet();
        expect_status_bit(s, 20, 1, "acs_redirect_bme");

        // with Bus Master Enable set the root takes and answers the redirected requests
        bridge_wr(0, REG_COMMAND, COMMAND_ENABLES);
        settle();
        mem_write(s, r.id, peer + 64'h100, 64);
        mem_read(s, r, peer + 64'h100, 64);
        quiet();
        bridge_wr(s, REG_ACS, 32'h0000_0000);
        clear_errors(s);
      end
    endtask

    // LONG PME_TURN_OFF AND UNLOCK
    // A PME_Turn_Off of ten dwords is broadcast and opens no collection, whether the devices
    // stay silent or answer it, and a standard one afterwards is answered once. Unlock messages
    // with data free a locked egress. Nothing is logged.
    task test_turn_off_long();
      int unsigned acks;
      int unsigned tag;
      bit [31:0] value;
      enumerate_clean();
      settle();
      acks = msg_count(CODE_PME_TO_ACK);
      for (int round = 0; round < 2; round++) begin
        int unsigned copies[MAX_PORTS];
        tb_tlp turn_off = long_msg(CODE_PME_TURN_OFF, LONG_MSG_DATA_DWS);
        for (int p = 1; p < NUM_PORTS; p++) begin
          copies[p] = env.ep[p].turn_offs;
          env.ep[p].ack_turn_off = (round == 1);
        end
        model.port[0].send(turn_off);
        while (turn_off.head_cycle == 0) @(tick);
        wait_cycles(ACK_WINDOW);
        for (int p = 1; p < NUM_PORTS; p++)
          if (env.ep[p].turn_offs != copies[p] + 1)
            $fatal(1, "[%0d] turn_off_long: round %0d: port %0d received %0d copies", cycle, round,
                   p, env.ep[p].turn_offs - copies[p]);
        expect_acks(acks, $sformatf("turn_off_long: round %0d", round));
        quiet();
      end

      // an MRdLk locks port 1, and Unlock with one and with six data dwords follow
      for (int len = 1; len <= LONG_MSG_DATA_DWS; len += LONG_MSG_DATA_DWS - 1) begin
        mem_read_locked(0, root.req, bar0[1] + 64'h100 * len, 4, tag);
        wait_reads(root.req);
        wait_cycles(20);
        if (!model.locked[1]) $fatal(1, "turn_off_long: the MRdLk never left port 1");
        model.port[0].send(long_msg(8'h00, len));
        mem_write(2, env.ep[2].req.id, bar0[1] + 64'h1_0000 * 2 + 64'h100 * len, 64);
        quiet();
        if (model.locked[1])
          $fatal(1, "turn_off_long: port 1 is still locked after an Unlock with %0d data dwords",
                 len);
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        bridge_rd(p, REG_UNC_STATUS, value);
        check_value($sformatf("turn_off_long: bridge %0d Uncorrectable Error Status", p), value,
                    32'h0);
        bridge_rd(p, REG_DEV_CTL, value);
        check_value($sformatf("turn_off_long: bridge %0d Device Status", p), value, 32'h0,
                    32'h000f_0000);
      end

      // a standard PME_Turn_Off is still collected and answered once
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].ack_turn_off = 1;
      model.port[0].send(make_msg(ROUTE_BCAST, CODE_PME_TURN_OFF, ROOT_ID));
      wait_acks(acks + 1, ACK_WINDOW, "turn_off_long: standard PME_Turn_Off");
      wait_cycles(300);
      expect_acks(acks + 1, "turn_off_long: standard PME_Turn_Off");
    endtask
