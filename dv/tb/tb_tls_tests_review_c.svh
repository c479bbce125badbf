    // DESIGN REVIEW CASES OF READ STARVATION, FAILED HEADERS, RECEPTION RESETS AND BLOCKED PEERS

    // Partner credits chosen before the links train
    function void review_c_pre_reset();
      case (test_name)
        "review_reset_rx": model.port[2].set_partner_credits(2, 2 * MPS_BYTES / 16, 8, 8, 16, 256);
        "review_np_blocked_peer":
        for (int p = 0; p < 3; p++) model.port[p].set_partner_credits(16, 256, 1, 8, 16, 256);
        default: ;
      endcase
    endfunction

    // Address that agent s owns behind port e, host memory for e = 0
    function bit [63:0] agent_addr(int unsigned e, int unsigned s, bit [63:0] offset);
      if (e == 0) return HOST_LOW + 64'h1_0000 * s + offset;
      return bar0[e] + 64'h1_0000 * s + offset;
    endfunction

    function tb_tlp payload_write(int unsigned s, bit [63:0] addr, int unsigned ndw);
      bit [31:0] payload[$];
      for (int k = 0; k < ndw; k++) payload.push_back(random_dw());
      return make_mem(1, addr, ndw, 4'hf, (ndw > 1) ? 4'hf : 4'h0, agent_rid(s), 0, payload);
    endfunction

    // Read tracked against the shadow and queued at port s without waiting
    task tracked_read(int unsigned s, bit [63:0] addr, int unsigned ndw, output tb_tlp t,
                     output int unsigned tag, input bit send_now = 1);
      tb_requester r = agent_req(s);
      get_tag(r, tag);
      t = make_mem(0, addr, ndw, 4'hf, (ndw > 1) ? 4'hf : 4'h0, r.id, 10'(tag));
      t.src = s;
      r.track_read(t, shadow, 1);
      if (send_now) model.port[s].send(t);
    endtask

    function bit read_outstanding(int unsigned s, tb_tlp t);
      tb_requester r = agent_req(s);
      return r.reads.exists(t.tag()) && r.reads[t.tag()].req == t;
    endfunction

    // READS AMONG A WRITE STREAM
    // Once the writes ahead of a read have left, its egress may already have registered one more
    // choice of the read's source, and one turn of the rotation over P, Cpl and NP then reaches
    // the read. At most three TLPs of that source that arrived after the read may therefore
    // leave the egress ahead of it. The same holds for a completion behind a write stream.
    localparam int unsigned STREAM_PASS_LIMIT = 3;
    localparam int unsigned STREAM_TAIL = 20;  // writes after the last read of a stream
    localparam int unsigned STREAM_DEPTH = 4;  // TLPs waiting at a streaming sender

    typedef struct {
      int unsigned seq;
      tb_cls_e cls;
      longint unsigned arrive_cycle;  // first beat taken at the source
      longint unsigned first_cycle;  // first beat offered at the egress
    } stream_leave_t;

    int unsigned flow_src[$];
    int unsigned flow_dst[$];
    tb_tlp stream_reads[$];
    int unsigned stream_read_flow[$];
    longint unsigned stream_read_done[$];
    int unsigned feeders;

    function string stream_key(tb_tlp t);
      string key = $sformatf("%0d", t.dw.size());
      for (int i = 0; i < 4 && i < t.dw.size(); i++) key = {key, $sformatf(":%08h", t.dw[i])};
      return key;
    endfunction

    // The sender gets a few TLPs at a time, so what its agent answers meanwhile joins the stream
    task stream_feed(int unsigned s, tb_tlp items[$]);
      while (items.size() != 0) begin
        if (model.port[s].send_q.size() < STREAM_DEPTH) model.port[s].send(items.pop_front());
        else @(tick);
      end
      feeders--;
    endtask

    // Max-payload writes from s to e back to back, with a read of an earlier write after every
    // few of them
    task stream_flow(int unsigned s, int unsigned e, int unsigned writes, int unsigned every);
      tb_tlp items[$];
      for (int k = 0; k < writes; k++) begin
        tb_tlp w = payload_write(s, agent_addr(e, s, 64'h2_0000 + 64'(MPS_BYTES) * k),
                                MPS_BYTES / 4);
        shadow.write_tlp(w);
        items.push_back(w);
        if (k >= 2 && k % every == every - 1 && k < writes - STREAM_TAIL) begin
          tb_tlp t;
          int unsigned tag;
          tracked_read(s, agent_addr(e, s, 64'h2_0000 + 64'(MPS_BYTES) * (k - 2) + 64'h40), 16, t,
                      tag, 0);
          items.push_back(t);
          stream_reads.push_back(t);
          stream_read_flow.push_back(flow_src.size());
          stream_read_done.push_back(0);
        end
      end
      flow_src.push_back(s);
      flow_dst.push_back(e);
      feeders++;
      fork
        begin
          automatic tb_tlp mine[$] = items;
          automatic int unsigned port = s;
          stream_feed(port, mine);
        end
      join_none
    endtask

    // Wait for every stream to be sent, noting the cycle each read completed
    task stream_wait(string label);
      int unsigned waited = 0;
      forever begin
        bit busy = (feeders != 0);
        foreach (stream_reads[i]) begin
          if (stream_read_done[i] != 0) continue;
          if (read_outstanding(flow_src[stream_read_flow[i]], stream_reads[i])) busy = 1;
          else stream_read_done[i] = cycle;
        end
        foreach (flow_src[f])
        if (model.port[flow_src[f]].send_q.size() != 0 || model.port[flow_src[f]].rx_busy) busy = 1;
        if (!busy) break;
        if (waited++ > 400000) $fatal(1, "[%0d] %s: the streams never finished", cycle, label);
        @(tick);
      end
      drain();
    endtask

    // Order in which the TLPs of source s left egress e, each with its arrival rank at s
    function void stream_leaves(int unsigned s, int unsigned e, output stream_leave_t left[$]);
      int unsigned seq_of[string][$];
      longint unsigned arrive[$];
      int unsigned n = 0;
      left.delete();
      foreach (env.in_log[i]) begin
        if (env.in_log[i].src != s) continue;
        seq_of[stream_key(env.in_log[i])].push_back(n);
        arrive.push_back(env.in_log[i].sop_cycle);
        n++;
      end
      foreach (env.out_log[i]) begin
        string key;
        stream_leave_t l;
        if (env.out_log[i].port != e) continue;
        key = stream_key(env.out_log[i].tlp);
        if (!seq_of.exists(key) || seq_of[key].size() == 0) continue;
        l.seq = seq_of[key].pop_front();
        l.arrive_cycle = arrive[l.seq];
        l.cls = env.out_log[i].tlp.cls();
        l.first_cycle = env.out_log[i].first_cycle;
        left.push_back(l);
      end
    endfunction

    // The pass bound for every read and completion of s at e, the reads kept behind earlier
    // writes, and the stream still running when each read left and, where nothing else holds
    // the completions, when each read completed
    task stream_check(int unsigned f, bit check_done, string label);
      int unsigned s = flow_src[f];
      int unsigned e = flow_dst[f];
      stream_leave_t left[$];
      int unsigned worst_read = 0;
      int unsigned worst_cpl = 0;
      int unsigned reads = 0;
      int unsigned reads_sent = 0;
      int unsigned cpls = 0;
      int unsigned writes = 0;
      int unsigned fewest_behind = 0;
      int unsigned most_waiting = 0;
      int unsigned fewest_waiting = 0;
      longint unsigned last_write = 0;
      longint unsigned latest_done = 0;
      stream_leaves(s, e, left);
      foreach (left[i]) begin
        if (left[i].cls == TB_P) begin
          writes++;
          last_write = left[i].first_cycle;
        end
      end
      foreach (left[i]) begin
        int unsigned passed = 0;
        int unsigned behind = 0;
        int unsigned waiting = 0;
        if (left[i].cls == TB_P) continue;
        for (int j = 0; j < i; j++) if (left[j].seq > left[i].seq) passed++;
        for (int j = i + 1; j < left.size(); j++) begin
          if (left[j].cls == TB_P && left[j].seq < left[i].seq)
            $fatal(1, "%s: port %0d sent a TLP of port %0d ahead of an earlier write", label, e, s);
          if (left[j].cls == TB_P) behind++;
          if (left[j].cls == TB_P && left[j].arrive_cycle < left[i].first_cycle) waiting++;
        end
        if (passed > STREAM_PASS_LIMIT)
          $fatal(1, "%s: %0d later TLPs of port %0d left port %0d ahead of a %s, limit %0d", label,
                 passed, s, e, left[i].cls.name(), STREAM_PASS_LIMIT);
        if (left[i].cls == TB_NP) begin
          if (passed > worst_read) worst_read = passed;
          if (waiting > most_waiting) most_waiting = waiting;
          if (reads == 0 || waiting < fewest_waiting) fewest_waiting = waiting;
          if (reads == 0 || behind < fewest_behind) fewest_behind = behind;
          if (behind == 0)
            $fatal(1, "%s: a read of port %0d left port %0d only after its write stream", label, s,
                   e);
          reads++;
        end else begin
          cpls++;
          if (passed > worst_cpl) worst_cpl = passed;
        end
      end
      foreach (stream_reads[i]) begin
        if (stream_read_flow[i] != f) continue;
        reads_sent++;
        if (stream_read_done[i] > latest_done) latest_done = stream_read_done[i];
        if (check_done && stream_read_done[i] >= last_write)
          $fatal(1, "%s: a read of port %0d completed only after its write stream had left", label,
                 s);
      end
      if (most_waiting == 0)
        $fatal(1, "%s: case not reached, no read of port %0d passed a write waiting at port %0d",
               label, s, e);
      if (reads != reads_sent)
        $fatal(1, "%s: %0d of %0d reads of port %0d seen at port %0d", label, reads, reads_sent, s,
               e);
      $display("%s: port %0d to port %0d, %0d writes, %0d reads, %0d completions", label, s, e,
               writes, reads, cpls);
      $display("%s: at most %0d later TLPs ahead of a read and %0d of a completion", label,
               worst_read, worst_cpl);
      $display("%s: every read left with at least %0d writes of its stream still behind it", label,
               fewest_behind);
      $display("%s: %0d to %0d of those writes had entered the switch when the read left", label,
               fewest_waiting, most_waiting);
      if (check_done)
        $display("%s: the last read completed %0d cycles before the last write left", label,
                 last_write - latest_done);
    endtask

    task stream_phase(string label, bit check_done);
      stream_wait(label);
      foreach (flow_src[f]) stream_check(f, check_done, label);
      flow_src.delete();
      flow_dst.delete();
      stream_reads.delete();
      stream_read_flow.delete();
      stream_read_done.delete();
      env.in_log.delete();
      env.out_log.delete();
    endtask

    task test_review_read_stream();
      enumerate();
      settle();
      feeders = 0;
      env.keep_log = 1;

      // root to port 1, whose egress is half the ingress width
      stream_flow(0, 1, 240, 10);
      stream_phase("review_read_stream: root stream", 1);

      // ports 1 and 2 to the root, whose link takes a beat in two cycles
      model.port[0].ready_pct = 50;
      stream_flow(1, 0, 160, 10);
      stream_flow(2, 0, 160, 10);
      stream_phase("review_read_stream: two downstream streams", 1);

      // all three at once, so root completions for port 1 meet the root's own stream
      stream_flow(0, 1, 160, 10);
      stream_flow(1, 0, 160, 8);
      stream_flow(2, 0, 160, 10);
      stream_phase("review_read_stream: three streams", 0);
      model.port[0].ready_pct = 100;
      env.keep_log = 0;
    endtask

    // GARBLED HEADER ENDING WITH THE RX ERROR FLAG
    // The first copy of each TLP carries a header broken one way and ends with rx_err, and the
    // DLL holds its replay. While it is held, nothing may be logged, reported, forwarded or
    // counted against the credits. The clean replay then leaves once. A replay that is
    // malformed itself is logged once, with exactly one ERR_FATAL.
    function tb_tlp bad_header_copy(tb_tlp t, int unsigned how);
      tb_tlp g = t.copy();
      case (how)
        0: g.dw[0][31:29] = 3'b100;  // TLP prefix
        1: g.dw[0][9:0] = t.dw[0][9:0] + 10'd1;  // one dword more than arrives
        2: begin
          g.dw[0][29] = 1'b0;  // crosses a 4 KB boundary
          g.dw[2][11:2] = 10'h3ff;
        end
        3: g.dw[1][7:4] = 4'h0;  // Last BE zero
        default: g.dw[0][26:24] = 3'b110;  // routing 110 or a reserved Type
      endcase
      return g;
    endfunction

    task bad_header_case(int unsigned s, tb_tlp t, tb_tlp g, bit [MAX_PORTS-1:0] egresses,
                         int tag, bit replay_bad, string what);
      bit [31:0] value;
      longint unsigned errs = model.port[s].errs_injected;
      longint unsigned out_before[MAX_PORTS];
      longint unsigned poisoned = 0;
      longint unsigned poisoned_before = 0;
      int unsigned waited = 0;
      tb_requester r = agent_req(s);
      string label = $sformatf("review_bad_header_err: port %0d, %s", s, what);
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_before[p] = model.port[p].tlps_out;
        poisoned_before += model.port[p].poisoned_out;
      end
      snapshot_msgs(bridge_rid(s));

      model.port[s].replay_hold = 1;
      t.inject_err = 1;
      t.bad_dw = g.dw;
      model.port[s].send(t);
      while (model.port[s].errs_injected == errs) begin
        if (waited++ > 4000) $fatal(1, "%s: the garbled copy was never taken", label);
        @(tick);
      end
      wait_cycles(200);

      // the garbled copy left no trace
      for (int p = 0; p < NUM_PORTS; p++)
      if (model.port[p].tlps_out != out_before[p])
        $fatal(1, "%s: port %0d sent a TLP while the replay was held", label, p);
      if (!credits_home(s))
        $fatal(1, "%s: port %0d shows %0d/%0d credits of type %0d with the garbled copy gone",
               label, s, avail_hdr(s, t.cls()), avail_data(s, t.cls()), t.cls());
      if (tag >= 0 && !read_outstanding(s, t))
        $fatal(1, "%s: the garbled read was answered", label);
      bridge_rd(s, REG_UNC_STATUS, value);
      check_value({label, ": uncorrectable status with the replay held"}, value, 0);
      bridge_rd(s, REG_COR_STATUS, value);
      check_value({label, ": correctable status with the replay held"}, value, 0);
      bridge_rd(s, REG_DEV_CTL, value);
      check_value({label, ": Device Status with the replay held"}, value, 0, 32'h000f_0000);
      expect_msgs({label, " with the replay held"}, bridge_rid(s), 0, 0, 0);

      // the replay
      for (int p = 0; p < NUM_PORTS; p++) out_before[p] = model.port[p].tlps_out;
      model.port[s].release_replays();
      wait_received(s, label);
      quiet();
      if (tag >= 0) begin
        int unsigned n = r.cpls.exists(tag) ? r.cpls[tag].size() : 0;
        if (r.reads.exists(tag)) $fatal(1, "%s: the replayed read never completed", label);
        if (n != 0) $fatal(1, "%s: the replayed request got %0d stray completions", label, n);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint unsigned sent = model.port[p].tlps_out - out_before[p];
        if (egresses[p] && sent < 1) $fatal(1, "%s: the replay never left port %0d", label, p);
      end
      if (replay_bad) begin
        bridge_rd(s, REG_UNC_STATUS, value);
        check_value({label, ": malformed status after the replay"}, value, 32'h0004_0000);
        check_aer_log(s, 18, t, label);
        expect_msgs({label, " after the malformed replay"}, bridge_rid(s), 0, 0, 1);
        clear_errors(s);
        bridge_wr(s, REG_DEV_CTL, dev_ctl_value(4'hf));
        bridge_wr(s, REG_COMMAND, COMMAND_ENABLES | 32'h100);
        settle();
      end else begin
        bridge_rd(s, REG_UNC_STATUS, value);
        check_value({label, ": uncorrectable status after the replay"}, value, 0);
        expect_msgs({label, " after the replay"}, bridge_rid(s), 0, 0, 0);
      end
      for (int p = 0; p < NUM_PORTS; p++) poisoned += model.port[p].poisoned_out;
      poisoned -= poisoned_before;
      if (replay_bad)
        $display("%s: garbled copy unlogged and uncounted, replay logged once, %0d poisoned ends",
                 label, poisoned);
      else
        $display("%s: garbled copy unlogged and uncounted, replay sent once, %0d poisoned ends",
                 label, poisoned);
    endtask

    task test_review_bad_header_err();
      string hows[5] = '{"TLP prefix", "Length one more", "4 KB crossing", "Last BE zero",
                         "reserved routing"};
      int unsigned q = NUM_DSP;
      enumerate();
      settle();
      for (int s = 0; s < 2; s++) begin
        int unsigned src = (s == 0) ? 0 : 1;
        clear_errors(src);
        bridge_wr(src, REG_DEV_CTL, dev_ctl_value(4'hf));
        bridge_wr(src, REG_COMMAND, COMMAND_ENABLES | 32'h100);
        settle();
      end
      for (int round = 0; round < 2; round++) begin
        for (int s = 0; s < 2; s++) begin
          int unsigned src = (s == 0) ? 0 : 1;
          int unsigned dst = (s == 0) ? q : 0;
          bit [MAX_PORTS-1:0] to_dst = 1 << dst;

          // writes, one per way of breaking the header
          for (int how = 0; how < 5; how++) begin
            tb_tlp t = payload_write(src, agent_addr(dst, src, 64'h4_0000 + 64'h400 * (how +
                                                                                    5 * round)),
                                    rand_range(2, MPS_BYTES / 4));
            shadow.write_tlp(t);
            bad_header_case(src, t, bad_header_copy(t, how), to_dst, -1, 0,
                            $sformatf("write, %s", hows[how]));
          end

          // reads, which must get no answer for the garbled copy and one for the replay
          for (int how = 0; how < 5; how++) begin
            tb_tlp t;
            int unsigned tag;
            if (how == 1) continue;
            tracked_read(src, agent_addr(dst, src, 64'h4_0000 + 64'h40 * how), 16, t, tag, 0);
            bad_header_case(src, t, bad_header_copy(t, how), to_dst, tag, 0,
                            $sformatf("read, %s", hows[how]));
          end

          // a message: a vendor broadcast from the root, a vendor message to the root from below
          begin
            tb_tlp t = (src == 0) ?
                make_msg(ROUTE_BCAST, CODE_VENDOR0, ROOT_ID, 32'h0000_1ab4, random_dw()) :
                make_msg(ROUTE_RC, CODE_VENDOR0, agent_rid(src), 32'h0000_1ab4, random_dw());
            bit [MAX_PORTS-1:0] targets = (src == 0) ? ({NUM_DSP{1'b1}} << 1) : 1;
            bad_header_case(src, t, bad_header_copy(t, 4), targets, -1, 0, "message, routing 110");
          end

          // a write that crosses a 4 KB boundary in both copies
          begin
            tb_tlp t = payload_write(src, agent_addr(dst, src, 64'h5_0000 + 64'h1000 * round) +
                                    64'hff8, 8);
            bad_header_case(src, t, bad_header_copy(t, 3), 0, -1, 1, "malformed write and replay");
          end
        end
      end
    endtask

    // LINK DOWN DURING RECEPTION
    // Port 1 stops a max-payload write part way, after its egress (port 0, or peer port 2) has
    // started sending it, and then its link drops. The egress must end the write with tx_poison
    // well before any rest could come, traffic between the other ports must keep moving while
    // port 1 is down, and port 1 must work again afterwards. In the blocked rounds port 2 has
    // no posted credits, so the write must be dropped with nothing of it sent.
    localparam int unsigned RESET_RX_END_LIMIT = 64;  // cycles from link down to the poisoned end

    task reset_rx_round(int unsigned e, bit blocked, int unsigned stop_beat, int unsigned round);
      int unsigned s = 1;
      int unsigned waited = 0;
      int unsigned others = 0;
      longint unsigned taken = model.port[s].rx_taken;
      longint unsigned poisoned = model.port[e].poisoned_out;
      longint unsigned down_cycle;
      longint unsigned end_cycle = 0;
      string label = $sformatf("review_reset_rx: round %0d, to port %0d, stop before beat %0d",
                               round, e, stop_beat);
      tb_tlp t = payload_write(s, agent_addr(e, s, 64'h6_0000 + 64'h400 * round), MPS_BYTES / 4);
      if (blocked) label = {label, ", no credits"};

      if (blocked) begin
        hold_credit_returns(e, 1);
        for (int k = 0; k < 2; k++) mem_write(0, ROOT_ID, bar0[e] + 64'h7_0000 + 64'h400 * k,
                                              MPS_BYTES);
        wait_received(0, label);
        wait_cycles(200);
        if (pending_posted(e) != 0) $fatal(1, "%s: the credit plugs never left", label);
      end

      // the write up to its stop, cut through where the egress can start it
      model.port[s].hold_beat = stop_beat;
      model.port[s].send(t);
      while (model.port[s].rx_taken < taken + stop_beat) begin
        if (waited++ > 4000) $fatal(1, "%s: port %0d never took the first beats", label, s);
        @(tick);
      end
      waited = 0;
      if (!blocked) begin
        forever begin
          tb_tlp now = model.port[e].tx_current;
          if (now != null && now.dw.size() >= 3 && now.dw[1] == t.dw[1] && now.dw[2] == t.dw[2])
            break;
          if (waited++ > 400)
            $fatal(1, "%s: case not reached, port %0d never started it", label, e);
          @(tick);
        end
      end else begin
        wait_cycles(60);
        if (model.port[e].tx_busy) $fatal(1, "%s: case not reached, port %0d started it", label, e);
      end

      // traffic among the other ports
      for (int p = 2; p < NUM_PORTS; p++) begin
        mem_write(p, env.ep[p].req.id, HOST_LOW + 64'h1_0000 * p + 64'h6000 + 64'h100 * round,
                  rand_range(4, MPS_BYTES));
        others++;
        if (!(blocked && p == e)) begin
          mem_write(0, ROOT_ID, bar0[p] + 64'h6000 + 64'h100 * round, rand_range(4, MPS_BYTES));
          others++;
        end
      end

      if (!blocked && model.port[e].tx_current == null)
        $fatal(1, "%s: case not reached, port %0d ended the write before link down", label, e);
      model.port[s].link_enable = 0;
      while (model.port[s].link_up) @(tick);
      down_cycle = cycle;
      catch_resets(1 << s);
      model.port[s].hold_beat = 0;
      if (!blocked) begin
        while (model.port[e].poisoned_out == poisoned) begin
          if (cycle > down_cycle + RESET_RX_END_LIMIT)
            $fatal(1, "%s: port %0d still waits for the rest %0d cycles after the link dropped",
                   label, e, cycle - down_cycle);
          @(tick);
        end
        end_cycle = cycle;
      end

      // the other ports' traffic leaves while port 1 is still down
      waited = 0;
      forever begin
        bit busy = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (p == s) continue;
          if (model.port[p].send_q.size() != 0 || model.port[p].rx_busy) busy = 1;
          if (model.pending_count(p, 0) != 0) busy = 1;
        end
        if (!busy) break;
        if (waited++ > 4000) begin
          model.report_lost();
          $fatal(1, "%s: traffic of the other ports stalled while port %0d was down", label, s);
        end
        @(tick);
      end
      if (model.port[s].link_up) $fatal(1, "%s: port %0d came back too early", label, s);
      if (blocked) begin
        hold_credit_returns(e, 0);
        wait_cycles(200);
        if (model.port[e].poisoned_out != poisoned)
          $fatal(1, "%s: port %0d sent part of the write dropped before it started", label, e);
      end

      // the port comes back, with a write offered in its first cycle
      wait_cycles(20);
      env.ep[s].reset();
      eager_write(s);
      model.port[s].link_enable = 1;
      wait_ports_ready(1 << s, label);
      wait_outcomes();
      drain();
      enumerate();
      settle();
      traffic_after_reset(s, 2);
      drain();
      if (blocked)
        $display("%s: dropped unsent, %0d other TLPs passed while port %0d was down", label,
                 others, s);
      else
        $display("%s: poisoned end %0d cycles after link down, %0d other TLPs passed while down",
                 label, end_cycle - down_cycle, others);
    endtask

    task test_review_reset_rx();
      int unsigned beats = (MPS_BYTES / 4 + 3 + 3) / 4;
      int unsigned round = 0;
      enumerate();
      settle();
      for (int k = 0; k < 2; k++) begin
        reset_rx_round(0, 0, rand_range(2, beats - 2), round++);
        reset_rx_round(2, 0, rand_range(2, beats - 2), round++);
        reset_rx_round(2, 1, rand_range(2, beats - 2), round++);
      end
    endtask

    // NON-POSTED HEAD BLOCKED AT A SHARED EGRESS
    // Egress e's partner keeps its only non-posted credit, so a read from source a waits at the
    // head of a's list there. Source b then sends writes and completions to e, which must all
    // leave while the read waits. When the credit returns the read completes once, behind the
    // write a sent ahead of it, whose data it returns.
    task np_blocked_round(int unsigned e, int unsigned a, int unsigned b);
      tb_requester ra = agent_req(a);
      tb_requester re = agent_req(e);
      tb_tlp blocked;
      int unsigned tag;
      int unsigned waited = 0;
      longint unsigned out_before;
      longint unsigned done_before;
      int unsigned cpl_reads = 0;
      string label = $sformatf("review_np_blocked_peer: egress %0d, read of port %0d, port %0d",
                               e, a, b);

      // the partner's only non-posted credit is used and kept
      model.port[e].np_hold = 1;
      mem_read(a, ra, agent_addr(e, a, 64'h8_0040), 16);
      wait_cycles(20);

      // a write of a, the read behind it, and a later write of a
      mem_write(a, ra.id, agent_addr(e, a, 64'h8_1000), 64);
      tracked_read(a, agent_addr(e, a, 64'h8_1000), 16, blocked, tag);
      mem_write(a, ra.id, agent_addr(e, a, 64'h8_2000), 64);
      wait_queued_np(e, 1, label);
      done_before = ra.reads_done;

      // writes of b to e, and completions of b for reads that e's agent sends to b
      out_before = model.port[e].tlps_out;
      for (int k = 0; k < 12; k++)
      mem_write(b, agent_rid(b), agent_addr(e, b, 64'h8_3000 + 64'h100 * k),
                rand_range(4, MPS_BYTES));
      for (int k = 0; k < 6; k++) begin
        mem_read(e, re, agent_addr(b, e, 64'h8_4000 + 64'h200 * k), 4 * rand_range(16, 96), 1, 0);
        cpl_reads++;
      end
      forever begin
        bit busy = model.port[b].send_q.size() != 0 || model.port[b].rx_busy ||
            re.reads.size() != 0;
        foreach (model.pend[e][i]) begin
          if (model.pend[e][i].src == b && !model.pend[e][i].optional) busy = 1;
        end
        if (!busy) break;
        if (waited++ > 3000) begin
          foreach (model.pend[e][i])
          $display("  pending at port %0d: %s", e, model.pend[e][i].tlp.describe());
          $fatal(1, "%s: port %0d's writes and completions stalled behind the blocked read", label,
                 b);
        end
        @(tick);
      end
      if (!read_outstanding(a, blocked) || queued_np(e) == 0)
        $fatal(1, "%s: case not reached, the read left before its credit returned", label);
      $display("%s: %0d TLPs left (12 writes, completions of %0d reads) while the read waited",
               label, model.port[e].tlps_out - out_before, cpl_reads);

      // the credit returns
      model.port[e].np_hold = 0;
      wait_reads(ra, 5000);
      quiet();
      if (ra.reads_done != done_before + 1)
        $fatal(1, "%s: %0d reads of port %0d completed for one", label, ra.reads_done - done_before,
               a);
      if (ra.cpls.exists(tag) && ra.cpls[tag].size() != 0)
        $fatal(1, "%s: the read got %0d more completions", label, ra.cpls[tag].size());
      $display("%s: the read completed once after its credit returned", label);
    endtask

    task test_review_np_blocked_peer();
      enumerate();
      settle();
      np_blocked_round(2, 0, 1);
      np_blocked_round(0, 1, 2);
      np_blocked_round(1, 2, 0);
    endtask

    // CLEAN TLP FOLLOWED BY ONE THAT IS NEVER STORED
    // A max-payload write, stored and sent cut-through, is followed 0 to 3 cycles after its last
    // beat by a one-beat TLP that the ingress answers or drops itself, ending with rx_err and
    // replayed at once. The write must leave intact, and the failed copy must get no answer and
    // no log. The gap is measured from the beats the switch took.
    typedef enum int {
      UNSTORED_CFG_READ,
      UNSTORED_CFG_WRITE,
      UNSTORED_MALFORMED,
      UNSTORED_UR_WRITE,
      UNSTORED_LOCAL_MSG
    } unstored_e;

    function tb_tlp unstored_tlp(int unsigned s, unstored_e kind, int unsigned tag);
      tb_tlp t;
      case (kind)
        UNSTORED_CFG_READ: t = make_cfg(0, s != 0, (s == 0) ? up_target() : dn_target(1), 0, 4'hf,
                                        agent_rid(s), 10'(tag));
        UNSTORED_CFG_WRITE: begin
          tb_tlp g;
          t = make_cfg(1, 1, dn_target(1), 3, 4'hf, ROOT_ID, 10'(tag), random_dw());
          g = make_cfg(1, 1, dn_target(1), 3, 4'hf, ROOT_ID, 10'(tag), random_dw());
          t.bad_dw = g.dw;
        end
        UNSTORED_MALFORMED: begin
          t = payload_write(s, agent_addr((s == 0) ? 1 : 0, s, 64'h9_0000), 2);
          t.bad_dw = bad_header_copy(t, 0).dw;
        end
        UNSTORED_UR_WRITE:
        t = make_mem(1, (s == 0) ? 64'hc000_0000 : bar0[s] + 64'h9_0000, 1, 4'hf, 4'h0,
                     agent_rid(s), 0, '{random_dw()});
        default: t = make_msg(ROUTE_LOCAL, CODE_VENDOR0, agent_rid(s), random_dw(), random_dw());
      endcase
      t.inject_err = 1;
      return t;
    endfunction

    task unstored_case(int unsigned s, unstored_e kind, int unsigned gap, int unsigned round,
                       output int unsigned seen_gap);
      int unsigned lanes = (s == 0) ? 8 : 4;
      int unsigned e = (s == 0) ? (round % NUM_DSP) + 1 : 0;
      int unsigned tag = 0;
      int unsigned waited = 0;
      bit answered = kind inside {UNSTORED_CFG_READ, UNSTORED_CFG_WRITE};
      tb_requester r = agent_req(s);
      longint unsigned taken = model.port[s].rx_taken;
      longint unsigned errs = model.port[s].errs_injected;
      longint unsigned out_before = model.port[e].tlps_out;
      longint unsigned poisoned_before = model.port[e].poisoned_out;
      longint unsigned last_beat;
      longint unsigned next_beat;
      int unsigned beats;
      string label = $sformatf("review_unstored_err: port %0d, %s, gap %0d", s, kind.name(), gap);
      tb_tlp w = payload_write(s, agent_addr(e, s, 64'ha_0000 + 64'h400 * round), MPS_BYTES / 4);
      tb_tlp x;
      beats = (w.dw.size() + lanes - 1) / lanes;
      if (answered) get_tag(r, tag);
      x = unstored_tlp(s, kind, tag);
      shadow.write_tlp(w);

      model.port[s].send(w);
      if (gap == 0) model.port[s].send(x);
      while (model.port[s].rx_taken < taken + beats) begin
        if (waited++ > 4000) $fatal(1, "%s: the write was never taken", label);
        @(tick);
      end
      last_beat = cycle;
      if (gap != 0) begin
        wait_cycles(gap - 1);
        model.port[s].send(x);
      end
      waited = 0;
      while (model.port[s].rx_taken < taken + beats + 1) begin
        if (waited++ > 4000) $fatal(1, "%s: the failing TLP was never taken", label);
        @(tick);
      end
      next_beat = cycle;
      seen_gap = next_beat - last_beat - 1;
      waited = 0;
      while (model.port[s].errs_injected == errs) begin
        if (waited++ > 40) $fatal(1, "%s: the TLP after the write did not end with rx_err", label);
        @(tick);
      end

      wait_received(s, label);
      if (answered) begin
        int unsigned n;
        wait_tag(r, tag);
        wait_cycles(40);
        n = r.cpls[tag].size();
        if (n != 1) $fatal(1, "%s: %0d completions for the request and its replay", label, n);
        r.free_tag(tag);
      end
      quiet();
      if (model.port[e].tlps_out == out_before || model.port[e].poisoned_out != poisoned_before)
        $fatal(1, "%s: the write did not leave port %0d intact (%0d out, %0d poisoned)", label, e,
               model.port[e].tlps_out - out_before, model.port[e].poisoned_out - poisoned_before);

      // only the replay may log, and a clean replay logs nothing
      if (kind == UNSTORED_MALFORMED) begin
        bit [31:0] value;
        bridge_rd(s, REG_UNC_STATUS, value);
        check_value({label, ": malformed status"}, value, 0, 32'h0004_0000);
      end
      $display("%s: failing first beat %0d cycles after the write's last, write intact at port %0d",
               label, seen_gap, e);
    endtask

    task test_review_unstored_err();
      int unsigned round = 0;
      int unsigned reached[4] = '{0, 0, 0, 0};
      bit [31:0] value;
      enumerate();
      settle();
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k <= UNSTORED_LOCAL_MSG; k++) begin
          unstored_e kind = unstored_e'(k);
          if (s != 0 && kind == UNSTORED_CFG_WRITE) continue;
          for (int gap = 0; gap < 4; gap++) begin
            int unsigned seen;
            unstored_case(s, kind, gap, round++, seen);
            if (seen != gap)
              $fatal(1, "review_unstored_err: port %0d, %s: gap %0d asked, %0d cycles seen", s,
                     kind.name(), gap, seen);
            reached[gap]++;
          end
        end
        bridge_rd(s, REG_UNC_STATUS, value);
        bridge_rd(s, REG_DEV_CTL, value);
      end
      bridge_rd(1, 3, value);
      $display("review_unstored_err: %0d, %0d, %0d and %0d cases at gaps of 0 to 3, writes intact",
               reached[0], reached[1], reached[2], reached[3]);
    endtask
