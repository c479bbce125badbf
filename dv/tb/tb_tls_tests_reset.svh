    // PORT RESET OUTCOME TESTS

    localparam bit [31:0] SBR_MASK = 32'h0040_0000;

    // Partner credits chosen before the links train
    function void reset_outcome_pre_reset();
      case (test_name)
        "reset_peer_sbr", "reset_source_down":
        model.port[2].set_partner_credits(16, 256, 1, 8, 16, 256);
        "reset_sbr_pulse", "reset_port_pulse": begin
          for (int p = 1; p < NUM_PORTS; p++)
          model.port[p].set_partner_credits(16, 256, rand_range(1, 2), 8, 16, 256);
        end
        "reset_posted_log":
        model.port[1].set_partner_credits(2, 2 * MPS_BYTES / 16, 8, 8, 16, 256);
        default: ;
      endcase
    endfunction

    // COMMON STEPS
    // Forget each port's agents in the first cycle it shows its reset, which may last a cycle
    task catch_resets(bit [MAX_PORTS-1:0] ports, int unsigned limit = 4000);
      bit [MAX_PORTS-1:0] left = ports;
      int unsigned waited = 0;
      forever begin
        for (int p = 1; p < NUM_PORTS; p++) begin
          if (left[p] && (model.port[p].in_reset || !model.port[p].fc_init_ready)) begin
            forget_port(p);
            left[p] = 0;
          end
        end
        if (left == 0) break;
        if (waited++ > limit)
          $fatal(1, "[%0d] reset: ports %b never showed a reset", cycle, left);
        @(tick);
      end
    endtask

    // Wait until every dropped request has its outcome and every TLP still due has left
    task wait_outcomes(int unsigned limit = 20000);
      int unsigned waited = 0;
      forever begin
        bit busy = model.reset_answers_open() != 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (model.pending_count(p, 0) != 0) busy = 1;
          if (model.port[p].send_q.size() != 0 || model.port[p].rx_busy) busy = 1;
        end
        if (!busy) break;
        if (waited++ > limit) begin
          model.report_lost();
          $fatal(1, "[%0d] reset: outcomes of the dropped requests never settled", cycle);
        end
        @(tick);
      end
    endtask

    task wait_ports_ready(bit [MAX_PORTS-1:0] ports, string what, int unsigned limit = 4000);
      int unsigned waited = 0;
      forever begin
        bit [MAX_PORTS-1:0] late = '0;
        for (int p = 1; p < NUM_PORTS; p++) if (ports[p] && !port_ready(p)) late[p] = 1;
        if (late == 0) break;
        if (waited++ > limit) begin
          for (int p = 1; p < NUM_PORTS; p++)
          if (late[p])
            $display("  port %0d: link up %0d, in reset %0d, fc_init_ready %0d, InitFC values %0d",
                     p, model.port[p].link_up, model.port[p].in_reset,
                     model.port[p].fc_init_ready, model.port[p].sw_values_seen);
          $fatal(1, "[%0d] %s: ports %b never came back after their reset", cycle, what, late);
        end
        @(tick);
      end
    endtask

    // A write from the endpoint offered during the reset, taken in the first cycle it can be
    task eager_write(int unsigned p);
      mem_write(p, 16'h0000, HOST_LOW + 64'h1_0000 * p + 64'h40, 16);
      model.port[p].eager = 1;
    endtask

    // Secondary Bus Reset of one bridge, set until every port it resets has shown the reset
    task sbr_reset(int unsigned b, bit [MAX_PORTS-1:0] ports);
      bit [31:0] control;
      bridge_rd(b, 15, control);
      fork
        catch_resets(ports);
        bridge_wr(b, 15, control | SBR_MASK);
      join
      for (int p = 1; p < NUM_PORTS; p++) if (ports[p]) eager_write(p);
      wait_cycles(rand_range(4, 30));
      bridge_wr(b, 15, control);
    endtask

    // AtomicOp CAS with 128-bit operands and a 64-bit address, twelve dwords
    function tb_tlp make_cas(bit [63:0] addr, bit [15:0] rid, bit [9:0] tag_bits);
      tb_tlp t = new();
      t.dw.push_back(make_dw0(3'b011, 5'b01110, tag_bits, 8));
      t.dw.push_back({rid, tag_bits[7:0], 4'hf, 4'hf});
      t.dw.push_back(addr[63:32]);
      t.dw.push_back({addr[31:5], 5'b00000});
      for (int k = 0; k < 8; k++) t.dw.push_back(random_dw());
      return t;
    endfunction

    // Take the partner's only non-posted credit at port p with a read that its endpoint answers
    task plug_np_credit(int unsigned p);
      model.port[p].np_hold = 1;
      mem_read(0, root.req, bar0[p] + 64'h40, 16);
      wait_cycles(20);
    endtask

    task wait_queued_np(int unsigned p, int unsigned count, string what);
      int unsigned waited = 0;
      while (queued_np(p) < count) begin
        if (waited++ > 4000)
          $fatal(1, "[%0d] %s: %0d of %0d requests queued for port %0d", cycle, what,
                 queued_np(p), count, p);
        @(tick);
      end
      wait_cycles(40);
    endtask

    // Traffic both ways through a port after its reset, checked against the model
    task traffic_after_reset(int unsigned p, int unsigned q);
      tb_requester r = env.ep[p].req;
      mem_write(0, ROOT_ID, bar0[p] + 64'h3000, rand_range(4, MPS_BYTES));
      mem_read(0, root.req, bar0[p] + 64'h3000, 64);
      mem_write(p, r.id, HOST_LOW + 64'h1_0000 * p + 64'h3000, rand_range(4, MPS_BYTES));
      mem_read(p, r, HOST_LOW + 64'h1_0000 * p + 64'h3000, 64);
      mem_read(p, r, bar2[q] + 64'h1_0000 * p + 64'h100, 32);
      mem_read(q, env.ep[q].req, bar2[p] + 64'h1_0000 * q + 64'h100, 32);
    endtask

    // UPSTREAM SECONDARY BUS RESET WITH A PEER REQUEST WAITING
    // A root read and a peer read from port 1 wait at port 2 for NP credits, once alone and once
    // with an AtomicOp from port 1 to port 2 still arriving. The reset of port 1 drops the peer
    // requests' answers, the root's read gets exactly one UR, and port 1 comes back.
    task test_reset_peer_sbr();
      tb_requester r = env.ep[1].req;
      enumerate();
      settle();
      for (int round = 0; round < 2; round++) begin
        longint unsigned root_failed = root.req.reads_failed;
        longint unsigned peer_failed = r.reads_failed;
        plug_np_credit(2);
        mem_read(0, root.req, bar0[2] + 64'h100 * round, 64, 1, 0);
        mem_read(1, r, bar2[2] + 64'h1_0000 + 64'h100 * round, 64, 1, 0);
        wait_queued_np(2, 2, "reset_peer_sbr");
        if (round == 1) begin
          int unsigned tag;
          longint unsigned taken = model.port[1].rx_taken;
          get_tag(r, tag);
          model.port[1].hold_beat = 2;
          model.port[1].send(make_cas(bar2[2] + 64'h1_0000 + 64'h800, r.id, 10'(tag)));
          for (int waited = 0; model.port[1].rx_taken < taken + 2; waited++) begin
            if (waited > 4000)
              $fatal(1, "reset_peer_sbr: port 1 never took the AtomicOp's first beats");
            @(tick);
          end
          wait_cycles(20);
        end

        sbr_reset(0, downstream_ports());
        model.port[1].hold_beat = 0;
        model.port[2].np_hold = 0;
        bring_back(downstream_ports());
        wait_outcomes();
        if (root.req.reads_failed != root_failed + 1 || root.req.reads.size() != 0)
          $fatal(1, "reset_peer_sbr: the root's read got %0d UR completions, %0d reads open",
                 root.req.reads_failed - root_failed, root.req.reads.size());
        if (r.reads_failed != peer_failed)
          $fatal(1, "reset_peer_sbr: port 1 got a completion for its request after its reset");
        if (round == 0) $display("reset_peer_sbr: one UR for the root, none for port 1");
        else $display("reset_peer_sbr: with an AtomicOp cut off at ingress, the same");
        traffic_after_reset(1, 2);
        drain();
      end
    endtask

    // SOURCE PORT RESET BEFORE THE EGRESS RESET
    // Port 1's peer read waits at port 2. Port 1's link drops and comes back, so the read is
    // older than port 1's reset and port 1 may not take InitFC while it is held. Secondary Bus
    // Reset of port 2 then drops it with no answer, and both ports come back.
    task test_reset_source_down();
      tb_requester r = env.ep[1].req;
      longint unsigned peer_failed;
      enumerate();
      settle();
      plug_np_credit(2);
      peer_failed = r.reads_failed;
      mem_read(1, r, bar2[2] + 64'h1_0000 + 64'h200, 64, 1, 0);
      wait_queued_np(2, 1, "reset_source_down");

      model.port[1].link_enable = 0;
      catch_resets(1 << 1);
      wait_cycles(30);
      env.ep[1].reset();
      eager_write(1);
      model.port[1].link_enable = 1;
      wait_cycles(400);
      if (model.port[1].fc_init_ready)
        $fatal(1, "reset_source_down: port 1 raised fc_init_ready while its read waits at port 2");

      sbr_reset(2, 1 << 2);
      env.ep[2].reset();
      model.port[2].np_hold = 0;
      wait_ports_ready((1 << 1) | (1 << 2), "reset_source_down");
      wait_outcomes();
      if (r.reads_failed != peer_failed)
        $fatal(1, "reset_source_down: port 1 got a completion for its request after its reset");
      enumerate();
      settle();
      traffic_after_reset(1, 2);
      traffic_after_reset(2, 1);
    endtask

    // SECONDARY BUS RESET PULSE WITH PORT 0'S REQUESTS WAITING
    // Up to 14 of port 0's requests wait at the downstream ports, some held by missing NP
    // credits and some offered to a slow DLL, when two back-to-back writes set and clear
    // Secondary Bus Reset. Port 0's other two NP credits carry the writes. Each request must be
    // delivered once or answered by one UR, and new requests to the same ports must be
    // delivered with their completions forwarded. The upstream bridge's pulse (reset_sbr_pulse)
    // resets the downstream bridges, so its new requests follow the enumeration. A downstream
    // bridge's pulse (reset_port_pulse) keeps its windows, so new reads wait right behind the
    // writes for port 0's NP credits and reach the port as soon as it is back.
    task sbr_pulse(int unsigned b, int unsigned followers);
      bit [31:0] control;
      int unsigned set_tag;
      int unsigned clear_tag;
      bit [15:0] target = (b == 0) ? up_target() : dn_target(b);
      bridge_rd(b, 15, control);
      get_tag(root.req, set_tag);
      get_tag(root.req, clear_tag);
      model.port[0].send(make_cfg(1, b != 0, target, 15, 4'hf, ROOT_ID, 10'(set_tag), byte_swap(
                         control | SBR_MASK)));
      model.port[0].send(make_cfg(1, b != 0, target, 15, 4'hf, ROOT_ID, 10'(clear_tag), byte_swap(
                         control)));
      for (int k = 0; k < followers; k++)
      mem_read(0, root.req, bar0[b] + 64'h8_0000 + 64'h100 * k, rand_range(4, 256), 1, 0);
      expect_status(root.req, set_tag, STATUS_SC, "Secondary Bus Reset set");
      expect_status(root.req, clear_tag, STATUS_SC, "Secondary Bus Reset cleared");
    endtask

    function int unsigned offering(bit [MAX_PORTS-1:0] ports);
      int unsigned n = 0;
      for (int p = 1; p < NUM_PORTS; p++) if (ports[p] && model.port[p].tx_busy) n++;
      return n;
    endfunction

    function int unsigned queued_np_all();
      int unsigned n = 0;
      for (int p = 1; p < NUM_PORTS; p++) n += queued_np(p);
      return n;
    endfunction

    // Wait for the reads whose tags were not in use in the given set
    task wait_new_reads(bit old_tags[int], int unsigned limit = 20000);
      int unsigned waited = 0;
      forever begin
        bit open = 0;
        foreach (root.req.reads[tag]) if (!old_tags.exists(tag)) open = 1;
        if (!open) break;
        if (waited++ > limit) $fatal(1, "[%0d] %s: new reads never completed", cycle, test_name);
        @(tick);
      end
    endtask

    task pulse_round(int unsigned round, int unsigned b);
      bit [MAX_PORTS-1:0] ports = (b == 0) ? downstream_ports() : MAX_PORTS'(1) << b;
      int unsigned count = rand_range(8, 14);
      longint unsigned failed = root.req.reads_failed;
      longint unsigned done = root.req.reads_done;
      bit old_tags[int];
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (!ports[p]) continue;
        model.port[p].np_hold = 1;
        model.port[p].ready_pct = rand_range(5, 30);
      end
      for (int k = 0; k < count; k++) begin
        int unsigned p = (b == 0) ? (k % NUM_DSP) + 1 : b;
        if (k % 5 == 4) begin
          int unsigned tag;
          get_tag(root.req, tag);
          model.port[0].send(make_cfg(0, 1, ep_target(p), 0, 4'hf, ROOT_ID, 10'(tag)));
        end else begin
          mem_read(0, root.req, bar0[p] + 64'h1000 * round + 64'h100 * k, rand_range(4, 256), 1,
                   0);
        end
      end
      wait_send_q_empty(0);
      wait_cycles(rand_range(0, 80));
      $display("%s: round %0d, bridge %0d, %0d requests sent, %0d queued, %0d ports offering one",
               test_name, round, b, count, queued_np_all(), offering(ports));

      foreach (root.req.reads[tag]) old_tags[tag] = 1;
      fork
        catch_resets(ports);
        sbr_pulse(b, (b == 0) ? 0 : rand_range(4, 8));
      join
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (!ports[p]) continue;
        model.port[p].np_hold = 0;
        model.port[p].ready_pct = 100;
        env.ep[p].reset();
      end
      eager_write((b == 0) ? 1 : b);
      if (b == 0) begin
        bring_back(ports);
      end else begin
        wait_ports_ready(ports, test_name);
      end
      wait_outcomes();
      wait_new_reads(old_tags);
      $display("%s: round %0d, %0d reads answered UR, %0d completed, %0d lost with the endpoints",
               test_name, round, root.req.reads_failed - failed, root.req.reads_done - done,
               root.req.reads.size());
      root.req.free_all();

      // new requests to the same ports, with credits
      for (int k = 0; k < 14; k++) begin
        int unsigned p = (b == 0) ? (k % NUM_DSP) + 1 : b;
        mem_read(0, root.req, bar0[p] + 64'h9_0000 + 64'h100 * k, rand_range(4, 256), 1, 0);
      end
      wait_reads(root.req);
      drain();
      if (b != 0) begin
        enumerate();
        settle();
      end
    endtask

    task test_reset_sbr_pulse();
      enumerate();
      settle();
      for (int round = 0; round < 4; round++) pulse_round(round, 0);
    endtask

    task test_reset_port_pulse();
      enumerate();
      settle();
      for (int round = 0; round < 4; round++) pulse_round(round, rand_range(1, NUM_DSP));
    endtask

    // MULTI-BEAT REQUEST CUT OFF IN TRANSMISSION
    // A twelve-dword AtomicOp from port 0 is stopped after the DLL took its first beat, and the
    // port resets by link down and then by Secondary Bus Reset. It gets no completion. The
    // AtomicOp and the read queued behind it were never started and get one UR each.
    task test_reset_cut_np();
      enumerate();
      settle();
      for (int round = 0; round < 2; round++) begin
        int unsigned p = (round == 0) ? 1 : NUM_DSP;
        int unsigned cut_tag;
        int unsigned queued_tag;
        int unsigned waited = 0;
        longint unsigned failed = root.req.reads_failed;
        tb_tlp cut_req;
        tb_tlp queued_req;
        get_tag(root.req, cut_tag);
        get_tag(root.req, queued_tag);
        cut_req = make_cas(bar2[p] + 64'h2000, ROOT_ID, 10'(cut_tag));
        queued_req = make_cas(bar2[p] + 64'h2040, ROOT_ID, 10'(queued_tag));
        model.port[p].ready_pct = 100;
        model.port[0].send(cut_req);
        model.port[0].send(queued_req);
        mem_read(0, root.req, bar0[p] + 64'h2000, 64, 1, 0);

        // stop the DLL once it has the first beat
        forever begin
          tb_tlp now = model.port[p].tx_current;
          if (now != null && now.dw.size() >= 4 && now.dw[1] == cut_req.dw[1]) break;
          if (waited++ > 4000) $fatal(1, "reset_cut_np: the AtomicOp never started at port %0d", p);
          @(tick);
        end
        model.port[p].ready_pct = 0;
        wait_cycles(10);
        if (model.port[p].tx_current == null)
          $fatal(1, "reset_cut_np: the AtomicOp ended at port %0d with tx_ready low", p);

        if (round == 0) begin
          model.port[p].link_enable = 0;
          catch_resets(1 << p);
          wait_cycles(30);
          eager_write(p);
          model.port[p].link_enable = 1;
        end else begin
          sbr_reset(p, 1 << p);
        end
        env.ep[p].reset();
        model.port[p].ready_pct = 100;
        wait_ports_ready(1 << p, "reset_cut_np");
        wait_outcomes();
        wait_cycles(200);

        if (root.req.cpls.exists(cut_tag) && root.req.cpls[cut_tag].size() != 0)
          $fatal(1, "reset_cut_np: the AtomicOp cut off in transmission got a completion");
        root.req.free_tag(cut_tag);
        expect_status(root.req, queued_tag, STATUS_UR, "AtomicOp queued behind it");
        if (root.req.reads_failed != failed + 1)
          $fatal(1, "reset_cut_np: the read queued behind it got %0d UR completions",
                 root.req.reads_failed - failed);
        $display("reset_cut_np: reset %0d at port %0d, no answer for the cut request, one UR %s",
                 round, p, "for each queued one");
        enumerate();
        settle();
        traffic_after_reset(p, (p == 1) ? 2 : 1);
      end
    endtask

    // POSTED WRITES DROPPED FROM A RESETTING PORT'S QUEUE
    // Writes from the root and from a peer wait at port 1 for posted credits when the port
    // resets, by Secondary Bus Reset and then by link down. They are dropped unlogged: the
    // model logs nothing for them, and the status registers of the source and egress bridges
    // must read as before.
    function int unsigned queued_posted(int unsigned p);
      int unsigned n = 0;
      foreach (model.pend[p][i]) begin
        tb_expect e = model.pend[p][i];
        if (e.cls == TB_P && !e.optional) n++;
      end
      return n;
    endfunction

    // Error status of a bridge: uncorrectable, correctable and the Device Status error bits
    task read_log(int unsigned b, output bit [31:0] value_out[3]);
      bit [31:0] value;
      bridge_rd(b, 65, value_out[0]);
      bridge_rd(b, 68, value_out[1]);
      bridge_rd(b, 20, value);
      value_out[2] = {28'h0, value[19:16]};
    endtask

    task check_no_log(int unsigned b, bit [31:0] earlier[3]);
      bit [31:0] after[3];
      string names[3] = '{"Uncorrectable Error Status", "Correctable Error Status",
                          "Device Status"};
      read_log(b, after);
      for (int k = 0; k < 3; k++)
      if (after[k] != earlier[k])
        $fatal(1, "reset_posted_log: bridge %0d %s went from %08h to %08h", b, names[k],
               earlier[k], after[k]);
    endtask

    task test_reset_posted_log();
      int unsigned p = 1;
      int unsigned q = 2;
      tb_requester r = env.ep[q].req;
      enumerate();
      settle();
      for (int round = 0; round < 2; round++) begin
        int unsigned queued;
        bit [31:0] saved[MAX_PORTS][3];
        foreach (saved[b]) if (b == 0 || b == p || b == q) read_log(b, saved[b]);
        hold_credit_returns(p, 1);
        for (int k = 0; k < 6; k++)
        mem_write(0, ROOT_ID, bar0[p] + 64'h4000 + 64'h100 * k, MPS_BYTES);
        for (int k = 0; k < 4; k++) mem_write(q, r.id, bar0[p] + 64'h6000 + 64'h100 * k, 64);
        wait_send_q_empty(0);
        wait_send_q_empty(q);
        wait_cycles(100);
        queued = queued_posted(p);
        if (queued == 0) $fatal(1, "reset_posted_log: no posted write waits at port %0d", p);

        if (round == 0) begin
          sbr_reset(p, 1 << p);
        end else begin
          model.port[p].link_enable = 0;
          catch_resets(1 << p);
          wait_cycles(30);
          eager_write(p);
          model.port[p].link_enable = 1;
        end
        hold_credit_returns(p, 0);
        env.ep[p].reset();
        wait_ports_ready(1 << p, "reset_posted_log");
        wait_outcomes();
        drain();
        foreach (saved[b]) if (b == 0 || b == p || b == q) check_no_log(b, saved[b]);
        $display("reset_posted_log: reset %0d dropped %0d queued writes, nothing logged", round,
                 queued);
        enumerate();
        settle();
        traffic_after_reset(p, q);
        drain();
      end
    endtask

    // TLP HELD AT A FULL SOURCE BUFFER ACROSS THE EGRESS RESET
    // Port b gives one credit of each type and holds its returns, so everything source port s
    // sends it stays buffered. Five other ports hold tx_ready low, and each has offered the
    // first beat of an AtomicOp from s that then ended with rx_err, so the failed requests stay
    // until those beats leave. The partner of s spends all but one header credit on TLPs for
    // b, so every entry of s is held. A TLP of at most 256 bits for port e then arrives. It is
    // routed while e is live but may not find an entry. Port e resets and only then are port b
    // and the stalled ports released, so the TLP must never reach the new link, and a read
    // among them gets exactly one UR at s. At most one failed request can wait at each stalled
    // egress, so the four spare entries run out only where five ports other than s, b and e
    // exist, which is the eight-port build.
    localparam int unsigned HELD_FAILED = 5;
    int unsigned held_failed = HELD_FAILED;  // failed requests held at stalled egresses

    function void held_route_pre_reset();
      model.port[1].set_partner_credits(1, 64, 1, 8, 1, 64);
    endfunction

    function tb_expect find_expect(int unsigned p, tb_tlp t);
      foreach (model.pend[p][i]) if (model.pend[p][i].tlp.dw == t.dw) return model.pend[p][i];
      return null;
    endfunction

    function tb_requester requester_at(int unsigned s);
      return (s == 0) ? root.req : env.ep[s].req;
    endfunction

    // Beats that carry the first 256 bits of a TLP at port s
    function int unsigned head_beats(int unsigned s);
      return (s == 0) ? 1 : 2;
    endfunction

    // Take the partner's only credit of each type at port b
    task plug_all_credits(int unsigned s, int unsigned b);
      tb_requester r = requester_at(s);
      hold_credit_returns(b, 1);
      mem_write(s, r.id, bar0[b] + 64'h7000, 4);
      mem_read(s, r, bar0[b] + 64'h7040, 4, 0, 0);
      model.port[s].send(make_cpl(STATUS_SC, r.id, env.ep[b].req.id, 10'h3f0, 4, 0,
                                  '{random_dw()}));
      wait_send_q_empty(s);
      wait_reads(r);
      wait_cycles(60);
      if (model.pending_count(b, 0) != 0)
        $fatal(1, "%s: the plugs never reached port %0d", test_name, b);
    endtask

    // An AtomicOp from s whose first beat port x offers with tx_ready low, then rx_err at its end
    task hold_failed(int unsigned s, int unsigned x, output int unsigned tag);
      tb_requester r = requester_at(s);
      longint unsigned taken = model.port[s].rx_taken;
      longint unsigned failures = model.port[s].errs_injected;
      int unsigned waited = 0;
      tb_tlp t;
      get_tag(r, tag);
      t = make_cas(bar2[x] + 64'h1_0000 * s + 64'h3000, r.id, 10'(tag));
      t.inject_err = 1;
      model.port[x].ready_pct = 0;
      model.port[s].replay_hold = 1;
      model.port[s].hold_beat = head_beats(s);
      model.port[s].send(t);
      while (!model.port[x].tx_busy) begin
        if (waited++ > 4000)
          $fatal(1, "%s: case not reached, port %0d never offered %s", test_name, x,
                 t.describe());
        @(tick);
      end
      model.port[s].hold_beat = 0;
      waited = 0;
      while (model.port[s].errs_injected == failures) begin
        if (waited++ > 4000)
          $fatal(1, "%s: %s never ended at port %0d", test_name, t.describe(), s);
        @(tick);
      end
      if (model.port[s].rx_taken < taken + 2)
        $fatal(1, "%s: %s was not taken whole", test_name, t.describe());
    endtask

    // Every entry of port s held by TLPs for port b, one header credit of the kind left
    task fill_source(int unsigned s, int unsigned b, tb_kind_e kind);
      tb_requester r = requester_at(s);
      int unsigned posted = spec_credit(s, 0, 0) - ((kind == K_MWR) ? 1 : 0);
      int unsigned nonposted = spec_credit(s, 1, 0) - ((kind == K_MRD) ? 1 : 0);
      int unsigned completions = spec_credit(s, 2, 0) - ((kind == K_CPLD) ? 1 : 0);
      bit [63:0] base = bar0[b] + 64'h8_0000 + 64'h1_0000 * s;
      for (int k = 0; k < posted; k++)
      model.port[s].send(make_mem(1, base + 64'h10 * k, 1, 4'hf, 4'h0, r.id, 0, '{random_dw()}));
      for (int k = 0; k < nonposted; k++) mem_read(s, r, base + 64'h2000 + 64'h40 * k, 16, 0, 0);
      for (int k = 0; k < completions; k++)
      model.port[s].send(make_cpl(STATUS_SC, r.id, env.ep[b].req.id, 10'(k), 4, 0,
                                  '{random_dw()}));
    endtask

    function tb_tlp held_target(int unsigned s, int unsigned e, tb_kind_e kind, output int tag);
      tb_requester r = requester_at(s);
      tb_tlp t;
      tag = -1;
      case (kind)
        K_CPLD: t = make_cpl(STATUS_SC, r.id, env.ep[e].req.id, 10'h2a5, 4, 0, '{random_dw()});
        K_MWR: t = make_mem(1, bar0[e] + 64'h5000, 2, 4'hf, 4'hf, r.id, 0, '{random_dw(),
                                                                              random_dw()});
        default: begin
          tag = r.alloc_tag();
          if (tag < 0) $fatal(1, "%s: no free tag at port %0d", test_name, s);
          t = make_mem(0, bar0[e] + 64'h5000, 4, 4'hf, 4'hf, r.id, 10'(tag));
          r.track_read(t, shadow, 0);
        end
      endcase
      return t;
    endfunction

    // Ports other than s, b and e that hold the failed requests. Port 0 is left out, because
    // a stalled port 0 would hold the completions of the root's configuration writes.
    function void stall_ports(int unsigned s, int unsigned b, int unsigned e,
                              output int unsigned ports[$]);
      ports.delete();
      for (int p = 1; p < NUM_PORTS && ports.size() < held_failed; p++)
      if (p != s && p != b && p != e) ports.push_back(p);
    endfunction

    task held_route_round(int unsigned s, int unsigned b, int unsigned e, tb_kind_e kind,
                          bit by_sbr);
      tb_requester r = requester_at(s);
      tb_tlp target;
      tb_expect routed;
      int tag;
      int unsigned waited = 0;
      int unsigned stalled[$];
      int unsigned failed_tags[$];
      longint unsigned last_beat;
      longint unsigned reset_at;
      longint unsigned failed = r.reads_failed;
      bit [31:0] control;
      string how = "link down";

      if (by_sbr) how = "Secondary Bus Reset";
      if (by_sbr) bridge_rd(e, 15, control);
      env.ep[b].req.foreign_ok = 1;
      plug_all_credits(s, b);

      // failed requests held at stalled egresses, then the credit fill
      stall_ports(s, b, e, stalled);
      foreach (stalled[i]) begin
        int unsigned tag_now;
        hold_failed(s, stalled[i], tag_now);
        failed_tags.push_back(tag_now);
      end
      fill_source(s, b, kind);
      target = held_target(s, e, kind, tag);
      model.port[s].send(target);

      // the target is routed to port e and must then wait at port s
      while (target.sop_cycle == 0) begin
        if (waited++ > 4000)
          $fatal(1, "%s: case not reached, port %0d never took %s", test_name, s,
                 target.describe());
        @(tick);
      end
      while (model.port[s].rx_busy) @(tick);
      @(tick);
      routed = find_expect(e, target);
      if (routed == null || routed.optional)
        $fatal(1, "%s: case not reached, %s was not routed to live port %0d",
               test_name, target.describe(), e);
      last_beat = routed.eop_cycle;
      wait_cycles(rand_range(100, 200));
      if (routed.seen)
        $fatal(1, "%s: case not reached, port %0d sent %s at once", test_name, e,
               target.describe());

      // reset of port e while the target waits
      if (by_sbr) begin
        fork
          catch_resets(1 << e);
          bridge_wr(e, 15, control | SBR_MASK);
        join
      end else begin
        model.port[e].link_enable = 0;
        catch_resets(1 << e);
      end
      reset_at = model.reset_cycle[e];
      if (routed.seen || reset_at <= last_beat)
        $fatal(1, "%s: case not reached, %s left before the reset", test_name,
               target.describe());
      $display("%s: %s from port %0d to port %0d waited %0d cycles %s (%s)", test_name,
               target.describe(), s, e, reset_at - last_beat,
               "from its last beat to the reset condition", how);
      wait_cycles(rand_range(20, 40));
      env.ep[e].reset();
      eager_write(e);
      if (by_sbr) bridge_wr(e, 15, control);
      else model.port[e].link_enable = 1;
      wait_cycles(rand_range(40, 80));

      // release port b and the stalled ports, then every outcome
      hold_credit_returns(b, 0);
      foreach (stalled[i]) model.port[stalled[i]].ready_pct = 100;
      wait_ports_ready(1 << e, test_name, 40000);
      wait_outcomes(60000);
      wait_reads(r);
      if (kind == K_MRD && (r.reads_failed != failed + 1 || r.reads.exists(tag)))
        $fatal(1, "%s: the held read got %0d UR completions", test_name,
               r.reads_failed - failed);
      $display("%s: %s", test_name, (kind == K_MRD) ? "the held read got one UR" :
               "the held TLP was dropped");

      // each failed request's replay completes once
      model.port[s].release_replays();
      foreach (failed_tags[i]) begin
        int unsigned n;
        wait_tag(r, failed_tags[i]);
        wait_cycles(50);
        n = r.cpls[failed_tags[i]].size();
        if (n != 1 || r.cpls[failed_tags[i]][0].status() != STATUS_SC)
          $fatal(1, "%s: the replay of the AtomicOp held at port %0d got %0d completions",
                 test_name, stalled[i], n);
        r.free_tag(failed_tags[i]);
      end
      drain();
      env.ep[b].req.foreign_ok = 0;
      enumerate();
      settle();
      traffic_after_reset(e, b);
      drain();
    endtask

    // The seed picks the kind that goes first, because a failure ends the test
    function tb_kind_e held_kind(int unsigned k);
      tb_kind_e kinds[3] = '{K_CPLD, K_MWR, K_MRD};
      int unsigned seed = 1;
      void'($value$plusargs("seed=%d", seed));
      return kinds[(seed + k) % 3];
    endfunction

    function void held_needs_ports(int unsigned s);
      int unsigned others = NUM_DSP - 2 - ((s == 0) ? 0 : 1);
      if (others < held_failed)
        $fatal(1, "%s: needs %0d downstream ports besides the source, b and e, the build has %0d",
               test_name, held_failed, others);
    endfunction

    // From port 0, whose full buffer takes no configuration write, so the reset is link down
    task test_reset_held_route();
      held_needs_ports(0);
      enumerate();
      settle();
      for (int k = 0; k < 3; k++) held_route_round(0, 1, 2, held_kind(k), 0);
    endtask

    // From port 0 with six failed requests held, one more than the spare entries need, so the
    // target waits longer for its entry
    task test_reset_held_more();
      held_failed = HELD_FAILED + 1;
      test_reset_held_route();
    endtask

    // From port 3, by Secondary Bus Reset for two of the kinds and link down for one
    task test_reset_held_peer();
      held_needs_ports(3);
      enumerate();
      settle();
      for (int k = 0; k < 3; k++) held_route_round(3, 1, 2, held_kind(k), k != 1);
    endtask

    // TLP IN A DOWNSTREAM WIDTH CONVERTER ACROSS THE EGRESS RESET
    // Port 1 is the source of reset_held_route, with port 3 giving the credits, so every entry
    // of port 1 is held and one credit is left. TLPs of w words in all for port 0 that end
    // with rx_err take the decode pipeline, each handing that credit back to the next, and B,
    // a CplD, MWr or MRd of one word for port 2, follows them. With w equal to the pipeline
    // depth B is the last word port 1 takes before rx_ready falls. Port 2's link drops while B
    // waits there and only then is port 3 released, so B must never reach the new link. Port 2
    // holds no failed request, because its drop would free an entry of port 1 during the reset.
    // Each kind runs with w of 5, 4 and 6 and a later link drop every round, and the sweep
    // fails unless some round reached that state.
    int unsigned upsize_reached;

    function tb_tlp upsize_target(int unsigned s, int unsigned e, tb_kind_e kind, output int tag);
      tb_requester r = requester_at(s);
      tag = -1;
      if (kind != K_MWR) return held_target(s, e, kind, tag);
      return make_mem(1, bar0[e] + 64'h5000, 1, 4'hf, 4'h0, r.id, 0, '{random_dw()});
    endfunction

    // Failing TLPs of B's type that fill words of the pipeline. Each ends with rx_err, so its
    // credit comes back at its last beat for the next one, and none is replayed.
    function void pipeline_fill(int unsigned s, tb_kind_e kind, int unsigned words,
                                ref tb_tlp fillers[$]);
      bit [15:0] rid = requester_at(s).id;
      int unsigned left = words;
      int unsigned k = 0;
      fillers.delete();
      while (left != 0) begin
        int unsigned size = (left >= 2) ? 2 : 1;
        bit [31:0] payload[$];
        tb_tlp t;
        for (int i = 0; i < ((size == 2) ? 13 : 1); i++) payload.push_back(random_dw());
        case (kind)
          K_MWR: t = make_mem(1, HOST_LOW + 64'h1_0000 * s + 64'h6000 + 64'h80 * k,
                              payload.size(), 4'hf, (payload.size() == 1) ? 4'h0 : 4'hf, rid, 0,
                              payload);
          K_CPLD: t = make_cpl(STATUS_SC, rid, ROOT_ID, 10'(k), 4 * payload.size(), 0, payload);
          default: begin
            if (size == 2) t = make_cas(HOST_LOW + 64'h1_0000 * s + 64'h6000, rid, 10'(k));
            else t = make_mem(0, HOST_LOW + 64'h1_0000 * s + 64'h6000, 1, 4'hf, 4'h0, rid, 10'(k));
          end
        endcase
        t.inject_err = 1;
        fillers.push_back(t);
        model.port[s].send(t);
        left -= size;
        k++;
      end
    endfunction

    task upsize_round(int unsigned round, tb_kind_e kind, int unsigned words,
                      int unsigned drop_delay, output bit reached);
      int unsigned s = 1;
      int unsigned b = 3;
      int unsigned e = 2;
      tb_requester r = requester_at(s);
      tb_tlp target;
      tb_expect routed;
      int tag;
      int unsigned waited = 0;
      int unsigned stalled[$];
      int unsigned failed_tags[$];
      longint unsigned failed = r.reads_failed;
      bit closed = 1;
      tb_tlp fillers[$];

      reached = 0;
      env.ep[b].req.foreign_ok = 1;
      plug_all_credits(s, b);

      // failed requests held at stalled egresses, then the credit fill
      held_failed = HELD_FAILED;
      stall_ports(s, b, e, stalled);
      foreach (stalled[i]) begin
        int unsigned tag_now;
        hold_failed(s, stalled[i], tag_now);
        failed_tags.push_back(tag_now);
      end

      fill_source(s, b, kind);

      // the failing pipeline TLPs, then B
      pipeline_fill(s, kind, words, fillers);
      target = upsize_target(s, e, kind, tag);
      model.port[s].send(target);
      while (model.port[s].send_q.size() != 0 || model.port[s].rx_busy) begin
        if (waited++ > 8000) break;
        @(tick);
      end

      // rx_ready must be low from the cycle after B and stay low
      if (model.port[s].send_q.size() == 0 && !model.port[s].rx_busy) begin
        @(tick);
        for (int k = 0; k < 20; k++) begin
          if (model.port[s].rx_open) closed = 0;
          @(tick);
        end
      end else begin
        closed = 0;
      end
      routed = find_expect(e, target);
      if (target.sop_cycle == 0)
        $display("%s: round %0d, %s after %0d failing words, not taken", test_name, round,
                 target.describe(), words);
      else
        $display("%s: round %0d, %s after %0d failing words, taken, rx_ready of port %0d %s",
                 test_name, round, target.describe(), words, s, closed ? "low after it" :
                 "not low after it");
      if (routed == null && target.sop_cycle != 0)
        $fatal(1, "%s: %s was taken but not routed to live port %0d", test_name,
               target.describe(), e);
      wait_cycles(drop_delay);

      // link drop of port 2 while B waits
      model.port[e].link_enable = 0;
      catch_resets(1 << e);
      if (closed && routed != null && !routed.optional && !routed.seen &&
          model.reset_cycle[e] > target.head_cycle + 8)
        reached = 1;
      if (target.sop_cycle != 0)
        $display("%s: round %0d, port %0d reset %0d cycles after the take, %s", test_name, round,
                 e, model.reset_cycle[e] - target.head_cycle, reached ? "state reached" :
                 "state not reached");
      wait_cycles(rand_range(20, 40));
      env.ep[e].reset();
      eager_write(e);
      model.port[e].link_enable = 1;
      wait_cycles(rand_range(40, 80));

      // release port 3 and the stalled ports, then every outcome
      hold_credit_returns(b, 0);
      foreach (stalled[i]) model.port[stalled[i]].ready_pct = 100;
      wait_ports_ready(1 << e, test_name, 40000);
      wait_outcomes(60000);
      wait_reads(r);
      if (kind == K_MRD && target.sop_cycle != 0 && routed != null && !routed.optional &&
          (r.reads_failed != failed + 1 || r.reads.exists(tag)))
        $fatal(1, "%s: the read taken before the reset got %0d UR completions", test_name,
               r.reads_failed - failed);
      enumerate();
      settle();

      // each failed request's replay completes once
      foreach (fillers[i])
      foreach (model.port[s].replay_q[j])
      if (model.port[s].replay_q[j] == fillers[i]) begin
        model.port[s].replay_q.delete(j);
        break;
      end
      model.port[s].release_replays();
      foreach (failed_tags[i]) begin
        int unsigned n;
        wait_tag(r, failed_tags[i]);
        wait_cycles(50);
        n = r.cpls[failed_tags[i]].size();
        if (n != 1 || r.cpls[failed_tags[i]][0].status() != STATUS_SC)
          $fatal(1, "%s: the replay of the AtomicOp held at port %0d got %0d completions",
                 test_name, stalled[i], n);
        r.free_tag(failed_tags[i]);
      end
      drain();
      env.ep[b].req.foreign_ok = 0;
      traffic_after_reset(e, b);
      drain();
    endtask

    task test_reset_held_upsize();
      int unsigned sweep[3] = '{5, 4, 6};
      int unsigned round = 0;
      held_needs_ports(1);
      enumerate();
      settle();
      upsize_reached = 0;
      for (int k = 0; k < 3; k++) begin
        foreach (sweep[i]) begin
          bit reached;
          upsize_round(round, held_kind(k), sweep[i], 3 * round, reached);
          round++;
          if (reached) upsize_reached++;
        end
      end
      $display("%s: %0d of %0d rounds reached B in the width converter across the reset",
               test_name, upsize_reached, round);
      if (upsize_reached == 0)
        $fatal(1, "%s: case not reached, no round took B last before rx_ready fell", test_name);
    endtask

    // RESET RIGHT AFTER A COMPLETE TLP
    // Port p's link drops 0 to 15 cycles after the last beat of a write to port 0 was taken,
    // with port 0's egress open and then with its tx_ready low for a while. A TLP the port
    // has received completely is forwarded whatever the timing. The sweep fails unless some
    // link drop came before the write had left port 0.
    task test_reset_rx_drain();
      int unsigned hits = 0;
      enumerate();
      settle();
      for (int slow = 0; slow < 2; slow++) begin
        for (int delay = 0; delay < 16; delay++) begin
          int unsigned p = (delay % NUM_DSP) + 1;
          int unsigned len = (delay % 3 == 0) ? MPS_BYTES : 4 * rand_range(1, 5);
          longint unsigned taken = model.port[p].tlps_in;
          longint unsigned out = model.port[0].tlps_out;
          int unsigned waited = 0;
          if (slow) model.port[0].ready_pct = 0;
          mem_write(p, env.ep[p].req.id, HOST_LOW + 64'h1_0000 * p + 64'h200 * delay, len);
          while (model.port[p].tlps_in == taken) begin
            if (waited++ > 4000) $fatal(1, "reset_rx_drain: the write never entered port %0d", p);
            @(tick);
          end
          wait_cycles(delay);
          model.port[p].link_enable = 0;
          while (model.port[p].link_up) @(tick);
          if (model.port[0].tlps_out == out) hits++;
          catch_resets(1 << p);
          if (slow) begin
            wait_cycles(rand_range(10, 40));
            model.port[0].ready_pct = 100;
          end
          wait_cycles(20);
          env.ep[p].reset();
          model.port[p].link_enable = 1;
          wait_ports_ready(1 << p, "reset_rx_drain");
          wait_outcomes();
          drain();
        end
      end
      $display("reset_rx_drain: 32 link drops, %0d before the write had left port 0", hits);
      if (hits == 0) $fatal(1, "reset_rx_drain: no link drop came while the write was inside");
    endtask
