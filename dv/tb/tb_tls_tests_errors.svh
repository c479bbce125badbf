    // Error, ACS, interrupt and message tests of the switch, included inside class tb_test.

    // ERROR INJECTION
    typedef enum int {
      INJECT_UR_POSTED,
      INJECT_UR_READ,
      INJECT_MALFORMED,
      INJECT_UNEXPECTED,
      INJECT_POISONED
    } inject_e;

    // Reporting controls of one bridge that decide the error message
    typedef struct {
      bit cor_en;
      bit nonfatal_en;
      bit fatal_en;
      bit ur_en;
      bit serr_en;
      bit masked;
      bit fatal;
      bit advisory_masked;
      bit parity_resp;
    } report_cfg_t;

    localparam int unsigned REG_COMMAND = 1;
    localparam int unsigned REG_SEC_STATUS = 7;
    localparam int unsigned REG_BRIDGE_CTL = 15;
    localparam int unsigned REG_DEV_CTL = 20;
    localparam int unsigned REG_SLOT_CTL = 24;
    localparam int unsigned REG_MSI_CTL = 33;
    localparam int unsigned REG_MSI_ADDR = 34;
    localparam int unsigned REG_MSI_UPPER = 35;
    localparam int unsigned REG_MSI_DATA = 36;
    localparam int unsigned REG_UNC_STATUS = 65;
    localparam int unsigned REG_UNC_MASK = 66;
    localparam int unsigned REG_UNC_SEVERITY = 67;
    localparam int unsigned REG_COR_STATUS = 68;
    localparam int unsigned REG_COR_MASK = 69;
    localparam int unsigned REG_AER_CTL = 70;
    localparam int unsigned REG_HDR_LOG = 71;
    localparam int unsigned REG_ACS = 85;

    localparam bit [31:0] UNC_IMPLEMENTED = 32'h0037_9000;
    localparam bit [31:0] UNC_SEVERITY_RESET = 32'h0006_0000;
    localparam bit [31:0] COMMAND_ENABLES = 32'h0000_0007;

    // Bridge IDs as enumeration sets them up
    function bit [15:0] bridge_rid(int unsigned p);
      return (p == 0) ? {UP_BUS, 5'd0, 3'd0} : {SWITCH_BUS, 5'(p - 1), 3'd0};
    endfunction

    // Written with if, because both arms of a conditional operator are evaluated
    function tb_requester agent_req(int unsigned p);
      if (p == 0) return root.req;
      return env.ep[p].req;
    endfunction

    function bit [15:0] agent_rid(int unsigned p);
      tb_requester r = agent_req(p);
      return r.id;
    endfunction

    function int unsigned root_msgs(bit [15:0] rid, bit [7:0] code);
      bit [23:0] key = {rid, code};
      return root.msgs_from.exists(key) ? root.msgs_from[key] : 0;
    endfunction

    function int unsigned aer_bit(inject_e kind);
      case (kind)
        INJECT_UR_POSTED, INJECT_UR_READ: return 20;
        INJECT_MALFORMED: return 18;
        INJECT_UNEXPECTED: return 16;
        default: return 12;
      endcase
    endfunction

    function bit [31:0] dev_ctl_value(bit [3:0] enables);
      return {16'h0, 16'h2810 | (16'($clog2(MPS_BYTES / 128)) << 5) | 16'(enables)};
    endfunction

    // Everything sent is taken, answered and out, and late messages have had time to show
    task quiet();
      drain();
      wait_cycles(60);
      drain();
    endtask

    task check_value(string what, bit [31:0] seen, bit [31:0] expected, bit [31:0] mask = '1);
      if (((seen ^ expected) & mask) != 0)
        $fatal(
            1,
            "[%0d] %s: read %08h, expected %08h under mask %08h",
            cycle,
            what,
            seen,
            expected,
            mask
        );
    endtask

    // A memory request at port s crossing a 4 KB boundary, three- or four-dword header
    task cross_4k(int unsigned s, bit write, output tb_tlp t);
      bit wide = chance(50);
      int unsigned len = rand_range(2, 8);
      bit [63:0] page;
      bit [63:0] addr;
      bit [31:0] payload[$];
      int unsigned tag = 0;
      if (s == 0) page = wide ? bar2[1] : bar0[1];
      else page = (wide ? HOST_HIGH : HOST_LOW) + 64'h1_0000 * s;
      addr = page + 64'h1000 * rand_range(1, 8) - 4 * rand_range(1, len - 1);
      for (int k = 0; k < len; k++) payload.push_back(random_dw());
      if (!write) begin
        tb_requester r = agent_req(s);
        get_tag(r, tag);
        // freed at once, so an answer to the dropped read fails as a stray completion
        r.free_tag(tag);
      end
      t = make_mem(write, addr, len, 4'hf, 4'hf, agent_rid(s), 10'(tag), payload);
      t.set_tc(3'(rand_range(0, 7)));
      model.port[s].send(t);
    endtask

    // One error of the given kind received at port s
    task inject(inject_e kind, int unsigned s, output tb_tlp t);
      int unsigned q = (s % NUM_DSP) + 1;
      int unsigned tag;
      bit [63:0] offset = 64'h40 * rand_range(0, 255);
      bit [15:0] rid = agent_rid(s);
      case (kind)
        INJECT_UR_POSTED: begin
          t = make_mem(
              1,
              ((s == 0) ? 64'hc000_0000 : bar0[s]) + offset,
              1,
              4'hf,
              4'h0,
              rid,
              0,
              '{random_dw()}
          );
          model.port[s].send(t);
        end
        INJECT_UR_READ: begin
          tb_requester r = agent_req(s);
          get_tag(r, tag);
          t = make_mem(0, ((s == 0) ? 64'hc000_0000 : bar0[s]) + offset, 2, 4'hf, 4'hf, rid,
                       10'(tag));
          model.port[s].send(t);
          expect_status(r, tag, STATUS_UR, "unsupported read");
        end
        INJECT_MALFORMED: cross_4k(s, chance(70), t);
        INJECT_UNEXPECTED: begin
          bit [15:0] target = (s == 0) ? {8'hfe, 8'(rand_range(
              0, 255
          ))} : bridge_rid(
              rand_range(0, NUM_DSP)
          );
          t = make_cpl(STATUS_SC, rid, target, 10'(rand_range(0, 1023)), 4, 0, '{random_dw()});
          model.port[s].send(t);
        end
        default: begin
          bit [63:0] addr = (s == 0) ? bar0[q] + 64'h8_0000 + offset :
              HOST_LOW + 64'h1_0000 * s + 64'h8000 + offset;
          t = make_mem(1, addr, 2, 4'hf, 4'hf, rid, 0, '{random_dw(), random_dw()});
          t.set_ep(1);
          model.port[s].send(t);
        end
      endcase
    endtask

    // Status, first error pointer and header log of one logged TLP
    task check_aer_log(int unsigned p, int unsigned number, tb_tlp t, string what);
      bit [31:0] value;
      bridge_rd(p, REG_UNC_STATUS, value);
      if (!value[number])
        $fatal(1, "[%0d] %s: bridge %0d status %08h lacks bit %0d", cycle, what, p, value, number);
      bridge_rd(p, REG_AER_CTL, value);
      check_value($sformatf("%s: bridge %0d first error pointer", what, p), value, number, 32'h1f);
      for (int i = 0; i < 4; i++) begin
        bridge_rd(p, REG_HDR_LOG + i, value);
        if (i < t.dw.size())
          check_value($sformatf("%s: bridge %0d header log dword %0d", what, p, i), value, t.dw[i]);
      end
    endtask

    // Counts of the switch's error messages with one requester ID since the last snapshot
    int unsigned msg_base[3];

    task snapshot_msgs(bit [15:0] rid);
      msg_base[0] = root_msgs(rid, CODE_ERR_COR);
      msg_base[1] = root_msgs(rid, CODE_ERR_NONFATAL);
      msg_base[2] = root_msgs(rid, CODE_ERR_FATAL);
    endtask

    task expect_msgs(string what, bit [15:0] rid, int unsigned cor, int unsigned nonfatal,
                     int unsigned fatal);
      int unsigned seen[3];
      seen[0] = root_msgs(rid, CODE_ERR_COR) - msg_base[0];
      seen[1] = root_msgs(rid, CODE_ERR_NONFATAL) - msg_base[1];
      seen[2] = root_msgs(rid, CODE_ERR_FATAL) - msg_base[2];
      if (seen[0] != cor || seen[1] != nonfatal || seen[2] != fatal)
        $fatal(
            1,
            "[%0d] %s: ERR_COR/NONFATAL/FATAL from %04h seen %0d/%0d/%0d, expected %0d/%0d/%0d",
            cycle,
            what,
            rid,
            seen[0],
            seen[1],
            seen[2],
            cor,
            nonfatal,
            fatal
        );
      snapshot_msgs(rid);
    endtask

    // Reporting controls of bridge p
    task apply_report(int unsigned p, int unsigned number, report_cfg_t c);
      bit [31:0] severity = UNC_SEVERITY_RESET;
      bit [31:0] value;
      severity[number] = c.fatal;
      bridge_wr(p, REG_DEV_CTL, dev_ctl_value({c.ur_en, c.fatal_en, c.nonfatal_en, c.cor_en}));
      bridge_wr(p, REG_COMMAND,
                COMMAND_ENABLES | (32'(c.serr_en) << 8) | (32'(c.parity_resp && p == 0) << 6));
      bridge_rd(p, REG_BRIDGE_CTL, value);
      value[16] = c.parity_resp && p != 0;
      bridge_wr(p, REG_BRIDGE_CTL, value);
      bridge_wr(p, REG_UNC_MASK, 32'(c.masked) << number);
      bridge_wr(p, REG_UNC_SEVERITY, severity);
      bridge_wr(p, REG_COR_MASK, 32'(c.advisory_masked) << 13);
      settle();
    endtask

    // The message the register section calls for, worked out here from the controls
    function void predict_report(inject_e kind, report_cfg_t c, output int unsigned cor,
                                 output int unsigned nonfatal, output int unsigned fatal);
      bit ur = kind inside {INJECT_UR_POSTED, INJECT_UR_READ};
      bit advisory = !c.fatal && (kind inside {INJECT_UR_READ, INJECT_UNEXPECTED, INJECT_POISONED});
      cor = 32'(advisory && !c.advisory_masked && c.cor_en);
      nonfatal = 32'(!advisory && !c.fatal && !c.masked && (c.nonfatal_en || c.serr_en) &&
          (!ur || c.ur_en));
      fatal = 32'(c.fatal && !c.masked && (c.fatal_en || c.serr_en) && (!ur || c.ur_en));
    endfunction

    // Every control of the message bits at their reset values, statuses cleared
    task clear_errors(int unsigned p);
      bridge_wr(p, REG_DEV_CTL, dev_ctl_value(4'h0) | 32'h000f_0000);
      bridge_wr(p, REG_COMMAND, COMMAND_ENABLES | 32'hc900_0000);
      bridge_wr(p, REG_SEC_STATUS, 32'hc900_0000, 4'b1000);
      bridge_wr(p, REG_UNC_STATUS, 32'hffff_ffff);
      bridge_wr(p, REG_COR_STATUS, 32'hffff_ffff);
      bridge_wr(p, REG_UNC_MASK, 32'h0);
      bridge_wr(p, REG_UNC_SEVERITY, UNC_SEVERITY_RESET);
      bridge_wr(p, REG_COR_MASK, 32'h0000_2000);
      settle();
    endtask

    // 4 KB CROSSING
    // Requests crossing a 4 KB boundary at port s, under each reporting setting
    task aer_4k_port(int unsigned s);
      bit [15:0] id = bridge_rid(s);
      bit [31:0] value;
      tb_tlp first;
      tb_tlp t;
      string what = $sformatf("aer_4k port %0d", s);
      snapshot_msgs(id);

      // reporting off: the first one is logged, nothing is sent
      cross_4k(s, 1, first);
      cross_4k(s, 0, t);
      quiet();
      check_aer_log(s, 18, first, what);
      bridge_rd(s, REG_DEV_CTL, value);
      check_value({what, ": Device Status"}, value, 32'h0004_0000, 32'h000f_0000);
      expect_msgs({what, ", reporting off"}, id, 0, 0, 0);

      // Fatal Error Reporting Enable
      bridge_wr(s, REG_UNC_STATUS, 32'h0004_0000);
      bridge_rd(s, REG_UNC_STATUS, value);
      check_value({what, ": status after clearing"}, value, 32'h0, 32'h0004_0000);
      bridge_wr(s, REG_DEV_CTL, dev_ctl_value(4'b0100) | 32'h000f_0000);
      settle();
      cross_4k(s, 0, first);
      quiet();
      check_aer_log(s, 18, first, what);
      expect_msgs({what, ", fatal reporting"}, id, 0, 0, 1);

      // SERR# Enable alone, which also sets Signaled System Error
      bridge_wr(s, REG_UNC_STATUS, 32'h0004_0000);
      bridge_wr(s, REG_DEV_CTL, dev_ctl_value(4'b0000));
      bridge_wr(s, REG_COMMAND, COMMAND_ENABLES | 32'h0000_0100);
      settle();
      cross_4k(s, 1, first);
      quiet();
      check_aer_log(s, 18, first, what);
      bridge_rd(s, REG_COMMAND, value);
      check_value({what, ": Signaled System Error"}, value, 32'h4000_0000, 32'h4000_0000);
      expect_msgs({what, ", SERR# Enable"}, id, 0, 0, 1);

      // masked: status set, no message, the header log keeps the last TLP
      bridge_wr(s, REG_UNC_STATUS, 32'h0004_0000);
      bridge_wr(s, REG_UNC_MASK, 32'h0004_0000);
      bridge_wr(s, REG_DEV_CTL, dev_ctl_value(4'b0100));
      settle();
      cross_4k(s, 1, t);
      quiet();
      check_aer_log(s, 18, first, what);
      expect_msgs({what, ", masked"}, id, 0, 0, 0);

      // severity non-fatal: only the non-fatal enable reports it
      bridge_wr(s, REG_UNC_STATUS, 32'h0004_0000);
      bridge_wr(s, REG_UNC_MASK, 32'h0);
      bridge_wr(s, REG_UNC_SEVERITY, UNC_SEVERITY_RESET & ~32'h0004_0000);
      bridge_wr(s, REG_COMMAND, COMMAND_ENABLES);
      bridge_wr(s, REG_DEV_CTL, dev_ctl_value(4'b0100) | 32'h000f_0000);
      settle();
      cross_4k(s, 0, t);
      quiet();
      expect_msgs({what, ", non-fatal severity, fatal enable"}, id, 0, 0, 0);
      bridge_rd(s, REG_DEV_CTL, value);
      check_value({what, ": Device Status"}, value, 32'h0002_0000, 32'h000f_0000);
      bridge_wr(s, REG_DEV_CTL, dev_ctl_value(4'b0010));
      settle();
      cross_4k(s, 1, t);
      quiet();
      expect_msgs({what, ", non-fatal severity and enable"}, id, 0, 1, 0);

      // traffic still flows through the port
      if (s == 0) begin
        mem_write(0, ROOT_ID, bar0[1] + 64'h3000, 64);
        mem_read(0, root.req, bar0[1] + 64'h3000, 64);
      end else begin
        mem_write(s, agent_rid(s), HOST_LOW + 64'h1_0000 * s + 64'h3000, 64);
        mem_read(s, env.ep[s].req, HOST_LOW + 64'h1_0000 * s + 64'h3000, 64);
      end
      clear_errors(s);
    endtask

    // Enumeration probes empty devices, which leaves UR logged at the upstream bridge
    task clear_all_errors();
      for (int p = 0; p < NUM_PORTS; p++) clear_errors(p);
    endtask

    task test_aer_4k();
      enumerate();
      clear_all_errors();
      for (int s = 0; s < NUM_PORTS; s++) aer_4k_port(s);
    endtask

    // REPORTING ENABLES
    function report_cfg_t report_flip(report_cfg_t c, int unsigned index);
      case (index)
        0: c.cor_en = !c.cor_en;
        1: c.nonfatal_en = !c.nonfatal_en;
        2: c.fatal_en = !c.fatal_en;
        3: c.ur_en = !c.ur_en;
        4: c.serr_en = !c.serr_en;
        5: c.masked = !c.masked;
        6: c.fatal = !c.fatal;
        default: c.advisory_masked = !c.advisory_masked;
      endcase
      return c;
    endfunction

    int unsigned reported[3];  // ERR_COR, ERR_NONFATAL and ERR_FATAL seen in aer_enables

    // One error under one setting: logged, reported as predicted, then cleared bit by bit
    task report_case(inject_e kind, int unsigned s, report_cfg_t c);
      int unsigned number = aer_bit(kind);
      bit [15:0] id = bridge_rid(s);
      int unsigned cor;
      int unsigned nonfatal;
      int unsigned fatal;
      bit [31:0] value;
      bit [31:0] clear;
      tb_tlp t;
      string what = $sformatf("aer_enables %s at port %0d", kind.name(), s);
      c.parity_resp = chance(50);
      apply_report(s, number, c);
      snapshot_msgs(id);
      inject(kind, s, t);
      quiet();
      predict_report(kind, c, cor, nonfatal, fatal);
      expect_msgs(what, id, cor, nonfatal, fatal);
      reported[0] += cor;
      reported[1] += nonfatal;
      reported[2] += fatal;
      if (!c.masked) check_aer_log(s, number, t, what);
      bridge_rd(s, REG_COMMAND, value);
      check_value({what, ": Signaled System Error"}, value,
                  32'((nonfatal + fatal != 0) && c.serr_en) << 30, 32'h4000_0000);
      bridge_rd(s, REG_SEC_STATUS, value);
      bridge_rd(s, REG_COR_STATUS, value);

      // RW1C: a random part of each status is cleared, the rest stays
      bridge_rd(s, REG_UNC_STATUS, value);
      clear = random_dw();
      bridge_wr(s, REG_UNC_STATUS, clear);
      check_rw1c(s, REG_UNC_STATUS, value, clear, what);
      bridge_rd(s, REG_DEV_CTL, value);
      clear = random_dw();
      bridge_wr(s, REG_DEV_CTL, clear, 4'b0100);
      check_rw1c(s, REG_DEV_CTL, value, clear & 32'h000f_0000, what);
      bridge_rd(s, REG_COMMAND, value);
      clear = random_dw();
      bridge_wr(s, REG_COMMAND, clear, 4'b1000);
      check_rw1c(s, REG_COMMAND, value, clear & 32'hc900_0000, what);
      bridge_wr(s, REG_UNC_STATUS, 32'hffff_ffff);
      bridge_wr(s, REG_COR_STATUS, 32'hffff_ffff);
      bridge_wr(s, REG_DEV_CTL, 32'h000f_0000, 4'b0100);
      bridge_wr(s, REG_COMMAND, 32'hc900_0000, 4'b1000);
      bridge_wr(s, REG_SEC_STATUS, 32'hc900_0000, 4'b1000);
    endtask

    // A write of ones clears exactly those status bits
    task check_rw1c(int unsigned p, int unsigned reg_num, bit [31:0] earlier, bit [31:0] clear,
                    string what);
      bit [31:0] value;
      bit [31:0] status_bits = (reg_num == REG_UNC_STATUS) ? UNC_IMPLEMENTED :
          (reg_num == REG_DEV_CTL) ? 32'h000f_0000 : 32'hc900_0000;
      bridge_rd(p, reg_num, value);
      check_value($sformatf("%s: bridge %0d dword %0d after RW1C %08h", what, p, reg_num, clear),
                  value, earlier & ~clear, status_bits);
    endtask

    // Sticky AER fields survive a hot reset and are cleared by rst_ni
    // Later errors keep the first one's pointer and log until its status bit is cleared
    task first_error_check(int unsigned s);
      tb_tlp first;
      tb_tlp masked;
      tb_tlp t;
      string what = $sformatf("aer_enables first error at port %0d", s);
      bridge_wr(s, REG_UNC_MASK, 32'h0010_0000);
      settle();
      inject(INJECT_UR_POSTED, s, masked);
      inject(INJECT_MALFORMED, s, first);
      inject(INJECT_UNEXPECTED, s, t);
      inject(INJECT_POISONED, s, t);
      quiet();
      check_aer_log(s, 18, first, what);

      // clearing another bit changes nothing, clearing the named one frees the log
      bridge_wr(s, REG_UNC_STATUS, 32'h0011_0000);
      inject(INJECT_UNEXPECTED, s, t);
      quiet();
      check_aer_log(s, 18, first, what);
      bridge_wr(s, REG_UNC_STATUS, 32'h0004_0000);
      bridge_wr(s, REG_UNC_MASK, 32'h0);
      settle();
      inject(INJECT_UNEXPECTED, s, first);
      inject(INJECT_UR_POSTED, s, t);
      quiet();
      check_aer_log(s, 16, first, what);
      clear_errors(s);
    endtask

    // Bus numbers of the upstream bridge only, so enumeration logs nothing before the check
    task open_switch_bus();
      cfg_wr(up_target(), 6, {8'h0, 8'hff, SWITCH_BUS, UP_BUS}, 0);
    endtask

    task sticky_check();
      bit [31:0] kept[MAX_PORTS][10];
      bit [31:0] value;
      tb_tlp t;
      for (int s = 0; s < NUM_PORTS; s++) begin
        inject(s == 0 ? INJECT_MALFORMED : INJECT_POISONED, s, t);
        inject(INJECT_UR_POSTED, s, t);
      end
      quiet();
      for (int p = 0; p < NUM_PORTS; p++) begin
        bridge_wr(p, REG_UNC_MASK, random_dw());
        bridge_wr(p, REG_UNC_SEVERITY, random_dw());
        bridge_wr(p, REG_COR_MASK, 32'h0);
        for (int r = 0; r < 10; r++) bridge_rd(p, REG_UNC_STATUS + r, kept[p][r]);
        if (kept[p][0] == 0) $fatal(1, "aer_enables: bridge %0d logged nothing", p);
      end

      // hot reset from upstream
      model.port[0].hot_reset_drive = 1;
      @(tick_neg);
      for (int p = 0; p < NUM_PORTS; p++) forget_port(p);
      model.reset_switch(0);
      wait_cycles(20);
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].reset();
      model.port[0].hot_reset_drive = 0;
      wait_ready();
      open_switch_bus();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int r = 0; r < 10; r++) begin
          bridge_rd(p, REG_UNC_STATUS + r, value);
          check_value($sformatf(
                      "aer_enables: bridge %0d dword %0d after hot reset", p, REG_UNC_STATUS + r),
                      value, kept[p][r]);
        end
        bridge_rd(p, REG_DEV_CTL, value);
        check_value($sformatf("aer_enables: bridge %0d Device Status after hot reset", p), value,
                    32'h0, 32'h000f_0000);
      end

      // core reset
      enumerate();
      settle();
      for (int p = 0; p < NUM_PORTS; p++) forget_port(p);
      reset_dut();
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].reset();
      open_switch_bus();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int r = 0; r < 10; r++) begin
          bridge_rd(p, REG_UNC_STATUS + r, value);
          check_value($sformatf(
                      "aer_enables: bridge %0d dword %0d after rst_ni", p, REG_UNC_STATUS + r),
                      value,
                      (REG_UNC_STATUS + r == REG_UNC_SEVERITY) ? UNC_SEVERITY_RESET :
                      (REG_UNC_STATUS + r == REG_COR_MASK) ? 32'h0000_2000 : 32'h0);
        end
      end
      enumerate();
      settle();
    endtask

    task test_aer_enables();
      inject_e kinds[5] = '{
          INJECT_UR_POSTED,
          INJECT_UR_READ,
          INJECT_MALFORMED,
          INJECT_UNEXPECTED,
          INJECT_POISONED
      };
      int unsigned step = 0;
      reported = '{0, 0, 0};
      enumerate();
      clear_all_errors();
      foreach (kinds[k]) begin
        report_cfg_t on;
        report_cfg_t off;
        bit default_fatal = UNC_SEVERITY_RESET[aer_bit(kinds[k])];
        on  = '{1, 1, 1, 1, 1, 0, default_fatal, 0, 0};
        off = '{0, 0, 0, 0, 0, 1, default_fatal, 1, 0};
        report_case(kinds[k], step++ % NUM_PORTS, on);
        report_case(kinds[k], step++ % NUM_PORTS, off);
        for (int index = 0; index < 8; index++) begin
          report_case(kinds[k], step++ % NUM_PORTS, report_flip(on, index));
          report_case(kinds[k], step++ % NUM_PORTS, report_flip(off, index));
        end
        for (int n = 0; n < 4; n++) begin
          report_cfg_t c;
          c = '{
              chance(50),
              chance(50),
              chance(50),
              chance(50),
              chance(50),
              chance(30),
              chance(50),
              chance(50),
              0
          };
          report_case(kinds[k], rand_range(0, NUM_DSP), c);
        end
      end
      clear_all_errors();
      for (int s = 0; s < NUM_PORTS; s++) first_error_check(s);
      $display("aer_enables: %0d ERR_COR, %0d ERR_NONFATAL, %0d ERR_FATAL received", reported[0],
               reported[1], reported[2]);
      if (reported[0] == 0 || reported[1] == 0 || reported[2] == 0)
        $fatal(1, "aer_enables: some error message was never called for");
      sticky_check();
    endtask

    // ERROR MESSAGES FROM BELOW
    task test_err_fwd();
      bit [ 7:0] codes [3] = '{CODE_ERR_COR, CODE_ERR_NONFATAL, CODE_ERR_FATAL};
      bit [31:0] value;
      enumerate();
      settle();
      for (int n = 0; n < 12 * NUM_DSP; n++) begin
        int unsigned s = (n % NUM_DSP) + 1;
        bit [15:0] rid = agent_rid(s);
        bit [7:0] code = codes[rand_range(0, 2)];
        bit cmd_serr = chance(50);
        bit bctl_serr = chance(50);
        bit forward;
        int unsigned earlier;
        tb_tlp t;
        bridge_wr(s, REG_COMMAND, COMMAND_ENABLES | (32'(cmd_serr) << 8));
        bridge_rd(s, REG_BRIDGE_CTL, value);
        value[17] = bctl_serr;
        bridge_wr(s, REG_BRIDGE_CTL, value);
        settle();
        forward = model.bridge[s].serr_en();
        earlier = root_msgs(rid, code);
        if (chance(25)) t = make_msg(ROUTE_RC, code, rid, 0, 0, '{random_dw()});
        else t = make_msg(ROUTE_RC, code, rid);
        if (chance(20)) t.inject_err = 1;
        model.port[s].send(t);
        quiet();
        if (root_msgs(rid, code) - earlier != 32'(forward))
          $fatal(
              1,
              "[%0d] err_fwd: %02h from port %0d forwarded %0d times, expected %0d",
              cycle,
              code,
              s,
              root_msgs(
                  rid, code
              ) - earlier,
              forward
          );
        bridge_rd(s, REG_SEC_STATUS, value);
        bridge_rd(s, REG_COMMAND, value);
        if (chance(50)) bridge_wr(s, REG_SEC_STATUS, random_dw() & 32'hc900_0000, 4'b1000);
        bridge_rd(s, REG_SEC_STATUS, value);
      end

      // error messages are not routed down, and one from the root is UR
      model.port[0].send(make_msg(ROUTE_RC, CODE_ERR_FATAL, ROOT_ID));
      quiet();
      for (int p = 0; p < NUM_PORTS; p++) begin
        bridge_rd(p, REG_SEC_STATUS, value);
        bridge_rd(p, REG_UNC_STATUS, value);
      end
    endtask

    // ACS
    // Peer traffic from port p to port q under each ACS control of bridge p
    task acs_pair(int unsigned p, int unsigned q);
      tb_requester r = env.ep[p].req;
      bit [31:0] value;
      int unsigned root_foreign = root.req.foreign;
      int unsigned peer_foreign = env.ep[q].req.foreign;
      int unsigned want_root = 0;
      int unsigned want_peer = 0;
      for (int ctl = 0; ctl < 8; ctl++) begin
        bit [63:0] area = bar0[q] + 64'h4_0000 + 64'h1000 * ctl;
        bit [15:0] spoof = {8'hee, 8'(rand_range(0, 255))};
        int unsigned tag;
        bridge_wr(p, REG_ACS, 32'(ctl));
        bridge_wr(p, REG_DEV_CTL, dev_ctl_value(4'(rand_range(0, 15))));
        settle();

        // peer write and read with the port's own ID
        mem_write(p, r.id, area, rand_range(4, MPS_BYTES));
        mem_read(p, r, area, rand_range(4, 256));

        // completions to the peer's requester, with and without RO
        for (int ro = 0; ro < 2; ro++) begin
          tb_tlp c = make_cpl(
              STATUS_SC, r.id, env.ep[q].req.id, 10'(rand_range(0, 1023)), 4, 0, '{random_dw()}
          );
          c.set_attr(1'(ro), 0, 0);
          if (ctl[2] && !ro) want_root++;
          else want_peer++;
          model.port[p].send(c);
        end

        // a spoofed requester ID: validated when source validation is on
        if (ctl[0]) begin
          get_tag(r, tag);
          model.port[p].send(make_mem(0, area, 1, 4'hf, 4'h0, spoof, 10'(tag)));
          expect_status(r, tag, STATUS_CA, "acs_redirect: spoofed read");
        end
        model.port[p].send(make_mem(1, area + 64'h800, 1, 4'hf, 4'h0, spoof, 0, '{random_dw()}));
        quiet();
        if (ctl[0]) check_acs_logged(p);
        bridge_rd(p, REG_SEC_STATUS, value);
        bridge_rd(p, REG_COMMAND, value);
        bridge_rd(p, REG_DEV_CTL, value);
        bridge_wr(p, REG_UNC_STATUS, 32'hffff_ffff);
        bridge_wr(p, REG_SEC_STATUS, 32'hc900_0000, 4'b1000);
        bridge_wr(p, REG_DEV_CTL, 32'h000f_0000, 4'b0100);
      end
      if (root.req.foreign - root_foreign != want_root || env.ep[q].req.foreign - peer_foreign !=
          want_peer)
        $fatal(
            1,
            "[%0d] acs_redirect: completions from port %0d: %0d at the root, %0d at port %0d, expected %0d and %0d",
            cycle,
            p,
            root.req.foreign - root_foreign,
            env.ep[q].req.foreign - peer_foreign,
            q,
            want_root,
            want_peer
        );
      bridge_wr(p, REG_ACS, 32'h0);
      settle();
    endtask

    task check_acs_logged(int unsigned p);
      bit [31:0] value;
      bridge_rd(p, REG_UNC_STATUS, value);
      if (!value[21])
        $fatal(
            1, "[%0d] acs_redirect: bridge %0d status %08h without ACS Violation", cycle, p, value
        );
      for (int r = REG_AER_CTL; r < REG_AER_CTL + 5; r++) bridge_rd(p, r, value);
    endtask

    task test_acs_redirect();
      enumerate();
      settle();
      root.req.foreign_ok = 1;
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].req.foreign_ok = 1;
      acs_pair(1, 2);
      acs_pair(NUM_DSP, 1);

      // every control at once at one port, while its peer keeps the default
      bridge_wr(2, REG_ACS, 32'h7);
      settle();
      mem_write(1, agent_rid(1), bar0[2] + 64'h9_0000, 64);
      mem_write(2, agent_rid(2), bar0[1] + 64'h9_0000, 64);
      mem_read(2, env.ep[2].req, bar0[1] + 64'h9_0000, 64);
      quiet();
      bridge_wr(2, REG_ACS, 32'h0);
      root.req.foreign_ok = 0;
      for (int p = 1; p < NUM_PORTS; p++) env.ep[p].req.foreign_ok = 0;
    endtask

    // INTX
    // The test's own wire state, mapped with the swizzle of the interrupts section
    bit intx_wire[MAX_PORTS][4];

    function bit [3:0] intx_upstream();
      bit [3:0] level = '0;
      for (int p = 1; p < NUM_PORTS; p++)
      for (int x = 0; x < 4; x++) if (intx_wire[p][x]) level[(x+p-1)%4] = 1'b1;
      return level;
    endfunction

    int unsigned intx_assert_base  [4];
    int unsigned intx_deassert_base[4];

    task intx_snapshot();
      for (int u = 0; u < 4; u++) begin
        intx_assert_base[u]   = root_msgs(bridge_rid(0), CODE_ASSERT_INTA + 8'(u));
        intx_deassert_base[u] = root_msgs(bridge_rid(0), CODE_DEASSERT_INTA + 8'(u));
      end
    endtask

    // Upstream messages since the snapshot against the change of the wires
    task intx_expect(bit [3:0] earlier, string what);
      bit [3:0] after = intx_upstream();
      for (int u = 0; u < 4; u++) begin
        int unsigned asserts = root_msgs(
            bridge_rid(0), CODE_ASSERT_INTA + 8'(u)
        ) - intx_assert_base[u];
        int unsigned deasserts = root_msgs(
            bridge_rid(0), CODE_DEASSERT_INTA + 8'(u)
        ) - intx_deassert_base[u];
        if (asserts != 32'(!earlier[u] && after[u]) || deasserts != 32'(earlier[u] && !after[u]))
          $fatal(
              1,
              "[%0d] %s: upstream wire %0d went %0d to %0d with %0d asserts, %0d deasserts",
              cycle,
              what,
              u,
              earlier[u],
              after[u],
              asserts,
              deasserts
          );
      end
      intx_snapshot();
    endtask

    task intx_send(int unsigned p, int unsigned x, bit level);
      model.port[p].send(
          make_msg(
          ROUTE_LOCAL, (level ? CODE_ASSERT_INTA : CODE_DEASSERT_INTA) + 8'(x), agent_rid(p)));
      intx_wire[p][x] = level;
    endtask

    // One change, drained before the next, so the model sees the switch's order
    task intx_step(int unsigned p, int unsigned x, bit level, string what);
      bit [3:0] earlier = intx_upstream();
      intx_send(p, x, level);
      quiet();
      intx_expect(earlier, what);
    endtask

    task test_intx_multi();
      bit [3:0] earlier;
      int unsigned wire_letter;
      enumerate();
      settle();
      for (int p = 0; p < MAX_PORTS; p++) for (int x = 0; x < 4; x++) intx_wire[p][x] = 0;
      intx_snapshot();

      // every port onto one upstream wire, released in a different order
      for (int u = 0; u < 4; u++) begin
        int unsigned order[$];
        for (int p = 1; p < NUM_PORTS; p++) order.push_back(p);
        order.shuffle();
        foreach (order[i]) intx_step(order[i], (u + 9 - order[i]) % 4, 1, "intx_multi shared");
        intx_step(order[0], (u + 9 - order[0]) % 4, 1, "intx_multi repeated assert");
        order.shuffle();
        foreach (order[i]) intx_step(order[i], (u + 9 - order[i]) % 4, 0, "intx_multi shared");
        intx_step(order[0], (u + 9 - order[0]) % 4, 0, "intx_multi repeated deassert");
      end

      // ports on different upstream wires at once, one wire letter for all
      wire_letter = rand_range(0, 3);
      earlier = intx_upstream();
      for (int p = 1; p < NUM_PORTS && p <= 4; p++) begin
        intx_send(p, wire_letter, 1);
        mem_write(p, agent_rid(p), HOST_LOW + 64'h1_0000 * p, rand_range(4, MPS_BYTES));
      end
      quiet();
      intx_expect(earlier, "intx_multi distinct");
      earlier = intx_upstream();
      for (int p = 1; p < NUM_PORTS && p <= 4; p++) intx_send(p, wire_letter, 0);
      quiet();
      intx_expect(earlier, "intx_multi distinct");

      // random changes one at a time
      for (int n = 0; n < 40; n++)
        intx_step(rand_range(1, NUM_DSP), rand_range(0, 3), chance(50), "intx_multi random");
      for (int p = 1; p < NUM_PORTS; p++)
        for (int x = 0; x < 4; x++) if (intx_wire[p][x]) intx_step(p, x, 0, "intx_multi release");
    endtask

    // A port reset releases the port's wires behind its posted writes to port 0
    task test_intx_reset();
      int unsigned p = 2;
      int unsigned other = 1;
      bit [3:0] earlier;
      enumerate();
      settle();
      for (int q = 0; q < MAX_PORTS; q++) for (int x = 0; x < 4; x++) intx_wire[q][x] = 0;
      intx_snapshot();
      for (int round = 0; round < 2; round++) begin
        // round 1: another port holds the same upstream wire, so nothing is sent
        intx_step(p, 0, 1, "intx_reset assert");
        intx_step(p, 2, 1, "intx_reset assert");
        if (round == 1) intx_step(other, (p - other) % 4, 1, "intx_reset other port");
        earlier = intx_upstream();

        // writes held at port 0 by its partner, then the link drops
        model.port[0].hold_until = cycle + 400;
        for (int w = 0; w < 6; w++)
        mem_write(p, agent_rid(p), HOST_LOW + 64'h1_0000 * p + 64'h400 * w, MPS_BYTES);
        while (!model.port[p].idle()) @(tick);
        wait_cycles(rand_range(0, 10));
        model.port[p].link_enable = 0;
        @(tick_neg);
        forget_port(p);
        for (int x = 0; x < 4; x++) intx_wire[p][x] = 0;
        wait_cycles(30);
        env.ep[p].reset();
        model.port[p].link_enable = 1;
        while (!port_ready(p)) @(tick);
        quiet();
        intx_expect(earlier, "intx_reset port reset");
        enumerate();
        settle();
      end
      intx_step(other, (p - other) % 4, 0, "intx_reset release");
    endtask

    // MSI
    // Link of port p down and up again, a Data Link Layer State Changed event each way
    task toggle_link(int unsigned p);
      model.port[p].link_enable = 0;
      @(tick_neg);
      forget_port(p);
      wait_cycles(rand_range(20, 40));
      env.ep[p].reset();
      model.port[p].link_enable = 1;
      while (!port_ready(p)) @(tick);
      quiet();
    endtask

    function bit [31:0] msi_payload(bit [15:0] data);
      return {data[7:0], data[15:8], 16'h0};
    endfunction

    task msi_case(int unsigned p, bit [63:0] addr, bit [15:0] data, string what);
      bit [31:0] value;
      longint unsigned msis = model.msis;
      bit [7:0] fill = 8'(~data[7:0]);
      // a known pattern where the MSI lands, so the write is seen in the root's memory
      for (int b = 0; b < 4; b++) root.mem.bytes[addr+b] = fill;
      toggle_link(p);
      bridge_rd(p, REG_SLOT_CTL, value);
      bridge_rd(p, REG_MSI_CTL, value);
      if (model.msis != msis) begin
        bit [31:0] seen = root.mem.read_dw(addr);
        check_value({what, ": MSI data at the root"}, seen, msi_payload(data));
      end else if (root.mem.read_byte(addr) != fill) begin
        $fatal(1, "[%0d] %s: memory at %0h written without an MSI predicted", cycle, what, addr);
      end
    endtask

    task test_msi();
      bit [31:0] value;
      longint unsigned start = model.msis;
      enumerate();
      settle();
      for (int p = 1; p < NUM_PORTS; p++) begin
        bit [63:0] addr = HOST_LOW + 64'h80_0000 + 64'h100 * p;
        bit [15:0] data = 16'(random_dw());
        string what = $sformatf("msi bridge %0d", p);
        if (p % 2 == 0) addr = HOST_HIGH + 64'h80_0000 + 64'h100 * p;
        bridge_wr(p, REG_MSI_ADDR, addr[31:0]);
        bridge_wr(p, REG_MSI_UPPER, addr[63:32]);
        bridge_wr(p, REG_MSI_DATA, {16'(random_dw()), data});
        bridge_wr(p, REG_SLOT_CTL, 32'h0100_0000);
        bridge_wr(p, REG_SLOT_CTL, 32'h0000_1020);
        bridge_wr(p, REG_MSI_CTL, 32'h0001_0000, 4'b0100);
        quiet();
        for (int r = 16; r < 37; r++) bridge_rd(p, r, value);

        // enabled: an MSI for the change, merged across down and up
        msi_case(p, addr, data, what);
        bridge_wr(p, REG_SLOT_CTL, 32'h0100_1020);
        quiet();
        msi_case(p, addr, data, what);

        // each condition off in turn
        for (int off = 0; off < 5; off++) begin
          bridge_wr(p, REG_SLOT_CTL, 32'h0100_1020);
          case (off)
            0: bridge_wr(p, REG_MSI_CTL, 32'h0000_0000, 4'b0100);
            1: bridge_wr(p, REG_COMMAND, COMMAND_ENABLES & ~32'h4);
            2: bridge_wr(p, 17, 32'h0000_0003);
            3: bridge_wr(p, REG_SLOT_CTL, 32'h0000_1000);
            default: bridge_wr(p, REG_SLOT_CTL, 32'h0000_0020);
          endcase
          quiet();
          msi_case(p, addr, data, $sformatf("%s, condition %0d off", what, off));

          // the condition back on with the event pending sends the MSI then
          case (off)
            0: bridge_wr(p, REG_MSI_CTL, 32'h0001_0000, 4'b0100);
            1: bridge_wr(p, REG_COMMAND, COMMAND_ENABLES);
            2: bridge_wr(p, 17, 32'h0000_0000);
            default: bridge_wr(p, REG_SLOT_CTL, 32'h0000_1020);
          endcase
          quiet();
          bridge_rd(p, REG_SLOT_CTL, value);
        end
        bridge_wr(p, REG_MSI_CTL, 32'h0000_0000, 4'b0100);
        bridge_wr(p, REG_SLOT_CTL, 32'h0100_0000);
        enumerate();
        settle();
      end

      // two link events and five enables returned per bridge, one MSI each
      $display("msi: %0d MSIs predicted", model.msis - start);
      if (model.msis - start != 7 * NUM_DSP)
        $fatal(
            1, "msi: %0d MSIs predicted, the test calls for %0d", model.msis - start, 7 * NUM_DSP
        );

      // the upstream bridge sends none
      bridge_wr(0, REG_MSI_ADDR, HOST_LOW[31:0] + 32'h80_0000);
      bridge_wr(0, REG_MSI_DATA, random_dw());
      bridge_wr(0, REG_SLOT_CTL, 32'h0100_1020);
      bridge_wr(0, REG_MSI_CTL, 32'h0001_0000, 4'b0100);
      quiet();
      for (int r = 16; r < 37; r++) bridge_rd(0, r, value);
      mem_write(1, agent_rid(1), HOST_LOW + 64'h40, 16);
      mem_read(0, root.req, bar0[1] + 64'h40, 16);
    endtask

    // MERGED ERROR MESSAGES
    // Errors of one kind at one bridge while port 0 has no credits give one message
    task test_err_merge();
      int unsigned fatal_base[MAX_PORTS];
      int unsigned nonfatal_base[MAX_PORTS];
      enumerate();
      clear_all_errors();
      for (int round = 0; round < 3; round++) begin
        int unsigned count = rand_range(2, 4);
        tb_tlp t;
        for (int s = 0; s < NUM_PORTS; s++) begin
          bridge_wr(s, REG_DEV_CTL, dev_ctl_value(4'b1110));
          fatal_base[s] = root_msgs(bridge_rid(s), CODE_ERR_FATAL);
          nonfatal_base[s] = root_msgs(bridge_rid(s), CODE_ERR_NONFATAL);
        end
        settle();

        // port 0's partner keeps its credits, so its posted credits run out
        model.port[0].hold_until = cycle + 1500;
        for (int w = 0; w < 8; w++)
        mem_write(1, agent_rid(1), HOST_LOW + 64'h1_0000 + 64'h100 * w, 64);
        wait_cycles(200);
        for (int k = 0; k < count; k++) begin
          for (int s = 0; s < NUM_PORTS; s++) begin
            inject(INJECT_MALFORMED, s, t);
            inject(INJECT_UR_POSTED, s, t);
          end
        end
        quiet();
        for (int s = 0; s < NUM_PORTS; s++) begin
          int unsigned fatal = root_msgs(bridge_rid(s), CODE_ERR_FATAL) - fatal_base[s];
          int unsigned nonfatal = root_msgs(bridge_rid(s), CODE_ERR_NONFATAL) - nonfatal_base[s];
          if (fatal != 1 || nonfatal != 1)
            $fatal(
                1,
                "[%0d] err_merge: bridge %0d sent %0d ERR_FATAL and %0d ERR_NONFATAL for %0d of each",
                cycle,
                s,
                fatal,
                nonfatal,
                count
            );
        end
        clear_all_errors();
      end
    endtask

    // Changes of one wire while port 0 has no posted credits: the last level gets through
    task test_intx_burst();
      enumerate();
      settle();
      for (int p = 0; p < MAX_PORTS; p++) for (int x = 0; x < 4; x++) intx_wire[p][x] = 0;
      for (int round = 0; round < 12; round++) begin
        int unsigned x = round % 4;
        int unsigned changes = rand_range(1, 5);
        int unsigned mark;
        bit start_level = intx_wire[1][x];
        bit level = start_level;
        int unsigned sent = 0;

        // port 0's partner keeps its credits until the changes are all in
        model.port[0].hold_until = cycle + 800;
        for (int w = 0; w < 6; w++)
        mem_write(2, agent_rid(2), HOST_LOW + 64'h2_0000 + 64'h100 * w, 64);
        wait_cycles(150);
        mark = root.msg_order.size();
        for (int k = 0; k < changes; k++) begin
          intx_send(1, x, !intx_wire[1][x]);
          wait_cycles(rand_range(0, 8));
        end
        // messages the model may or may not see must leave before the drain forgets them
        while (cycle < model.port[0].hold_until + 200) @(tick);
        quiet();

        // alternating levels, at most two, ending at the wire's level
        for (int i = mark; i < root.msg_order.size(); i++) begin
          bit [23:0] key = root.msg_order[i];
          bit [7:0] code = key[7:0];
          bit upstream_id = key[23:8] == bridge_rid(0);
          if (!upstream_id || code < CODE_ASSERT_INTA || code > CODE_DEASSERT_INTA + 3) continue;
          if (code[1:0] != 2'(x))
            $fatal(
                1,
                "[%0d] intx_burst: wire %0d changed while only wire %0d was driven",
                cycle,
                code[1:0],
                x
            );
          if ((code < CODE_DEASSERT_INTA) == level)
            $fatal(1, "[%0d] intx_burst: wire %0d sent %02h at level %0d", cycle, x, code, level);
          level = (code < CODE_DEASSERT_INTA);
          sent++;
        end
        $display("intx_burst: wire %0d, %0d changes from level %0d, %0d messages", x, changes,
                 start_level, sent);
        if (level != intx_wire[1][x] || sent > 2)
          $fatal(
              1,
              "[%0d] intx_burst: %0d changes of wire %0d gave %0d messages ending at %0d",
              cycle,
              changes,
              x,
              sent,
              level
          );
      end
      intx_snapshot();
      for (int x = 0; x < 4; x++) if (intx_wire[1][x]) intx_step(1, x, 0, "intx_burst release");
    endtask

    // REGISTER HEADER
    // Values typed from the register section, one entry per macro of the header
    int unsigned header_expect[string];

    function void want(string name, int unsigned value);
      if (header_expect.exists(name)) $fatal(1, "regs_header: %s expected twice", name);
      header_expect[name] = value;
    endfunction

    function void want_bit(string name, int unsigned number);
      want(name, 32'h1 << number);
    endfunction

    function void want_field(string name, int unsigned low, int unsigned high);
      want({name, "_SHIFT"}, low);
      want({name, "_MASK"}, ((33'h1 << (high + 1)) - (33'h1 << low)));
    endfunction

    function void header_table();
      // identity and Type 1 header
      want("TLS_VENDOR_ID", 'h1d0f);
      want("TLS_DEVICE_ID", 'h7e50);
      want("TLS_CLASS_CODE", 'h060400);
      want("TLS_ID", 'h000);
      want_field("TLS_ID_VENDOR", 0, 15);
      want_field("TLS_ID_DEVICE", 16, 31);
      want("TLS_CMD", 'h004);
      want_bit("TLS_CMD_IO_EN", 0);
      want_bit("TLS_CMD_MEM_EN", 1);
      want_bit("TLS_CMD_BUS_MASTER", 2);
      want_bit("TLS_CMD_PARITY_RESP", 6);
      want_bit("TLS_CMD_SERR_EN", 8);
      want_bit("TLS_CMD_INTX_DISABLE", 10);
      want_bit("TLS_STS_INTX", 19);
      want_bit("TLS_STS_CAP_LIST", 20);
      want_bit("TLS_STS_MASTER_PARITY", 24);
      want_bit("TLS_STS_SIG_TARGET_ABORT", 27);
      want_bit("TLS_STS_RCV_TARGET_ABORT", 28);
      want_bit("TLS_STS_RCV_MASTER_ABORT", 29);
      want_bit("TLS_STS_SIG_SYSTEM_ERROR", 30);
      want_bit("TLS_STS_DET_PARITY", 31);
      want("TLS_CLASS", 'h008);
      want_field("TLS_CLASS_REVISION", 0, 7);
      want_field("TLS_CLASS_CODE", 8, 31);
      want("TLS_HDR", 'h00c);
      want_field("TLS_HDR_CACHE_LINE", 0, 7);
      want_field("TLS_HDR_LATENCY", 8, 15);
      want_field("TLS_HDR_LAYOUT", 16, 22);
      want_bit("TLS_HDR_MULTI_FUNCTION", 23);
      want_field("TLS_HDR_BIST", 24, 31);
      want("TLS_BAR0", 'h010);
      want("TLS_BAR1", 'h014);
      want("TLS_BUS", 'h018);
      want_field("TLS_BUS_PRIMARY", 0, 7);
      want_field("TLS_BUS_SECONDARY", 8, 15);
      want_field("TLS_BUS_SUBORDINATE", 16, 23);
      want_field("TLS_BUS_SEC_LATENCY", 24, 31);
      want("TLS_IO", 'h01c);
      want_field("TLS_IO_BASE_CAP", 0, 3);
      want_field("TLS_IO_BASE", 4, 7);
      want_field("TLS_IO_LIMIT_CAP", 8, 11);
      want_field("TLS_IO_LIMIT", 12, 15);
      want("TLS_IO_CAP_32BIT", 'h1);
      want_bit("TLS_SEC_STS_MASTER_PARITY", 24);
      want_bit("TLS_SEC_STS_SIG_TARGET_ABORT", 27);
      want_bit("TLS_SEC_STS_RCV_TARGET_ABORT", 28);
      want_bit("TLS_SEC_STS_RCV_MASTER_ABORT", 29);
      want_bit("TLS_SEC_STS_RCV_SYSTEM_ERROR", 30);
      want_bit("TLS_SEC_STS_DET_PARITY", 31);
      want("TLS_MEM", 'h020);
      want_field("TLS_MEM_BASE", 4, 15);
      want_field("TLS_MEM_LIMIT", 20, 31);
      want("TLS_PREF", 'h024);
      want_field("TLS_PREF_BASE_CAP", 0, 3);
      want_field("TLS_PREF_BASE", 4, 15);
      want_field("TLS_PREF_LIMIT_CAP", 16, 19);
      want_field("TLS_PREF_LIMIT", 20, 31);
      want("TLS_PREF_CAP_64BIT", 'h1);
      want("TLS_PREF_BASE_UPPER", 'h028);
      want("TLS_PREF_LIMIT_UPPER", 'h02c);
      want("TLS_IO_UPPER", 'h030);
      want_field("TLS_IO_UPPER_BASE", 0, 15);
      want_field("TLS_IO_UPPER_LIMIT", 16, 31);
      want("TLS_CAP_PTR", 'h034);
      want("TLS_CAP_PTR_MASK", 'h0000_00ff);
      want("TLS_ROM_BASE", 'h038);
      want("TLS_INTR", 'h03c);
      want_field("TLS_INTR_LINE", 0, 7);
      want_field("TLS_INTR_PIN", 8, 15);
      want_bit("TLS_BCTL_PARITY_RESP", 16);
      want_bit("TLS_BCTL_SERR_EN", 17);
      want_bit("TLS_BCTL_SEC_BUS_RESET", 22);
      want("TLS_MEM_WINDOW_BITS", 20);
      want("TLS_IO_WINDOW_BITS", 12);

      // capability headers and Power Management
      want_field("TLS_CAP_ID", 0, 7);
      want_field("TLS_CAP_NEXT", 8, 15);
      want_field("TLS_EXT_CAP_ID", 0, 15);
      want_field("TLS_EXT_CAP_VERSION", 16, 19);
      want_field("TLS_EXT_CAP_NEXT", 20, 31);
      want("TLS_PM_CAP", 'h040);
      want("TLS_PM_CAP_ID", 'h01);
      want_field("TLS_PM_CAP_VERSION", 16, 18);
      want("TLS_PM_CSR", 'h044);
      want_field("TLS_PM_CSR_POWER_STATE", 0, 1);
      want("TLS_PM_CSR_D0", 0);
      want("TLS_PM_CSR_D3HOT", 3);
      want_bit("TLS_PM_CSR_NO_SOFT_RESET", 3);
      want_bit("TLS_PM_CSR_PME_EN", 8);
      want_field("TLS_PM_CSR_DATA_SELECT", 9, 12);
      want_field("TLS_PM_CSR_DATA_SCALE", 13, 14);
      want_bit("TLS_PM_CSR_PME_STATUS", 15);
      want_field("TLS_PM_DATA", 24, 31);

      // PCI Express capability
      want("TLS_EXP_CAP", 'h048);
      want("TLS_EXP_CAP_ID", 'h10);
      want_field("TLS_EXP_CAP_VERSION", 16, 19);
      want_field("TLS_EXP_CAP_TYPE", 20, 23);
      want("TLS_EXP_TYPE_UPSTREAM", 'h5);
      want("TLS_EXP_TYPE_DOWNSTREAM", 'h6);
      want_bit("TLS_EXP_CAP_SLOT", 24);
      want_field("TLS_EXP_CAP_INT_MSG", 25, 29);
      want("TLS_DEV_CAP", 'h04c);
      want_field("TLS_DEV_CAP_MPS", 0, 2);
      want_field("TLS_DEV_CAP_PHANTOM", 3, 4);
      want_bit("TLS_DEV_CAP_EXT_TAG", 5);
      want_field("TLS_DEV_CAP_L0S_LATENCY", 6, 8);
      want_field("TLS_DEV_CAP_L1_LATENCY", 9, 11);
      want_bit("TLS_DEV_CAP_RBER", 15);
      want_field("TLS_DEV_CAP_SLOT_POWER", 18, 27);
      want_bit("TLS_DEV_CAP_FLR", 28);
      want("TLS_DEV_CTL", 'h050);
      want_bit("TLS_DEV_CTL_COR_EN", 0);
      want_bit("TLS_DEV_CTL_NONFATAL_EN", 1);
      want_bit("TLS_DEV_CTL_FATAL_EN", 2);
      want_bit("TLS_DEV_CTL_UR_EN", 3);
      want_bit("TLS_DEV_CTL_RELAXED_ORDER", 4);
      want_field("TLS_DEV_CTL_MPS", 5, 7);
      want_bit("TLS_DEV_CTL_EXT_TAG", 8);
      want_bit("TLS_DEV_CTL_PHANTOM", 9);
      want_bit("TLS_DEV_CTL_AUX_POWER", 10);
      want_bit("TLS_DEV_CTL_NO_SNOOP", 11);
      want_field("TLS_DEV_CTL_MRRS", 12, 14);
      want_bit("TLS_DEV_CTL_BRIDGE_RETRY", 15);
      want_bit("TLS_DEV_STS_COR", 16);
      want_bit("TLS_DEV_STS_NONFATAL", 17);
      want_bit("TLS_DEV_STS_FATAL", 18);
      want_bit("TLS_DEV_STS_UR", 19);
      want_bit("TLS_DEV_STS_AUX_POWER", 20);
      want_bit("TLS_DEV_STS_PENDING", 21);
      want("TLS_LINK_CAP", 'h054);
      want_field("TLS_LINK_CAP_SPEED", 0, 3);
      want_field("TLS_LINK_CAP_WIDTH", 4, 9);
      want_field("TLS_LINK_CAP_ASPM", 10, 11);
      want_field("TLS_LINK_CAP_L0S_EXIT", 12, 14);
      want_field("TLS_LINK_CAP_L1_EXIT", 15, 17);
      want_bit("TLS_LINK_CAP_CLOCK_PM", 18);
      want_bit("TLS_LINK_CAP_SURPRISE_DOWN", 19);
      want_bit("TLS_LINK_CAP_DLL_ACTIVE", 20);
      want_bit("TLS_LINK_CAP_BW_NOTIFY", 21);
      want_bit("TLS_LINK_CAP_ASPM_COMPLIANCE", 22);
      want_field("TLS_LINK_CAP_PORT", 24, 31);
      want("TLS_LINK_SPEED_16G", 'h4);
      want("TLS_LINK_CTL", 'h058);
      want_field("TLS_LINK_CTL_ASPM", 0, 1);
      want_bit("TLS_LINK_CTL_ASPM_L0S", 0);
      want_bit("TLS_LINK_CTL_ASPM_L1", 1);
      want_bit("TLS_LINK_CTL_COMMON_CLOCK", 6);
      want_bit("TLS_LINK_CTL_EXT_SYNCH", 7);
      want_field("TLS_LINK_STS_SPEED", 16, 19);
      want_field("TLS_LINK_STS_WIDTH", 20, 25);
      want_bit("TLS_LINK_STS_TRAINING", 27);
      want_bit("TLS_LINK_STS_DLL_ACTIVE", 29);
      want("TLS_SLOT_CAP", 'h05c);
      want("TLS_SLOT_CTL", 'h060);
      want("TLS_ROOT_CTL", 'h064);
      want("TLS_ROOT_STS", 'h068);
      want("TLS_DEV_CAP2", 'h06c);
      want("TLS_DEV_CTL2", 'h070);
      want("TLS_LINK_CAP2", 'h074);
      want_field("TLS_LINK_CAP2_SPEEDS", 1, 7);
      want_bit("TLS_LINK_CAP2_CROSSLINK", 8);
      want("TLS_LINK_CTL2", 'h078);
      want_field("TLS_LINK_CTL2_TARGET_SPEED", 0, 3);
      want("TLS_SLOT_CAP2", 'h07c);
      want("TLS_SLOT_CTL2", 'h080);

      // MSI
      want("TLS_MSI_CTL", 'h084);
      want("TLS_MSI_CAP_ID", 'h05);
      want_bit("TLS_MSI_CTL_EN", 16);
      want_field("TLS_MSI_CTL_MMC", 17, 19);
      want_field("TLS_MSI_CTL_MME", 20, 22);
      want_bit("TLS_MSI_CTL_64BIT", 23);
      want("TLS_MSI_ADDR", 'h088);
      want("TLS_MSI_ADDR_MASK", 'hffff_fffc);
      want("TLS_MSI_ADDR_UPPER", 'h08c);
      want("TLS_MSI_DATA", 'h090);
      want("TLS_MSI_DATA_MASK", 'h0000_ffff);

      // AER
      want("TLS_AER_HDR", 'h100);
      want("TLS_AER_CAP_ID", 'h0001);
      want("TLS_AER_UNC_STATUS", 'h104);
      want("TLS_AER_UNC_MASK", 'h108);
      want("TLS_AER_UNC_SEVERITY", 'h10c);
      want_bit("TLS_AER_UNC_POISONED", 12);
      want_bit("TLS_AER_UNC_COMPLETER_ABORT", 15);
      want_bit("TLS_AER_UNC_UNEXPECTED_CPL", 16);
      want_bit("TLS_AER_UNC_RECEIVER_OVERFLOW", 17);
      want_bit("TLS_AER_UNC_MALFORMED", 18);
      want_bit("TLS_AER_UNC_UNSUPPORTED", 20);
      want_bit("TLS_AER_UNC_ACS", 21);
      want("TLS_AER_UNC_IMPLEMENTED",
           (1 << 12) | (1 << 15) | (1 << 16) | (1 << 17) | (1 << 18) | (1 << 20) | (1 << 21));
      want("TLS_AER_UNC_SEVERITY_RESET", (1 << 17) | (1 << 18));
      want("TLS_AER_COR_STATUS", 'h110);
      want("TLS_AER_COR_MASK", 'h114);
      want_bit("TLS_AER_COR_ADVISORY", 13);
      want("TLS_AER_CTL", 'h118);
      want_field("TLS_AER_CTL_FIRST_ERROR", 0, 4);
      for (int i = 0; i < 4; i++) begin
        want($sformatf("TLS_AER_HDR_LOG%0d", i), 'h11c + 4 * i);
        want($sformatf("TLS_AER_HDR_LOG(%0d)", i), 'h11c + 4 * i);
      end

      // vendor-specific capability
      want("TLS_VSEC_HDR", 'h140);
      want("TLS_VSEC_CAP_ID", 'h000b);
      want("TLS_VSEC_ID", 'h144);
      want_field("TLS_VSEC_ID_ID", 0, 15);
      want_field("TLS_VSEC_ID_REV", 16, 19);
      want_field("TLS_VSEC_ID_LENGTH", 20, 31);
      want("TLS_VSEC_ID_VALUE", 'h0001);
      want("TLS_VSEC_LENGTH", 'h024);
      want("TLS_VSEC_PM_POLICY", 'h148);
      want_field("TLS_VSEC_PM_L0S_ENTRY", 0, 7);
      want_field("TLS_VSEC_PM_L1_ENTRY", 8, 15);
      want_field("TLS_VSEC_PM_HYSTERESIS", 16, 23);
      want_bit("TLS_VSEC_PM_CLOCK_GATE_EN", 24);
      want("TLS_VSEC_ARB_LOW", 'h14c);
      want("TLS_VSEC_ARB_HIGH", 'h150);
      want("TLS_VSEC_ARB_PER_WORD", 8);
      want("TLS_VSEC_ARB_OFFSET(0)", 'h14c);
      want("TLS_VSEC_ARB_OFFSET(7)", 'h14c);
      want("TLS_VSEC_ARB_OFFSET(8)", 'h150);
      want("TLS_VSEC_ARB_SHIFT(0)", 0);
      want("TLS_VSEC_ARB_SHIFT(3)", 12);
      want("TLS_VSEC_ARB_SHIFT(7)", 28);
      want("TLS_VSEC_ARB_SHIFT(8)", 0);
      want("TLS_VSEC_ARB_MASK(0)", 'h0000_000f);
      want("TLS_VSEC_ARB_MASK(5)", 'h00f0_0000);
      want("TLS_VSEC_ARB_MASK(8)", 'h0000_000f);
      want("TLS_VSEC_ACS", 'h154);
      want_bit("TLS_VSEC_ACS_SRC_VALID", 0);
      want_bit("TLS_VSEC_ACS_REQ_REDIRECT", 1);
      want_bit("TLS_VSEC_ACS_CPL_REDIRECT", 2);
      want("TLS_VSEC_CREDIT_P", 'h158);
      want("TLS_VSEC_CREDIT_NP", 'h15c);
      want("TLS_VSEC_CREDIT_CPL", 'h160);
      want_field("TLS_VSEC_CREDIT_HDR", 0, 7);
      want_field("TLS_VSEC_CREDIT_DATA", 8, 19);

      // field helpers
      want("TLS_GET(TLS_BUS_SUBORDINATE, 0x12ABCDEFu)", 'hab);
      want("TLS_SET(TLS_PM_CSR_POWER_STATE, 7u)", 'h3);
      want("TLS_SET(TLS_LINK_CAP_PORT, 3u)", 'h0300_0000);
    endfunction

    // Every macro the header check program lists agrees with the register section
    task test_regs_header();
      int unsigned count = tb_regs_count();
      int unsigned wrong = 0;
      bit used[string];
      header_table();
      for (int i = 0; i < count; i++) begin
        string name = tb_regs_name(i);
        int unsigned value = tb_regs_value(i);
        if (!header_expect.exists(name)) begin
          $display("regs_header: %s = %08h has no value from the register section", name, value);
          wrong++;
        end else if (header_expect[name] != value) begin
          $display("regs_header: %s = %08h, the register section gives %08h", name, value,
                   header_expect[name]);
          wrong++;
        end
        used[name] = 1;
      end
      foreach (header_expect[name]) begin
        if (!used.exists(name)) begin
          $display("regs_header: %s has no entry in the list of header macros", name);
          wrong++;
        end
      end
      $display("regs_header: %0d macros compared, %0d disagree", count, wrong);
      if (wrong != 0 || count == 0) $fatal(1, "regs_header: the register header disagrees");
    endtask

    // FAILED TLPS THAT NO EGRESS HAS OFFERED
    // Partner credits chosen before the links train
    function void errors_pre_reset();
      case (test_name)
        "fail_np_head", "overflow_np": model.port[1].set_partner_credits(16, 256, 1, 8, 16, 256);
        "fail_len_early", "fail_bcast_early": begin
          for (int p = 1; p < NUM_PORTS; p++)
          model.port[p].set_partner_credits(2, 2 * MPS_BYTES / 16, 8, 8, 16, 256);
        end
        "overflow_p", "overflow_pme":
        model.port[1].set_partner_credits(1, MPS_BYTES / 16, 8, 8, 16, 256);
        "msi_staged": model.port[0].set_partner_credits(4, 64, 4, 4, 8, 128);
        "reset_poison_np": model.port[1].set_partner_credits(16, 256, 1, 8, 16, 256);
        default: ;
      endcase
    endfunction

    // AtomicOp CAS with 64-bit operands and a digest, nine dwords and one data credit
    function tb_tlp make_cas_digest(bit [63:0] addr, bit [15:0] rid, bit [9:0] tag_bits);
      tb_tlp t = new();
      t.dw.push_back(make_dw0(3'b011, 5'b01110, tag_bits, 4));
      t.dw.push_back({rid, tag_bits[7:0], 4'hf, 4'hf});
      t.dw.push_back(addr[63:32]);
      t.dw.push_back({addr[31:4], 4'b0000});
      for (int k = 0; k < 4; k++) t.dw.push_back(random_dw());
      t.add_digest(random_dw());
      return t;
    endfunction

    function int unsigned pending_posted(int unsigned p);
      int unsigned n = 0;
      foreach (model.pend[p][i]) if (model.pend[p][i].cls == TB_P && !model.pend[p][i].optional) n++;
      return n;
    endfunction

    // Credits of one type that port p's sender may still use
    function int unsigned avail_hdr(int unsigned p, int unsigned cls);
      tb_port_ctl c = model.port[p];
      return (c.sw_alloc_hdr[cls] - c.sw_cons_hdr[cls]) & 8'hff;
    endfunction

    function int unsigned avail_data(int unsigned p, int unsigned cls);
      tb_port_ctl c = model.port[p];
      return (c.sw_alloc_data[cls] - c.sw_cons_data[cls]) & 12'hfff;
    endfunction

    // Port p's receive takes everything queued at its sender within the limit
    task wait_received(int unsigned p, string what, int unsigned limit = 4000);
      int unsigned waited = 0;
      while (model.port[p].send_q.size() != 0 || model.port[p].rx_busy) begin
        if (waited++ > limit)
          $fatal(1, "[%0d] %s: port %0d receive stalled with %0d TLPs unsent", cycle, what, p,
                 model.port[p].send_q.size());
        @(tick);
      end
    endtask

    // The advertised credits in the vendor-specific capability agree with the InitFC values
    task check_credit_status(int unsigned p, string what);
      bit [31:0] value;
      for (int k = 0; k < 3; k++) begin
        bridge_rd(p, 86 + k, value);
        check_value($sformatf("%s: bridge %0d credit status of type %0d", what, p, k), value,
                    {12'h0, 12'(model.port[p].sw_init_data[k]), 8'(model.port[p].sw_init_hdr[k])});
      end
    endtask

    // Posted writes of port 0's partner's posted credits at every port in ports, which keep
    // them, so nothing posted can start there
    task plug_posted(bit [MAX_PORTS-1:0] ports);
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (!ports[p]) continue;
        hold_credit_returns(p, 1);
        for (int k = 0; k < 2; k++) mem_write(0, ROOT_ID, bar0[p] + 64'h100 * k, MPS_BYTES);
      end
      wait_received(0, "plug");
      wait_cycles(200);
      for (int p = 1; p < NUM_PORTS; p++)
      if (ports[p] && pending_posted(p) != 0)
        $fatal(1, "[%0d] plug: port %0d still holds the writes that take its credits", cycle, p);
    endtask

    // A non-posted head blocked at port 1 by its partner's withheld credit, then AtomicOps to
    // that port from port 0 that end with the RX error flag, ten of them, among posted writes
    // to every downstream port. The writes must arrive past the blocked head, and each replay,
    // held by the DLL until the head is released, completes exactly once.
    task test_fail_np_head();
      int unsigned p = 1;
      int unsigned tags[$];
      longint unsigned errs = model.port[0].errs_injected;
      enumerate();
      settle();
      check_credit_status(0, "fail_np_head");
      check_credit_status(p, "fail_np_head");
      model.port[p].np_hold = 1;
      mem_read(0, root.req, bar0[p] + 64'h40, 16, 1, 0);
      mem_read(0, root.req, bar0[p] + 64'h80, 16, 1, 0);
      wait_queued_np(p, 1, "fail_np_head");

      model.port[0].replay_hold = 1;
      for (int k = 0; k < 10; k++) begin
        int unsigned tag;
        tb_tlp t;
        get_tag(root.req, tag);
        tags.push_back(tag);
        t = make_cas_digest(bar2[p] + 64'h4000 + 64'h20 * k, ROOT_ID, 10'(tag));
        t.inject_err = 1;
        model.port[0].send(t);
        mem_write(0, ROOT_ID, bar0[p] + 64'h8000 + 64'h100 * k, rand_range(4, MPS_BYTES));
        mem_write(0, ROOT_ID, bar0[(k % NUM_DSP) + 1] + 64'hc000 + 64'h100 * k, 64);
      end
      wait_received(0, "fail_np_head");
      wait_cycles(300);
      if (model.port[0].errs_injected - errs != 10)
        $fatal(1, "fail_np_head: %0d of 10 AtomicOps ended with the RX error flag",
               model.port[0].errs_injected - errs);
      for (int q = 1; q < NUM_PORTS; q++)
      if (pending_posted(q) != 0)
        $fatal(1, "[%0d] fail_np_head: %0d posted writes for port %0d stalled", cycle,
               pending_posted(q), q);
      if (queued_np(p) == 0 || root.req.reads.size() == 0)
        $fatal(1, "fail_np_head: the non-posted head at port %0d was not held", p);

      // release the head, then the replays
      model.port[p].np_hold = 0;
      wait_reads(root.req, 5000);
      model.port[0].release_replays();
      wait_received(0, "fail_np_head replays");
      foreach (tags[i]) wait_tag(root.req, tags[i]);
      wait_cycles(300);
      foreach (tags[i]) begin
        int unsigned n = root.req.cpls.exists(tags[i]) ? root.req.cpls[tags[i]].size() : 0;
        if (n != 1) $fatal(1, "fail_np_head: replay %0d got %0d completions", i, n);
        if (root.req.cpls[tags[i]][0].status() != STATUS_SC)
          $fatal(1, "fail_np_head: replay %0d completed with status %0d", i,
                 root.req.cpls[tags[i]][0].status());
        root.req.free_tag(tags[i]);
      end
      quiet();
      check_credit_status(0, "fail_np_head");
      $display("fail_np_head: 10 discarded AtomicOps behind a blocked head, replays done once");
    endtask

    // Write from port 0 whose received length differs from its header: error 0 a beat short,
    // 1 a beat long, 2 two dwords short, 3 two dwords long
    function tb_tlp wrong_length(tb_tlp t, int unsigned error);
      tb_tlp w = t.copy();
      for (int k = 0; k < 8 && error == 0; k++) void'(w.dw.pop_back());
      for (int k = 0; k < 8 && error == 1; k++) w.dw.push_back(random_dw());
      for (int k = 0; k < 2 && error == 2; k++) void'(w.dw.pop_back());
      for (int k = 0; k < 2 && error == 3; k++) w.dw.push_back(random_dw());
      return w;
    endfunction

    // Failed TLPs sent from port 0 while no egress they go to can start them: unicast
    // writes to port 1 (every length error, twice) or broadcasts to every downstream port (the
    // length errors and the RX error flag, alternating). Nothing of them may leave, the
    // credits of the malformed ones come back while the egresses are still blocked, the first
    // is logged, and receive never stalls. Then the replays (RX error flag) and corrected
    // copies (wrong length) leave once at every egress.
    task early_fail(bit bcast, string what);
      bit [MAX_PORTS-1:0] blocked = '0;
      tb_tlp good[$];
      tb_tlp first_bad;
      string held_credits = "";
      longint unsigned poisoned_before[MAX_PORTS];
      int unsigned q = 2;
      enumerate();
      settle();
      clear_errors(0);
      for (int p = 1; p < NUM_PORTS; p++) if (bcast || p == 1) blocked[p] = 1;
      plug_posted(blocked);
      for (int p = 0; p < NUM_PORTS; p++) poisoned_before[p] = model.port[p].poisoned_out;

      model.port[0].replay_hold = 1;
      for (int k = 0; k < 8; k++) begin
        tb_tlp t = ct_tlp(bcast ? 0 : 1, 0, 1);
        tb_tlp bad;
        if (bcast && k % 2 == 1) begin
          bad = t;
          bad.inject_err = 1;
        end else begin
          bad  = wrong_length(t, bcast ? (k / 2) % 4 : k % 4);
          good.push_back(t);
          if (first_bad == null) first_bad = bad;
        end
        model.port[0].send(bad);
        if (!bcast) mem_write(0, ROOT_ID, bar0[q] + 64'h4000 + 64'h100 * k, rand_range(4, 64));
      end
      wait_received(0, what);
      wait_cycles(300);

      // nothing left, nothing owed at port 0, and the writes to the open port passed
      for (int p = 1; p < NUM_PORTS; p++)
      if (model.port[p].poisoned_out != poisoned_before[p])
        $fatal(1, "%s: port %0d started a TLP that had failed before it could", what, p);
      if (!credits_home(0)) begin
        held_credits = $sformatf(
            "[%0d] %s: port 0 has %0d/%0d posted credits of %0d/%0d with the egresses held",
            cycle,
            what,
            avail_hdr(0, 0),
            avail_data(0, 0),
            model.port[0].sw_init_hdr[0],
            model.port[0].sw_init_data[0]
        );
        $display("%s", held_credits);
      end
      if (!bcast && pending_posted(q) != 0)
        $fatal(1, "%s: writes to port %0d stalled behind the failed TLPs", what, q);
      check_aer_log(0, 18, first_bad, what);

      // release the egresses, then the replays and the corrected copies
      for (int p = 1; p < NUM_PORTS; p++) if (blocked[p]) hold_credit_returns(p, 0);
      model.port[0].release_replays();
      foreach (good[i]) begin
        shadow.write_tlp(good[i]);
        model.port[0].send(good[i]);
      end
      quiet();
      check_credit_status(0, what);
      if (held_credits != "") $fatal(1, "%s", held_credits);
      $display("%s: 8 failed TLPs dropped before any egress started them", what);
    endtask

    task test_fail_len_early();
      early_fail(0, "fail_len_early");
    endtask

    task test_fail_bcast_early();
      early_fail(1, "fail_bcast_early");
    endtask

    // POISONED REQUEST HELD AT A PORT RESET
    // An AtomicOp for port 1 whose first beat port 1 offers with tx_ready low, and whose last
    // beat then ends with the RX error flag, so it leaves poisoned before its first beat was
    // taken. A read for port 1 waits behind it, from the same source or from the other one.
    // Port 1's DLL takes the AtomicOp after the failure is known and stops at its poisoned
    // end, and the link drops 0 to 12 cycles later with the read's first beat never taken.
    // The read gets exactly one UR, and the AtomicOp's replay completes once after the port
    // is back. The test fails unless some round showed the whole window at the ports.
    task test_reset_poison_np();
      int unsigned p = 1;
      int unsigned q = 2;
      int unsigned drop_delay[4] = '{0, 1, 4, 12};
      int unsigned hits = 0;
      enumerate();
      settle();
      for (int round = 0; round < 4; round++) begin
        int unsigned src = (round < 2) ? 0 : q;
        bit same = (round % 2 == 0);
        int unsigned other = same ? src : ((src == 0) ? q : 0);
        int unsigned lanes = (src == 0) ? 8 : 4;
        tb_requester cas_req = (src == 0) ? root.req : env.ep[q].req;
        tb_requester read_req = (other == 0) ? root.req : env.ep[q].req;
        longint unsigned poisoned = model.port[p].poisoned_out;
        longint unsigned errs = model.port[src].errs_injected;
        longint unsigned sent = model.port[p].tlps_out;
        int unsigned cas_tag;
        int unsigned read_tag;
        int unsigned waited = 0;
        bit offered_early;
        bit read_waiting;
        bit read_untaken;
        tb_tlp cas;
        tb_tlp read;
        get_tag(cas_req, cas_tag);
        get_tag(read_req, read_tag);
        cas = make_cas(bar2[p] + 64'h2000 + 64'h100 * round, cas_req.id, 10'(cas_tag));
        cas.inject_err = 1;
        read = make_mem(0, bar0[p] + 64'h3000 + 64'h100 * round, 16, 4'hf, 4'hf, read_req.id,
                        10'(read_tag));

        // the AtomicOp offered at port 1 and not taken
        model.port[p].ready_pct = 0;
        wait_cycles(4);
        model.port[src].replay_hold = 1;
        model.port[src].hold_beat = (cas.dw.size() - 1) / lanes;
        model.port[src].send(cas);
        if (same) model.port[other].send(read);
        while (!model.port[p].tx_busy) begin
          if (waited++ > 4000)
            $fatal(1, "[%0d] reset_poison_np: round %0d: port %0d never offered the AtomicOp",
                   cycle, round, p);
          @(tick);
        end
        if (!same) begin
          model.port[other].send(read);
          wait_queued_np(p, 1, "reset_poison_np");
        end

        // the failing end while the first beat waits
        model.port[src].hold_beat = 0;
        waited = 0;
        while (model.port[src].errs_injected == errs) begin
          if (waited++ > 2000)
            $fatal(1, "[%0d] reset_poison_np: round %0d: the AtomicOp never ended with rx_err",
                   cycle, round);
          @(tick);
        end
        offered_early = model.port[p].tx_busy && model.port[p].tx_current == null &&
            model.port[p].poisoned_out == poisoned;
        if (same) wait_queued_np(p, 1, "reset_poison_np");
        else wait_cycles(8);

        // the poisoned end, then the link drop
        model.port[p].stop_on_poison = 1;
        model.port[p].ready_pct = 100;
        waited = 0;
        while (model.port[p].poisoned_out == poisoned) begin
          if (waited++ > 2000)
            $fatal(1, "[%0d] reset_poison_np: round %0d: the AtomicOp never ended poisoned",
                   cycle, round);
          @(tick);
        end
        read_waiting = (queued_np(p) == 1);
        wait_cycles(drop_delay[round]);
        read_untaken = model.port[p].tx_current == null && model.port[p].tlps_out == sent &&
            queued_np(p) == 1;
        model.port[p].link_enable = 0;

        // tx_ready may still be high in the cycle the link goes down
        catch_resets(1 << p);
        read_untaken &= model.port[p].tx_current == null && model.port[p].tlps_out == sent;
        if (offered_early && read_waiting && read_untaken) hits++;
        $display("[%0d] reset_poison_np: round %0d: link down %0d cycles after the poisoned end",
                 cycle, round, drop_delay[round]);
        $display("reset_poison_np: round %0d: early offer %0d, read waiting %0d, read untaken %0d",
                 round, offered_early, read_waiting, read_untaken);
        wait_cycles(30);
        env.ep[p].reset();
        model.port[p].ready_pct = 100;
        model.port[p].stop_on_poison = 0;
        model.port[p].link_enable = 1;
        wait_ports_ready(1 << p, "reset_poison_np");
        wait_outcomes();
        wait_cycles(200);
        if (read_untaken) begin
          int unsigned n = read_req.cpls.exists(read_tag) ? read_req.cpls[read_tag].size() : 0;
          if (n != 1 || read_req.cpls[read_tag][0].status() != STATUS_UR)
            $fatal(1, "reset_poison_np: round %0d: the read held for port %0d got %0d answers%s",
                   round, p, n, (n == 1) ? ", not UR" : "");
        end
        read_req.free_tag(read_tag);

        // the replay reaches the new device once
        enumerate();
        settle();
        model.port[src].release_replays();
        wait_tag(cas_req, cas_tag);
        wait_cycles(300);
        if (cas_req.cpls[cas_tag].size() != 1 || cas_req.cpls[cas_tag][0].status() != STATUS_SC)
          $fatal(1, "reset_poison_np: round %0d: the replay got %0d completions", round,
                 cas_req.cpls[cas_tag].size());
        cas_req.free_tag(cas_tag);
        quiet();
        $display("reset_poison_np: round %0d: one UR for the held read, replay done once", round);
      end
      if (hits == 0)
        $fatal(1, "reset_poison_np: no round dropped the link inside the window");
      $display("reset_poison_np: %0d of 4 rounds dropped the link inside the window", hits);
    endtask

    // STAGED MSI
    // An MSI waits at port 0 for posted credits while software moves its address and data,
    // between a 32-bit and a 64-bit address. It must carry the values the registers hold when
    // it is sent.
    task test_msi_staged();
      int unsigned p = NUM_DSP;
      enumerate();
      settle();
      for (int round = 0; round < 2; round++) begin
        bit [63:0] old_addr = (round == 0 ? HOST_LOW : HOST_HIGH) + 64'h80_0000;
        bit [63:0] new_addr = (round == 0 ? HOST_HIGH : HOST_LOW) + 64'h80_0040;
        bit [15:0] old_data = 16'(random_dw());
        bit [15:0] new_data = ~old_data;
        longint unsigned msis;
        for (int b = 0; b < 4; b++) begin
          root.mem.bytes[old_addr+b] = 8'h5a;
          root.mem.bytes[new_addr+b] = 8'h5a;
        end
        bridge_wr(p, REG_MSI_ADDR, old_addr[31:0]);
        bridge_wr(p, REG_MSI_UPPER, old_addr[63:32]);
        bridge_wr(p, REG_MSI_DATA, {16'h0, old_data});
        bridge_wr(p, REG_SLOT_CTL, 32'h0100_0000);
        bridge_wr(p, REG_SLOT_CTL, 32'h0000_1020);
        bridge_wr(p, REG_MSI_CTL, 32'h0001_0000, 4'b0100);
        quiet();

        // port 0's partner keeps its four posted credits once writes from port 1 use them
        model.port[0].hold_until = cycle + 64'd100_000_000;
        for (int w = 0; w < 4; w++)
        mem_write(1, agent_rid(1), HOST_LOW + 64'h1_0000 + 64'h100 * w, 64);
        wait_cycles(200);
        if (pending_posted(0) != 0) $fatal(1, "msi_staged: the writes did not use the credits");

        // the slot event, its MSI staged and held
        msis = model.msis;
        model.port[p].link_enable = 0;
        @(tick_neg);
        forget_port(p);
        wait_cycles(30);
        env.ep[p].reset();
        model.port[p].link_enable = 1;
        while (!port_ready(p)) @(tick);
        wait_cycles(100);
        if (model.msis != msis + 1 || model.pending_count(0, 0) != 1)
          $fatal(1, "msi_staged: round %0d: %0d MSIs predicted, %0d TLPs due at port 0", round,
                 model.msis - msis, model.pending_count(0, 0));

        bridge_wr(p, REG_MSI_ADDR, new_addr[31:0]);
        bridge_wr(p, REG_MSI_UPPER, new_addr[63:32]);
        bridge_wr(p, REG_MSI_DATA, {16'h0, new_data});
        wait_cycles(100);
        if (root.mem.read_byte(old_addr) != 8'h5a || root.mem.read_byte(new_addr) != 8'h5a ||
            model.pending_count(0, 0) != 1)
          $fatal(1, "msi_staged: round %0d: an MSI left without posted credits", round);
        $display("[%0d] msi_staged: round %0d: registers moved, posted credits released", cycle,
                 round);

        model.port[0].hold_until = 0;
        quiet();
        check_value($sformatf("msi_staged: round %0d: MSI data at the new address", round),
                    root.mem.read_dw(new_addr), msi_payload(new_data));
        if (root.mem.read_byte(old_addr) != 8'h5a)
          $fatal(1, "msi_staged: round %0d: the MSI went to the address it was staged with",
                 round);
        enumerate();
        settle();
      end
    endtask

    // RECEIVER OVERFLOW
    // Port 0's credits of one type are used up by requests that wait at a blocked port 1, so
    // the next TLP is beyond them. It is dropped, logged as Receiver Overflow (fatal, with
    // ERR_FATAL under Fatal Error Reporting Enable) and no credit comes back for it.
    task overflow_send(tb_tlp t, string what);
      int unsigned c = t.cls();
      int unsigned hdr;
      int unsigned data;
      int unsigned waited = 0;
      if (avail_hdr(0, c) >= 1 && avail_data(0, c) >= t.data_credits())
        $fatal(1, "%s: port 0 still has %0d/%0d credits", what, avail_hdr(0, c), avail_data(0, c));
      hdr  = model.port[0].sw_alloc_hdr[c];
      data = model.port[0].sw_alloc_data[c];
      model.port[0].overflow_next = 1;
      model.port[0].send(t);
      wait_received(0, what);
      if (model.port[0].overflow_next) $fatal(1, "%s: the TLP was not sent as an overflow", what);
      wait_cycles(300);
      if (model.port[0].sw_alloc_hdr[c] != hdr || model.port[0].sw_alloc_data[c] != data)
        $fatal(1, "%s: port 0 allocated credits moved from %0d/%0d to %0d/%0d", what, hdr, data,
               model.port[0].sw_alloc_hdr[c], model.port[0].sw_alloc_data[c]);
    endtask

    // Receiver Overflow is fatal by default, so Fatal Error Detected and ERR_FATAL
    task overflow_logged(tb_tlp t, string what);
      bit [31:0] value;
      check_aer_log(0, 17, t, what);
      bridge_rd(0, REG_DEV_CTL, value);
      if (!value[18] || value[17])
        $fatal(1, "%s: Device Status %04h, expected Fatal Error Detected only", what,
               value[31:16]);
      expect_msgs(what, bridge_rid(0), 0, 0, 1);
    endtask

    // Enumerate with Fatal Error Reporting Enable at the upstream bridge and port 1 held
    task overflow_setup();
      enumerate();
      settle();
      clear_errors(0);
      bridge_wr(0, REG_DEV_CTL, dev_ctl_value(4'b0100));
      settle();
      snapshot_msgs(bridge_rid(0));
    endtask

    // Posted writes of len bytes to port 1 until port 0 has no room for one more
    task fill_posted(int unsigned len);
      int unsigned k = 0;
      hold_credit_returns(1, 1);
      for (int pass = 0; pass < 2; pass++) begin
        while (avail_hdr(0, 0) >= 1 && avail_data(0, 0) >= (len + 15) / 16) begin
          mem_write(0, ROOT_ID, bar0[1] + 64'h1_0000 + 64'(len) * k, len);
          k++;
          wait_received(0, "overflow fill");
        end
        wait_cycles(200);
      end
    endtask

    task test_overflow_p();
      bit [31:0] payload[$];
      tb_tlp t;
      overflow_setup();
      fill_posted(MPS_BYTES);
      for (int k = 0; k < MPS_BYTES / 4; k++) payload.push_back(random_dw());
      t = make_mem(1, bar0[1] + 64'h8_0000, MPS_BYTES / 4, 4'hf, 4'hf, ROOT_ID, 0, payload);
      overflow_send(t, "overflow_p");
      overflow_logged(t, "overflow_p");
      hold_credit_returns(1, 0);
      quiet();
      mem_write(0, ROOT_ID, bar0[1] + 64'h8_0000, MPS_BYTES);
      mem_read(0, root.req, bar0[1] + 64'h8_0000, MPS_BYTES);
    endtask

    task test_overflow_np();
      int unsigned tag;
      tb_tlp t;
      overflow_setup();
      model.port[1].np_hold = 1;
      for (int pass = 0; pass < 2; pass++) begin
        while (avail_hdr(0, 1) >= 1) begin
          mem_read(0, root.req, bar0[1] + 64'h40 * rand_range(0, 255), 16, 1, 0);
          wait_received(0, "overflow_np fill");
        end
        wait_cycles(200);
      end
      // freed at once, so an answer to the dropped read fails as a stray completion
      get_tag(root.req, tag);
      root.req.free_tag(tag);
      t = make_mem(0, bar0[1] + 64'h9_0000, 4, 4'hf, 4'hf, ROOT_ID, 10'(tag));
      overflow_send(t, "overflow_np");

      // the reads ahead go first, because the register reads need non-posted credits too
      model.port[1].np_hold = 0;
      wait_reads(root.req);
      overflow_logged(t, "overflow_np");
      quiet();
      mem_read(0, root.req, bar0[1] + 64'h9_0000, 16);
    endtask

    // A PME_Turn_Off beyond port 0's posted header credits reaches no port and is never
    // answered. A later one is answered once.
    task test_overflow_pme();
      int unsigned acks;
      tb_tlp t;
      overflow_setup();
      fill_posted(4);
      acks = root.msgs.exists(CODE_PME_TO_ACK) ? root.msgs[CODE_PME_TO_ACK] : 0;
      t = make_msg(ROUTE_BCAST, CODE_PME_TURN_OFF, ROOT_ID);
      overflow_send(t, "overflow_pme");
      overflow_logged(t, "overflow_pme");
      hold_credit_returns(1, 0);
      quiet();
      wait_cycles(200);
      if ((root.msgs.exists(CODE_PME_TO_ACK) ? root.msgs[CODE_PME_TO_ACK] : 0) != acks)
        $fatal(1, "overflow_pme: a PME_TO_Ack answered the dropped PME_Turn_Off");
      model.port[0].send(make_msg(ROUTE_BCAST, CODE_PME_TURN_OFF, ROOT_ID));
      quiet();
      wait_cycles(200);
      if (root.msgs[CODE_PME_TO_ACK] != acks + 1)
        $fatal(1, "overflow_pme: %0d PME_TO_Ack for the PME_Turn_Off that fit the credits",
               root.msgs[CODE_PME_TO_ACK] - acks);
    endtask
