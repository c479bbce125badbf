    // HANDSHAKES STALLED WHEN A PORT CLOSES

    // Reset conditions, the three of the whole switch first, then those of one downstream port
    typedef enum int {
      CLOSE_UP_LINK,
      CLOSE_UP_HOT,
      CLOSE_UP_STATE,
      CLOSE_LINK,
      CLOSE_STATE,
      CLOSE_SBR,
      CLOSE_UP_SBR
    } close_cond_e;

    typedef enum int {
      CLOSE_RX,
      CLOSE_TX,
      CLOSE_FC,
      CLOSE_PM
    } close_kind_e;

    localparam int unsigned CLOSE_CONDS = 7;
    localparam int unsigned CLOSE_STALL_MIN = 8;  // cycles a stall lasts before the condition
    localparam int unsigned CLOSE_PM_WAIT = 3000;  // cycles the partner takes to answer
    localparam int unsigned LINK_CONTROL_DW = 22;

    int unsigned close_rounds;

    function bit close_whole(close_cond_e cond);
      return cond inside {CLOSE_UP_LINK, CLOSE_UP_HOT, CLOSE_UP_STATE};
    endfunction

    function bit [MAX_PORTS-1:0] close_ports(close_cond_e cond, int unsigned p);
      if (close_whole(cond)) return all_ports();
      if (cond == CLOSE_UP_SBR) return downstream_ports();
      return MAX_PORTS'(1) << p;
    endfunction

    function int unsigned close_peer(int unsigned p);
      return (p == NUM_DSP) ? 1 : p + 1;
    endfunction

    // COMMON STEPS
    // Wait until the handshake of port p has been stalled for a while and still is
    task close_wait_stall(int unsigned p, tb_stall_e kind, string what, int unsigned limit = 8000);
      int unsigned waited = 0;
      tb_port_ctl c = model.port[p];
      while (!(c.stall_last[kind] + 1 >= cycle &&
               c.stall_last[kind] >= c.stall_since[kind] + CLOSE_STALL_MIN)) begin
        if (waited++ > limit)
          $fatal(1, "[%0d] %s: case not reached, %s of port %0d never stalled", cycle, what,
                 kind.name(), p);
        @(tick);
      end
    endtask

    // The condition appears, and each port it closes forgets its agents
    task close_begin(close_cond_e cond, int unsigned p);
      bit [31:0] control;
      int unsigned b = (cond == CLOSE_SBR) ? p : 0;
      case (cond)
        CLOSE_UP_LINK: open_condition(OPEN_LINK_DOWN, 1);
        CLOSE_UP_HOT: open_condition(OPEN_HOT_RESET, 1);
        CLOSE_UP_STATE: open_condition(OPEN_HOT_STATE, 1);
        CLOSE_LINK: model.port[p].link_enable = 0;
        CLOSE_STATE: model.port[p].hot_reset_drive = 1;
        default: ;
      endcase
      if (close_whole(cond)) begin
        @(tick);
        for (int q = 0; q < NUM_PORTS; q++) forget_port(q);
        model.reset_switch(0);
      end else if (cond inside {CLOSE_SBR, CLOSE_UP_SBR}) begin
        bridge_rd(b, BRIDGE_CONTROL_DW, control);
        fork
          catch_resets(close_ports(cond, p));
          bridge_wr(b, BRIDGE_CONTROL_DW, control | SECONDARY_RESET);
        join
      end else begin
        catch_resets(close_ports(cond, p));
      end
    endtask

    // The handshake must have been stalled from two cycles before the cycle port p closed, as
    // its BFM saw it
    task close_check(int unsigned p, tb_stall_e kind, longint unsigned since, string what);
      tb_port_ctl c = model.port[p];
      wait_cycles(2);
      if (c.close_rise <= since)
        $fatal(1, "[%0d] %s: case not reached, port %0d did not close", cycle, what, p);
      if (!c.stalled_into(kind, c.close_rise))
        $fatal(1, "[%0d] %s: case not reached, %s of port %0d ran %0d to %0d, port closed in %0d",
               cycle, what, kind.name(), p, c.stall_since[kind], c.stall_last[kind],
               c.close_rise);
      $display("[%0d] %s: %s of port %0d stalled from cycle %0d, port closed in cycle %0d", cycle,
               what, kind.name(), p, c.stall_since[kind], c.close_rise);
    endtask

    // The condition goes away, the ports come back and the hierarchy is enumerated again
    task close_end(close_cond_e cond, int unsigned p, string what);
      bit [MAX_PORTS-1:0] ports = close_ports(cond, p);
      bit [31:0] control;
      int unsigned b = (cond == CLOSE_SBR) ? p : 0;
      wait_cycles(rand_range(8, 20));
      for (int q = 1; q < NUM_PORTS; q++) if (ports[q]) env.ep[q].reset();
      case (cond)
        CLOSE_UP_LINK: open_condition(OPEN_LINK_DOWN, 0);
        CLOSE_UP_HOT, CLOSE_UP_STATE: begin
          open_condition(OPEN_HOT_RESET, 0);
          model.port[0].hot_reset_mode = 0;
        end
        CLOSE_LINK: model.port[p].link_enable = 1;
        CLOSE_STATE: model.port[p].hot_reset_drive = 0;
        default: begin
          bridge_rd(b, BRIDGE_CONTROL_DW, control);
          bridge_wr(b, BRIDGE_CONTROL_DW, control & ~SECONDARY_RESET);
        end
      endcase
      if (close_whole(cond)) begin
        wait_ready(4000);
        open_switch_bus();
      end else begin
        wait_ports_ready(ports, what, 40000);
      end
      wait_outcomes(60000);
      drain();
      enumerate();
      settle();
    endtask

    // Each condition that closes port p in turn, or only the one given, with traffic checked by
    // the model after each
    task close_run(close_kind_e kind, int unsigned p, int only = -1);
      int unsigned q = (p == 0) ? 1 : p;
      enumerate();
      settle();
      close_rounds = 0;
      for (int c = 0; c < CLOSE_CONDS; c++) begin
        close_cond_e cond = close_cond_e'(c);
        if ((p == 0 && !close_whole(cond)) || (only >= 0 && c != only)) continue;
        case (kind)
          CLOSE_RX: close_rx_round(p, cond);
          CLOSE_TX: close_tx_round(p, cond);
          CLOSE_FC: close_fc_round(p, cond);
          default: close_pm_round(p, cond);
        endcase
        traffic_after_reset(q, close_peer(q));
        drain();
        close_rounds++;
      end
      if (close_rounds == 0) $fatal(1, "%s: no condition to run", test_name);
      $display("%s: %0d conditions met the stalled %s handshake of port %0d", test_name,
               close_rounds, kind.name(), p);
    endtask

    // RECEIVE STREAM
    // Port 1 fills its buffer as reset_held_upsize does: port 2 gives one credit of each type
    // and returns none, and five other downstream links hold tx_ready low under the first beat
    // of an AtomicOp from port 1 that then ended with rx_err. Every credit but one posted header
    // goes to TLPs for port 2, and three writes of two words that end with rx_err hand that
    // credit on until the decode pipeline and the width converter are full. A fourth such write
    // right behind them then waits on rx_valid with rx_ready low. With fewer than eight
    // downstream ports at most four failed requests can be held, one at each other egress, and
    // the buffer has room for them (interface specification, Flow control), so rx_ready of a
    // downstream port cannot be held low there.
    localparam int unsigned CLOSE_RX_SOURCE = 1;
    localparam int unsigned CLOSE_RX_SINK = 2;
    localparam int unsigned CLOSE_RX_WORDS = 6;
    localparam int unsigned CLOSE_RX_HOLD = 40;  // cycles rx_ready stays low in close_dn_rx_hold

    function void close_pre_reset();
      model.port[CLOSE_RX_SINK].set_partner_credits(1, 64, 1, 8, 1, 64);
    endfunction

    // The failed requests' tags, the ports that hold them and the writes that end with rx_err
    task close_rx_fill(int unsigned p, ref int unsigned stalled[$], ref int unsigned tags[$],
                       ref tb_tlp fillers[$]);
      int unsigned b = CLOSE_RX_SINK;
      bit [31:0] payload[$];
      tb_tlp held;
      if (NUM_DSP < 8)
        $fatal(1, "%s: case not reached, %s, the build has %0d downstream ports", test_name,
               "a full downstream buffer needs five stalled ports besides the source and port 2",
               NUM_DSP);
      held_failed = HELD_FAILED;
      env.ep[b].req.foreign_ok = 1;
      plug_all_credits(p, b);
      stall_ports(p, b, b, stalled);
      tags.delete();
      foreach (stalled[i]) begin
        int unsigned tag;
        hold_failed(p, stalled[i], tag);
        tags.push_back(tag);
      end
      fill_source(p, b, K_MWR);
      pipeline_fill(p, K_MWR, CLOSE_RX_WORDS, fillers);
      for (int i = 0; i < 13; i++) payload.push_back(random_dw());
      held = make_mem(1, HOST_LOW + 64'h1_0000 * p + 64'h7000, 13, 4'hf, 4'hf, requester_at(p).id,
                      0, payload);
      held.inject_err = 1;
      fillers.push_back(held);
      model.port[p].send(held);
    endtask

    // Port 2 and the stalled ports let everything go
    task close_rx_release(ref int unsigned stalled[$]);
      hold_credit_returns(CLOSE_RX_SINK, 0);
      foreach (stalled[i]) model.port[stalled[i]].ready_pct = 100;
    endtask

    task close_rx_round(int unsigned p, close_cond_e cond);
      int unsigned stalled[$];
      int unsigned tags[$];
      longint unsigned since = cycle;
      tb_tlp fillers[$];
      string what = $sformatf("%s: %s with rx_ready of port %0d low", test_name, cond.name(), p);
      close_rx_fill(p, stalled, tags, fillers);
      close_wait_stall(p, STALL_RX, what, 20000);
      close_begin(cond, p);
      close_check(p, STALL_RX, since, what);

      // The device that held the replays was reset with the port. The reads for port 2 that
      // the port took whole before its own reset are still forwarded, so their completions
      // reach the new device.
      model.port[p].replay_q.delete();
      model.port[p].replay_hold = 0;
      env.ep[p].req.foreign_ok = 1;
      close_rx_release(stalled);
      close_end(cond, p, what);
      env.ep[p].req.foreign_ok = 0;
      env.ep[CLOSE_RX_SINK].req.foreign_ok = 0;
    endtask

    task test_close_dn_rx(close_cond_e cond);
      close_run(CLOSE_RX, CLOSE_RX_SOURCE, int'(cond));
    endtask

    // The same state held for 40 cycles with no reset. Port 2 and the stalled ports are then
    // released, the held write is taken and fails, each failed request's replay completes once,
    // and traffic follows.
    task test_close_dn_rx_hold();
      int unsigned p = CLOSE_RX_SOURCE;
      int unsigned stalled[$];
      int unsigned tags[$];
      tb_tlp fillers[$];
      tb_requester r = requester_at(p);
      enumerate();
      settle();
      close_rx_fill(p, stalled, tags, fillers);
      close_wait_stall(p, STALL_RX, test_name, 20000);
      for (int k = 0; k < CLOSE_RX_HOLD; k++) begin
        @(tick);
        if (model.port[p].rx_open)
          $fatal(1, "[%0d] %s: case not reached, rx_ready of port %0d rose", cycle, test_name, p);
      end
      $display("[%0d] %s: rx_ready of port %0d low under an offered beat from cycle %0d", cycle,
               test_name, p, model.port[p].stall_since[STALL_RX]);

      close_rx_release(stalled);
      wait_taken(fillers[$]);
      wait_send_q_empty(p);
      foreach (fillers[i])
      foreach (model.port[p].replay_q[j])
      if (model.port[p].replay_q[j] == fillers[i]) begin
        model.port[p].replay_q.delete(j);
        break;
      end
      model.port[p].release_replays();
      foreach (tags[i]) begin
        wait_tag(r, tags[i]);
        wait_cycles(50);
        if (r.cpls[tags[i]].size() != 1 || r.cpls[tags[i]][0].status() != STATUS_SC)
          $fatal(1, "%s: the replay of the AtomicOp held at port %0d got %0d completions",
                 test_name, stalled[i], r.cpls[tags[i]].size());
        r.free_tag(tags[i]);
      end
      drain();
      env.ep[CLOSE_RX_SINK].req.foreign_ok = 0;
      traffic_after_reset(p, CLOSE_RX_SINK);
    endtask

    // TRANSMIT STREAM
    // A write from port 0 to port p stops at p's DLL under its first or second beat.
    task close_tx_round(int unsigned p, close_cond_e cond);
      int unsigned beat = 1 + (close_rounds % 2);
      longint unsigned since = cycle;
      string what = $sformatf("%s: %s under beat %0d at port %0d", test_name, cond.name(), beat,
                              p);
      model.port[p].tx_stop_beat = beat;
      mem_write(0, ROOT_ID, bar0[p] + 64'h1_0000 + 64'h400 * close_rounds, MPS_BYTES);
      close_wait_stall(p, STALL_TX, what);
      close_begin(cond, p);
      close_check(p, STALL_TX, since, what);
      model.port[p].tx_stop_beat = 0;
      close_end(cond, p, what);
    endtask

    task test_close_dn_tx();
      close_run(CLOSE_TX, NUM_DSP);
    endtask

    // CREDIT STREAM
    // Port p's DLL holds fc_out_ready low, and a write from port p's agent, or from the root at
    // port 0, leaves an UpdateFC waiting.
    task close_fc_round(int unsigned p, close_cond_e cond);
      longint unsigned since = cycle;
      string what = $sformatf("%s: %s with an UpdateFC waiting at port %0d", test_name,
                              cond.name(), p);
      model.port[p].fc_ready_pct = 0;
      if (p == 0) mem_write(0, ROOT_ID, bar0[1] + 64'h2_0000 + 64'h100 * close_rounds, 64);
      else mem_write(p, env.ep[p].req.id, HOST_LOW + 64'h1_0000 * p + 64'h100 * close_rounds, 64);
      close_wait_stall(p, STALL_FC, what);
      close_begin(cond, p);
      close_check(p, STALL_FC, since, what);
      model.port[p].fc_ready_pct = 100;
      close_end(cond, p, what);
    endtask

    task test_close_dn_fc();
      close_run(CLOSE_FC, NUM_DSP);
    endtask

    task test_close_up_fc();
      close_run(CLOSE_FC, 0);
    endtask

    // POWER REQUEST
    // Port p requests L0s or L1 (L0s at port 0) once idle, and its partner takes long to answer.
    task close_pm_round(int unsigned p, close_cond_e cond);
      int unsigned request = (p == 0) ? 1 : 1 + (close_rounds % 2);
      longint unsigned since = cycle;
      string what = $sformatf("%s: %s with an L%0s request of port %0d waiting", test_name,
                              cond.name(), (request == 1) ? "0s" : "1", p);
      drain();
      model.port[p].pm_delay_min = CLOSE_PM_WAIT;
      model.port[p].pm_delay_max = CLOSE_PM_WAIT;
      bridge_wr(p, LINK_CONTROL_DW, {30'h0, 2'(request)});
      close_wait_stall(p, STALL_PM, what);
      if (model.port[p].pm_req != request)
        $fatal(1, "[%0d] %s: case not reached, port %0d requests %0d", cycle, what, p,
               model.port[p].pm_req);
      close_begin(cond, p);
      close_check(p, STALL_PM, since, what);
      model.port[p].pm_delay_min = 0;
      model.port[p].pm_delay_max = 2;
      close_end(cond, p, what);
      bridge_wr(p, LINK_CONTROL_DW, 32'h0);
    endtask

    task test_close_dn_pm();
      close_run(CLOSE_PM, NUM_DSP);
    endtask

    task test_close_up_pm();
      close_run(CLOSE_PM, 0);
    endtask
