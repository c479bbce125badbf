    // FORWARDING CORE AND SOURCE BUFFER TESTS

    localparam int unsigned SBR_BIT = 22;
    localparam int unsigned LINK_RATE_NUM = 63;  // 126 of 136 Gb/s, and 63 of 68 Gb/s
    localparam int unsigned LINK_RATE_DEN = 68;
    localparam int unsigned CREDIT_RTT_CYCLES = 533;  // 1 us at 533 MHz

    // Partner credits chosen before the links train
    function void core_pre_reset();
      case (test_name)
        "reset_np": begin
          model.port[1].set_partner_credits(16, 256, 2, 2, 16, 256);
          model.port[NUM_DSP].set_partner_credits(16, 256, 2, 2, 16, 256);
        end
        "ct_err": begin
          for (int p = 1; p < NUM_PORTS; p++)
          model.port[p].set_partner_credits(3, 3 * MPS_BYTES / 16, 8, 8, 16, 256);
        end
        default: ;
      endcase
    endfunction

    // COMMON STEPS
    task wait_for_in_reset(int unsigned p, bit state, string what);
      int unsigned waited = 0;
      while (model.port[p].in_reset != state) begin
        if (waited++ > 2000) $fatal(1, "[%0d] %s: port %0d reset state never became %0d", cycle,
                                    what, p, state);
        @(tick);
      end
    endtask

    task wait_tx_state(int unsigned p, bit busy, int unsigned limit, output bit reached);
      int unsigned waited = 0;
      reached = 1;
      while (model.port[p].tx_busy != busy) begin
        if (waited++ > limit) begin
          reached = 0;
          return;
        end
        @(tick);
      end
    endtask

    task wait_send_q_empty(int unsigned p, int unsigned limit = 200000);
      int unsigned waited = 0;
      while (model.port[p].send_q.size() != 0 || model.port[p].rx_busy) begin
        if (waited++ > limit) $fatal(1, "[%0d] port %0d never sent its queue", cycle, p);
        @(tick);
      end
    endtask

    // Wait for a TLP to be taken by the switch, which stamps its first beat
    task wait_taken(tb_tlp t, int unsigned limit = 20000);
      int unsigned waited = 0;
      while (t.sop_cycle == 0) begin
        if (waited++ > limit) $fatal(1, "[%0d] %s was never taken", cycle, t.describe());
        @(tick);
      end
    endtask

    function int unsigned queued_np(int unsigned p);
      int unsigned n = 0;
      foreach (model.pend[p][i]) begin
        tb_expect e = model.pend[p][i];
        if (e.cls == TB_NP && !e.optional) n++;
      end
      return n;
    endfunction

    // Memory read with the locked type, tracked like any read
    task mem_read_locked(int unsigned port, tb_requester r, bit [63:0] addr, int unsigned ndw,
                         output int unsigned tag);
      tb_tlp t;
      get_tag(r, tag);
      t = make_mem(0, addr, ndw, 4'hf, (ndw > 1) ? 4'hf : 4'h0, r.id, 10'(tag));
      t.dw[0][24] = 1'b1;
      r.track_read(t, shadow, 1);
      model.port[port].send(t);
    endtask

    task hold_credit_returns(int unsigned p, bit on);
      model.port[p].hold_until = on ? cycle + 64'd100_000_000 : 0;
    endtask

    // RESET WITH NON-POSTED REQUESTS QUEUED
    // Non-posted credits are withheld at the port so requests queue in the switch, then the
    // port resets by Secondary Bus Reset or link down while reads, I/O, configuration requests
    // and its own completions are in flight.
    task reset_np_round(int unsigned p, bit by_sbr);
      tb_requester er = env.ep[p].req;
      int unsigned q = (p == 1) ? 2 : 1;
      int unsigned tag;
      int unsigned queued;
      longint unsigned failed_before = root.req.reads_failed;
      bit [31:0] bridge_ctl;
      string how = by_sbr ? "Secondary Bus Reset" : "link down";

      bridge_rd(p, 15, bridge_ctl);
      model.port[p].np_hold = 1;
      model.port[p].ready_pct = 40;
      er.foreign_ok = 1;

      // requests for the port from the root and from a peer
      for (int k = 0; k < 6; k++)
      mem_read(0, root.req, bar0[p] + 64'h200 * k + rand_range(0, 3), rand_range(4, 256), 1, 0);
      for (int k = 0; k < 3; k++)
      mem_write(0, ROOT_ID, bar0[p] + 64'h2000 + 64'h100 * k, rand_range(4, MPS_BYTES));
      for (int k = 0; k < 3; k++)
      mem_read(q, env.ep[q].req, bar2[p] + 64'h100 * k + 64'h1_0000 * q, 64, 1, 0);
      get_tag(root.req, tag);
      model.port[0].send(make_cfg(0, 1, ep_target(p), 0, 4'hf, ROOT_ID, 10'(tag)));
      get_tag(root.req, tag);
      model.port[0].send(make_io(0, 32'(IO_BASE + (p - 1) * 'h1000 + 'h10), 4'hf, ROOT_ID,
                                 10'(tag)));
      get_tag(root.req, tag);
      model.port[0].send(make_io(1, 32'(IO_BASE + (p - 1) * 'h1000 + 'h20), 4'hf, ROOT_ID,
                                 10'(tag), random_dw()));

      // the endpoint's own reads and writes upstream, slowed so one is cut off
      for (int k = 0; k < 3; k++)
      mem_read(p, er, HOST_LOW + 64'h1_0000 * p + 64'h100 * k, 64, 1, 0);
      model.port[p].idle_pct = 50;
      for (int k = 0; k < 3; k++)
      mem_write(p, er.id, HOST_LOW + 64'h1_0000 * p + 64'h2000 + 64'h100 * k, MPS_BYTES);
      wait_cycles(rand_range(80, 160));

      queued = queued_np(p);
      $display("reset_np: %0d non-posted requests queued for port %0d before %s", queued, p, how);
      if (queued == 0) $fatal(1, "reset_np: no request was queued for port %0d", p);

      // the reset
      if (by_sbr) bridge_wr(p, 15, bridge_ctl | (32'h1 << SBR_BIT));
      else model.port[p].link_enable = 0;
      wait_for_in_reset(p, 1, "reset_np");
      @(tick_neg);
      forget_port(p);
      model.port[p].idle_pct = 0;
      wait_cycles(40);
      env.ep[p].reset();

      // first access in the first cycle the port takes one
      mem_write(p, 16'h0000, HOST_LOW + 64'h40, 16);
      model.port[p].eager = 1;
      if (by_sbr) bridge_wr(p, 15, bridge_ctl);
      else model.port[p].link_enable = 1;
      while (!port_ready(p)) @(tick);
      model.port[p].np_hold = 0;
      model.port[p].ready_pct = 100;

      // reads that reached the old endpoint lose their completions with it
      wait_cycles(800);
      $display("reset_np: %s at port %0d: %0d root reads ended with UR, %0d lost with the link",
               how, p, root.req.reads_failed - failed_before, root.req.reads.size());
      root.req.free_all();
      env.ep[q].req.free_all();
      drain();
      er.foreign_ok = 0;

      // the new link carries traffic both ways
      cfg_wr(ep_target(p), 1, 32'h0000_0006);
      mem_write(0, ROOT_ID, bar0[p] + 64'h80, 32);
      mem_read(0, root.req, bar0[p] + 64'h80, 32);
      mem_read(p, er, HOST_LOW + 64'h1_0000 * p + 64'h3000, 32);
      mem_read(q, env.ep[q].req, bar0[p] + 64'h1_0000 * q, 32);
      drain();
    endtask

    task test_reset_np();
      enumerate();
      settle();
      model.follow_resets = 1;
      reset_np_round(1, 1);
      reset_np_round(NUM_DSP, 0);
    endtask

    // LOCKED READS
    task test_locked();
      int unsigned p = 1;
      int unsigned q = 2;
      int unsigned tag;
      tb_requester qr = env.ep[q].req;
      longint unsigned out_before;
      enumerate();
      settle();
      model.follow_resets = 1;

      // MRdLk from the root, answered with CplDLk, locks the egress
      mem_read_locked(0, root.req, bar0[p] + 64'h100, 16, tag);
      wait_reads(root.req);
      wait_cycles(20);
      if (!model.locked[p]) $fatal(1, "locked: the MRdLk never left port %0d", p);

      // peer traffic waits, the root's passes
      out_before = model.port[p].tlps_out;
      for (int k = 0; k < 4; k++)
      mem_write(q, qr.id, bar0[p] + 64'h1000 + 64'h100 * k, rand_range(4, MPS_BYTES));
      mem_read(q, qr, bar2[p] + 64'h1000, 64, 1, 0);
      wait_cycles(rand_range(0, 30));
      for (int k = 0; k < 4; k++)
      mem_write(0, ROOT_ID, bar0[p] + 64'h3000 + 64'h100 * k, rand_range(4, MPS_BYTES));
      mem_read_locked(0, root.req, bar2[p] + 64'h200, 8, tag);
      wait_reads(root.req);
      wait_cycles(300);
      if (model.port[p].tlps_out - out_before != 5)
        $fatal(1, "locked: port %0d sent %0d TLPs while locked, the root sent it 5", p,
               model.port[p].tlps_out - out_before);
      if (qr.reads.size() == 0) $fatal(1, "locked: the peer read passed the lock");

      // Unlock releases the egress
      model.port[0].send(make_msg(ROUTE_BCAST, 8'h00, ROOT_ID));
      wait_reads(qr);
      drain();
      if (model.locked[p]) $fatal(1, "locked: the Unlock never left port %0d", p);

      // MRdLk from a downstream port is UR
      get_tag(qr, tag);
      begin
        tb_tlp t = make_mem(0, HOST_LOW + 64'h40, 1, 4'hf, 4'h0, qr.id, 10'(tag));
        t.dw[0][24] = 1'b1;
        model.port[q].send(t);
      end
      expect_status(qr, tag, STATUS_UR, "MRdLk from a downstream port");

      // a port reset clears the lock
      mem_read_locked(0, root.req, bar0[p] + 64'h200, 4, tag);
      wait_reads(root.req);
      for (int k = 0; k < 2; k++) mem_write(q, qr.id, bar0[p] + 64'h4000 + 64'h100 * k, 64);
      wait_cycles(100);
      model.port[p].link_enable = 0;
      wait_for_in_reset(p, 1, "locked");
      @(tick_neg);
      forget_port(p);
      wait_cycles(30);
      env.ep[p].reset();
      model.port[p].link_enable = 1;
      while (!port_ready(p)) @(tick);
      out_before = model.port[p].tlps_out;
      for (int k = 0; k < 4; k++) mem_write(q, qr.id, bar0[p] + 64'h5000 + 64'h100 * k, 64);
      mem_read(q, qr, bar2[p] + 64'h1000, 64, 1, 0);
      wait_reads(qr, 3000);
      if (model.port[p].tlps_out - out_before < 5)
        $fatal(1, "locked: peer traffic still held after the reset of port %0d", p);
      drain();
    endtask

    // COMPLETION BUILT FOR A LOCKED PORT
    // The device behind a locked egress sends a request the switch answers itself. Its
    // completion must stay in the switch until the Unlock has left that egress.
    task test_locked_cpl();
      int unsigned p = 1;
      tb_requester r = env.ep[p].req;
      longint unsigned worst = 0;
      enumerate();
      settle();
      for (int k = 0; k < 8; k++) begin
        int unsigned kind = k % 4;
        int unsigned lock_tag;
        int unsigned tag;
        longint unsigned unlock_cycle;
        longint unsigned waited = 0;
        tb_tlp t;
        string what;
        mem_read_locked(0, root.req, bar0[p] + 64'h100 * k, 4, lock_tag);
        wait_reads(root.req);
        wait_cycles(10);
        if (!model.locked[p]) $fatal(1, "locked_cpl: the MRdLk never left port %0d", p);

        // a request that hits no window, one into its own window, a configuration read and
        // an MRdLk, all answered UR by the switch
        get_tag(r, tag);
        case (kind)
          0: begin
            t = make_mem(0, MEM_BASE + UP_WINDOW_BYTES - WINDOW_BYTES + 64'h40 * k, 1, 4'hf, 4'h0,
                         r.id, 10'(tag));
            what = "read into the upstream hole";
          end
          1: begin
            t = make_mem(0, bar0[p] + 64'h40 * k, 1, 4'hf, 4'h0, r.id, 10'(tag));
            what = "read into its own window";
          end
          2: begin
            t = make_cfg(0, 1, {SWITCH_BUS, 5'd0, 3'd0}, 0, 4'hf, r.id, 10'(tag));
            what = "configuration read";
          end
          default: begin
            t = make_mem(0, HOST_LOW + 64'h40 * k, 1, 4'hf, 4'h0, r.id, 10'(tag));
            t.dw[0][24] = 1'b1;
            what = "MRdLk";
          end
        endcase
        model.port[p].send(t);
        wait_cycles((k < 4) ? 300 : 40);
        if (r.cpls.exists(tag) && r.cpls[tag].size() != 0)
          $fatal(1, "[%0d] locked_cpl: the completion of a %s left port %0d before the Unlock",
                 cycle, what, p);
        if (!model.locked[p]) $fatal(1, "locked_cpl: port %0d lost its lock", p);

        model.port[0].send(make_msg(ROUTE_BCAST, 8'h00, ROOT_ID));
        while (model.locked[p]) begin
          if (waited++ > 2000) $fatal(1, "[%0d] locked_cpl: the Unlock never left port %0d", cycle,
                                      p);
          @(tick);
        end
        unlock_cycle = cycle;
        expect_status(r, tag, STATUS_UR, what);
        if (cycle - unlock_cycle > worst) worst = cycle - unlock_cycle;
        $display("locked_cpl: %s answered UR %0d cycles after the Unlock left port %0d", what,
                 cycle - unlock_cycle, p);
        drain();
      end
      $display("locked_cpl: worst %0d cycles from the Unlock to the completion", worst);
    endtask

    // BUS NUMBERS REWRITTEN UNDER TRAFFIC
    // Every downstream bridge moves between bus ranges inside a block of its own, so ranges
    // never overlap. Completions, ID-routed messages and configuration requests in flight
    // are routed by the value at their decode, and TLPs entering downstream ports within the
    // update window may take either egress.
    function bit [7:0] bus_block(int unsigned p);
      return 8'h20 + 8'(8 * (p - 1));
    endfunction

    function bit [31:0] bus_choice(int unsigned p, int unsigned k);
      bit [7:0] b = bus_block(p);
      bit [7:0] own = 8'(SWITCH_BUS + p);
      bit [7:0] sec;
      bit [7:0] sub;
      case (k)
        0: begin
          sec = own;
          sub = own;
        end
        1: begin
          sec = b;
          sub = b + 3;
        end
        2: begin
          sec = b + 2;
          sub = b + 7;
        end
        3: begin
          sec = 0;
          sub = b + 7;
        end
        default: begin
          sec = b + 5;
          sub = b + 1;
        end
      endcase
      return {8'h0, sub, sec, SWITCH_BUS};
    endfunction

    // A bus of some port's block or original bus, or bus 0, never one of port skip
    function bit [7:0] random_bus(int unsigned skip);
      forever begin
        int unsigned p = rand_range(0, NUM_DSP);
        if (p == 0) return chance(50) ? 8'h00 : 8'h7f;
        if (p == skip) continue;
        return chance(20) ? 8'(SWITCH_BUS + p) : bus_block(p) + 8'(rand_range(0, 7));
      end
    endfunction

    function tb_tlp id_routed(bit [15:0] from, bit [15:0] target, bit with_msg);
      bit [31:0] payload[$];
      int unsigned n = rand_range(0, 8);
      for (int k = 0; k < n; k++) payload.push_back(random_dw());
      if (with_msg) return make_msg(ROUTE_ID, CODE_VENDOR0, from, {target, 16'h0}, 0, payload);
      return make_cpl(STATUS_SC, from, target, 10'(rand_range(0, 1023)), 4 * n, 0, payload);
    endfunction

    task test_bus_rewrite();
      bit done = 0;
      int unsigned rewrites = 0;
      enumerate();
      settle();
      root.req.foreign_ok = 1;
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].req.foreign_ok = 1;
      fork
        begin
          for (int k = 0; k < 40; k++) begin
            int unsigned p = rand_range(1, NUM_DSP);
            repeat (rand_range(2, 8)) begin
              bit [15:0] target = {random_bus(0), 5'(rand_range(0, 1)), 3'd0};
              case (rand_range(0, 2))
                0: model.port[0].send(id_routed(ROOT_ID, target, 0));
                1: model.port[0].send(id_routed(ROOT_ID, target, 1));
                default:
                model.port[0].send(make_cfg(
                                   0, 1, target, rand_range(0, 15), 4'hf, ROOT_ID, 10'(
                                   768 + rand_range(0, 255))));
              endcase
              wait_cycles(rand_range(0, 6));
            end
            begin
              bit [31:0] range = bus_choice(p, rand_range(0, 4));
              if (model.verbose)
                $display("[%0d] bus_rewrite: port %0d secondary %02h subordinate %02h", cycle, p,
                         range[15:8], range[23:16]);
              bridge_wr(p, 6, range);
            end
            rewrites++;
          end
          done = 1;
        end
        begin
          while (!done) begin
            int unsigned s = rand_range(1, NUM_DSP);
            bit [15:0] target = {random_bus(s), 5'(rand_range(0, 1)), 3'd0};
            model.port[s].send(id_routed(env.ep[s].req.id, target, chance(30)));
            wait_cycles(rand_range(0, 3));
          end
        end
      join
      drain();
      $display("bus_rewrite: %0d rewrites, %0d TLPs decoded inside an update window", rewrites,
               model.alt_next);
      for (int p = 1; p < NUM_PORTS; p++) bridge_wr(p, 6, bus_choice(p, 0));
      settle();
      root.req.foreign_ok = 0;
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].req.foreign_ok = 0;
      mem_read(0, root.req, bar0[1] + 64'h40, 16);
      mem_read(1, env.ep[1].req, HOST_LOW + 64'h40, 16);
    endtask

    // CONFIGURATION WRITE WITH THE RX ERROR FLAG
    // The first transmission ends with rx_err and may carry a corrupted header or data; the
    // replay carries the real request. Every later read is checked against the model.
    task cfg_write_replayed(bit [15:0] target, bit type1, int unsigned reg_num, bit [31:0] value,
                            bit [15:0] bad_target, int unsigned bad_reg, bit [31:0] bad_value);
      int unsigned tag;
      tb_tlp t;
      tb_tlp bad;
      get_tag(root.req, tag);
      t = make_cfg(1, type1, target, reg_num, 4'hf, ROOT_ID, 10'(tag), byte_swap(value));
      bad = make_cfg(1, type1, bad_target, bad_reg, 4'hf, ROOT_ID, 10'(tag), byte_swap(bad_value));
      t.bad_dw = bad.dw;
      t.inject_err = 1;
      model.port[0].send(t);
      expect_status(root.req, tag, STATUS_SC, "replayed configuration write");
    endtask

    task test_cfg_rx_err();
      bit [31:0] value;
      bit [31:0] old_value;
      int unsigned resets_seen = 0;
      bit watching = 1;
      enumerate();
      settle();
      fork
        while (watching) begin
          for (int p = 1; p < NUM_PORTS; p++) if (model.port[p].in_reset) resets_seen++;
          @(tick);
        end
      join_none

      for (int p = 0; p < NUM_PORTS; p++) begin
        bit [15:0] target = (p == 0) ? up_target() : dn_target(p);
        bit type1 = (p != 0);

        // identical replay
        value = random_dw();
        cfg_write_replayed(target, type1, 3, value, target, 3, value);
        bridge_rd(p, 3, value);

        // corrupted data: the value of the failed copy must not stick
        bridge_rd(p, 30, old_value);
        cfg_write_replayed(target, type1, 30, old_value ^ 32'h5, target, 30, old_value ^ 32'ha);
        bridge_rd(p, 30, value);

        // corrupted register number: the failed copy would set Secondary Bus Reset or move a
        // window, and neither may happen
        bridge_rd(p, 15, old_value);
        cfg_write_replayed(target, type1, 3, random_dw(), target, 15,
                           old_value | (32'h1 << SBR_BIT));
        bridge_rd(p, 15, value);
        cfg_write_replayed(target, type1, 36, random_dw(), target, 8, 32'h0000_fff0);
        bridge_rd(p, 8, value);
      end

      // a Type 0 write whose failed copy names another bus and device, so a capture of it
      // would change the upstream bridge's ID in every later completion
      cfg_write_replayed(up_target(), 0, 3, random_dw(), {8'h77, 5'd9, 3'd0}, 3, 0);
      bridge_rd(0, 0, value);
      for (int p = 1; p < NUM_PORTS; p++) bridge_rd(p, 0, value);

      // the same under traffic, with random registers
      attr_pct = 0;
      for (int k = 0; k < 20; k++) begin
        int unsigned p = rand_range(0, NUM_DSP);
        bit [15:0] target = (p == 0) ? up_target() : dn_target(p);
        int unsigned q = rand_range(1, NUM_DSP);
        mem_write(0, ROOT_ID, bar0[q] + 64'h100 * k, rand_range(4, MPS_BYTES));
        mem_write(q, env.ep[q].req.id, HOST_LOW + 64'h1_0000 * q + 64'h100 * k, 64);
        cfg_write_replayed(target, p != 0, 36, random_dw(), target, 3, random_dw());
        bridge_rd(p, 36, value);
      end
      watching = 0;
      if (resets_seen != 0)
        $fatal(1, "cfg_rx_err: a downstream port was in reset for %0d cycles", resets_seen);
      bridge_rd(0, 65, value);
    endtask

    // SECOND BEAT OF A DOWNSTREAM TLP AGAINST A CONFIGURATION WRITE
    // P2P request redirect at the source bridge decides between the peer and port 0, so the
    // register state a write from port p to the peer's window saw is visible in its egress.
    task late_beat_case(int unsigned p, int unsigned q, int unsigned hold_at, int unsigned gap,
                        int unsigned ndw, string what);
      int unsigned tag;
      bit [31:0] acs;
      tb_tlp t;
      tb_tlp w;
      bit [31:0] payload[$];
      longint unsigned taken_before = model.port[p].rx_taken;
      for (int k = 0; k < ndw; k++) payload.push_back(random_dw());
      bridge_rd(p, 85, acs);
      t = make_mem(1, bar0[q] + 64'h1_0000 * p + 64'h40 * rand_range(0, 60), ndw, 4'hf, 4'hf,
                   env.ep[p].req.id, 0, payload);
      model.port[p].hold_beat = hold_at;
      model.port[p].send(t);
      while (model.port[p].rx_taken < taken_before + hold_at) @(tick);

      // the write, then the held beat a chosen number of cycles after its beat
      get_tag(root.req, tag);
      w = make_cfg(1, 1, dn_target(p), 85, 4'hf, ROOT_ID, 10'(tag), byte_swap(acs ^ 32'h2));
      model.port[0].send(w);
      wait_taken(w);
      while (cycle < w.sop_cycle + gap) @(tick);
      model.port[p].hold_beat = 0;
      expect_status(root.req, tag, STATUS_SC, "redirect write");
      wait_send_q_empty(p);
      drain();
      $display("late_beat: %s, first 256 bits %0d cycles after the write", what,
               longint'(t.head_cycle) - longint'(w.sop_cycle));
    endtask

    task test_cfg_late_beat();
      int unsigned p = 1;
      int unsigned q = 2;
      enumerate();
      settle();
      for (int round = 0; round < 4; round++) begin
        // second beat 17 or more cycles after the write: new value
        late_beat_case(p, q, 1, 17 + rand_range(0, 6), rand_range(5, 16), "late second beat");
        // first 256 bits before the write, later beats after it: old value
        late_beat_case(p, q, 2, 24, rand_range(9, 16), "late third beat");
        // inside the window: either
        late_beat_case(p, q, 1, rand_range(0, 16), rand_range(5, 16), "second beat in the window");
      end
    endtask

    // CUT-THROUGH ERRORS
    // The source is stopped before its last beat until the egresses expected to start have
    // started, while egresses short of partner credits or with tx_ready low wait. The model
    // takes every poisoned end as a TLP that failed at ingress and whose first beat that egress
    // had offered by the cycle the failing beat was taken, once per egress. A copy that started
    // and then left unpoisoned shows up as a duplicate or an unexpected TLP.
    int unsigned ct_started_cases;

    function tb_tlp ct_tlp(int unsigned kind, int unsigned src, int unsigned dst);
      bit [31:0] payload[$];
      for (int k = 0; k < MPS_BYTES / 4; k++) payload.push_back(random_dw());
      if (kind == 0)
        return make_msg(ROUTE_BCAST, CODE_VENDOR0, ROOT_ID, 32'h0000_1ab4, random_dw(), payload);
      if (src == 0) return make_mem(1, bar0[dst] + 64'h800, MPS_BYTES / 4, 4'hf, 4'hf, ROOT_ID, 0,
                                   payload);
      return make_mem(1, HOST_LOW + 64'h1_0000 * src + 64'h800, MPS_BYTES / 4, 4'hf, 4'hf,
                      env.ep[src].req.id, 0, payload);
    endfunction

    // kind: 0 broadcast, 1 unicast down to a ready port, 2 unicast down to a waiting port,
    // 3 unicast up. error: 0 RX error flag, 1 a whole beat short, 2 a whole beat long, so every
    // dword the header promises can arrive before the last beat, 3 two dwords short, 4 two
    // dwords long.
    task ct_case(int unsigned kind, int unsigned error);
      int unsigned src = (kind == 3) ? 1 : 0;
      int unsigned lanes = (src == 0) ? 8 : 4;
      bit [MAX_PORTS-1:0] want_start = '0;
      bit [MAX_PORTS-1:0] short_credit = '0;
      bit [MAX_PORTS-1:0] low_ready = '0;
      bit [MAX_PORTS-1:0] poisoned = '0;
      longint unsigned poisoned_before[MAX_PORTS];
      longint unsigned out_before[MAX_PORTS];
      tb_tlp t;
      string errs[5] = '{"RX error flag", "a beat short", "a beat long", "short", "long"};
      string kinds[4] = '{"broadcast", "unicast down", "unicast to a waiting port", "unicast up"};

      // roles of the egresses
      case (kind)
        0: begin
          for (int p = 1; p < NUM_PORTS; p++) begin
            if (p % 2 == 1) want_start[p] = 1;
            else if (p % 4 == 2) short_credit[p] = 1;
            else low_ready[p] = 1;
          end
        end
        1: want_start[1] = 1;
        2: short_credit[2] = 1;
        default: want_start[0] = 1;
      endcase
      for (int p = 1; p < NUM_PORTS; p++) hold_credit_returns(p, 1);

      // exhaust the posted credits of the waiting ports
      for (int p = 1; p < NUM_PORTS; p++)
      if (short_credit[p])
        for (int k = 0; k < 3; k++) mem_write(0, ROOT_ID, bar0[p] + 64'h100 * k, MPS_BYTES);
      wait_send_q_empty(0);
      wait_cycles(100);
      for (int p = 1; p < NUM_PORTS; p++) if (low_ready[p]) model.port[p].ready_pct = 0;

      // the failing TLP, held before its last beat
      t = ct_tlp(kind, src, (kind == 2) ? 2 : 1);
      if (error == 0) t.inject_err = 1;
      for (int k = 0; k < lanes && error == 1; k++) void'(t.dw.pop_back());
      for (int k = 0; k < lanes && error == 2; k++) t.dw.push_back(random_dw());
      for (int k = 0; k < 2 && error == 3; k++) void'(t.dw.pop_back());
      for (int k = 0; k < 2 && error == 4; k++) t.dw.push_back(random_dw());
      model.port[src].hold_beat = (t.dw.size() - 1) / lanes;
      for (int p = 0; p < NUM_PORTS; p++) begin
        poisoned_before[p] = model.port[p].poisoned_out;
        out_before[p] = model.port[p].tlps_out;
      end
      model.port[src].send(t);
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit reached;
        if (want_start[p]) wait_tx_state(p, 1, 400, reached);
      end
      wait_cycles(4);
      model.port[src].hold_beat = 0;
      wait_cycles(60);
      for (int p = 1; p < NUM_PORTS; p++) if (low_ready[p]) model.port[p].ready_pct = 100;
      wait_cycles(200);
      for (int p = 0; p < NUM_PORTS; p++)
      poisoned[p] = (model.port[p].poisoned_out != poisoned_before[p]);
      if (poisoned != '0) ct_started_cases++;
      for (int p = 1; p < NUM_PORTS; p++)
      if (short_credit[p] && poisoned[p])
        $fatal(1, "ct_err: port %0d had no partner credits and still sent the failed TLP", p);

      // a poisoned end leaves the partner's credits untouched: with returns held, the replay
      // and two more max-payload writes use exactly the three posted credits
      for (int p = 1; p < NUM_PORTS; p++)
      if (poisoned[p])
        for (int k = 0; k < 2 + (error != 0); k++)
        mem_write(0, ROOT_ID, bar0[p] + 64'h1000 + 64'h100 * k, MPS_BYTES);
      wait_send_q_empty(0);
      wait_cycles(400);
      for (int p = 1; p < NUM_PORTS; p++)
      if (poisoned[p] && model.port[p].tlps_out - out_before[p] != 3)
        $fatal(1, "ct_err: %s, %s: port %0d sent %0d of 3 TLPs on its partner's 3 credits",
               kinds[kind], errs[error], p, model.port[p].tlps_out - out_before[p]);
      $display("ct_err: %s, %s: poisoned at ports %b", kinds[kind], errs[error], poisoned);

      for (int p = 1; p < NUM_PORTS; p++) hold_credit_returns(p, 0);
      drain();
    endtask

    task test_ct_err();
      enumerate();
      settle();
      ct_started_cases = 0;
      for (int kind = 0; kind < 4; kind++)
      for (int error = 0; error < 5; error++) ct_case(kind, error);
      if (ct_started_cases == 0) $fatal(1, "ct_err: no failing TLP ever started at an egress");
    endtask

    // RATE MEASUREMENTS
    function void pace_links(bit on);
      for (int p = 0; p < NUM_PORTS; p++) begin
        model.port[p].rate_num = on ? LINK_RATE_NUM : 0;
        model.port[p].rate_den = on ? LINK_RATE_DEN : 0;
      end
    endfunction

    function int unsigned beats_of(int unsigned dws, int unsigned port);
      int unsigned lanes = (port == 0) ? 8 : 4;
      return (dws + lanes - 1) / lanes;
    endfunction

    // Downstream ports writing upstream together, then one port alone at a beat every cycle
    task test_upstream_rate();
      int unsigned writes = 48;
      longint unsigned taken[MAX_PORTS];
      longint unsigned slots[MAX_PORTS];
      longint unsigned out_before;
      longint unsigned start;
      longint unsigned cycles;
      int unsigned up_beats = beats_of(3 + MPS_BYTES / 4, 0);
      enumerate();
      settle();

      pace_links(1);
      for (int p = 1; p < NUM_PORTS; p++) begin
        taken[p] = model.port[p].rx_taken;
        slots[p] = model.port[p].rate_slots;
      end
      out_before = model.port[0].tlps_out;
      start = cycle;
      for (int k = 0; k < writes; k++)
      for (int p = 1; p < NUM_PORTS; p++)
      mem_write(p, env.ep[p].req.id, HOST_LOW + 64'h1_0000 * p + 64'(MPS_BYTES) * k, MPS_BYTES);
      while (model.port[0].tlps_out - out_before < writes * NUM_DSP) @(tick);
      cycles = cycle - start;
      for (int p = 1; p < NUM_PORTS; p++) begin
        taken[p] = model.port[p].rx_taken - taken[p];
        slots[p] = model.port[p].rate_slots - slots[p];
        $display("upstream_rate: port %0d took %0d beats in %0d link slots (%0d%%)", p, taken[p],
                 slots[p], taken[p] * 100 / slots[p]);
      end
      $display("upstream_rate: port 0 sent %0d beats in %0d cycles, %0d%% of its %0d/%0d link rate",
               writes * NUM_DSP * up_beats, cycles,
               writes * NUM_DSP * up_beats * 100 * LINK_RATE_DEN / (cycles * LINK_RATE_NUM),
               LINK_RATE_NUM, LINK_RATE_DEN);
      if (writes * NUM_DSP * up_beats * 100 * LINK_RATE_DEN < 95 * cycles * LINK_RATE_NUM)
        $fatal(1, "upstream_rate: port 0 below 95%% of its link rate");
      drain();

      // one port at 128 bits every cycle, read by the upstream egress while still arriving
      pace_links(0);
      model.lat_count = 0;
      model.lat_sum = 0;
      model.lat_max = 0;
      model.lat_min = 64'hffff_ffff;
      taken[1] = model.port[1].rx_taken;
      slots[1] = model.port[1].rx_offered;
      out_before = model.port[0].tlps_out;
      start = cycle;
      for (int k = 0; k < writes; k++)
      mem_write(1, env.ep[1].req.id, HOST_LOW + 64'h8_0000 + 64'(MPS_BYTES) * k, MPS_BYTES);
      wait_send_q_empty(1);
      taken[1] = model.port[1].rx_taken - taken[1];
      slots[1] = model.port[1].rx_offered - slots[1];
      drain();
      $display("upstream_rate: port 1 alone: %0d of %0d offered beats taken (%0d%%)", taken[1],
               slots[1], taken[1] * 100 / slots[1]);
      if (taken[1] * 100 < 95 * slots[1])
        $fatal(1, "upstream_rate: port 1 alone took less than 95%% of its offered beats");
      if (model.lat_count != 0)
        $display("upstream_rate: first beat out %0d to %0d cycles after the first beat in, %0d %s",
                 model.lat_min, model.lat_max, beats_of(3 + MPS_BYTES / 4, 1), "beats in");
    endtask

    // CREDIT ROUND TRIP
    // Every UpdateFC takes 533 cycles to reach the sender, which offers TLPs at its link rate.
    // The figure is the share of the sender's link slots that carried a beat, taken once two
    // round trips have passed so the first advertised credits do not count.
    task rtt_case(int unsigned port, bit cpl, int unsigned bytes, output int unsigned permille);
      int unsigned ndw = bytes / 4;
      int unsigned beats = beats_of(3 + ndw, port);
      int unsigned count = 4500 * LINK_RATE_NUM / LINK_RATE_DEN / beats + 1;
      longint unsigned taken;
      longint unsigned slots;
      longint unsigned start;
      model.port[port].fc_delay = CREDIT_RTT_CYCLES;
      for (int k = 0; k < count; k++) begin
        int unsigned p = (k % NUM_DSP) + 1;
        bit [31:0] payload[$];
        tb_tlp t;
        for (int d = 0; d < ndw; d++) payload.push_back(random_dw());
        if (port == 0 && !cpl)
          t = make_mem(1, bar0[p] + 64'(bytes) * (k / NUM_DSP) % 64'h8_0000, ndw, 4'hf, 4'hf,
                       ROOT_ID, 0, payload);
        else if (port == 0)
          t = make_cpl(STATUS_SC, ROOT_ID, env.ep[p].req.id, 10'(k), bytes, 0, payload);
        else if (!cpl)
          t = make_mem(1, HOST_LOW + 64'(bytes) * k % 64'h8_0000, ndw, 4'hf, 4'hf,
                       env.ep[port].req.id, 0, payload);
        else t = make_cpl(STATUS_SC, env.ep[port].req.id, ROOT_ID, 10'(k), bytes, 0, payload);
        model.port[port].send(t);
      end
      start = cycle;
      while (cycle < start + 2 * CREDIT_RTT_CYCLES) @(tick);
      taken = model.port[port].rx_taken;
      slots = model.port[port].rate_slots;
      wait_send_q_empty(port);
      taken = model.port[port].rx_taken - taken;
      slots = model.port[port].rate_slots - slots;
      permille = (slots == 0) ? 0 : taken * 1000 / slots;
      model.port[port].fc_delay = 0;
      drain();
      $display("credit_rtt: %s of %0d bytes into port %0d: %0d of %0d offered beats (%0d.%0d%%)",
               cpl ? "completions" : "posted writes", bytes, port, taken, slots, permille / 10,
               permille % 10);
    endtask

    task test_credit_rtt();
      int unsigned sizes[$] = '{128, 256, MPS_BYTES};
      int unsigned low = 0;
      enumerate();
      settle();
      root.req.foreign_ok = 1;
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].req.foreign_ok = 1;
      pace_links(1);
      foreach (sizes[i]) begin
        if (sizes[i] > MPS_BYTES || (i == 2 && MPS_BYTES <= 256)) continue;
        for (int port = 0; port < 2; port++)
        for (int cpl = 0; cpl < 2; cpl++) begin
          int unsigned permille;
          rtt_case(port, cpl, sizes[i], permille);
          if (permille < 950) low++;
        end
      end
      pace_links(0);
      root.req.foreign_ok = 0;
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].req.foreign_ok = 0;
      if (low != 0) $fatal(1, "credit_rtt: %0d cases below 95%% of the offered beats", low);
    endtask
