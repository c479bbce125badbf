    // I/O, CONFIGURATION BELOW A BRIDGE, ACS, CREDITS, POWER MIXES AND POISONED BROADCASTS
    localparam bit [31:0] IO_HOST = 32'h0000_e000;  // host I/O, above every switch window

    // Partner credits chosen before the links train
    function void holes_pre_reset();
      case (test_name)
        "credit_zero_data":
        for (int p = 0; p < NUM_PORTS; p++)
          model.port[p].set_partner_credits(16, MPS_BYTES / 16, 4, 2, 16, MPS_BYTES / 16);
        "owed_sleep": model.port[0].set_partner_credits(2, 64, 4, 4, 16, 64);
        "overflow_down":
        for (int p = 1; p < NUM_PORTS; p++)
          model.port[p].set_partner_credits(1, MPS_BYTES / 16, 8, 8, 16, 256);
        default: ;
      endcase
    endfunction

    // I/O request from the agent behind port s, answered with a successful completion
    task io_access(int unsigned s, bit write, bit [31:0] addr, bit [3:0] fbe, bit [31:0] value,
                   output bit [31:0] data, input string what);
      tb_requester r = agent_req(s);
      int unsigned tag;
      tb_tlp c;
      get_tag(r, tag);
      model.port[s].send(make_io(write, addr, fbe, r.id, 10'(tag), value));
      wait_tag(r, tag);
      c = r.cpls[tag][0];
      if (c.status() != STATUS_SC)
        $fatal(1, "[%0d] %s: I/O %s of %08h from port %0d got status %0d", cycle, what,
               write ? "write" : "read", addr, s, c.status());
      if (c.has_data() == write)
        $fatal(1, "[%0d] %s: I/O %s of %08h completed %s data", cycle, what,
               write ? "write" : "read", addr, write ? "with" : "without");
      data = c.has_data() ? c.data(0) : 32'h0;
      r.free_tag(tag);
    endtask

    // I/O window of downstream port p, as enumeration opens it
    function bit [31:0] io_window(int unsigned p);
      return 32'(IO_BASE + (p - 1) * 64'h1000);
    endfunction

    // I/O WITH THE HOST
    // Every endpoint writes and reads host I/O space, and the root writes and reads the I/O
    // space of every endpoint. Reads return what the test wrote, under partial byte enables.
    task test_io_host();
      tb_memory written = new();
      enumerate();
      settle();
      for (int round = 0; round < 3; round++) begin
        for (int p = 1; p < NUM_PORTS; p++) begin
          bit [31:0] up_addr = IO_HOST + 32'h100 * p + 32'(4 * round);
          bit [31:0] down_addr = io_window(p) + 32'h40 + 32'(4 * round);
          bit [3:0] fbe = (round == 0) ? 4'hf : 4'(rand_range(1, 15));
          bit [31:0] value = random_dw();
          bit [31:0] data;
          written.write_tlp(make_io(1, up_addr, fbe, 16'h0, 10'h0, value));
          io_access(p, 1, up_addr, fbe, value, data, "io_host");
          io_access(p, 0, up_addr, 4'hf, 0, data, "io_host");
          check_value($sformatf("io_host: port %0d read of host I/O %08h", p, up_addr), data,
                      written.read_dw(up_addr));

          fbe = (round == 1) ? 4'hf : 4'(rand_range(1, 15));
          value = random_dw();
          written.write_tlp(make_io(1, down_addr, fbe, 16'h0, 10'h0, value));
          io_access(0, 1, down_addr, fbe, value, data, "io_host");
          io_access(0, 0, down_addr, 4'hf, 0, data, "io_host");
          check_value($sformatf("io_host: root read of port %0d I/O %08h", p, down_addr), data,
                      written.read_dw(down_addr));
        end
      end
    endtask

    // TYPE 1 CONFIGURATION BELOW A BRIDGE
    // Each downstream bridge gets a range of 16 buses. A Type 1 request to a bus above its
    // secondary bus leaves that port unchanged, and the Type 0 endpoint answers it with UR.
    task test_cfg_below();
      bit [31:0] value;
      bit [ 2:0] status;
      enumerate();
      bridge_wr(0, 6, {8'h0, 8'hff, SWITCH_BUS, UP_BUS});
      for (int p = 1; p < NUM_PORTS; p++) begin
        bit [7:0] secondary = 8'(8'h20 + 8'h10 * p);
        bridge_wr(p, 6, {8'h0, secondary + 8'h0f, secondary, SWITCH_BUS});
      end
      for (int p = 1; p < NUM_PORTS; p++) begin
        bit [7:0] secondary = 8'(8'h20 + 8'h10 * p);

        // the endpoint takes its new bus from a converted write
        cfg_wr({secondary, 5'd0, 3'd0}, 15, {24'h0, 8'(p)});
        if (env.ep[p].req.id != {secondary, 8'h00})
          $fatal(1, "cfg_below: endpoint %0d has ID %04h after the write to bus %02h", p,
                 env.ep[p].req.id, secondary);
        for (int k = 1; k <= 4; k++) begin
          bit [15:0] below = {
            8'(secondary + ((k == 4) ? 8'h0f : 8'(k))), 5'(rand_range(0, 31)), 3'(rand_range(0, 7))
          };
          int unsigned r = rand_range(0, 63);
          root_cfg(1, 1, below, r, random_dw(), value, status, 4'(rand_range(1, 15)));
          if (status != STATUS_UR)
            $fatal(1, "cfg_below: Type 1 write to %04h below port %0d answered status %0d", below,
                   p, status);
          root_cfg(0, 1, below, r, 0, value, status);
          if (status != STATUS_UR)
            $fatal(1, "cfg_below: Type 1 read of %04h below port %0d answered status %0d", below,
                   p, status);
        end
        cfg_rd({secondary, 5'd0, 3'd0}, 15, value);
        check_value($sformatf("cfg_below: endpoint %0d interrupt line", p), value, p, 32'hff);
      end
    endtask

    // ACS SOURCE VALIDATION AT EVERY BRIDGE
    task test_acs_bridges();
      enumerate();
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        tb_requester r = env.ep[p].req;
        bit [15:0] foreign = {8'hee, 5'(p), 3'd0};
        bit [63:0] host = HOST_LOW + 64'h1_0000 * p;
        int unsigned tag;
        tb_tlp t;
        clear_errors(p);
        bridge_wr(p, REG_ACS, 32'h0000_0001);
        settle();
        get_tag(r, tag);
        t = make_mem(0, host, 2, 4'hf, 4'hf, foreign, 10'(tag));
        model.port[p].send(t);
        expect_status(r, tag, STATUS_CA, "acs_bridges: read with a foreign requester bus");
        model.port[p].send(make_mem(1, host + 64'h40, 1, 4'hf, 4'h0, foreign, 0, '{random_dw()}));
        mem_write(p, r.id, host + 64'h80, 64);
        quiet();
        check_aer_log(p, 21, t, $sformatf("acs_bridges: port %0d", p));
        bridge_wr(p, REG_ACS, 32'h0000_0000);
        settle();
        mem_read(p, r, host + 64'h80, 64);
      end
    endtask

    // PARTNER DATA CREDITS AT ZERO
    // The partner keeps the credits of every TLP it takes, and TLPs of 64 bytes (one data
    // credit for an I/O write) use its data credits up while headers are left. One more TLP
    // with data must then wait until the credits come back.
    task zero_data_case(int unsigned e, int unsigned cls, int unsigned count, string what);
      int unsigned s = (e == 0) ? 1 : 0;
      tb_requester r = agent_req(s);
      tb_requester reader = agent_req(e);
      bit [63:0] host = HOST_LOW + 64'h1_0000 * s + 64'h4000 * cls;
      bit [63:0] region = (e == 0) ? host : bar0[e] + 64'h4_0000 + 64'h4000 * cls;
      bit [63:0] source = (e == 0) ? bar0[1] + 64'h6_0000 : HOST_LOW + 64'h1_0000 * e + 64'h8000;
      int unsigned tags[$];
      longint unsigned out_before;
      hold_credit_returns(e, 1);
      out_before = model.port[e].tlps_out;
      for (int k = 0; k <= count; k++) begin
        bit [31:0] io_addr = ((e == 0) ? IO_HOST + 32'h100 * s : io_window(e)) + 32'(4 * k);
        int unsigned tag;
        if (k == count) begin
          wait_cycles(200);
          if (model.port[e].tlps_out - out_before != count)
            $fatal(1, "[%0d] credit_zero_data: %s: port %0d sent %0d of %0d TLPs", cycle, what, e,
                   model.port[e].tlps_out - out_before, count);
        end
        case (cls)
          0: mem_write(s, r.id, region + 64'h40 * k, 64);
          1: begin
            get_tag(r, tag);
            tags.push_back(tag);
            model.port[s].send(make_io(1, io_addr, 4'hf, r.id, 10'(tag), random_dw()));
          end
          default: mem_read(e, reader, source + 64'h40 * k, 64, 1, 0);
        endcase
      end
      wait_cycles(200);
      if (model.port[e].tlps_out - out_before != count)
        $fatal(1, "[%0d] credit_zero_data: %s: port %0d sent %0d TLPs on %0d TLPs' data credits",
               cycle, what, e, model.port[e].tlps_out - out_before, count);
      hold_credit_returns(e, 0);
      foreach (tags[i]) expect_status(r, tags[i], STATUS_SC, what);
      wait_reads(reader);
      drain();
    endtask

    task test_credit_zero_data();
      string names[3] = '{"posted", "non-posted", "completion"};
      enumerate();
      settle();
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int cls = 0; cls < 3; cls++) begin
          int unsigned count = (cls == 1) ? 2 : MPS_BYTES / 64;
          zero_data_case(e, cls, count, $sformatf("%s at port %0d", names[cls], e));
        end
      end
    endtask

    // PARTNER UPDATE OWED WHILE PORT 0 SLEEPS
    // Port 0's partner keeps the credits of the last TLP it took until the whole switch is in
    // L1, then frees them. It must wake the link to send the update, and the switch then uses
    // the returned credits.
    task test_owed_sleep();
      int unsigned hits = 0;
      enumerate();
      settle();
      pm_partners(0, 3);
      set_aspm(2'b10, 2'b10);
      for (int k = 0; k < 6; k++) begin
        int unsigned p = (k % NUM_DSP) + 1;
        tb_requester r = env.ep[p].req;
        int unsigned waited = 0;
        drain();
        hold_credit_returns(0, 1);
        case (k % 3)
          0: mem_write(p, r.id, HOST_LOW + 64'h1_0000 * p + 64'h40 * k, 64);
          1: model.port[p].send(make_msg(ROUTE_RC, CODE_PM_PME, r.id));
          default: mem_read(0, root.req, bar0[p] + 64'h40 * k, 64, 1, 1);
        endcase
        drain();
        wait_asleep(all_ports(), 400, "owed_sleep");
        if (model.port[0].link_state == LINK_L1) hits++;
        hold_credit_returns(0, 0);
        while (model.port[0].link_state == LINK_L1) begin
          if (waited++ > 200) $fatal(1, "[%0d] owed_sleep: port 0 stayed in L1", cycle);
          @(tick);
        end

        // two posted headers at the partner, so these need the returned credit
        for (int w = 0; w < 3; w++)
        mem_write(p, r.id, HOST_LOW + 64'h1_0000 * p + 64'h1000 + 64'h40 * w, 64);
      end
      drain();
      if (hits == 0) $fatal(1, "owed_sleep: port 0 was never in L1 when its partner freed credits");
      $display("owed_sleep: %0d of 6 updates owed while port 0 was in L1", hits);
    endtask

    // PME_TURN_OFF WITH DOWN AND SLEEPING PORTS
    // Port 1 is down and the others sleep in L1, then the same with port 2 kept awake by a
    // partner that refuses every power request.
    task test_pme_mix();
      int unsigned acks;
      int unsigned met[2] = '{0, 0};  // without and with an awake port
      enumerate();
      settle();
      pm_partners(0, 3);
      set_aspm(2'b00, 2'b10);
      acks = msg_count(CODE_PME_TO_ACK);
      for (int round = 0; round < 4; round++) begin
        int unsigned awake = (round % 2 == 1 && NUM_DSP >= 3) ? 2 : 0;
        bit [MAX_PORTS-1:0] sleepers = downstream_ports() & ~MAX_PORTS'(2);
        tb_tlp turn_off = make_msg(ROUTE_BCAST, CODE_PME_TURN_OFF, ROOT_ID);
        bit mixed;

        // a write wakes the port that must stay awake, and its partner then refuses
        if (awake != 0) begin
          sleepers[awake] = 0;
          model.port[awake].pm_accept_pct = 0;
          mem_write(0, ROOT_ID, bar0[awake] + 64'h100 * round, 32);
        end
        model.port[1].link_enable = 0;
        @(tick_neg);
        forget_port(1);
        drain();
        wait_asleep(sleepers, 400, "pme_mix");
        wait_cycles(rand_range(0, 8));
        model.port[0].send(turn_off);
        while (turn_off.head_cycle == 0) @(tick);
        mixed = !model.port[1].link_up;
        for (int p = 2; p < NUM_PORTS; p++) begin
          if (p == awake && model.port[p].link_state != LINK_L0) mixed = 0;
          if (p != awake && model.port[p].link_state != LINK_L1) mixed = 0;
        end
        if (mixed) met[awake != 0]++;
        else $display("pme_mix: round %0d with awake port %0d missed its mix", round, awake);
        acks++;
        wait_acks(acks, 2000, "pme_mix");
        if (awake != 0) model.port[awake].pm_accept_pct = 100;
        bring_back(MAX_PORTS'(2));
      end
      drain();
      wait_cycles(200);
      expect_acks(acks, "pme_mix");
      $display("pme_mix: %0d rounds without and %0d with an awake port met their mix", met[0],
               met[1]);
      if (met[0] == 0) $fatal(1, "pme_mix: no PME_Turn_Off met a down port beside sleeping ones");
      if (NUM_DSP >= 3 && met[1] == 0)
        $fatal(1, "pme_mix: no PME_Turn_Off met a down, a sleeping and an awake port");
    endtask

    // POISONED BROADCAST COPIES
    // A broadcast with data from port 0 is held before its last beat until every downstream
    // egress has begun to send it, then fails by the RX error flag or by a short last beat.
    // Every copy must end poisoned.
    task test_bcast_poison();
      enumerate();
      settle();
      for (int k = 0; k < 6; k++) begin
        tb_tlp t = ct_tlp(0, 0, 1);
        longint unsigned poisoned_before[MAX_PORTS];
        if (k % 2 == 0) t.inject_err = 1;
        else for (int i = 0; i < 2; i++) void'(t.dw.pop_back());
        model.port[0].hold_beat = (t.dw.size() - 1) / 8;
        for (int p = 0; p < NUM_PORTS; p++) poisoned_before[p] = model.port[p].poisoned_out;
        model.port[0].send(t);
        for (int p = 1; p < NUM_PORTS; p++) begin
          bit reached;
          wait_tx_state(p, 1, 400, reached);
          if (!reached) $fatal(1, "[%0d] bcast_poison: port %0d never began the copy", cycle, p);
        end
        wait_cycles(4);
        model.port[0].hold_beat = 0;
        wait_cycles(200);
        for (int p = 1; p < NUM_PORTS; p++)
        if (model.port[p].poisoned_out != poisoned_before[p] + 1)
          $fatal(1, "bcast_poison: pass %0d: port %0d ended %0d copies poisoned", k, p,
                 model.port[p].poisoned_out - poisoned_before[p]);
        if (model.port[0].poisoned_out != poisoned_before[0])
          $fatal(1, "bcast_poison: pass %0d: port 0 sent a poisoned TLP", k);
        drain();
      end
    endtask

    // RECEIVER OVERFLOW AT THE DOWNSTREAM PORTS
    // Port p's posted credits are used by max-payload writes held at peer q, then one more
    // write goes beyond them. It is dropped, logged at bridge p and reported with ERR_FATAL.
    task test_overflow_down();
      enumerate();
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        int unsigned q = (p % NUM_DSP) + 1;
        tb_requester r = env.ep[p].req;
        string what = $sformatf("overflow_down: port %0d", p);
        bit [31:0] payload[$];
        bit [31:0] value;
        int unsigned hdr;
        int unsigned data;
        int unsigned k = 0;
        tb_tlp t;
        clear_errors(p);
        bridge_wr(p, REG_DEV_CTL, dev_ctl_value(4'b0100));
        settle();
        snapshot_msgs(bridge_rid(p));

        hold_credit_returns(q, 1);
        for (int pass = 0; pass < 2; pass++) begin
          while (avail_hdr(p, 0) >= 1 && avail_data(p, 0) >= MPS_BYTES / 16) begin
            mem_write(p, r.id, bar0[q] + 64'h1_0000 + 64'(MPS_BYTES) * k, MPS_BYTES);
            k++;
            wait_received(p, what);
          end
          wait_cycles(200);
        end

        for (int i = 0; i < MPS_BYTES / 4; i++) payload.push_back(random_dw());
        t = make_mem(1, bar0[q] + 64'h8_0000, MPS_BYTES / 4, 4'hf, 4'hf, r.id, 0, payload);
        hdr = model.port[p].sw_alloc_hdr[0];
        data = model.port[p].sw_alloc_data[0];
        model.port[p].overflow_next = 1;
        model.port[p].send(t);
        wait_received(p, what);
        if (model.port[p].overflow_next) $fatal(1, "%s: the write was not sent as an overflow", what);
        wait_cycles(300);
        if (model.port[p].sw_alloc_hdr[0] != hdr || model.port[p].sw_alloc_data[0] != data)
          $fatal(1, "%s: allocated credits moved from %0d/%0d to %0d/%0d", what, hdr, data,
                 model.port[p].sw_alloc_hdr[0], model.port[p].sw_alloc_data[0]);

        check_aer_log(p, 17, t, what);
        bridge_rd(p, REG_DEV_CTL, value);
        if (!value[18] || value[17])
          $fatal(1, "%s: Device Status %04h, expected Fatal Error Detected only", what,
                 value[31:16]);
        expect_msgs(what, bridge_rid(p), 0, 0, 1);
        hold_credit_returns(q, 0);
        quiet();
        mem_write(p, r.id, bar0[q] + 64'h8_0000, MPS_BYTES);
        mem_read(p, r, bar0[q] + 64'h8_0000, MPS_BYTES);
      end
    endtask
