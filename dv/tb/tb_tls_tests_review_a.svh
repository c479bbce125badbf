    // TAKE-TIME ROUTING TESTS

    // COMMON STEPS
    // Six failed requests from port 0 held at stalled links, and every other entry of port 0
    // filled with TLPs for port b, so the last TLP for b waits at the buffer input and the next
    // TLP port 0 takes waits behind it, ahead of routing
    task review_fill_port0(int unsigned b, int unsigned e, tb_kind_e kind,
                           output int unsigned stalled[$], output int unsigned failed_tags[$]);
      held_failed = HELD_FAILED + 1;
      held_needs_ports(0);
      env.ep[b].req.foreign_ok = 1;
      plug_all_credits(0, b);
      stall_ports(0, b, e, stalled);
      failed_tags.delete();
      foreach (stalled[i]) begin
        int unsigned tag_now;
        hold_failed(0, stalled[i], tag_now);
        failed_tags.push_back(tag_now);
      end
      fill_source(0, b, kind);
    endtask

    // Release one stalled link and return the tick its DLL took the held beat
    task review_move_link(int unsigned x, string what, output longint unsigned moved);
      longint unsigned out_before = model.port[x].tlps_out;
      longint unsigned poisoned_before = model.port[x].poisoned_out;
      int unsigned waited = 0;
      model.port[x].ready_pct = 100;
      while (model.port[x].tx_current == null && model.port[x].tlps_out == out_before &&
             model.port[x].poisoned_out == poisoned_before) begin
        if (waited++ > 4000)
          $fatal(1, "[%0d] %s: port %0d never sent its held beat", cycle, what, x);
        @(tick);
      end
      moved = cycle;
    endtask

    // Every stalled link and port b released, then each failed request's replay completes once
    task review_release_all(int unsigned b, int unsigned stalled[$], int unsigned failed_tags[$]);
      hold_credit_returns(b, 0);
      foreach (stalled[i]) model.port[stalled[i]].ready_pct = 100;
      wait_outcomes(60000);
      wait_reads(root.req);
      model.port[0].release_replays();
      foreach (failed_tags[i]) begin
        int unsigned n;
        wait_tag(root.req, failed_tags[i]);
        wait_cycles(50);
        n = root.req.cpls[failed_tags[i]].size();
        if (n != 1 || root.req.cpls[failed_tags[i]][0].status() != STATUS_SC)
          $fatal(1, "%s: the replay of the AtomicOp held at port %0d got %0d completions",
                 test_name, stalled[i], n);
        root.req.free_tag(failed_tags[i]);
      end
      drain();
      env.ep[b].req.foreign_ok = 0;
    endtask

    function int unsigned sent_count(int unsigned p, tb_tlp t, int unsigned from = 0);
      int unsigned n = 0;
      for (int k = from; k < model.sent[p].size(); k++) if (model.sent[p][k].dw == t.dw) n++;
      return n;
    endfunction

    // The seed picks the kind that goes first
    function tb_kind_e review_kind(int unsigned k, int unsigned count);
      tb_kind_e kinds[3] = '{K_MWR, K_CPLD, K_MRD};
      int unsigned seed = 1;
      void'($value$plusargs("seed=%d", seed));
      return kinds[(seed + k) % count];
    endfunction

    // EXIT BOUND OF A TLP HELD AHEAD OF ROUTING
    // Port 0 fills its buffer as above with port 1 as b, and B, a max-payload write or
    // completion for port 3, waits behind the last TLP for port 1. B is nine words long, so it
    // fills the decode pipeline and rx_ready falls inside it. Port 3 sleeps in L1 meanwhile.
    // One stalled link is then released. B cannot be routed before that link's beat has left,
    // and it is routed no later than the first beat port 0 takes after that, because the
    // pipeline takes a beat only once the word ahead of B has entered the buffer. Port 3 must
    // assert pm_exit within the exit bound of that beat, and B must reach port 3 exactly once.
    function tb_tlp exit_target(int unsigned e, tb_kind_e kind);
      bit [31:0] payload[$];
      for (int k = 0; k < MPS_BYTES / 4; k++) payload.push_back(random_dw());
      if (kind == K_CPLD)
        return make_cpl(STATUS_SC, ROOT_ID, env.ep[e].req.id, 10'h2b6, MPS_BYTES, 0, payload);
      return make_mem(1, bar0[e] + 64'h5000, MPS_BYTES / 4, 4'hf, 4'hf, ROOT_ID, 0, payload);
    endfunction

    task exit_routed_round(tb_kind_e kind);
      int unsigned b = 1;
      int unsigned e = 3;
      int unsigned stalled[$];
      int unsigned failed_tags[$];
      int unsigned waited = 0;
      int unsigned stall_ticks = 0;
      longint unsigned taken;
      longint unsigned moved;
      longint unsigned resumed = 0;
      longint unsigned took;
      longint unsigned linked;
      bit exited;
      tb_tlp target;
      string what = $sformatf("%s: %s", test_name, kind.name());

      review_fill_port0(b, e, kind, stalled, failed_tags);
      env.ep[e].req.foreign_ok = 1;
      model.keep_sent[e] = 1;
      model.sent[e].delete();
      model.route_wait[0] = 1;
      model.route_bound[0] = 0;
      wait_asleep(MAX_PORTS'(1) << e, 4000, what);

      // B arrives while port 3 sleeps
      target = exit_target(e, kind);
      model.port[0].send(target);
      while (stall_ticks < 40) begin
        if (waited++ > 8000)
          $fatal(1, "%s: case not reached, port 0 never stalled inside %s", what,
                 target.describe());
        if (target.head_cycle != 0 && model.port[0].rx_busy && !model.port[0].rx_open)
          stall_ticks++;
        else stall_ticks = 0;
        @(tick);
      end
      taken = model.port[0].rx_taken;
      for (int k = 0; k < 200; k++) begin
        if (model.port[e].link_state != LINK_L1 || model.port[e].pm_exit)
          $fatal(1, "[%0d] %s: case not reached, port %0d woke while B waited ahead of routing",
                 cycle, what, e);
        if (model.port[0].rx_taken != taken)
          $fatal(1, "[%0d] %s: case not reached, port 0 took a beat with every entry in use",
                 cycle, what);
        @(tick);
      end
      $display("%s: %s taken at cycle %0d, rx_ready of port 0 low inside it and port %0d in L1 %s",
               what, target.describe(), target.head_cycle, e,
               $sformatf("without pm_exit for %0d cycles", cycle - target.head_cycle));

      // one stalled link moves, then port 0 takes its next beat
      review_move_link(stalled[0], what, moved);
      if (model.port[e].pm_exit)
        $fatal(1, "[%0d] %s: case not reached, pm_exit before the stalled link moved", cycle,
               what);
      waited = 0;
      while (model.port[0].rx_taken == taken) begin
        if (waited++ > 4000)
          $fatal(1, "[%0d] %s: port 0 took no beat after port %0d moved", cycle, what,
                 stalled[0]);
        @(tick);
      end
      resumed = cycle;
      model.route_bound[0] = resumed - 1;
      waited = 0;
      while (!model.port[e].pm_exit && waited < 200) begin
        if (model.port[e].link_state != LINK_L1)
          $fatal(1, "[%0d] %s: port %0d left L1 without pm_exit", cycle, what, e);
        waited++;
        @(tick);
      end
      took = cycle - resumed;
      exited = model.port[e].pm_exit;
      if (exited)
        $display("%s: port %0d moved at %0d, port 0 took a beat at %0d, pm_exit %0d cycles later",
                 what, stalled[0], moved, resumed, took);
      else
        $display("%s: port %0d moved at %0d, port 0 took a beat at %0d, no pm_exit %0d %s", what,
                 stalled[0], moved, resumed, took, "cycles later");

      // B takes the entry of the next link, and leaves only once
      review_move_link(stalled[1], what, linked);
      if (!exited) begin
        waited = 0;
        while (!model.port[e].pm_exit) begin
          if (waited++ > 4000)
            $fatal(1, "[%0d] %s: port %0d never asserted pm_exit", cycle, what, e);
          @(tick);
        end
        $display("%s: pm_exit %0d cycles after port %0d moved", what, cycle - linked,
                 stalled[1]);
      end
      review_release_all(b, stalled, failed_tags);
      model.route_wait[0] = 0;
      model.route_bound[0] = 0;
      if (sent_count(e, target) != 1 || model.sent[e].size() != 1)
        $fatal(1, "%s: port %0d sent %s %0d times and %0d TLPs in all, once and one expected",
               what, e, target.describe(), sent_count(e, target), model.sent[e].size());
      model.keep_sent[e] = 0;
      env.ep[e].req.foreign_ok = 0;
      $display("%s: B reached port %0d once", what, e);
      if (!exited)
        $fatal(1, "%s: port %0d in L1 without pm_exit %0d cycles after the routing bound (%0d)",
               what, e, took, EXIT_BOUND);
      check_bound(what, took, EXIT_BOUND);
    endtask

    task test_review_exit_routed();
      enumerate();
      settle();
      pm_partners(0, 3);
      bridge_wr(3, 22, 32'h0000_0002);
      for (int k = 0; k < 2; k++) exit_routed_round(review_kind(k, 2));
    endtask

    // FC_INIT_READY WAITING FOR A TLP HELD AHEAD OF ROUTING
    // Port 0 fills its buffer with port 1 as b, and M, a one-word read, write or completion for
    // port 2, waits behind the last TLP for port 1. Port 2's link drops and comes back while M
    // waits. M was taken while port 2 was open, so fc_init_ready of port 2 must stay low until
    // M has been dropped with the old queue. Six failed requests and 238 credited TLPs use all
    // 244 entries, so the first released link lets the TLP ahead of M in and the second lets M
    // in, and fc_init_ready may not rise before the second link has moved. It must rise after
    // that with port 1 and four stalled links still held, because nothing else is owed for
    // port 2. M never reaches the new device, and a read gets exactly one UR.
    task init_wait_round(tb_kind_e kind);
      int unsigned b = 1;
      int unsigned e = 2;
      int unsigned stalled[$];
      int unsigned failed_tags[$];
      int unsigned waited = 0;
      int tag;
      longint unsigned failed = root.req.reads_failed;
      longint unsigned reset_at;
      longint unsigned up_at;
      longint unsigned moved[2];
      longint unsigned ready_at;
      longint unsigned answered_at = 0;
      int unsigned low_ticks;
      tb_tlp target;
      tb_expect routed;
      string what = $sformatf("%s: %s", test_name, kind.name());

      review_fill_port0(b, e, kind, stalled, failed_tags);
      model.keep_sent[e] = 1;
      model.sent[e].delete();
      target = held_target(0, e, kind, tag);
      model.port[0].send(target);
      while (target.head_cycle == 0 || model.port[0].rx_busy) begin
        if (waited++ > 4000)
          $fatal(1, "%s: case not reached, port 0 never took %s", what, target.describe());
        @(tick);
      end
      @(tick);
      routed = find_expect(e, target);
      if (routed == null || routed.optional)
        $fatal(1, "%s: case not reached, %s was not routed to live port %0d", what,
               target.describe(), e);
      wait_cycles(rand_range(100, 200));
      if (routed.seen || sent_count(e, target) != 0)
        $fatal(1, "%s: case not reached, port %0d sent %s at once", what, e, target.describe());

      // link bounce while M waits
      model.port[e].link_enable = 0;
      catch_resets(MAX_PORTS'(1) << e);
      reset_at = model.reset_cycle[e];
      wait_cycles(rand_range(20, 40));
      env.ep[e].reset();
      eager_write(e);
      model.port[e].link_enable = 1;
      waited = 0;
      while (!model.port[e].link_up) begin
        if (waited++ > 4000) $fatal(1, "%s: port %0d link never came back", what, e);
        @(tick);
      end
      up_at = cycle;
      low_ticks = rand_range(300, 600);
      for (int k = 0; k < low_ticks; k++) begin
        if (model.port[e].fc_init_ready)
          $fatal(1, "[%0d] %s: fc_init_ready of port %0d rose while %s waited ahead of routing",
                 cycle, what, e, target.describe());
        @(tick);
      end
      if (kind == K_MRD && !root.req.reads.exists(tag))
        $fatal(1, "[%0d] %s: the read was answered while it waited ahead of routing", cycle,
               what);
      $display("%s: %s taken at %0d, port %0d reset at %0d and up at %0d, %s %0d cycles", what,
               target.describe(), target.head_cycle, e, reset_at, up_at,
               "fc_init_ready low with the link up for", low_ticks);

      // two stalled links move, one at a time
      review_move_link(stalled[0], what, moved[0]);
      for (int k = 0; k < 200; k++) begin
        if (model.port[e].fc_init_ready)
          $fatal(1, "[%0d] %s: fc_init_ready of port %0d rose with %s still held at port 0",
                 cycle, what, e, target.describe());
        @(tick);
      end
      review_move_link(stalled[1], what, moved[1]);
      waited = 0;
      while (!model.port[e].fc_init_ready) begin
        if (kind == K_MRD && answered_at == 0 && !root.req.reads.exists(tag)) answered_at = cycle;
        if (waited++ > 4000)
          $fatal(1, "[%0d] %s: fc_init_ready of port %0d still low %0d cycles after %s", cycle,
                 what, e, waited, "the second stalled link moved");
        @(tick);
      end
      ready_at = cycle;
      $display("%s: links moved at %0d and %0d, fc_init_ready rose at %0d %s", what, moved[0],
               moved[1], ready_at, "with port 1 and four stalled links still held");
      waited = 0;
      while (kind == K_MRD && answered_at == 0) begin
        if (!root.req.reads.exists(tag)) answered_at = cycle;
        else if (waited++ > 4000)
          $fatal(1, "[%0d] %s: the read got no answer after fc_init_ready rose", cycle, what);
        @(tick);
      end
      if (kind == K_MRD) $display("%s: the read was answered at port 0 at %0d", what, answered_at);

      // the rest released, then the outcomes
      wait_ports_ready(MAX_PORTS'(1) << e, what);
      review_release_all(b, stalled, failed_tags);
      if (kind == K_MRD && (root.req.reads_failed != failed + 1 || root.req.reads.exists(tag)))
        $fatal(1, "%s: the held read got %0d UR completions", what,
               root.req.reads_failed - failed);
      if (sent_count(e, target) != 0)
        $fatal(1, "%s: %s taken before the reset reached the new device at port %0d", what,
               target.describe(), e);
      model.keep_sent[e] = 0;
      if (kind == K_MRD) $display("%s: M never reached port %0d, one UR", what, e);
      else $display("%s: M never reached port %0d", what, e);
      enumerate();
      settle();
      traffic_after_reset(e, b);
      drain();
    endtask

    task test_review_init_wait();
      enumerate();
      settle();
      for (int k = 0; k < 3; k++) init_wait_round(review_kind(k, 3));
    endtask

    // PORT RESET UNDER STEADY TRAFFIC
    // Port 0 and every other downstream port send short writes to port 2 every few cycles
    // before, during and after a link drop of port 2. The drain must end and fc_init_ready
    // rise while the writes keep arriving. No write taken before the link dropped may reach
    // the new device, every write taken once fc_init_ready is high must arrive, and the writes
    // of each source that arrive keep their order. Every other round first holds tx_ready of
    // port 2 low until about a hundred writes wait for it, and the link drop is short, so the
    // drain still drops that queue when the link is back and new writes are taken meanwhile.
    bit stream_on;
    int unsigned streams_running;
    tb_tlp stream[MAX_PORTS][$];

    task stream_writes(int unsigned src, int unsigned e);
      bit [15:0] rid = (src == 0) ? ROOT_ID : env.ep[src].req.id;
      streams_running++;
      stream[src].delete();
      while (stream_on) begin
        int unsigned len = rand_range(1, 8);
        bit [31:0] payload[$];
        bit [63:0] addr = bar0[e] + 64'h4_0000 + 64'h1_0000 * src + 64'h40 * stream[src].size();
        tb_tlp t;
        if (stream[src].size() >= 1024)
          $fatal(1, "%s: source %0d ran out of addresses", test_name, src);
        for (int k = 0; k < len; k++) payload.push_back(random_dw());
        t = make_mem(1, addr, len, 4'hf, (len == 1) ? 4'h0 : 4'hf, rid, 0, payload);
        stream[src].push_back(t);
        model.port[src].send(t);
        wait_cycles(rand_range(8, 20));
      end
      streams_running--;
    endtask

    // Tick at which link_up of port p first shows the value
    task wait_link(int unsigned p, bit up, string what, output longint unsigned at);
      int unsigned waited = 0;
      while (model.port[p].link_up != up) begin
        if (waited++ > 4000)
          $fatal(1, "[%0d] %s: port %0d link_up never went %0d", cycle, what, p, up);
        @(tick);
      end
      at = cycle;
    endtask

    task open_drain_round(int unsigned round, int unsigned e, bit queued);
      int unsigned sources[$];
      int unsigned first_new;
      int unsigned waited = 0;
      int unsigned near_rise = 0;
      int unsigned before_ready = 0;
      int unsigned due = 0;
      int unsigned arrived = 0;
      int unsigned waiting = 0;
      bit got[MAX_PORTS][int];
      int last[MAX_PORTS];
      longint unsigned down_at;
      longint unsigned up_at;
      longint unsigned ready_at;
      string what = $sformatf("%s: round %0d", test_name, round);

      foreach (last[p]) last[p] = -1;
      for (int p = 0; p < NUM_PORTS; p++) if (p != e) sources.push_back(p);
      model.keep_sent[e] = 1;
      model.sent[e].delete();
      stream_on = 1;
      foreach (sources[i]) begin
        fork
          automatic int unsigned src = sources[i];
          stream_writes(src, e);
        join_none
      end
      wait_cycles(rand_range(200, 400));

      // a queue for port 2 that outlasts a short link drop
      if (queued) begin
        model.port[e].ready_pct = 0;
        wait_cycles(rand_range(400, 600));
        waiting = queued_posted(e);
      end

      // link drop under the writes, and a write from the new device in its first cycle
      model.port[e].link_enable = 0;
      wait_link(e, 0, what, down_at);
      catch_resets(MAX_PORTS'(1) << e);
      model.port[e].ready_pct = 100;
      first_new = model.sent[e].size();
      wait_cycles(queued ? rand_range(1, 4) : rand_range(20, 40));
      env.ep[e].reset();
      eager_write(e);
      model.port[e].link_enable = 1;
      wait_link(e, 1, what, up_at);
      while (!model.port[e].fc_init_ready) begin
        if (waited++ > 4000)
          $fatal(1, "[%0d] %s: fc_init_ready of port %0d still low %0d cycles after link up",
                 cycle, what, e, waited);
        @(tick);
      end
      ready_at = cycle;
      wait_cycles(rand_range(400, 600));
      stream_on = 0;
      while (streams_running != 0) @(tick);
      wait_ports_ready(MAX_PORTS'(1) << e, what);
      wait_outcomes();
      drain();

      // writes that reached the new device, by source and position
      for (int k = first_new; k < model.sent[e].size(); k++) begin
        tb_tlp t = model.sent[e][k];
        bit [63:0] offset = t.address() - bar0[e] - 64'h4_0000;
        int unsigned src = offset[19:16];
        int unsigned j = offset[15:6];
        if (t.address() < bar0[e] + 64'h4_0000 || src >= NUM_PORTS) continue;
        if (j >= stream[src].size() || stream[src][j].dw != t.dw) continue;
        if (last[src] >= int'(j))
          $fatal(1, "%s: port %0d sent write %0d of port %0d after its write %0d", what, e, j,
                 src, last[src]);
        got[src][j] = 1;
        last[src] = j;
        arrived++;
      end

      // what was taken when, against what arrived
      foreach (sources[i]) begin
        int unsigned src = sources[i];
        foreach (stream[src][k]) begin
          tb_tlp t = stream[src][k];
          if (t.head_cycle == 0) continue;
          if (t.head_cycle + 1 >= up_at && t.head_cycle + 1 <= ready_at) before_ready++;
          if (t.head_cycle + 65 >= ready_at && t.head_cycle + 1 <= ready_at) near_rise++;

          // taken at least a cycle before the link drop was seen
          if (t.head_cycle + 2 < down_at && got[src].exists(k))
            $fatal(1, "%s: %s from port %0d taken at %0d, before the link drop at %0d, %s",
                   what, t.describe(), src, t.head_cycle, down_at, "reached the new device");
          if (t.head_cycle >= ready_at + 8) begin
            due++;
            if (!got[src].exists(k))
              $fatal(1, "%s: %s from port %0d taken at %0d, after fc_init_ready rose at %0d, %s",
                     what, t.describe(), src, t.head_cycle, ready_at, "never arrived");
          end
        end
      end
      $display("%s: %0d writes queued for port %0d at the link drop", what, waiting, e);
      $display("%s: link down %0d, up %0d, fc_init_ready %0d, %0d writes taken with the link %s",
               what, down_at, up_at, ready_at, before_ready, "up before it");
      $display("%s: %0d writes for port %0d taken in the 64 cycles before it rose", what,
               near_rise, e);
      $display("%s: %0d writes reached the new device in order, with all %0d taken after the rise",
               what, arrived, due);
      if (near_rise == 0)
        $fatal(1, "%s: case not reached, no write for port %0d was taken as fc_init_ready rose",
               what, e);
      if (queued && before_ready == 0)
        $fatal(1, "%s: case not reached, the drain ended before the link was back", what);
      model.keep_sent[e] = 0;
      enumerate();
      settle();
    endtask

    task test_review_open_drain();
      enumerate();
      settle();
      for (int round = 0; round < 4; round++) open_drain_round(round, 2, round % 2);
    endtask
