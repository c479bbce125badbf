    // WHOLE-SWITCH RESET UNDER A STALLED HANDSHAKE OF PORT 0

    localparam int unsigned HELD_WRITE_DWS = 32;  // payload behind the configuration write
    localparam int unsigned HELD_CONFIG_DW = 3;  // bridge dword written, cleared by the reset

    // The three whole-switch conditions, in the order the rounds take them
    localparam open_cause_e HELD_CAUSES[3] = '{OPEN_LINK_DOWN, OPEN_HOT_RESET, OPEN_HOT_STATE};

    function bit up_rx_stalled();
      return model.port[0].rx_valid_now && !model.port[0].rx_ready_now;
    endfunction

    function bit up_tx_stalled();
      return model.port[0].tx_valid_now && !model.port[0].tx_ready_now;
    endfunction

    // The condition appears in the cycle after this tick, and port 0 showed none in this one
    task held_raise(open_cause_e cause, string what);
      open_condition(cause, 1);
      @(tick);
      if (model.port[0].cond_last + 1 >= cycle)
        $fatal(1, "[%0d] %s: case not reached, the condition appeared a cycle early", cycle, what);
    endtask

    // The agents lose everything with the reset and the devices below are reset with their
    // links. Port 0 offers a read across the end of the condition, and every port must come
    // back and carry traffic.
    task held_recover(open_cause_e cause, string what);
      for (int p = 0; p < NUM_PORTS; p++) forget_port(p);
      model.reset_switch(0);
      @(tick);
      if (model.port[0].cond_last + 1 != cycle || !model.port[0].in_reset)
        $fatal(1, "[%0d] %s: case not reached, port 0 showed no condition in cycle %0d", cycle,
               what, cycle - 1);
      wait_cycles(rand_range(8, 16));
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].reset();
      eager_cfg_read();
      open_condition(cause, 0);
      wait_ready(4000);
      model.port[0].hot_reset_mode = 0;
      enumerate();
      settle();
      held_traffic();
    endtask

    // Writes and reads through every downstream port, both ways and peer to peer
    task held_traffic();
      for (int p = 1; p < NUM_PORTS; p++) begin
        int unsigned q = (p % NUM_DSP) + 1;
        tb_requester r = env.ep[p].req;
        bit [63:0] spot = 64'h4000 + 64'h100 * rand_range(0, 15);
        mem_write(0, ROOT_ID, bar0[p] + spot, rand_range(4, MPS_BYTES));
        mem_write(p, r.id, HOST_LOW + 64'h1_0000 * p + spot, rand_range(4, MPS_BYTES));
        mem_write(p, r.id, bar2[q] + 64'h1_0000 * p + spot, rand_range(4, MPS_BYTES));
        mem_read(0, root.req, bar0[p] + spot, rand_range(4, 128), 1, 0);
        mem_read(p, r, HOST_LOW + 64'h1_0000 * p + spot, rand_range(4, 128), 1, 0);
        mem_read(p, r, bar2[q] + 64'h1_0000 * p + spot, rand_range(4, 128), 1, 0);
      end
      wait_reads(root.req);
      for (int p = 1; p < NUM_PORTS; p++) wait_reads(env.ep[p].req);
      drain();
    endtask

    // RECEIVE BEAT HELD BEHIND A CONFIGURATION WRITE
    // A Type 1 configuration write to bridge b and a memory write into b's window follow each
    // other with no gap. The configuration write stops the words behind it until it is
    // answered, so port 0 takes two beats of the memory write and holds rx_ready low under the
    // third (interface specification, Flow control). The condition appears after that beat has
    // waited the given cycles, while the DLL still offers it.
    task rx_held_round(open_cause_e cause, int unsigned stall, int unsigned b);
      longint unsigned taken;
      int unsigned tag;
      int unsigned waited = 0;
      bit [31:0] payload[$];
      tb_tlp cfg_write;
      tb_tlp write;
      string what = $sformatf("%s: %s after %0d stalled cycles, configuration write to bridge %0d",
                              test_name, cause.name(), stall, b);

      drain();
      taken = model.port[0].rx_taken;
      get_tag(root.req, tag);
      cfg_write =
          make_cfg(1, 1, dn_target(b), HELD_CONFIG_DW, 4'hf, ROOT_ID, 10'(tag), random_dw());
      for (int k = 0; k < HELD_WRITE_DWS; k++) payload.push_back(random_dw());
      write = make_mem(1, bar0[b] + 64'h1000 * rand_range(1, 15), HELD_WRITE_DWS, 4'hf, 4'hf,
                       ROOT_ID, 0, payload);
      model.port[0].send(cfg_write);
      model.port[0].send(write);

      // the third beat of the write waits
      while (!(model.port[0].rx_taken == taken + 3 && up_rx_stalled())) begin
        if (model.port[0].rx_taken > taken + 3)
          $fatal(1, "[%0d] %s: case not reached, the third beat of the write was taken", cycle,
                 what);
        if (waited++ > 2000)
          $fatal(1, "[%0d] %s: case not reached, the beats were never taken", cycle, what);
        @(tick);
      end
      if (cfg_write.sop_cycle == 0 || write.sop_cycle != cfg_write.sop_cycle + 1)
        $fatal(1, "[%0d] %s: case not reached, the write did not follow the configuration write",
               cycle, what);
      for (int k = 1; k < stall; k++) begin
        @(tick);
        if (!up_rx_stalled() || model.port[0].rx_taken != taken + 3)
          $fatal(1, "[%0d] %s: case not reached, rx_ready rose after %0d stalled cycles", cycle,
                 what, k);
      end

      // the beat is still offered in the condition cycle
      held_raise(cause, what);
      if (!model.port[0].rx_valid_now || model.port[0].rx_taken != taken + 3)
        $fatal(1, "[%0d] %s: case not reached, the beat is not offered in the condition cycle",
               cycle, what);
      if (model.port[0].rx_ready_now)
        $fatal(1, "[%0d] %s: rx_ready of port 0 high in the cycle the condition appears", cycle,
               what);
      held_recover(cause, what);
      $display("[%0d] %s: every port came back and carried traffic", cycle, what);
    endtask

    task rx_held_test(open_cause_e cause);
      int unsigned first = rand_range(0, NUM_DSP - 1);
      enumerate();
      settle();
      for (int stall = 1; stall <= 4; stall++)
      rx_held_round(cause, stall, ((first + stall) % NUM_DSP) + 1);
    endtask

    task test_reset_rx_held_link();
      rx_held_test(OPEN_LINK_DOWN);
    endtask

    task test_reset_rx_held_hot();
      rx_held_test(OPEN_HOT_RESET);
    endtask

    task test_reset_rx_held_state();
      rx_held_test(OPEN_HOT_STATE);
    endtask

    // TRANSMIT BEAT HELD BY PORT 0'S DLL
    // Port 0's DLL holds tx_ready low before the first beat of any TLP, and port s sends a
    // 16-dword write to the host. The condition appears after port 0 has offered its first beat
    // for the given cycles. The beat is abandoned, and the DLL discards it.
    task tx_held_round(open_cause_e cause, int unsigned stall, int unsigned s);
      int unsigned waited = 0;
      bit [31:0] payload[$];
      tb_tlp write;
      string what = $sformatf("%s: %s after %0d stalled cycles, write from port %0d", test_name,
                              cause.name(), stall, s);

      drain();
      model.port[0].tx_stop_beat = 1;
      for (int k = 0; k < 16; k++) payload.push_back(random_dw());
      write = make_mem(1, HOST_LOW + 64'h1_0000 * s + 64'h100 * rand_range(0, 63), 16, 4'hf, 4'hf,
                       env.ep[s].req.id, 0, payload);
      model.port[s].send(write);

      // the first beat waits at the DLL
      while (!up_tx_stalled()) begin
        if (waited++ > 2000)
          $fatal(1, "[%0d] %s: case not reached, port 0 never held a beat of the write", cycle,
                 what);
        @(tick);
      end
      if (write.sop_cycle == 0 || model.port[0].tx_beats != 0)
        $fatal(1, "[%0d] %s: case not reached, the offered beat is not the write's first", cycle,
               what);
      for (int k = 1; k < stall; k++) begin
        @(tick);
        if (!up_tx_stalled())
          $fatal(1, "[%0d] %s: case not reached, tx_valid fell after %0d stalled cycles", cycle,
                 what, k);
      end

      held_raise(cause, what);
      model.port[0].tx_stop_beat = 0;
      held_recover(cause, what);
      $display("[%0d] %s: every port came back and carried traffic", cycle, what);
    endtask

    task test_reset_tx_held();
      int unsigned first = rand_range(0, NUM_DSP - 1);
      enumerate();
      settle();
      for (int c = 0; c < 3; c++)
      for (int stall = 1; stall <= 3; stall++)
      tx_held_round(HELD_CAUSES[c], stall, ((first + 3 * c + stall) % NUM_DSP) + 1);
    endtask
