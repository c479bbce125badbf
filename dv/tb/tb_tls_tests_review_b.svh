    // TAKE-TIME ROUTING: WINDOW WAIT, SECONDARY BUS RESET TAKE AND CONFIGURATION FENCE

    // Partner credits chosen before the links train
    function void review_b_pre_reset();
      case (test_name)
        "review_window_wait": model.port[2].set_partner_credits(1, 64, 1, 8, 1, 64);
        default: ;
      endcase
    endfunction

    // WRITE WAITING FOR BUFFER ROOM ACROSS A WINDOW CHANGE
    // Port 2 gives one credit of each type and returns none. Six failed requests from port 1
    // are held at the six other stalled downstream links, and all but one posted credit of port
    // 1 go to TLPs for port 2, so the last of those finds no entry and waits at the buffer
    // input. W, a write for port 2 with the last credit, then waits behind it ahead of routing
    // while port 0 empties bridge 2's memory window. W may be decoded with either window:
    // forwarded to port 2, or a UR logged at bridge 1. In the second round four words of TLPs
    // that end with rx_err go ahead of W, each handing the last credit back to the next, so W
    // is the word that fills the width converter and rx_ready must stay low after it.
    task window_round(int unsigned words);
      int unsigned s = 1;
      int unsigned e = 2;
      tb_requester r = requester_at(s);
      int unsigned stalled[$];
      int unsigned failed_tags[$];
      int unsigned waited = 0;
      int unsigned ended;
      bit [31:0] window;
      bit [31:0] value;
      tb_tlp fillers[$];
      tb_tlp w;

      clear_errors(s);
      bridge_rd(e, 8, window);
      env.ep[e].req.foreign_ok = 1;
      plug_all_credits(s, e);

      // failed requests held at stalled egresses, then the credit fill
      held_failed = HELD_FAILED + 1;
      stall_ports(s, e, e, stalled);
      foreach (stalled[i]) begin
        int unsigned tag_now;
        hold_failed(s, stalled[i], tag_now);
        failed_tags.push_back(tag_now);
      end
      fill_source(s, e, K_MWR);
      wait_send_q_empty(s);
      wait_cycles(20);

      // W takes the last credit and waits behind the TLP that has no entry
      model.room_wait[s] = 1;
      pipeline_fill(s, K_MWR, words, fillers);
      w = make_mem(1, bar0[e] + 64'h6000, 1, 4'hf, 4'h0, r.id, 0, '{random_dw()});
      model.port[s].send(w);
      wait_send_q_empty(s);
      for (int k = 0; k < 20; k++) begin
        @(tick);
        if (words != 0 && model.port[s].rx_open)
          $fatal(1, "review_window_wait: case not reached, rx_ready of port %0d rose after W", s);
      end
      wait_cycles(80);
      for (int k = 0; k < 3; k++)
      if (avail_hdr(s, k) != 0)
        $fatal(1, "review_window_wait: case not reached, port %0d has %0d credits of type %0d",
               s, avail_hdr(s, k), k);
      foreach (stalled[i])
      if (!model.port[stalled[i]].tx_busy)
        $fatal(1, "review_window_wait: case not reached, port %0d offers no failed request",
               stalled[i]);
      $display("review_window_wait: port %0d holds %0d credited TLPs and %0d failed %s, %s", s,
               spec_credit(s, 0, 0) + spec_credit(s, 1, 0) + spec_credit(s, 2, 0),
               stalled.size(), "requests offered at stalled links",
               (words != 0) ? "and rx_ready stays low after W" : "and W follows the last of them");

      // the window empties while W waits
      bridge_wr(e, 8, window_reg(64'hfff0_0000, 64'h0));
      $display("review_window_wait: W complete at port %0d in cycle %0d, %s in cycle %0d", s,
               w.head_cycle, "the write emptying the window taken at port 0", model.write_cycle);
      if (model.write_cycle < w.head_cycle + 16)
        $fatal(1, "review_window_wait: case not reached, the write came %0d cycles after W",
               model.write_cycle - w.head_cycle);
      wait_cycles(40);

      // the wait ends, and W has one outcome once everything else is out
      model.end_room_wait(s);
      hold_credit_returns(e, 0);
      foreach (stalled[i]) model.port[stalled[i]].ready_pct = 100;
      wait_reads(r);
      forever begin
        int unsigned left = 0;
        for (int p = 0; p < NUM_PORTS; p++) left += model.pending_count(p, 0);
        if (left <= 1) break;
        if (waited++ > 20000) begin
          model.report_lost();
          $fatal(1, "review_window_wait: the TLPs of port %0d never left", s);
        end
        @(tick);
      end
      wait_cycles(300);
      ended = model.settle_late();

      // exactly one outcome
      bridge_rd(s, REG_UNC_STATUS, value);
      if (ended == 0) begin
        $display("review_window_wait: W was decoded with the old window and sent on port %0d", e);
        check_value("review_window_wait: bridge 1 UR status after W was forwarded", value, 0,
                    32'h0010_0000);
      end else begin
        bit [31:0] logged;
        $display("review_window_wait: W was decoded with the emptied window and logged as UR");
        check_value("review_window_wait: bridge 1 UR status after W was ended", value,
                    32'h0010_0000, 32'h0010_0000);
        for (int k = 0; k < 3; k++) begin
          bridge_rd(s, REG_UNC_STATUS + 6 + k, logged);
          check_value($sformatf("review_window_wait: header log dword %0d", k), logged, w.dw[k]);
        end
      end

      // each failed request's replay completes once, and the fillers are not replayed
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
          $fatal(1, "review_window_wait: the replay of the AtomicOp held at port %0d got %0d %s",
                 stalled[i], n, "completions");
        r.free_tag(failed_tags[i]);
      end
      drain();
      env.ep[e].req.foreign_ok = 0;
      bridge_wr(e, 8, window);
      settle();
      mem_write(s, r.id, bar0[e] + 64'h7000, 64);
      drain();
      mem_read(0, root.req, bar0[e] + 64'h7000, 64);
      drain();
    endtask

    task test_review_window_wait();
      if (NUM_DSP - 2 < HELD_FAILED + 1)
        $fatal(1, "review_window_wait: needs %0d downstream ports besides ports 1 and 2",
               HELD_FAILED + 1);
      enumerate();
      settle();
      window_round(0);
      window_round(4);
    endtask

    // SECONDARY BUS RESET AND A TLP RIGHT BEHIND IT
    // Port 0 sets Secondary Bus Reset of bridge 2 and sends M for port 2 a few cycles after
    // the write, with port 2's transmit stalled so that M stays queued. The side of M is read
    // from the ports: its take at port 0 against the first cycle port 2 shows hot_reset_out.
    int unsigned take_sides[2][3];  // per kind: before, within 8 cycles after, later

    task sbr_take_round(bit nonposted, int unsigned gap, bit [31:0] control,
                        bit [31:0] dev_control, output int unsigned side);
      int unsigned p = 2;
      int unsigned write_tag;
      int unsigned read_tag;
      longint unsigned out_before = model.port[p].tlps_out;
      longint unsigned shown;
      string names[3] = '{"before the reset showed", "within 8 cycles after", "later"};
      tb_tlp w;
      tb_tlp m;
      bit [31:0] value;

      model.port[p].ready_pct = 0;
      get_tag(root.req, write_tag);
      w = make_cfg(1, 1, dn_target(p), REG_BRIDGE_CTL, 4'hf, ROOT_ID, 10'(write_tag),
                   byte_swap(control | SBR_MASK));
      if (nonposted) begin
        get_tag(root.req, read_tag);
        m = make_mem(0, bar0[p] + 64'h40 * gap, 1, 4'hf, 4'h0, ROOT_ID, 10'(read_tag));
      end else begin
        m = make_mem(1, bar0[p] + 64'h40 * gap, 1, 4'hf, 4'h0, ROOT_ID, 0, '{random_dw()});
      end
      model.port[0].send(w);
      if (gap != 0) begin
        wait_taken(w);
        wait_cycles(gap - 1);
      end
      model.port[0].send(m);
      catch_resets(1 << p);
      model.port[p].ready_pct = 100;
      wait_tag(root.req, write_tag);
      if (root.req.cpls[write_tag][0].status() != STATUS_SC)
        $fatal(1, "review_sbr_take: the Secondary Bus Reset write got status %0d",
               root.req.cpls[write_tag][0].status());
      root.req.free_tag(write_tag);
      wait_taken(m);

      // side of the take
      shown = model.port[p].reset_rise;
      if (shown < w.sop_cycle) $fatal(1, "review_sbr_take: port %0d showed no reset", p);
      if (m.head_cycle < shown) side = 0;
      else if (m.head_cycle < shown + 8) side = 1;
      else side = 2;
      $display("review_sbr_take: %s M taken %0d cycles after the write, reset shown %0d %s, %s",
               nonposted ? "non-posted" : "posted", m.sop_cycle - w.sop_cycle,
               shown - w.sop_cycle, "cycles after it", names[side]);

      // a read gets exactly one UR either way
      if (nonposted) begin
        wait_tag(root.req, read_tag);
        wait_cycles(100);
        if (root.req.cpls[read_tag].size() != 1 ||
            root.req.cpls[read_tag][0].status() != STATUS_UR)
          $fatal(1, "review_sbr_take: M got %0d completions, first status %0d, one UR expected",
                 root.req.cpls[read_tag].size(), root.req.cpls[read_tag][0].status());
        root.req.free_tag(read_tag);
      end

      // port 2 comes back having sent nothing
      wait_cycles(rand_range(10, 30));
      env.ep[p].reset();
      bridge_wr(p, REG_BRIDGE_CTL, control);
      wait_ports_ready(1 << p, "review_sbr_take");
      wait_outcomes();
      wait_cycles(40);
      if (model.port[p].tlps_out != out_before)
        $fatal(1, "review_sbr_take: port %0d sent a TLP after M was taken for it", p);

      // logged at bridge 0 only when ended at ingress
      if (side != 1) begin
        bit logged = (side == 2);
        bridge_rd(0, REG_UNC_STATUS, value);
        check_value("review_sbr_take: bridge 0 UR status", value, logged ? 32'h0010_0000 : 0,
                    32'h0010_0000);
        if (nonposted) begin
          bridge_rd(0, REG_COR_STATUS, value);
          check_value("review_sbr_take: bridge 0 advisory non-fatal status", value,
                      logged ? 32'h0000_2000 : 0, 32'h0000_2000);
        end
      end
      bridge_wr(0, REG_DEV_CTL, dev_control | 32'h000f_0000);
      bridge_wr(0, REG_UNC_STATUS, 32'hffff_ffff);
      bridge_wr(0, REG_COR_STATUS, 32'hffff_ffff);
      take_sides[nonposted][side]++;
    endtask

    task test_review_sbr_take();
      bit [31:0] control;
      bit [31:0] dev_control;
      enumerate();
      settle();
      clear_errors(0);
      bridge_rd(2, REG_BRIDGE_CTL, control);
      bridge_rd(0, REG_DEV_CTL, dev_control);
      dev_control &= 32'h0000_ffff;
      foreach (take_sides[k, i]) take_sides[k][i] = 0;

      // gaps 0 to 4, then wider until M is taken well after the reset showed
      for (int kind = 0; kind < 2; kind++) begin
        for (int unsigned gap = 0; gap <= 24; gap++) begin
          int unsigned side;
          if (gap > 4 && take_sides[kind][2] != 0) break;
          sbr_take_round(kind, gap, control, dev_control, side);
        end
        $display("review_sbr_take: %s M, %0d rounds before, %0d within 8 cycles, %0d later",
                 (kind != 0) ? "non-posted" : "posted", take_sides[kind][0], take_sides[kind][1],
                 take_sides[kind][2]);
        if (take_sides[kind][0] == 0 || take_sides[kind][1] + take_sides[kind][2] == 0)
          $fatal(1, "review_sbr_take: case not reached, %s M was not taken on both sides",
                 (kind != 0) ? "non-posted" : "posted");
      end

      drain();
      enumerate();
      settle();
      mem_write(0, ROOT_ID, bar0[2] + 64'h80, 32);
      mem_read(0, root.req, bar0[2] + 64'h80, 32);
    endtask

    // BACK-TO-BACK CONFIGURATION READS OF THE SWITCH
    // Port 0 offers 24 configuration reads of the bridges with memory writes to the downstream
    // ports between some of them. rx_ready of port 0 may be low at a first beat only while a
    // configuration request taken there has not been answered, which the test bounds by the
    // first offer of its completion. Reaching that wait at least once is the case.
    task test_review_cfg_fence();
      int unsigned regs[8] = '{0, 2, 6, 8, 9, 15, 20, 65};
      int unsigned count = 24;
      tb_tlp reads[$];
      int unsigned tags[$];
      int unsigned funcs[$];
      longint unsigned offered[int];
      bit [63:0] same_addr;
      int unsigned fence_waits = 0;
      int unsigned waited = 0;
      longint unsigned last_offer = model.port[0].tx_offer_cycle;

      enumerate();
      settle();
      same_addr = bar0[1] + 64'h2000;
      for (int k = 0; k < count; k++) begin
        int unsigned func = k % NUM_PORTS;
        int unsigned reg_num = regs[(k / NUM_PORTS + k) % 8];
        bit [15:0] target = (func == 0) ? up_target() : dn_target(func);
        int unsigned tag;
        tb_tlp t;
        get_tag(root.req, tag);
        t = make_cfg(0, func != 0, target, reg_num, 4'hf, ROOT_ID, 10'(tag));
        reads.push_back(t);
        tags.push_back(tag);
        funcs.push_back(func);
        model.port[0].send(t);
        if (k % 3 == 2) begin
          int unsigned p = (k / 3) % NUM_DSP + 1;
          mem_write(0, ROOT_ID, bar0[p] + 64'h1000 + 64'h40 * k, rand_range(4, 64));
          if (k % 6 == 5) mem_write(0, ROOT_ID, same_addr, 16);
        end
      end

      // watch the first beats and the answers until every read is answered
      forever begin
        bit open = 0;
        bit all = 1;
        tb_port_ctl c = model.port[0];
        @(tick);
        if (c.tx_offer_cycle != last_offer) begin
          tb_tlp head = new();
          last_offer = c.tx_offer_cycle;
          foreach (c.tx_offer_head[i]) head.dw.push_back(c.tx_offer_head[i]);
          if (head.is_cpl() && head.requester_id() == ROOT_ID && !offered.exists(head.tag()))
            offered[head.tag()] = last_offer;
        end
        foreach (reads[i]) begin
          if (reads[i].sop_cycle != 0 && reads[i].sop_cycle < c.rx_sample &&
              (!offered.exists(tags[i]) || offered[tags[i]] >= c.rx_sample))
            open = 1;
          if (!offered.exists(tags[i])) all = 0;
        end
        if (c.rx_first_wait && !c.in_reset) begin
          if (!open)
            $fatal(1, "[%0d] review_cfg_fence: rx_ready of port 0 low at a first beat in %s %0d %s",
                   cycle, "cycle", c.rx_sample, "with no configuration request waiting");
          fence_waits++;
        end
        if (all) break;
        if (waited++ > 20000) $fatal(1, "review_cfg_fence: the reads were never all answered");
      end
      $display("review_cfg_fence: rx_ready of port 0 low at a first beat in %0d cycles, %s",
               fence_waits, "each behind an unanswered configuration read");
      if (fence_waits == 0)
        $fatal(1, "review_cfg_fence: case not reached, rx_ready never fell at a first beat");

      // every read answered once, with the register as the model holds it
      wait_send_q_empty(0);
      wait_cycles(100);
      foreach (reads[i]) begin
        bit [31:0] mask;
        bit [31:0] expected = model.cfg_read(funcs[i], reads[i].cfg_reg(), mask);
        tb_tlp c;
        wait_tag(root.req, tags[i]);
        if (root.req.cpls[tags[i]].size() != 1)
          $fatal(1, "review_cfg_fence: read %0d got %0d completions", i,
                 root.req.cpls[tags[i]].size());
        c = root.req.cpls[tags[i]][0];
        if (c.status() != STATUS_SC || !c.has_data())
          $fatal(1, "review_cfg_fence: read %0d completed with status %0d", i, c.status());
        check_value($sformatf("review_cfg_fence: bridge %0d register %0d", funcs[i],
                              reads[i].cfg_reg()), byte_swap(c.data(0)), expected, mask);
        root.req.free_tag(tags[i]);
      end

      // the last write to the shared address is the one that stays
      mem_read(0, root.req, same_addr, 16);
      for (int p = 1; p < NUM_PORTS; p++)
      for (int k = 0; k < 4; k++) mem_read(0, root.req, bar0[p] + 64'h1000 + 64'h200 * k, 512);
    endtask
