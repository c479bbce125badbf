    // RESET PHASE TESTS

    // Partner credits chosen before the links train
    function void phase_pre_reset();
      case (test_name)
        "reset_drain_fail": model.port[1].set_partner_credits(16, 256, 1, 8, 16, 256);
        default: ;
      endcase
    endfunction

    // REQUEST DROPPED BY A DRAIN WHILE IT ARRIVES, THEN FAILING
    // An AtomicOp for port e waits there for the partner's only NP credit while its source
    // holds back its last beat. Port e resets, and its drain drops the request while it still
    // arrives. The request then ends with the RX error flag or two dwords short, and the switch
    // must release it without a UR completion. In the control rounds the request ends cleanly
    // and gets exactly one UR. Every replay and corrected copy then completes once at the new
    // device. Port 0 as source resets e by link down, because a held beat at port 0 keeps the
    // root's configuration write from being sent.
    typedef enum int {
      DRAIN_CLEAN,
      DRAIN_RX_ERR,
      DRAIN_SHORT
    } drain_end_e;

    task drain_fail_round(int unsigned s, int unsigned e, drain_end_e ending, bit by_sbr);
      tb_requester r = requester_at(s);
      int unsigned tag;
      int unsigned waited = 0;
      int unsigned count;
      longint unsigned taken;
      bit [31:0] control;
      tb_tlp request;
      tb_tlp sent;
      string how = "link down";
      string what;
      if (by_sbr) how = "Secondary Bus Reset";
      what = $sformatf("%s: %s from port %0d, %s at port %0d", test_name, ending.name(), s, how, e);

      if (by_sbr) bridge_rd(e, 15, control);
      plug_np_credit(e);
      get_tag(r, tag);
      request = make_cas(bar2[e] + 64'h1_0000 * s + 64'h100 * tag[3:0], r.id, 10'(tag));
      sent = (ending == DRAIN_SHORT) ? wrong_length(request, 2) : request;
      if (ending == DRAIN_RX_ERR) sent.inject_err = 1;
      model.port[s].replay_hold = 1;
      model.port[s].hold_beat = head_beats(s);
      taken = model.port[s].rx_taken;
      model.port[s].send(sent);
      while (model.port[s].rx_taken < taken + head_beats(s)) begin
        if (waited++ > 4000) $fatal(1, "%s: the request's first beats were never taken", what);
        @(tick);
      end
      wait_cycles(20);
      if (!model.port[s].rx_busy || model.port[s].rx_taken != taken + head_beats(s))
        $fatal(1, "%s: the request is no longer arriving before the reset", what);

      // reset of port e, and its drain, while the request still arrives
      if (by_sbr) begin
        fork
          catch_resets(1 << e);
          bridge_wr(e, 15, control | SBR_MASK);
        join
      end else begin
        model.port[e].link_enable = 0;
        catch_resets(1 << e);
      end
      wait_cycles(rand_range(20, 40));
      if (!model.port[s].rx_busy || model.port[s].rx_taken != taken + head_beats(s))
        $fatal(1, "%s: the request ended before the drain was over", what);
      model.port[s].hold_beat = 0;
      while (model.port[s].rx_busy) @(tick);

      // port e back with an access in its first cycle
      env.ep[e].reset();
      eager_write(e);
      model.port[e].np_hold = 0;
      if (by_sbr) bridge_wr(e, 15, control);
      else model.port[e].link_enable = 1;
      wait_ports_ready(1 << e, test_name);
      wait_outcomes();
      wait_cycles(300);
      count = r.cpls.exists(tag) ? r.cpls[tag].size() : 0;
      if (ending == DRAIN_CLEAN) begin
        if (count != 1 || r.cpls[tag][0].status() != STATUS_UR)
          $fatal(1, "%s: %0d completions, one UR expected", what, count);
      end else if (count != 0) begin
        $fatal(1, "%s: the failed request got %0d completions, none expected", what, count);
      end

      // the replay, or a corrected copy, completes once at the new device
      if (ending == DRAIN_RX_ERR) begin
        model.port[s].release_replays();
        expect_status(r, tag, STATUS_SC, $sformatf("%s: replay", what));
      end else begin
        r.free_tag(tag);
      end
      drain();
      enumerate();
      settle();
      if (ending == DRAIN_SHORT) begin
        get_tag(r, tag);
        model.port[s].send(make_cas(bar2[e] + 64'h1_0000 * s + 64'h800, r.id, 10'(tag)));
        expect_status(r, tag, STATUS_SC, $sformatf("%s: corrected copy", what));
      end
      wait_cycles(200);
      model.port[s].replay_hold = 0;
      drain();
      check_credit_status(s, what);
      if (ending == DRAIN_CLEAN) $display("%s: one UR", what);
      else $display("%s: released with no UR", what);
    endtask

    // Every entry of the source ports must be free again, which lets each port request L1
    task expect_buffers_empty(string what);
      pm_partners(0, 3);
      set_aspm(2'b10, 2'b10);
      drain();
      wait_asleep(all_ports(), 2000, what);
      $display("%s: every port reached L1 with its buffer empty", what);
    endtask

    task test_reset_drain_fail();
      int unsigned e = 1;
      int unsigned peer = 2;
      enumerate();
      settle();
      for (int round = 0; round < 2; round++) begin
        drain_fail_round(0, e, DRAIN_RX_ERR, 0);
        drain_fail_round(0, e, DRAIN_SHORT, 0);
        drain_fail_round(peer, e, DRAIN_RX_ERR, 1);
        drain_fail_round(peer, e, DRAIN_SHORT, 1 - round);
      end
      drain_fail_round(0, e, DRAIN_CLEAN, 0);
      drain_fail_round(peer, e, DRAIN_CLEAN, 1);
      expect_buffers_empty(test_name);
    endtask

    // WHOLE-SWITCH RESETS IN EACH PHASE
    // Power-on reset, hot reset and the upstream link going down, each while a port receives,
    // while one transmits, with a root read outstanding and with a PME_TO_Ack collection open.
    // The switch comes back with a configuration read offered during the reset, taken in the
    // first cycle port 0 accepts one, and the model checks everything that leaves.
    typedef enum int {
      SWITCH_POWER_ON,
      SWITCH_HOT,
      SWITCH_LINK_DOWN
    } switch_reset_e;

    typedef enum int {
      PHASE_IDLE,
      PHASE_RECEIVE,
      PHASE_TRANSMIT,
      PHASE_READ,
      PHASE_COLLECTION
    } reset_phase_e;

    // The condition appears. rst_ni falls on a rising edge, after the link BFMs have sampled
    // it, so the monitors of the next falling edge still see the TLPs that the reset cuts.
    task switch_reset_begin(switch_reset_e how);
      case (how)
        SWITCH_POWER_ON: begin
          #1;
          core_rst_n = 1'b0;
        end
        SWITCH_HOT: model.port[0].hot_reset_drive = 1;
        default: model.port[0].link_enable = 0;
      endcase
      @(tick_neg);
      for (int p = 0; p < NUM_PORTS; p++) forget_port(p);
      model.reset_switch(how == SWITCH_POWER_ON);
    endtask

    // The condition ends with a configuration read waiting, then the ports are ready again
    task switch_reset_end(switch_reset_e how);
      wait_cycles(rand_range(10, 30));
      for (int p = 1; p < NUM_PORTS; p++) begin
        env.ep[p].reset();
        env.ep[p].ack_turn_off = 1;
        model.port[p].ready_pct = 100;
        model.port[p].idle_pct = 0;
        model.port[p].wake = 1;
      end
      model.port[0].ready_pct = 100;
      model.port[0].idle_pct = 0;
      eager_cfg_read();
      case (how)
        SWITCH_POWER_ON: begin
          @(tick_neg);
          core_rst_n = 1'b1;
        end
        SWITCH_HOT: model.port[0].hot_reset_drive = 0;
        default: model.port[0].link_enable = 1;
      endcase
      wait_ready(4000);
      for (int p = 1; p < NUM_PORTS; p++) model.port[p].wake = 0;
      test_smoke();
      drain();
      enumerate();
      settle();
      traffic_after_reset(1, NUM_DSP);
      drain();
    endtask

    // A max-payload write from port p, returned once its first beat has been taken
    task write_under_way(int unsigned p, output tb_tlp t);
      bit [31:0] payload[$];
      int unsigned len = MPS_BYTES / 4;
      int unsigned waited = 0;
      bit [63:0] addr = (p == 0) ? bar0[NUM_DSP] + 64'h6000 : HOST_LOW + 64'h1_0000 * p + 64'h6000;
      bit [15:0] rid = (p == 0) ? ROOT_ID : env.ep[p].req.id;
      for (int k = 0; k < len; k++) payload.push_back(random_dw());
      t = make_mem(1, addr, len, 4'hf, 4'hf, rid, 0, payload);
      shadow.write_tlp(t);
      model.port[p].send(t);
      while (t.sop_cycle == 0) begin
        if (waited++ > 4000) $fatal(1, "[%0d] %s: port %0d never took the write", cycle,
                                    test_name, p);
        @(tick);
      end
    endtask

    // Stage a phase and return in the cycle the reset condition should appear
    task enter_phase(reset_phase_e phase);
      int unsigned waited = 0;
      tb_tlp t;
      case (phase)
        PHASE_RECEIVE: begin
          int unsigned p = rand_range(1, NUM_DSP);
          model.port[p].idle_pct = 50;
          write_under_way(p, t);
          if (!model.port[p].rx_busy) $fatal(1, "%s: port %0d is not receiving", test_name, p);
        end
        PHASE_TRANSMIT: begin
          int unsigned p = rand_range(1, NUM_DSP);
          model.port[p].ready_pct = 20;
          mem_write(0, ROOT_ID, bar0[p] + 64'h7000, MPS_BYTES);
          while (model.port[p].tx_current == null) begin
            if (waited++ > 4000) $fatal(1, "%s: port %0d never started the write", test_name, p);
            @(tick);
          end
        end
        PHASE_READ: begin
          int unsigned p = rand_range(1, NUM_DSP);
          model.port[p].ready_pct = 0;
          mem_read(0, root.req, bar0[p] + 64'h7100, 64, 1, 0);
          wait_cycles(rand_range(10, 40));
          if (root.req.outstanding() == 0) $fatal(1, "%s: no root read outstanding", test_name);
        end
        PHASE_COLLECTION: begin
          int unsigned q = rand_range(1, NUM_DSP);
          env.ep[q].ack_turn_off = 0;
          pme_turn_off();
          while (!model.ack_owed[q]) begin
            if (waited++ > 4000) $fatal(1, "%s: port %0d never owed a PME_TO_Ack", test_name, q);
            @(tick);
          end
          wait_cycles(rand_range(20, 60));
          if (!model.ack_owed[q]) $fatal(1, "%s: port %0d answered the PME_Turn_Off", test_name, q);
        end
        default: drain();
      endcase
    endtask

    task switch_phase_round(switch_reset_e how, reset_phase_e phase);
      $display("%s: %s during %s", test_name, how.name(), phase.name());
      enter_phase(phase);
      switch_reset_begin(how);
      switch_reset_end(how);
    endtask

    task test_reset_core_phase();
      reset_phase_e phases[4] = '{PHASE_RECEIVE, PHASE_TRANSMIT, PHASE_READ, PHASE_COLLECTION};
      enumerate();
      settle();
      foreach (phases[i]) switch_phase_round(SWITCH_POWER_ON, phases[i]);
    endtask

    task test_reset_hot_phase();
      reset_phase_e phases[4] = '{PHASE_RECEIVE, PHASE_TRANSMIT, PHASE_READ, PHASE_COLLECTION};
      enumerate();
      settle();
      foreach (phases[i]) switch_phase_round(SWITCH_HOT, phases[i]);
    endtask

    task test_reset_up_phase();
      reset_phase_e phases[5] = '{PHASE_IDLE, PHASE_RECEIVE, PHASE_TRANSMIT, PHASE_READ,
                                  PHASE_COLLECTION};
      enumerate();
      settle();
      foreach (phases[i]) switch_phase_round(SWITCH_LINK_DOWN, phases[i]);
      up_link_down_low(LINK_L1);
      up_link_down_low(LINK_L0S);
      up_link_down_low(LINK_L0);
    endtask

    // LINKS GOING DOWN IN A LOW-POWER STATE OR DURING A POWER REQUEST
    // A link in L0s, in L1, or with an L0s or L1 request that its partner has not yet answered
    // goes down. A downstream port resets and comes back with a write from its device in the
    // first cycle, and port 0 takes the whole switch through its reset.
    function bit in_power_state(int unsigned p, int unsigned state, int unsigned request);
      tb_port_ctl c = model.port[p];
      if (request != 0) return c.pm_req == request && c.link_state == LINK_L0;
      return c.link_state == state && !c.pm_exit && c.pm_req == 0;
    endfunction

    task wait_power_state(int unsigned p, int unsigned state, int unsigned request);
      int unsigned waited = 0;
      while (!in_power_state(p, state, request)) begin
        if (waited++ > 4000)
          $fatal(1, "[%0d] %s: port %0d never reached state %0d with request %0d", cycle,
                 test_name, p, state, request);
        @(tick);
      end
    endtask

    // ASPM control that leads to the state, and a partner slow to answer for a request
    function bit [1:0] aspm_for(int unsigned state, int unsigned request);
      if (request != 0) return 2'(request);
      return (state == LINK_L0S) ? 2'b01 : 2'b10;
    endfunction

    task down_link_down_low(int unsigned p, int unsigned state, int unsigned request);
      pm_partners(0, 3);
      if (request != 0) begin
        model.port[p].pm_delay_min = 200;
        model.port[p].pm_delay_max = 200;
      end
      bridge_wr(p, 22, {30'h0, aspm_for(state, request)});
      drain();
      wait_power_state(p, state, request);
      $display("%s: port %0d goes down in state %0d with request %0d", test_name, p, state,
               request);
      model.port[p].link_enable = 0;
      @(tick_neg);
      forget_port(p);
      wait_cycles(rand_range(20, 40));
      bridge_wr(p, 22, 32'h0);
      pm_partners(0, 3);
      env.ep[p].reset();
      eager_write(p);
      model.port[p].link_enable = 1;
      wait_ports_ready(1 << p, test_name);
      drain();
      enumerate();
      settle();
      traffic_after_reset(p, (p == 1) ? NUM_DSP : 1);
      drain();
    endtask

    // Port 0 in a state: L1 needs every downstream link asleep first
    task up_link_down_low(int unsigned state);
      int unsigned request = (state == LINK_L0) ? 1 : 0;
      pm_partners(0, 3);
      if (request != 0) begin
        model.port[0].pm_delay_min = 200;
        model.port[0].pm_delay_max = 200;
      end
      set_aspm((state == LINK_L1) ? 2'b10 : 2'b01, (state == LINK_L1) ? 2'b10 : 2'b00);
      drain();
      if (state == LINK_L1) wait_asleep(all_ports(), 2000, test_name);
      wait_power_state(0, state, request);
      $display("%s: port 0 goes down in state %0d with request %0d", test_name, state, request);
      pm_partners(0, 3);
      switch_reset_begin(SWITCH_LINK_DOWN);
      switch_reset_end(SWITCH_LINK_DOWN);
    endtask

    task test_power_link_down();
      enumerate();
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        down_link_down_low(p, LINK_L0S, 0);
        down_link_down_low(p, LINK_L1, 0);
        down_link_down_low(p, LINK_L0, 1);
        down_link_down_low(p, LINK_L0, 2);
      end
    endtask
