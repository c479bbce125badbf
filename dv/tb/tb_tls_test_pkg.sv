// Test sequences of the switch testbench: root requests, enumeration and the test cases.
package tb_tls_test_pkg;
  import tb_tls_tlp_pkg::*;
  import tb_tls_model_pkg::*;
  import tb_tls_agent_pkg::*;

  localparam bit [15:0] ROOT_ID = 16'h0000;
  localparam bit [7:0] UP_BUS = 8'd1;
  localparam bit [7:0] SWITCH_BUS = 8'd2;
  localparam bit [63:0] MEM_BASE = 64'h9000_0000;
  localparam bit [63:0] PREF_BASE = 64'h40_0000_0000;
  localparam bit [63:0] IO_BASE = 64'h2000;
  localparam bit [63:0] WINDOW_BYTES = 64'h10_0000;
  localparam bit [63:0] UP_WINDOW_BYTES = 64'h100_0000;
  localparam bit [63:0] HOST_LOW = 64'h1000_0000;
  localparam bit [63:0] HOST_HIGH = 64'h2_0000_0000;

  // Raised by the testbench top once per cycle, after the scoreboard has run
  event tick;
  event tick_neg;
  bit core_rst_n;

  // Upstream L1 measurement, shared with the checker in the top
  bit measure_up_l1;
  longint unsigned up_l1_requests;
  longint unsigned up_l1_worst;

  // Datapath clock enable measurement, counted by the top
  bit measure_clk_en;
  longint unsigned clk_en_cycles;
  longint unsigned clk_en_on[MAX_PORTS];
  // Macros of the register header, by name
  import "DPI-C" function int tb_regs_count();
  import "DPI-C" function string tb_regs_name(input int index);
  import "DPI-C" function int tb_regs_value(input int index);

  class tb_test;
    string test_name;
    tb_model model;
    tb_root root;
    tb_memory shadow;
    bit [MAX_PORTS-1:0] port_present;
    bit [63:0] bar0[MAX_PORTS];
    bit [63:0] bar2[MAX_PORTS];

    int unsigned attr_pct;  // memory requests with random TC, attributes, digest or poison

    function new(string name);
      test_name = name;
      attr_pct = 0;
      model = env.model;
      root = env.root;
      shadow = new();
    endfunction

    // BASIC STEPS
    task wait_cycles(int unsigned n);
      repeat (n) @(tick);
    endtask

    function bit port_ready(int unsigned p);
      tb_port_ctl c = model.port[p];
      return c.link_up && c.fc_init_ready && c.sw_values_seen >= 3 && c.link_state == LINK_L0;
    endfunction

    task wait_ready(int unsigned limit = 2000);
      int unsigned waited = 0;
      forever begin
        bit all = 1;
        for (int p = 0; p < NUM_PORTS; p++)
        if (model.port[p].link_enable && !port_ready(p)) all = 0;
        if (all) break;
        if (waited++ > limit) $fatal(1, "[%0d] reset: ports did not become ready", cycle);
        @(tick);
      end
    endtask

    task reset_dut();
      core_rst_n = 1'b0;
      wait_cycles(rand_range(4, 12));
      @(tick_neg);
      core_rst_n = 1'b1;
      model.reset_switch(1);
      wait_ready();
    endtask

    function bit credits_home(int unsigned p);
      tb_port_ctl c = model.port[p];
      if (!c.link_up || !c.fc_init_ready) return 1;
      for (int k = 0; k < 3; k++) begin
        if (!c.sw_init[k]) return 0;
        if (((c.sw_alloc_hdr[k] - c.sw_cons_hdr[k]) & 8'hff) != c.sw_init_hdr[k]) return 0;
        if (((c.sw_alloc_data[k] - c.sw_cons_data[k]) & 12'hfff) != c.sw_init_data[k]) return 0;
      end
      return 1;
    endfunction

    function bit all_idle();
      if (root.req.outstanding() != 0) return 0;
      if (env.arrived.size() != 0 || env.departed.size() != 0) return 0;
      if (model.reset_answers_open() != 0) return 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!model.port[p].idle()) return 0;
        if (model.pending_count(p, 0) != 0) return 0;
        if (p != 0 && env.ep[p].req.outstanding() != 0) return 0;
      end
      return 1;
    endfunction

    // Drain everything, then check that nothing was lost and every credit came home
    task drain(int unsigned limit = 200000);
      int unsigned waited = 0;
      while (!all_idle()) begin
        if (waited++ > limit) begin
          for (int p = 0; p < NUM_PORTS; p++)
          $display(
              "  port %0d: queued %0d, pending %0d",
              p,
              model.port[p].send_q.size(),
              model.pending_count(
                  p, 0
              )
          );
          $display("  root tags in use %0d", root.req.outstanding());
          model.report_lost();
          $fatal(1, "[%0d] drain: the switch did not go idle", cycle);
        end
        @(tick);
      end
      waited = 0;
      forever begin
        bit home = 1;
        for (int p = 0; p < NUM_PORTS; p++) home &= credits_home(p);
        if (home) break;
        if (waited++ > 2000) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            tb_port_ctl c = model.port[p];
            for (int k = 0; k < 3; k++)
            $display(
                "  port %0d type %0d: allocated %0d/%0d, received %0d/%0d, InitFC %0d/%0d",
                p,
                k,
                c.sw_alloc_hdr[k],
                c.sw_alloc_data[k],
                c.sw_cons_hdr[k],
                c.sw_cons_data[k],
                c.sw_init_hdr[k],
                c.sw_init_data[k]
            );
          end
          $fatal(1, "[%0d] credits: the switch's advertised credits did not return to InitFC",
                 cycle);
        end
        @(tick);
      end
      model.drop_optional();
      model.report_lost();
    endtask

    task finish_test();
      drain();
      $display("summary: %0d TLPs matched, %0d built by the switch", model.matched,
               model.generated);
      foreach (model.drops[code])
        $display("summary: %0d dropped as %s", model.drops[code], code.name());
      if (model.lat_count != 0)
        $display(
            "summary: first-beat latency min %0d avg %0d max %0d cycles over %0d TLPs",
            model.lat_min,
            model.lat_sum / model.lat_count,
            model.lat_max,
            model.lat_count
        );
      for (int p = 0; p < NUM_PORTS; p++) begin
        tb_port_ctl c = model.port[p];
        $display(
            "summary: port %0d in %0d out %0d replays %0d poisoned %0d L0s %0d L1 %0d refused %0d",
            p, c.tlps_in, c.tlps_out, c.errs_injected, c.poisoned_out, c.l0s_entries, c.l1_entries,
            c.refusals);
      end
      $display("TEST PASSED");
      $finish;
    endtask

    // ROOT REQUESTS
    task wait_tag(tb_requester r, int unsigned tag, int unsigned limit = 50000);
      int unsigned waited = 0;
      while (!r.cpls.exists(
          tag
      ) || r.cpls[tag].size() == 0) begin
        if (waited++ > limit) $fatal(1, "[%0d] %s: no completion for tag %0h", cycle, r.name, tag);
        @(tick);
      end
    endtask

    task get_tag(tb_requester r, output int unsigned tag);
      int t = r.alloc_tag();
      while (t < 0) begin
        @(tick);
        t = r.alloc_tag();
      end
      tag = t;
    endtask

    // Configuration request from the root, returning register-order data and status
    task root_cfg(bit write, bit type1, bit [15:0] target, int unsigned reg_num, bit [31:0] wdata,
                  output bit [31:0] rdata, output bit [2:0] status, input bit [3:0] be = 4'hf);
      int unsigned tag;
      tb_tlp t;
      tb_tlp c;
      get_tag(root.req, tag);
      t = make_cfg(write, type1, target, reg_num, be, ROOT_ID, 10'(tag), byte_swap(wdata));
      model.port[0].send(t);
      wait_tag(root.req, tag);
      c = root.req.cpls[tag][0];
      status = c.status();
      rdata = (c.has_data()) ? byte_swap(c.data(0)) : 32'h0;
      if (status == STATUS_SC && !write && !c.has_data())
        $fatal(1, "[%0d] root: configuration read completed without data", cycle);
      root.req.free_tag(tag);
    endtask

    task cfg_rd(bit [15:0] target, int unsigned reg_num, output bit [31:0] value,
                input bit type1 = 1);
      bit [2:0] status;
      root_cfg(0, type1, target, reg_num, 0, value, status);
      if (status != STATUS_SC)
        $fatal(
            1,
            "[%0d] root: configuration read of %04h reg %0d got status %0d",
            cycle,
            target,
            reg_num,
            status
        );
    endtask

    task cfg_wr(bit [15:0] target, int unsigned reg_num, bit [31:0] value, input bit type1 = 1,
                input bit [3:0] be = 4'hf);
      bit [ 2:0] status;
      bit [31:0] unused;
      root_cfg(1, type1, target, reg_num, value, unused, status, be);
      if (status != STATUS_SC)
        $fatal(
            1,
            "[%0d] root: configuration write of %04h reg %0d got status %0d",
            cycle,
            target,
            reg_num,
            status
        );
    endtask

    function bit [15:0] up_target();
      return {UP_BUS, 5'd0, 3'd0};
    endfunction

    function bit [15:0] dn_target(int unsigned p);
      return {SWITCH_BUS, 5'(p - 1), 3'd0};
    endfunction

    function bit [15:0] ep_target(int unsigned p);
      return {8'(SWITCH_BUS + p), 5'd0, 3'd0};
    endfunction

    // Bridge access: Type 0 for the upstream bridge, Type 1 for a downstream one
    task bridge_rd(int unsigned p, int unsigned reg_num, output bit [31:0] value);
      if (p == 0) cfg_rd(up_target(), reg_num, value, 0);
      else cfg_rd(dn_target(p), reg_num, value, 1);
    endtask

    task bridge_wr(int unsigned p, int unsigned reg_num, bit [31:0] value,
                   input bit [3:0] be = 4'hf);
      if (p == 0) cfg_wr(up_target(), reg_num, value, 0, be);
      else cfg_wr(dn_target(p), reg_num, value, 1, be);
    endtask

    // Random traffic class, ordering attributes and a digest, and poison on writes
    function void decorate(tb_tlp t);
      t.set_tc(3'(rand_range(0, 7)));
      t.set_attr(chance(30), chance(30), chance(30));
      if (t.has_data() && chance(10)) t.set_ep(1);
      if (chance(15)) t.add_digest($urandom());
    endfunction

    // MEMORY TRAFFIC
    function bit [31:0] random_dw();
      return $urandom();
    endfunction

    // Posted writes of random data split at max payload and 4 KB, recorded in the shadow
    task mem_write(int unsigned port, bit [15:0] rid, bit [63:0] addr, int unsigned nbytes);
      bit [63:0] cur = addr;
      int unsigned left = nbytes;
      root.req.overlap_write(addr, nbytes);
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].req.overlap_write(addr, nbytes);
      while (left > 0) begin
        int unsigned room = 4096 - cur[11:0];
        int unsigned limit = MPS_BYTES - cur[1:0];
        int unsigned chunk = left;
        int unsigned first_off = cur[1:0];
        int unsigned len_dw;
        bit [3:0] fbe;
        bit [3:0] lbe;
        bit [31:0] payload[$];
        bit [63:0] base = {cur[63:2], 2'b00};
        tb_tlp t;
        if (chunk > room) chunk = room;
        if (chunk > limit) chunk = limit;
        len_dw = (first_off + chunk + 3) / 4;
        fbe = 4'hf << first_off;
        lbe = 4'hf >> ((4 - ((first_off + chunk) % 4)) % 4);
        if (len_dw == 1) begin
          fbe = fbe & lbe;
          lbe = 4'h0;
        end
        for (int unsigned k = 0; k < len_dw; k++) payload.push_back(random_dw());
        t = make_mem(1, base, len_dw, fbe, lbe, rid, 10'h0, payload);
        if (chance(attr_pct)) decorate(t);
        shadow.write_tlp(t);
        model.port[port].send(t);
        cur += chunk;
        left -= chunk;
      end
    endtask

    // A memory read of up to 512 bytes inside one 4 KB page, checked against the shadow
    task mem_read(int unsigned port, tb_requester r, bit [63:0] addr, int unsigned nbytes,
                  bit check_data = 1, bit wait_done = 1);
      int unsigned tag;
      int unsigned first_off = addr[1:0];
      int unsigned len_dw;
      bit [3:0] fbe = 4'hf << first_off;
      bit [3:0] lbe;
      tb_tlp t;
      if (nbytes > 4096 - addr[11:0]) nbytes = 4096 - addr[11:0];
      len_dw = (first_off + nbytes + 3) / 4;
      lbe = 4'hf >> ((4 - ((first_off + nbytes) % 4)) % 4);
      if (len_dw == 1) begin
        fbe = fbe & lbe;
        lbe = 4'h0;
      end
      get_tag(r, tag);
      t = make_mem(0, {addr[63:2], 2'b00}, len_dw, fbe, lbe, r.id, 10'(tag));
      if (chance(attr_pct)) decorate(t);
      r.track_read(t, shadow, check_data);
      model.port[port].send(t);
      if (wait_done) begin
        int unsigned waited = 0;
        while (r.reads.exists(
            tag
        )) begin
          if (waited++ > 50000)
            $fatal(1, "[%0d] %s: read of %0h never completed", cycle, r.name, addr);
          @(tick);
        end
      end
    endtask

    task wait_reads(tb_requester r, int unsigned limit = 100000);
      int unsigned waited = 0;
      while (r.reads.size() != 0) begin
        if (waited++ > limit) begin
          foreach (r.reads[tag])
          $display(
              "  tag %0h: %s, %0d bytes left after %0d completions",
              tag,
              r.reads[tag].req.describe(),
              r.reads[tag].bytes_left,
              r.reads[tag].cpl_count
          );
          for (int p = 0; p < NUM_PORTS; p++)
          foreach (model.pend[p][i])
          $display("  pending at port %0d: %s", p, model.pend[p][i].tlp.describe());
          $fatal(1, "[%0d] %s: reads never completed", cycle, r.name);
        end
        @(tick);
      end
    endtask

    // ENUMERATION
    // Depth first as a root complex does it: bus numbers, BARs, windows, then enables.
    task enumerate();
      bit [31:0] value;
      bit [2:0] status;
      int unsigned next_bus = SWITCH_BUS + 1;
      cfg_rd(up_target(), 0, value, 0);
      if (value[15:0] == 16'hffff) $fatal(1, "root: no upstream bridge");
      cfg_wr(up_target(), 6, {8'h0, 8'hff, SWITCH_BUS, UP_BUS}, 0);
      port_present = '0;
      for (int unsigned dev = 0; dev < 32; dev++) begin
        root_cfg(0, 1, {SWITCH_BUS, 5'(dev), 3'd0}, 0, 0, value, status);
        if (status != STATUS_SC) continue;
        port_present[dev+1] = 1;
        enumerate_port(dev + 1, next_bus);
        next_bus++;
      end
      if (port_present != {NUM_DSP{1'b1}} << 1)
        $fatal(1, "root: downstream bridges found %b, expected %0d", port_present, NUM_DSP);

      // upstream bridge windows cover all ports and a spare hole above them
      bridge_wr(0, 6, {8'h0, 8'(next_bus - 1), SWITCH_BUS, UP_BUS});
      bridge_wr(0, 7, {
                16'h0, 4'((IO_BASE + NUM_DSP * 64'h1000 - 1) >> 12), 4'h0, 4'(IO_BASE >> 12), 4'h0
                });
      bridge_wr(0, 12, 32'h0);
      bridge_wr(0, 8, window_reg(MEM_BASE, MEM_BASE + UP_WINDOW_BYTES - 1));
      bridge_wr(0, 9, window_reg(PREF_BASE, PREF_BASE + UP_WINDOW_BYTES - 1));
      bridge_wr(0, 10, PREF_BASE[63:32]);
      bridge_wr(0, 11, (PREF_BASE + UP_WINDOW_BYTES - 1) >> 32);
      bridge_wr(0, 20, {16'h0, 16'h2810 | (16'($clog2(MPS_BYTES / 128)) << 5)});
      bridge_wr(0, 1, 32'h0000_0007);
    endtask

    function bit [31:0] window_reg(bit [63:0] base, bit [63:0] limit);
      return {limit[31:20], 4'h0, base[31:20], 4'h0};
    endfunction

    task enumerate_port(int unsigned p, int unsigned bus);
      bit [31:0] value;
      bit [31:0] size_low;
      bit [ 2:0] status;
      bit [63:0] io_base = IO_BASE + (p - 1) * 64'h1000;
      bar0[p] = MEM_BASE + (p - 1) * WINDOW_BYTES;
      bar2[p] = PREF_BASE + (p - 1) * WINDOW_BYTES;
      bridge_wr(p, 6, {8'h0, 8'hff, 8'(bus), SWITCH_BUS});

      // endpoint on the secondary bus, and nothing at device 1
      cfg_rd(ep_target(p), 0, value);
      if (value[15:0] != 16'h1ab4) $fatal(1, "root: endpoint %0d reads ID %08h", p, value);
      root_cfg(0, 1, {8'(bus), 5'd1, 3'd0}, 0, 0, value, status);
      if (status != STATUS_UR)
        $fatal(1, "root: device 1 behind port %0d answered status %0d", p, status);
      cfg_wr(ep_target(p), 4, 32'hffff_ffff);
      cfg_rd(ep_target(p), 4, size_low);
      if (size_low != 32'hfff0_0000)
        $fatal(1, "root: endpoint %0d BAR0 sizes as %08h", p, size_low);
      cfg_wr(ep_target(p), 4, bar0[p][31:0]);
      cfg_wr(ep_target(p), 6, bar2[p][31:0]);
      cfg_wr(ep_target(p), 7, bar2[p][63:32]);
      cfg_wr(ep_target(p), 1, 32'h0000_0006);
      env.ep[p].max_payload = MPS_BYTES;

      // close the bus range and open the windows
      bridge_wr(p, 6, {8'h0, 8'(bus), 8'(bus), SWITCH_BUS});
      bridge_wr(p, 7, {16'h0, 4'(io_base >> 12), 4'h0, 4'(io_base >> 12), 4'h0});
      bridge_wr(p, 12, 32'h0);
      bridge_wr(p, 8, window_reg(bar0[p], bar0[p] + WINDOW_BYTES - 1));
      bridge_wr(p, 9, window_reg(bar2[p], bar2[p] + WINDOW_BYTES - 1));
      bridge_wr(p, 10, bar2[p][63:32]);
      bridge_wr(p, 11, (bar2[p] + WINDOW_BYTES - 1) >> 32);
      bridge_wr(p, 20, {16'h0, 16'h2810 | (16'($clog2(MPS_BYTES / 128)) << 5)});
      bridge_wr(p, 1, 32'h0000_0007);
    endtask

    // Wait long enough for downstream ingress to see the last register write
    task settle();
      wait_cycles(24);
    endtask

    // TESTS
    task test_smoke();
      bit [31:0] value;
      cfg_rd(up_target(), 0, value, 0);
      $display("smoke: upstream bridge ID %08h", value);
      cfg_rd(up_target(), 2, value, 0);
      cfg_rd(up_target(), 1, value, 0);
      cfg_rd(up_target(), 13, value, 0);
    endtask

    // Every listed register of every bridge, and the capability chain
    task read_all_registers();
      bit [31:0] value;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int r = 0; r < 16; r++) bridge_rd(p, r, value);
        for (int r = 16; r < 37; r++) bridge_rd(p, r, value);
        for (int r = 64; r < 90; r++) bridge_rd(p, r, value);
        bridge_rd(p, 1023, value);
      end
    endtask

    task test_enum();
      bit [31:0] value;
      enumerate();
      read_all_registers();
      for (int p = 1; p < NUM_PORTS; p++) begin
        cfg_rd(ep_target(p), 4, value);
        if (value != bar0[p][31:0]) $fatal(1, "enum: endpoint %0d BAR0 %08h", p, value);
      end
    endtask

    task test_mem_down();
      enumerate();
      settle();
      for (int round = 0; round < 3; round++) begin
        for (int p = 1; p < NUM_PORTS; p++) begin
          bit [63:0] a0 = bar0[p] + 64'h1000 * round + rand_range(0, 64);
          bit [63:0] a2 = bar2[p] + 64'h2000 * round + rand_range(0, 64);
          mem_write(0, ROOT_ID, a0, rand_range(1, 3 * MPS_BYTES));
          mem_write(0, ROOT_ID, a2, rand_range(1, 2 * MPS_BYTES));
          mem_write(0, ROOT_ID, a0 + 64'h800 - 2, 8);
        end
      end
      for (int round = 0; round < 3; round++) begin
        for (int p = 1; p < NUM_PORTS; p++) begin
          mem_read(0, root.req, bar0[p] + 64'h1000 * round, rand_range(1, 512), 1, 0);
          mem_read(0, root.req, bar2[p] + 64'h2000 * round + rand_range(0, 3), rand_range(1, 512),
                   1, 0);
        end
      end
      wait_reads(root.req);
    endtask

    task test_mem_up();
      enumerate();
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        tb_requester r = env.ep[p].req;
        int unsigned q = (p % NUM_DSP) + 1;
        mem_write(p, r.id, HOST_LOW + 64'h1_0000 * p + rand_range(0, 7), rand_range(1, 2 * MPS_BYTES
                  ));
        mem_write(p, r.id, HOST_HIGH + 64'h1_0000 * p, rand_range(1, 2 * MPS_BYTES));
        mem_write(p, r.id, bar0[q] + 64'h8_0000 + 64'h1000 * p, rand_range(1, 2 * MPS_BYTES));
        mem_write(p, r.id, bar2[q] + 64'h8_0000 + 64'h1000 * p, rand_range(1, MPS_BYTES));
      end
      for (int p = 1; p < NUM_PORTS; p++) begin
        tb_requester r = env.ep[p].req;
        int unsigned q = (p % NUM_DSP) + 1;
        mem_read(p, r, HOST_LOW + 64'h1_0000 * p, rand_range(1, 512), 1, 0);
        mem_read(p, r, HOST_HIGH + 64'h1_0000 * p, rand_range(1, 512), 1, 0);
        mem_read(p, r, bar0[q] + 64'h8_0000 + 64'h1000 * p, rand_range(1, 512), 1, 0);
        mem_read(p, r, bar2[q] + 64'h8_0000 + 64'h1000 * p, rand_range(1, 512), 1, 0);
      end
      for (int p = 1; p < NUM_PORTS; p++) wait_reads(env.ep[p].req);
    endtask

    task test_cfg();
      bit [31:0] value;
      bit [ 2:0] status;
      enumerate();

      // writable fields of the switch take random values and read back
      for (int p = 0; p < NUM_PORTS; p++) begin
        bridge_wr(p, 3, random_dw());
        bridge_wr(p, 15, random_dw() & 32'hffbf_ffff);
        bridge_wr(p, 34, random_dw());
        bridge_wr(p, 35, random_dw());
        bridge_wr(p, 36, random_dw());
        bridge_wr(p, 33, random_dw(), 4'b0100);
        bridge_wr(p, 83, random_dw());
        bridge_wr(p, 84, random_dw());
        bridge_wr(p, 30, random_dw());
        bridge_wr(p, 67, random_dw());
        bridge_wr(p, 17, 32'h0000_0002);
        bridge_wr(p, 1, 32'hffff_ffff, 4'b1000);
        for (int r = 0; r < 37; r++) bridge_rd(p, r, value);
        for (int r = 64; r < 90; r++) bridge_rd(p, r, value);
      end

      // partial byte enables on the bus numbers, then restore
      bridge_wr(1, 6, 32'hffff_ffff, 4'b1000);
      bridge_rd(1, 6, value);

      // through the switch: Type 1 converted to Type 0 at each endpoint
      for (int p = 1; p < NUM_PORTS; p++) begin
        cfg_wr(ep_target(p), 15, {24'h0, 8'(p)});
        cfg_rd(ep_target(p), 15, value);
        if (value[7:0] != 8'(p)) $fatal(1, "cfg: endpoint %0d interrupt line %08h", p, value);
        cfg_rd(ep_target(p), 2, value);
      end

      // Type 0 with a nonzero function, and devices beyond the last bridge
      root_cfg(0, 0, {UP_BUS, 5'd0, 3'd1}, 0, 0, value, status);
      if (status != STATUS_UR) $fatal(1, "cfg: function 1 answered status %0d", status);
      root_cfg(0, 1, {SWITCH_BUS, 5'(NUM_DSP), 3'd0}, 0, 0, value, status);
      if (status != STATUS_UR) $fatal(1, "cfg: device %0d answered status %0d", NUM_DSP, status);
      root_cfg(1, 1, {SWITCH_BUS, 5'd0, 3'd2}, 0, 0, value, status);
      if (status != STATUS_UR) $fatal(1, "cfg: function 2 answered status %0d", status);
      root_cfg(0, 1, {8'h80, 5'd0, 3'd0}, 0, 0, value, status);
      if (status != STATUS_UR) $fatal(1, "cfg: bus 0x80 answered status %0d", status);

      // configuration requests from a downstream port are UR
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        int unsigned tag;
        get_tag(env.ep[p].req, tag);
        model.port[p].send(make_cfg(
                           0, 1, {SWITCH_BUS, 5'd0, 3'd0}, 0, 4'hf, env.ep[p].req.id, 10'(tag)));
        wait_tag(env.ep[p].req, tag);
        if (env.ep[p].req.cpls[tag][0].status() != STATUS_UR)
          $fatal(
              1,
              "cfg: request from port %0d answered status %0d",
              p,
              env.ep[p].req.cpls[tag][0].status()
          );
        env.ep[p].req.free_tag(tag);
      end
    endtask

    task expect_status(tb_requester r, int unsigned tag, bit [2:0] want, string what);
      wait_tag(r, tag);
      if (r.cpls[tag][0].status() != want)
        $fatal(1, "[%0d] %s: status %0d, expected %0d", cycle, what, r.cpls[tag][0].status(), want);
      r.free_tag(tag);
    endtask

    task test_ur();
      int unsigned tag;
      bit [31:0] value;
      bit [63:0] hole = MEM_BASE + UP_WINDOW_BYTES - WINDOW_BYTES;
      enumerate();
      settle();

      // from the root: outside every window
      get_tag(root.req, tag);
      model.port[0].send(make_mem(0, 64'hc000_0000, 4, 4'hf, 4'hf, ROOT_ID, 10'(tag)));
      expect_status(root.req, tag, STATUS_UR, "read outside the windows");
      model.port[0].send(make_mem(1, 64'hc000_0000, 1, 4'hf, 4'h0, ROOT_ID, 0, '{32'h1234_5678}));
      get_tag(root.req, tag);
      model.port[0].send(make_io(0, 32'h0000_f000, 4'hf, ROOT_ID, 10'(tag)));
      expect_status(root.req, tag, STATUS_UR, "I/O read outside the windows");

      // from the root: Memory Space Enable off at one bridge
      bridge_wr(1, 1, 32'h0000_0005);
      get_tag(root.req, tag);
      model.port[0].send(make_mem(0, bar0[1] + 64, 2, 4'hf, 4'h3, ROOT_ID, 10'(tag)));
      expect_status(root.req, tag, STATUS_UR, "read with memory space disabled");
      bridge_wr(1, 1, 32'h0000_0007);

      // from an endpoint: into the upstream window hole, into its own window, bus master off
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        tb_requester r = env.ep[p].req;
        get_tag(r, tag);
        model.port[p].send(make_mem(0, hole + 64'h100 * p, 1, 4'hf, 4'h0, r.id, 10'(tag)));
        expect_status(r, tag, STATUS_UR, "read into the upstream hole");
        get_tag(r, tag);
        model.port[p].send(make_mem(0, bar0[p] + 64'h40, 1, 4'h1, 4'h0, r.id, 10'(tag)));
        expect_status(r, tag, STATUS_UR, "read into its own window");
        model.port[p].send(make_mem(1, bar0[p] + 64'h40, 1, 4'hf, 4'h0, r.id, 0, '{32'hdead_beef}));

        // unexpected completion and a broadcast from below are dropped
        model.port[p].send(make_cpl(
                           STATUS_SC, r.id, {SWITCH_BUS, 5'd0, 3'd0}, 10'h33, 4, 0, '{32'h0}));
        model.port[p].send(make_msg(ROUTE_BCAST, CODE_PME_TURN_OFF, r.id));
        model.port[p].send(make_msg(ROUTE_GATHER, CODE_VENDOR0, r.id));
      end
      bridge_wr(2, 1, 32'h0000_0003);
      settle();
      begin
        tb_requester r = env.ep[2].req;
        get_tag(r, tag);
        model.port[2].send(make_mem(0, HOST_LOW, 1, 4'hf, 4'h0, r.id, 10'(tag)));
        expect_status(r, tag, STATUS_UR, "read with bus master off");
      end
      bridge_wr(2, 1, 32'h0000_0007);

      // completion for nobody from the root
      model.port[0].send(make_cpl(STATUS_SC, ROOT_ID, 16'hfe00, 10'h21, 4, 0, '{32'h0}));
      model.port[0].send(make_msg(ROUTE_RC, CODE_VENDOR0, ROOT_ID));
      wait_cycles(200);
      drain();

      // error logs as the model predicts them
      for (int p = 0; p < NUM_PORTS; p++) begin
        bridge_rd(p, 1, value);
        bridge_rd(p, 7, value);
        bridge_rd(p, 20, value);
        for (int r = 65; r < 75; r++) bridge_rd(p, r, value);
      end
    endtask

    task test_cross4k();
      int unsigned tag;
      bit [31:0] value;
      bit [31:0] payload[$];
      tb_tlp t;
      enumerate();
      settle();
      for (int k = 0; k < 8; k++) payload.push_back(random_dw());

      // root write and read that cross a 4 KB boundary
      t = make_mem(1, bar0[1] + 64'h1000 - 16, 8, 4'hf, 4'hf, ROOT_ID, 0, payload);
      model.port[0].send(t);
      get_tag(root.req, tag);
      t = make_mem(0, bar2[1] + 64'h2000 - 8, 4, 4'hf, 4'hf, ROOT_ID, 10'(tag));
      model.port[0].send(t);
      wait_cycles(300);
      if (root.req.cpls.exists(tag) && root.req.cpls[tag].size() != 0)
        $fatal(1, "cross4k: the malformed read was answered");
      root.req.free_tag(tag);
      bridge_rd(0, 65, value);
      if (!value[18])
        $fatal(1, "cross4k: upstream bridge did not log a malformed TLP: %08h", value);
      for (int r = 65; r < 75; r++) bridge_rd(0, r, value);
      bridge_rd(0, 20, value);

      // the same from an endpoint, logged at its own bridge
      t = make_mem(1, HOST_LOW + 64'h1000 - 4, 8, 4'hf, 4'hf, env.ep[1].req.id, 0, payload);
      model.port[1].send(t);
      wait_cycles(300);
      bridge_rd(1, 65, value);
      if (!value[18]) $fatal(1, "cross4k: port 1 bridge did not log a malformed TLP: %08h", value);
      for (int r = 65; r < 75; r++) bridge_rd(1, r, value);

      // clear the status and check that traffic still flows
      bridge_wr(0, 65, 32'hffff_ffff);
      bridge_wr(1, 65, 32'hffff_ffff);
      bridge_rd(0, 65, value);
      mem_write(0, ROOT_ID, bar0[1] + 64'h3000, 64);
      mem_read(0, root.req, bar0[1] + 64'h3000, 64);
    endtask

    // Header checks: each bad TLP is dropped and logged, and traffic continues
    task test_malformed();
      bit [31:0] value;
      bit [31:0] payload[$];
      tb_tlp t;
      enumerate();
      settle();
      for (int k = 0; k < MPS_BYTES / 4 + 1; k++) payload.push_back(random_dw());
      for (int src = 0; src < 2; src++) begin
        bit [15:0] rid = (src == 0) ? ROOT_ID : env.ep[1].req.id;
        bit [63:0] addr = (src == 0) ? bar0[1] + 64'h2000 : HOST_LOW + 64'h2000;

        // payload above Max_Payload_Size
        model.port[src].send(make_mem(1, addr, MPS_BYTES / 4 + 1, 4'hf, 4'hf, rid, 0, payload));

        // byte enables and I/O fields
        model.port[src].send(make_mem(1, addr, 2, 4'hf, 4'h0, rid, 0, '{32'h1, 32'h2}));
        t = make_io(1, 32'h2004, 4'hf, rid, 10'h5, 32'h9);
        t.set_tc(3'd2);
        model.port[src].send(t);

        // message routing 110 and a length that disagrees with the header
        t = make_msg(ROUTE_LOCAL, CODE_VENDOR0, rid);
        t.dw[0][26:24] = 3'b110;
        model.port[src].send(t);
        t = make_mem(1, addr, 8, 4'hf, 4'hf, rid, 0, payload[0:7]);
        void'(t.dw.pop_back());
        void'(t.dw.pop_back());
        model.port[src].send(t);
        t = make_mem(1, addr + 64'h40, 4, 4'hf, 4'hf, rid, 0, payload[0:5]);
        model.port[src].send(t);
      end
      wait_cycles(300);
      drain();
      for (int p = 0; p < 2; p++) begin
        bridge_rd(p, 20, value);
        for (int r = 65; r < 75; r++) bridge_rd(p, r, value);
      end
      mem_write(0, ROOT_ID, bar0[1] + 64'h3000, 64);
      mem_read(0, root.req, bar0[1] + 64'h3000, 64);
    endtask

    // Stress knobs of every port for the random tests
    task random_knobs(bit finite_credits);
      for (int p = 0; p < NUM_PORTS; p++) begin
        tb_port_ctl c = model.port[p];
        c.idle_pct = rand_range(0, 40);
        c.ready_pct = rand_range(50, 100);
        c.fc_ready_pct = rand_range(60, 100);
        c.return_delay_max = rand_range(0, 60);
        if (finite_credits && chance(70))
          c.set_partner_credits(rand_range(2, 12), rand_range(MPS_BYTES / 16, 96), rand_range(1, 6),
                                rand_range(1, 8), rand_range(2, 12), rand_range(MPS_BYTES / 16, 128
                                ));
      end
    endtask

    // One random request from a random agent
    task random_request(int unsigned ops);
      for (int unsigned i = 0; i < ops; i++) begin
        int unsigned src = rand_range(0, NUM_DSP);
        int unsigned dst = rand_range(0, NUM_DSP);
        int unsigned kind = rand_range(0, 9);
        tb_requester r = (src == 0) ? root.req : env.ep[src].req;
        bit [63:0] region;
        // now and then a partner stops returning credits for a while
        if (i % 500 == 499)
          model.port[rand_range(0, NUM_DSP)].hold_until = cycle + rand_range(100, 2000);
        if (dst == src) dst = (dst + 1) % NUM_PORTS;
        // each requester owns a slice of each target, written and read only by itself
        if (dst == 0) region = (chance(50) ? HOST_LOW : HOST_HIGH) + 64'h1_0000 * src;
        else region = (chance(50) ? bar0[dst] : bar2[dst]) + 64'h1_0000 * src;
        region += 64'h100 * rand_range(0, 200);
        case (kind)
          0, 1, 2, 3, 4:
          mem_write(src, r.id, region + rand_range(0, 3), rand_range(1, 2 * MPS_BYTES));
          5, 6, 7: begin
            if (r.reads.size() < 24)
              mem_read(src, r, region + rand_range(0, 3), rand_range(1, 512), 1, 0);
          end
          8: begin
            if (src == 0) begin
              bit [31:0] value;
              bridge_rd(rand_range(0, NUM_DSP), rand_range(0, 36), value);
            end else if (chance(50)) begin
              model.port[src].send(make_msg(ROUTE_RC, CODE_VENDOR0, r.id));
            end else if (src <= 4) begin
              // INTA of ports 1 to 4 maps to four different upstream wires, so the port that
              // changes a wire is known whatever order the ports' messages take effect in
              model.port[src].send(
                  make_msg(ROUTE_LOCAL, chance(50) ? CODE_ASSERT_INTA : CODE_DEASSERT_INTA, r.id));
            end
          end
          default: begin
            if (src == 0 && dst != 0) begin
              int unsigned tag;
              get_tag(root.req, tag);
              model.port[0].send(make_io(
                                 1,
                                 32'(IO_BASE + (dst - 1) * 'h1000 + 4 * rand_range(
                                     0, 63
                                 )),
                                 4'hf,
                                 ROOT_ID,
                                 10'(tag),
                                 random_dw()
                                 ));
              expect_status(root.req, tag, STATUS_SC, "I/O write");
            end
          end
        endcase
        if (chance(30)) wait_cycles(rand_range(0, 20));
      end
    endtask

    task test_random();
      enumerate();
      settle();
      attr_pct = 30;
      root.req.tag_limit = 1024;
      random_request(8000);
      wait_reads(root.req);
      for (int p = 1; p < NUM_PORTS; p++) wait_reads(env.ep[p].req);
    endtask

    // Single TLPs through an otherwise idle switch
    task test_latency();
      enumerate();
      settle();
      model.lat_limit = 16;
      model.lat_count = 0;
      model.lat_sum   = 0;
      model.lat_max   = 0;
      model.lat_min   = 64'hffff_ffff;
      for (int k = 0; k < 20; k++) begin
        int unsigned p = (k % NUM_DSP) + 1;
        mem_write(0, ROOT_ID, bar0[p] + 64'h100 * k, (k % 2) ? 4 : MPS_BYTES);
        drain();
        wait_cycles(10);
        mem_write(p, env.ep[p].req.id, HOST_LOW + 64'h100 * k, (k % 2) ? 4 : MPS_BYTES);
        drain();
        wait_cycles(10);
      end
      $display("latency: min %0d max %0d over %0d TLPs, %0d above 16", model.lat_min,
               model.lat_max, model.lat_count, model.lat_over);
      if (model.lat_count < 40) $fatal(1, "latency: only %0d samples", model.lat_count);
      if (model.lat_over != 0) $fatal(1, "latency: %0d TLPs above 16 cycles", model.lat_over);
    endtask

    task test_throughput();
      longint unsigned offered;
      longint unsigned taken;
      int unsigned targets = (NUM_DSP < 4) ? NUM_DSP : 4;
      enumerate();
      settle();
      model.port[0].idle_pct = 0;
      for (int p = 1; p < NUM_PORTS; p++) begin
        model.port[p].ready_pct = 100;
      end
      for (int k = 0; k < 400; k++) begin
        int unsigned p = (k % targets) + 1;
        mem_write(0, ROOT_ID, bar0[p] + 64'(MPS_BYTES) * (k / targets), MPS_BYTES);
      end
      offered = model.port[0].rx_offered;
      taken   = model.port[0].rx_taken;
      while (model.port[0].send_q.size() != 0) @(tick);
      offered = model.port[0].rx_offered - offered;
      taken   = model.port[0].rx_taken - taken;
      $display(
          "throughput: %0d of %0d offered beats taken (%0d.%0d%%), %0d cycles waiting for credits",
          taken, offered, taken * 100 / offered, (taken * 1000 / offered) % 10,
          model.port[0].credit_wait);
      if (taken * 100 < offered * 95)
        $fatal(1, "throughput: %0d of %0d offered beats taken, below 95%%", taken, offered);
    endtask

    // Replays of TLPs ended with rx_err, on every port
    task test_rx_err();
      enumerate();
      settle();
      random_knobs(0);
      for (int p = 0; p < NUM_PORTS; p++) model.port[p].err_pct = 15;
      random_request(4000);
      wait_reads(root.req);
      for (int p = 1; p < NUM_PORTS; p++) wait_reads(env.ep[p].req);
      for (int p = 0; p < NUM_PORTS; p++) model.port[p].err_pct = 0;
    endtask

    // Non-posted credits withheld at one port: posted writes and completions must still pass
    task test_order_np();
      int unsigned p = 1;
      longint unsigned out_before;
      enumerate();
      settle();
      model.port[p].np_hold = 1;
      model.port[0].np_hold = 1;
      for (int k = 0; k < 6; k++) mem_read(0, root.req, bar0[p] + 64'h40 * k, 64, 1, 0);
      wait_cycles(100);
      out_before = model.port[p].tlps_out;
      for (int k = 0; k < 12; k++) mem_write(0, ROOT_ID, bar0[p] + 64'h1000 + 64'h40 * k, 64);
      for (int k = 0; k < 4; k++) mem_write(p, env.ep[p].req.id, HOST_LOW + 64'h40 * k, 64);
      wait_cycles(400);
      if (model.port[p].tlps_out < out_before + 12)
        $fatal(
            1,
            "order_np: posted writes stalled behind blocked reads (%0d of 12 out)",
            model.port[p].tlps_out - out_before
        );
      // reads from below stall at the upstream egress, completions for the root pass them
      for (int k = 0; k < 6; k++) mem_read(p, env.ep[p].req, HOST_LOW + 64'h100 * k, 32, 1, 0);
      wait_cycles(200);
      model.port[p].np_hold = 0;
      wait_reads(root.req, 3000);
      if (env.ep[p].req.reads.size() == 0)
        $fatal(1, "order_np: upstream reads were not held by the withheld credits");
      model.port[0].np_hold = 0;
      wait_reads(env.ep[p].req);
    endtask

    // ASPM on every bridge, idle entry into L1 and wake-up by traffic
    task test_power();
      enumerate();
      settle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        model.port[p].pm_delay_max  = 3;
        model.port[p].pm_accept_pct = 100;
      end
      for (int p = 1; p < NUM_PORTS; p++) bridge_wr(p, 22, 32'h0000_0003);
      bridge_wr(0, 22, 32'h0000_0002);
      drain();
      measure_up_l1 = 1;
      up_l1_worst = 0;
      up_l1_requests = 0;
      for (int k = 0; k < 6; k++) begin
        int unsigned p = (k % NUM_DSP) + 1;
        wait_cycles(200);
        for (int q = 1; q < NUM_PORTS; q++)
        if (model.port[q].link_state != LINK_L1 && model.port[q].link_state != LINK_L0S)
          $fatal(1, "power: idle port %0d in state %0d", q, model.port[q].link_state);
        mem_write(0, ROOT_ID, bar0[p] + 64'h100 * k, 64);
        mem_read(0, root.req, bar0[p] + 64'h100 * k, 64);
        mem_write(p, env.ep[p].req.id, HOST_LOW + 64'h100 * k, 32);
        mem_read(p, env.ep[p].req, HOST_LOW + 64'h100 * k, 32);
        drain();
      end
      // PM_PME from a sleeping port meets PME_Turn_Off from the root
      wait_cycles(200);
      model.port[1].send(make_msg(ROUTE_RC, CODE_PM_PME, env.ep[1].req.id));
      wait_cycles(rand_range(0, 6));
      model.port[0].send(make_msg(ROUTE_BCAST, CODE_PME_TURN_OFF, ROOT_ID));
      drain();
      wait_cycles(200);
      measure_up_l1 = 0;
      if (model.port[0].l1_entries == 0) $fatal(1, "power: the upstream port never entered L1");
      for (int p = 1; p < NUM_PORTS; p++)
        if (model.port[p].l1_entries == 0) $fatal(1, "power: port %0d never entered L1", p);
      $display("power: %0d upstream L1 requests, worst %0d cycles after idle", up_l1_requests,
               up_l1_worst);
      if (up_l1_worst > 32)
        $fatal(1, "power: upstream L1 requested %0d cycles after idle", up_l1_worst);
    endtask

    // Refused and delayed power requests under light traffic
    task test_power_refuse();
      enumerate();
      settle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        model.port[p].pm_delay_max   = 12;
        model.port[p].pm_accept_pct  = 50;
        model.port[p].exit_delay_max = 8;
      end
      for (int p = 0; p < NUM_PORTS; p++) bridge_wr(p, 22, 32'h0000_0003);
      settle();
      attr_pct = 20;
      for (int k = 0; k < 400; k++) begin
        random_request(rand_range(1, 12));
        wait_cycles(rand_range(0, 120));
      end
      wait_reads(root.req);
      for (int p = 1; p < NUM_PORTS; p++) wait_reads(env.ep[p].req);
    endtask

    // Interrupt wires, power management and error messages
    task test_msg();
      bit [31:0] value;
      enumerate();
      settle();

      // INTx wires: INTA of ports 1 to 4 drives four distinct upstream wires, and the
      // other wires join only once those are set, so every upstream change has one cause
      for (int p = 1; p < NUM_PORTS && p <= 4; p++) begin
        model.port[p].send(make_msg(ROUTE_LOCAL, CODE_ASSERT_INTA, env.ep[p].req.id));
        wait_cycles(rand_range(0, 30));
      end
      drain();
      for (int p = 1; p < NUM_PORTS; p++)
        for (int x = 1; x < 4; x++)
          model.port[p].send(make_msg(ROUTE_LOCAL, CODE_ASSERT_INTA + 8'(x), env.ep[p].req.id));
      drain();
      for (int p = 1; p < NUM_PORTS; p++)
        for (int x = 1; x < 4; x++)
          model.port[p].send(make_msg(ROUTE_LOCAL, CODE_DEASSERT_INTA + 8'(x), env.ep[p].req.id));
      drain();
      for (int p = 1; p < NUM_PORTS && p <= 4; p++) begin
        model.port[p].send(make_msg(ROUTE_LOCAL, CODE_DEASSERT_INTA, env.ep[p].req.id));
        wait_cycles(rand_range(0, 30));
      end
      drain();

      // PM_PME upstream, PME_Turn_Off down and one PME_TO_Ack back
      model.port[1].send(make_msg(ROUTE_RC, CODE_PM_PME, env.ep[1].req.id));
      for (int p = 1; p < NUM_PORTS; p++) mem_write(0, ROOT_ID, bar0[p] + 64'h200, 64);
      model.port[0].send(make_msg(ROUTE_BCAST, CODE_PME_TURN_OFF, ROOT_ID));
      drain();

      // error messages from below pass only with SERR# Enable
      bridge_wr(1, 1, 32'h0000_0107);
      bridge_wr(1, 15, 32'h0002_0000);
      settle();
      model.port[1].send(make_msg(ROUTE_RC, CODE_ERR_NONFATAL, env.ep[1].req.id));
      model.port[2].send(make_msg(ROUTE_RC, CODE_ERR_COR, env.ep[2].req.id));
      drain();

      // the switch reports its own errors under the Device Control enables
      bridge_wr(2, 20, 32'h0000_281f | (32'($clog2(MPS_BYTES / 128)) << 5));
      settle();
      model.port[2].send(make_mem(
                         1, 64'h90f0_0000, 1, 4'hf, 4'h0, env.ep[2].req.id, 0, '{32'h0bad_0bad}));
      model.port[2].send(
          make_cpl(STATUS_SC, env.ep[2].req.id, {SWITCH_BUS, 5'd1, 3'd0}, 10'h12, 4, 0, '{32'h0}));
      drain();
      for (int p = 0; p < 3; p++) begin
        bridge_rd(p, 1, value);
        bridge_rd(p, 20, value);
        for (int r = 65; r < 75; r++) bridge_rd(p, r, value);
      end
    endtask

    // A wire pulsed behind queued writes changes the upstream wire twice
    task test_intx_pulse();
      tb_requester r = env.ep[1].req;
      enumerate();
      settle();
      model.port[0].ready_pct = 30;
      for (int k = 0; k < 8; k++) begin
        bit [7:0] first = (k % 2 == 0) ? CODE_ASSERT_INTA : CODE_DEASSERT_INTA;
        bit [7:0] second = (k % 2 == 0) ? CODE_DEASSERT_INTA : CODE_ASSERT_INTA;
        if (k == 4) begin
          model.port[1].send(make_msg(ROUTE_LOCAL, CODE_ASSERT_INTA, r.id));
          drain();
        end
        if (k >= 4) begin
          first  = (k % 2 == 0) ? CODE_DEASSERT_INTA : CODE_ASSERT_INTA;
          second = (k % 2 == 0) ? CODE_ASSERT_INTA : CODE_DEASSERT_INTA;
        end
        // the root stops returning credits, so the pair waits behind the writes
        model.port[0].hold_until = cycle + 400;
        for (int w = 0; w < 6; w++) mem_write(1, r.id, HOST_LOW + 64'h400 * w, MPS_BYTES);
        model.port[1].send(make_msg(ROUTE_LOCAL, first, r.id));
        wait_cycles(rand_range(0, 60));
        model.port[1].send(make_msg(ROUTE_LOCAL, second, r.id));
        drain();
      end
      model.port[1].send(make_msg(ROUTE_LOCAL, CODE_DEASSERT_INTA, r.id));
    endtask

    // A downstream window moved while the root and the endpoints keep sending
    task test_window_move();
      int unsigned p = 1;
      int unsigned tag;
      bit [63:0] moved = MEM_BASE + UP_WINDOW_BYTES - WINDOW_BYTES;
      enumerate();
      settle();
      random_knobs(0);
      for (int k = 0; k < 10; k++) begin
        mem_write(0, ROOT_ID, bar0[p] + 64'h100 * k, rand_range(4, MPS_BYTES));
        for (int q = 2; q < NUM_PORTS; q++)
        mem_write(q, env.ep[q].req.id, HOST_LOW + 64'h1_0000 * q + 64'h100 * k, 64);
      end
      bridge_wr(p, 8, window_reg(moved, moved + WINDOW_BYTES - 1));
      for (int k = 0; k < 10; k++) begin
        mem_write(0, ROOT_ID, moved + 64'h100 * k, rand_range(4, MPS_BYTES));
        for (int q = 2; q < NUM_PORTS; q++)
        mem_write(q, env.ep[q].req.id, HOST_LOW + 64'h1_0000 * q + 64'h4000 + 64'h100 * k, 64);
      end
      get_tag(root.req, tag);
      model.port[0].send(make_mem(0, bar0[p] + 64'h100, 4, 4'hf, 4'hf, ROOT_ID, 10'(tag)));
      expect_status(root.req, tag, STATUS_UR, "read of the old window");
      mem_read(0, root.req, moved + 64'h100, 64);
      bridge_wr(p, 8, window_reg(bar0[p], bar0[p] + WINDOW_BYTES - 1));
      settle();
      mem_read(0, root.req, bar0[p] + 64'h100, 64);
    endtask

    // D3hot at one downstream bridge: memory traffic through it is UR, configuration passes
    task test_d3hot();
      int unsigned p = 2;
      int unsigned tag;
      bit [31:0] value;
      tb_requester r = env.ep[p].req;
      enumerate();
      settle();
      bridge_wr(p, 17, 32'h0000_0003);
      settle();
      get_tag(root.req, tag);
      model.port[0].send(make_mem(0, bar0[p] + 64'h80, 2, 4'hf, 4'hf, ROOT_ID, 10'(tag)));
      expect_status(root.req, tag, STATUS_UR, "read into a bridge in D3hot");
      mem_write(0, ROOT_ID, bar0[p] + 64'h100, 32);
      cfg_rd(ep_target(p), 0, value);
      get_tag(r, tag);
      model.port[p].send(make_mem(0, HOST_LOW + 64'h80, 1, 4'hf, 4'h0, r.id, 10'(tag)));
      expect_status(r, tag, STATUS_UR, "read entering through a bridge in D3hot");
      model.port[p].send(make_msg(ROUTE_RC, CODE_PM_PME, r.id));
      mem_write(0, ROOT_ID, bar0[1] + 64'h100, 32);
      drain();
      bridge_rd(p, 17, value);
      bridge_wr(p, 17, 32'h0000_0000);
      settle();
      mem_write(0, ROOT_ID, bar0[p] + 64'h100, 32);
      mem_read(0, root.req, bar0[p] + 64'h100, 32);
    endtask

    // ACS source validation and peer redirects at one downstream bridge
    task test_acs();
      int unsigned p = 1;
      int unsigned q = 2;
      int unsigned tag;
      bit [31:0] value;
      tb_requester r = env.ep[p].req;
      enumerate();
      settle();
      bridge_wr(p, 85, 32'h0000_0001);
      settle();
      get_tag(r, tag);
      model.port[p].send(make_mem(0, HOST_LOW, 1, 4'hf, 4'h0, 16'hee00, 10'(tag)));
      expect_status(r, tag, STATUS_CA, "read with a foreign requester bus");
      model.port[p].send(make_mem(1, HOST_LOW, 1, 4'hf, 4'h0, 16'hee00, 0, '{32'h1}));
      mem_write(p, r.id, HOST_LOW + 64'h100, 64);
      drain();

      // peer requests and completions redirected to the root, which answers the read itself
      bridge_wr(p, 85, 32'h0000_0002);
      bridge_wr(q, 85, 32'h0000_0004);
      settle();
      mem_write(p, r.id, bar0[q] + 64'h1000, 64);
      mem_read(p, r, bar0[q] + 64'h1000, 64);
      root.req.foreign_ok = 1;
      model.port[q].send(make_cpl(STATUS_SC, env.ep[q].req.id, r.id, 10'h40, 4, 0, '{32'h5}));
      drain();
      if (root.req.foreign != 1) $fatal(1, "acs: redirected completion did not reach the root");
      root.req.foreign_ok = 0;
      bridge_wr(q, 85, 32'h0000_0000);
      bridge_wr(p, 85, 32'h0000_0000);
      settle();
      mem_write(p, r.id, bar0[q] + 64'h2000, 64);
      mem_read(p, r, bar0[q] + 64'h2000, 64);
      for (int k = 65; k < 75; k++) bridge_rd(p, k, value);
    endtask

    // RESET TESTS
    // Traffic in flight while one reset happens, then an access in the first cycle after it.
    task background_traffic(int unsigned ops);
      for (int unsigned i = 0; i < ops; i++) begin
        int unsigned p = rand_range(1, NUM_DSP);
        mem_write(0, ROOT_ID, bar0[p] + 64'h100 * rand_range(0, 100), rand_range(4, MPS_BYTES));
        mem_write(p, env.ep[p].req.id, HOST_LOW + 64'h1_0000 * p + 64'h100 * rand_range(0, 100),
                  rand_range(4, MPS_BYTES));
      end
    endtask

    // Configuration read offered while the switch is still in reset, taken when it leaves
    task eager_cfg_read();
      int unsigned tag;
      get_tag(root.req, tag);
      model.port[0].send(make_cfg(0, 0, up_target(), 0, 4'hf, ROOT_ID, 10'(tag)));
      model.port[0].eager = 1;
      fork
        begin
          wait_tag(root.req, tag);
          root.req.free_tag(tag);
        end
      join_none
    endtask

    // Agents lose their requests with the reset, so reads in flight are forgotten
    task forget_port(int unsigned p);
      model.port[p].send_q.delete();
      if (p == 0) root.req.free_all();
      else env.ep[p].req.free_all();
      model.port_reset(p);
    endtask

    task test_reset_link_down();
      int unsigned p = 2;
      enumerate();
      settle();
      background_traffic(20);
      wait_cycles(rand_range(10, 40));
      model.port[p].link_enable = 0;
      @(tick_neg);
      forget_port(p);
      wait_cycles(30);
      env.ep[p].reset();
      // first access in the first cycle the link is back
      mem_write(p, 16'h0000, HOST_LOW + 64'h40, 16);
      model.port[p].eager = 1;
      model.port[p].link_enable = 1;
      while (!port_ready(p)) @(tick);
      mem_write(0, ROOT_ID, bar0[1] + 64'h40, 16);
      drain();
      enumerate();
      settle();
      mem_write(0, ROOT_ID, bar0[p] + 64'h80, 32);
      mem_read(0, root.req, bar0[p] + 64'h80, 32);
    endtask

    task test_reset_sbr();
      int unsigned p = 1;
      bit [31:0] value;
      enumerate();
      settle();
      // The reset starts when the switch applies the write, before its completion returns.
      model.follow_resets = 1;
      model.port[p].ready_pct = 10;
      background_traffic(20);
      for (int k = 0; k < 4; k++) mem_read(0, root.req, bar0[p] + 64'h200 * k, 128, 1, 0);
      bridge_rd(p, 15, value);
      bridge_wr(p, 15, value | 32'h0040_0000);
      forget_port(p);
      wait_cycles(40);
      env.ep[p].reset();
      mem_write(p, 16'h0000, HOST_LOW, 16);
      model.port[p].eager = 1;
      bridge_wr(p, 15, value);
      while (!port_ready(p)) @(tick);
      model.port[p].ready_pct = 100;

      // reads lost with the endpoint time out, and no stale completion may follow
      wait_cycles(600);
      $display("reset_sbr: %0d reads completed, %0d with an error, %0d timed out",
               root.req.reads_done, root.req.reads_failed, root.req.reads.size());
      root.req.free_all();
      drain();
      wait_cycles(300);
      enumerate();
      settle();
      mem_write(0, ROOT_ID, bar0[p] + 64'h80, 32);
      mem_read(0, root.req, bar0[p] + 64'h80, 32);
    endtask

    task test_reset_hot();
      enumerate();
      settle();
      background_traffic(20);
      wait_cycles(rand_range(10, 40));
      model.port[0].hot_reset_drive = 1;
      @(tick_neg);
      for (int p = 0; p < NUM_PORTS; p++) forget_port(p);
      model.reset_switch(0);
      wait_cycles(20);
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].reset();
      eager_cfg_read();
      model.port[0].hot_reset_drive = 0;
      wait_ready();
      test_smoke();
      drain();
      enumerate();
      settle();
      mem_write(0, ROOT_ID, bar0[1] + 64'h80, 32);
      mem_read(0, root.req, bar0[1] + 64'h80, 32);
    endtask

    task test_reset_core();
      enumerate();
      settle();
      background_traffic(20);
      wait_cycles(rand_range(10, 40));
      core_rst_n = 1'b0;
      @(tick_neg);
      for (int p = 0; p < NUM_PORTS; p++) forget_port(p);
      model.reset_switch(1);
      wait_cycles(10);
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].reset();
      eager_cfg_read();
      @(tick_neg);
      core_rst_n = 1'b1;
      wait_ready();
      test_smoke();
      drain();
      enumerate();
      settle();
      mem_write(0, ROOT_ID, bar0[1] + 64'h80, 32);
      mem_read(0, root.req, bar0[1] + 64'h80, 32);
    endtask

    `include "tb_tls_tests_fixes_b.svh"
    `include "tb_tls_tests_errors.svh"
    `include "tb_tls_tests_core.svh"
    `include "tb_tls_tests_pme.svh"
    `include "tb_tls_tests_reset.svh"
    `include "tb_tls_tests_phase.svh"
    `include "tb_tls_tests_kinds.svh"
    `include "tb_tls_tests_extra.svh"
    `include "tb_tls_tests_holes.svh"
    `include "tb_tls_tests_review_c.svh"
    `include "tb_tls_tests_review_b.svh"
    `include "tb_tls_tests_review_a.svh"
    `include "tb_tls_tests_fixes_a.svh"
    `include "tb_tls_tests_close.svh"
    `include "tb_tls_tests_close_dn.svh"

    task run();
      wait_cycles(3);
      // partner credits are advertised at link up, so finite ones are chosen before reset
      case (test_name)
        "msi_withdraw": fixes_b_pre_reset();
        "random", "power_refuse", "power_retry": random_knobs(1);
        "intx_pulse", "intx_reset", "err_merge", "intx_burst":
        model.port[0].set_partner_credits(4, 64, 4, 4, 8, 128);
        "reset_np", "ct_err": core_pre_reset();
        "pme_double_reset", "pme_reset_window", "pme_reset_race", "pme_dead_merge",
            "pme_held_reset", "pme_malformed", "pme_ack_merge", "pme_marker_copy":
        model.port[0].set_partner_credits(4, 64, 4, 4, 8, 128);
        "reset_peer_sbr", "reset_source_down", "reset_sbr_pulse", "reset_port_pulse",
            "reset_posted_log":
        reset_outcome_pre_reset();
        "reset_held_route", "reset_held_peer", "reset_held_more": held_route_pre_reset();
        "reset_held_upsize": model.port[3].set_partner_credits(1, 64, 1, 8, 1, 64);
        "reset_drain_fail": phase_pre_reset();
        "fail_np_head", "fail_len_early", "fail_bcast_early", "msi_staged", "overflow_p",
            "overflow_np", "overflow_pme", "reset_poison_np":
        errors_pre_reset();
        "order_np": begin
          model.port[0].set_partner_credits(8, 64, 2, 2, 8, 64);
          model.port[1].set_partner_credits(8, 64, 2, 2, 8, 64);
        end
        "order_ido":
        for (int p = 0; p < NUM_PORTS; p++) model.port[p].set_partner_credits(8, 64, 2, 2, 8, 64);
        "credit_zero_data", "owed_sleep", "overflow_down": holes_pre_reset();
        "review_reset_rx", "review_np_blocked_peer": review_c_pre_reset();
        "review_window_wait": review_b_pre_reset();
        "review_exit_routed", "review_init_wait": held_route_pre_reset();
        "close_dn_rx_up_link", "close_dn_rx_up_hot", "close_dn_rx_up_state", "close_dn_rx_link",
            "close_dn_rx_state", "close_dn_rx_sbr", "close_dn_rx_up_sbr", "close_dn_rx_hold":
        close_pre_reset();
        default: ;
      endcase
      reset_dut();
      case (test_name)
        "smoke": test_smoke();
        "reset_drop_tail": test_reset_drop_tail();
        "msi_withdraw": test_msi_withdraw();
        "reset_up_hot_below": test_reset_up_hot_below();
        "reset_aer_tear": test_reset_aer_tear();
        "reset_open_cycle": test_reset_open_cycle();
        "wrr_runs": test_wrr_runs();
        "enum": test_enum();
        "mem_down": test_mem_down();
        "mem_up": test_mem_up();
        "cfg": test_cfg();
        "ur": test_ur();
        "cross4k": test_cross4k();
        "malformed": test_malformed();
        "msg": test_msg();
        "window_move": test_window_move();
        "d3hot": test_d3hot();
        "intx_pulse": test_intx_pulse();
        "acs": test_acs();
        "random": test_random();
        "latency": test_latency();
        "throughput": test_throughput();
        "rx_err": test_rx_err();
        "order_np": test_order_np();
        "power": test_power();
        "power_refuse": test_power_refuse();
        "reset_link_down": test_reset_link_down();
        "reset_sbr": test_reset_sbr();
        "reset_hot": test_reset_hot();
        "reset_core": test_reset_core();
        "clock_gate": test_clock_gate();
        "up_l1": test_up_l1();
        "l1_race": test_l1_race();
        "pme_sleep": test_pme_sleep();
        "pme_none": test_pme_none();
        "pme_reset": test_pme_reset();
        "d3hot_l1": test_d3hot_l1();
        "pm_link_up": test_pm_link_up();
        "pm_link_down": test_pm_link_down();
        "pme_stray_reset": test_pme_stray_reset();
        "pme_stale_marker": test_pme_stale_marker();
        "pme_reset_pme": test_pme_reset_pme();
        "pme_late_up": test_pme_late_up();
        "pme_wake": test_pme_wake();
        "aer_4k": test_aer_4k();
        "aer_enables": test_aer_enables();
        "err_fwd": test_err_fwd();
        "acs_redirect": test_acs_redirect();
        "intx_multi": test_intx_multi();
        "intx_reset": test_intx_reset();
        "msi": test_msi();
        "err_merge": test_err_merge();
        "intx_burst": test_intx_burst();
        "regs_header": test_regs_header();
        "reset_np": test_reset_np();
        "locked": test_locked();
        "locked_cpl": test_locked_cpl();
        "bus_rewrite": test_bus_rewrite();
        "cfg_rx_err": test_cfg_rx_err();
        "cfg_late_beat": test_cfg_late_beat();
        "ct_err": test_ct_err();
        "upstream_rate": test_upstream_rate();
        "credit_rtt": test_credit_rtt();
        "pme_double_reset": test_pme_double_reset();
        "pme_reset_window": test_pme_reset_window();
        "pme_reset_race": test_pme_reset_race();
        "pme_dead_merge": test_pme_dead_merge();
        "pme_held_reset": test_pme_held_reset();
        "pme_malformed": test_pme_malformed();
        "pme_ack_merge": test_pme_ack_merge();
        "pme_take_reset": test_pme_take_reset();
        "pme_ack_link": test_pme_ack_link();
        "pme_marker_copy": test_pme_marker_copy();
        "pme_join_answer": test_pme_join_answer();
        "wake_up_link": test_wake_up_link();
        "wake_traffic": test_wake_traffic();
        "wake_credit": test_wake_credit();
        "reset_peer_sbr": test_reset_peer_sbr();
        "reset_source_down": test_reset_source_down();
        "reset_sbr_pulse": test_reset_sbr_pulse();
        "reset_port_pulse": test_reset_port_pulse();
        "reset_cut_np": test_reset_cut_np();
        "reset_posted_log": test_reset_posted_log();
        "reset_held_route": test_reset_held_route();
        "reset_held_peer": test_reset_held_peer();
        "reset_held_more": test_reset_held_more();
        "reset_held_upsize": test_reset_held_upsize();
        "reset_drain_fail": test_reset_drain_fail();
        "reset_core_phase": test_reset_core_phase();
        "reset_hot_phase": test_reset_hot_phase();
        "reset_up_phase": test_reset_up_phase();
        "power_link_down": test_power_link_down();
        "fail_np_head": test_fail_np_head();
        "fail_len_early": test_fail_len_early();
        "fail_bcast_early": test_fail_bcast_early();
        "msi_staged": test_msi_staged();
        "overflow_p": test_overflow_p();
        "overflow_np": test_overflow_np();
        "overflow_pme": test_overflow_pme();
        "reset_poison_np": test_reset_poison_np();
        "reset_rx_drain": test_reset_rx_drain();
        "route_kinds": test_route_kinds();
        "reset_up_down": test_reset_up_down();
        "power_retry": test_power_retry();
        "order_ido": test_order_ido();
        "rx_err_tail": test_rx_err_tail();
        "io_host": test_io_host();
        "cfg_below": test_cfg_below();
        "acs_bridges": test_acs_bridges();
        "credit_zero_data": test_credit_zero_data();
        "owed_sleep": test_owed_sleep();
        "pme_mix": test_pme_mix();
        "bcast_poison": test_bcast_poison();
        "overflow_down": test_overflow_down();
        "review_read_stream": test_review_read_stream();
        "review_bad_header_err": test_review_bad_header_err();
        "review_reset_rx": test_review_reset_rx();
        "review_np_blocked_peer": test_review_np_blocked_peer();
        "review_unstored_err": test_review_unstored_err();
        "review_window_wait": test_review_window_wait();
        "review_sbr_take": test_review_sbr_take();
        "review_cfg_fence": test_review_cfg_fence();
        "review_exit_routed": test_review_exit_routed();
        "review_init_wait": test_review_init_wait();
        "review_open_drain": test_review_open_drain();
        "cfg_decode_type": test_cfg_decode_type();
        "cfg_decode_hole": test_cfg_decode_hole();
        "cfg_decode_reset": test_cfg_decode_reset();
        "pme_ack_code": test_pme_ack_code();
        "d3hot_upstream": test_d3hot_upstream();
        "acs_redirect_bme": test_acs_redirect_bme();
        "turn_off_long": test_turn_off_long();
        "reset_rx_held_link": test_reset_rx_held_link();
        "reset_rx_held_hot": test_reset_rx_held_hot();
        "reset_rx_held_state": test_reset_rx_held_state();
        "reset_tx_held": test_reset_tx_held();
        "close_dn_rx_up_link": test_close_dn_rx(CLOSE_UP_LINK);
        "close_dn_rx_up_hot": test_close_dn_rx(CLOSE_UP_HOT);
        "close_dn_rx_up_state": test_close_dn_rx(CLOSE_UP_STATE);
        "close_dn_rx_link": test_close_dn_rx(CLOSE_LINK);
        "close_dn_rx_state": test_close_dn_rx(CLOSE_STATE);
        "close_dn_rx_sbr": test_close_dn_rx(CLOSE_SBR);
        "close_dn_rx_up_sbr": test_close_dn_rx(CLOSE_UP_SBR);
        "close_dn_rx_hold": test_close_dn_rx_hold();
        "close_dn_tx": test_close_dn_tx();
        "close_dn_fc": test_close_dn_fc();
        "close_up_fc": test_close_up_fc();
        "close_dn_pm": test_close_dn_pm();
        "close_up_pm": test_close_up_pm();
        default: $fatal(1, "no test named %s", test_name);
      endcase
      finish_test();
    endtask

`include "tb_tls_tests_power.svh"
  endclass

endpackage
