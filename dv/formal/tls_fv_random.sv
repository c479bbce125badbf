// Random stimulus for the proof harnesses, so their properties also run as SVA in simulation.
module tls_fv_random;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_EVERY = 5000;
  localparam int unsigned ORDER_BITS = 64;
  localparam int unsigned CREDIT_BITS = 128;
  localparam int unsigned PM_BITS = 160;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // RANDOM WORDS
  // Each harness takes one wide random word a cycle, sliced over its ports. Bits that steer
  // rare events are biased below so that queues fill and links sleep.
  logic [ORDER_BITS-1:0] order_raw;
  logic [CREDIT_BITS-1:0] credit_raw;
  logic [PM_BITS-1:0] pm_raw;
  logic [31:0] bias;
  logic [1:0] credit_cls;
  logic [2:0] order_track;

  function automatic logic [31:0] rand_word();
    return $urandom;
  endfunction

  always @(negedge clk) begin
    for (int i = 0; i < ORDER_BITS / 32; i++) order_raw[32*i+:32] <= rand_word();
    for (int i = 0; i < CREDIT_BITS / 32; i++) credit_raw[32*i+:32] <= rand_word();
    for (int i = 0; i < PM_BITS / 32; i++) pm_raw[32*i+:32] <= rand_word();
    bias <= rand_word();
  end

  // ORDERING QUEUES
  // In some stretches only posted requests leave and a source links other classes only while
  // it holds fewer than two of them, so that those wait over two epochs of posted pops.
  logic [1:0] order_pop_cls;
  logic [1:0][1:0] order_link_cls;
  logic order_hold_q;

  always @(negedge clk) begin
    if (cycle % 512 == 0) order_hold_q <= (rand_word() % 4 == 0);
  end

  assign order_pop_cls = order_hold_q ? 2'd0 : order_raw[21:20];

  for (genvar s = 0; s < 2; s++) begin : g_order_cls
    assign order_link_cls[s] = (order_hold_q &&
        (u_order.mate_count[s][1] + u_order.mate_count[s][2] >= 3'd2)) ? 2'd0 : order_raw[6+2*s+:2];
  end

  tls_fv_order u_order (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .link_try_i    (order_raw[1:0] & {2{bias[3:0] < 4'd7}}),
      .link_entry_i  (order_raw[5:2]),
      .link_cls_i    (order_link_cls),
      .link_here_i   (order_raw[11:10] | {2{bias[4]}}),
      .link_other_i  (order_raw[27:26]),
      .link_ro_i     (order_raw[13:12]),
      .link_ido_i    (order_raw[15:14]),
      .link_id_i     (order_raw[17:16]),
      .unlink_try_i  (order_raw[29:28] & {2{bias[2:0] == '0}}),
      .relink_try_i  (order_raw[18] && bias[7:5] == '0),
      .relink_entry_i(order_raw[23:22]),
      .pop_try_i     (order_raw[19] && bias[11:8] < 4'd7),
      .pop_src_i     (order_raw[24]),
      .pop_cls_i     (order_pop_cls),
      .track_src_i   (order_track[2]),
      .track_entry_i (order_track[1:0])
  );

  // Invariant cases reached
  localparam int unsigned ORDER_CASES = 8;
  localparam string ORDER_CASE_NAME[ORDER_CASES] = '{
      "list holding every entry",
      "entry before the tail known",
      "successor read from the next-pointer store",
      "entries aged by two epochs",
      "entries aging by one epoch",
      "fenced head waiting for posted requests",
      "evicted IDO stamp live",
      "unlinked posted request taken back from the IDO table"
  };
  logic [1:0][2:0] order_full;
  logic [1:0][2:0] order_before;
  logic [1:0][2:0] order_aged;
  logic [1:0][2:0] order_aging;
  logic [1:0][2:0] order_waiting;
  logic [ORDER_CASES-1:0] order_case;
  int unsigned seen_order[ORDER_CASES];

  for (genvar s = 0; s < 2; s++) begin : g_order_case
    for (genvar c = 0; c < 3; c++) begin : g_list
      assign order_full[s][c] = (u_order.mate_count[s][c] == 3'd4);
      assign order_before[s][c] = (u_order.mate_count[s][c] > 3'd1) &&
          u_order.g_source_invariant[s].g_list_invariant[c].before_known;
      if (c == 0) begin : g_posted
        assign order_aged[s][c] = 1'b0;
        assign order_aging[s][c] = 1'b0;
        assign order_waiting[s][c] = 1'b0;
      end else begin : g_ordered
        assign order_aged[s][c] =
            (u_order.g_source_invariant[s].g_list_invariant[c].g_aging_invariant.aged != '0);
        assign order_aging[s][c] =
            (u_order.g_source_invariant[s].g_list_invariant[c].g_aging_invariant.aging != '0);
        assign order_waiting[s][c] = (u_order.mate_count[s][c] != '0) &&
            u_order.g_stamp_source[s].g_stamp_list[c].head_fenced &&
            !u_order.g_stamp_source[s].g_stamp_list[c].ready;
      end
    end
  end

  assign order_case = {
    u_order.u_order.g_source[0].u_source.unlink_posted ||
        u_order.u_order.g_source[1].u_source.unlink_posted,
    u_order.g_stamp_source[0].evicted_live || u_order.g_stamp_source[1].evicted_live,
    order_waiting != '0,
    order_aging != '0,
    order_aged != '0,
    u_order.g_source_invariant[0].fetch_valid || u_order.g_source_invariant[1].fetch_valid,
    order_before != '0,
    order_full != '0
  };

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < ORDER_CASES; i++) seen_order[i] <= seen_order[i] + 32'(order_case[i]);
    end
  end

  task automatic require_order_cases();
    for (int i = 0; i < ORDER_CASES; i++) begin
      require(seen_order[i], ORDER_CASE_NAME[i]);
    end
  endtask

  final begin
    $display("ordering invariant cases reached %0d %0d %0d %0d %0d %0d %0d %0d", seen_order[0],
             seen_order[1], seen_order[2], seen_order[3], seen_order[4], seen_order[5],
             seen_order[6], seen_order[7]);
  end

  // CREDIT COUNTERS
  // The last TLP in flight is returned, sent or freed with the data it has left, as a real
  // partner would, so that the counters come back to rest. In some stretches small TLPs are
  // stored and nothing is returned or freed, so that the header credits run out too.
  logic credit_hold_q;

  always @(negedge clk) begin
    if (cycle % 512 == 0) credit_hold_q <= (rand_word() % 3 == 0);
  end

  tls_fv_credit u_credit (
      .clk_i(clk),
      .rst_ni(rst_n),
      .port_rst_i(credit_raw[0] && bias[19:12] == '0 && !credit_hold_q),
      .active_cls_i(credit_cls),
      .open_try_i(credit_raw[1]),
      .sop_try_i(credit_raw[2] && (!pm_quiet_q[1] || credit_hold_q)),
      .sop_dcred_i(credit_hold_q ? 9'(credit_raw[4:3]) : bias[20] ? 9'(credit_raw[8:3]) : credit_raw[11:3]),
      .single_i(credit_raw[12]),
      .end_try_i(credit_raw[13]),
      .end_kind_i(credit_hold_q ? 2'd3 : credit_raw[15:14]),
      .ret_try_i(credit_raw[16] && !credit_hold_q),
      .ret_dcred_i(u_credit.stored_hdr == 8'd1 ? 6'(u_credit.stored_data) : 6'(credit_raw[18:17])),
      .fc_out_ready_i(credit_raw[23]),
      .fc_try_i(credit_raw[24]),
      .init_hdr_i(bias[22] ? '0 : 8'(credit_raw[30:25])),
      .init_data_i(bias[23] ? '0 : 12'(credit_raw[40:31])),
      .consume_try_i(credit_raw[41] && (!pm_quiet_q[0] || credit_hold_q)),
      .consume_dcred_i(bias[26] ? credit_raw[47:42] : 6'(credit_raw[43:42])),
      .leave_try_i(credit_raw[48]),
      .leave_refund_i(credit_raw[49] && credit_raw[50]),
      .leave_dcred_i  (u_credit.pend_hdr_q == 8'd1 ? 6'(u_credit.pend_data_q) : 6'(credit_raw[52:51])),
      .free_try_i(credit_raw[57] && !credit_hold_q),
      .free_dcred_i(u_credit.held_hdr_q == 8'd1 ? 6'(u_credit.held_data_q) : 6'(credit_raw[59:58]))
  );

  // L1 COORDINATION
  // Ports sleep for stretches: the busy inputs are masked most of the time.
  logic [2:0] pm_quiet_q;

  // A link keeps the state it asks for over stretches, mostly L1, so that the switch can sleep.
  logic [8:0] pm_link_q;

  always @(negedge clk) begin
    if (cycle % 256 == 0) pm_quiet_q <= rand_word() | rand_word();
    for (int p = 0; p < 3; p++) begin
      if (rand_word() % 16 == 0) begin
        pm_link_q[3*p+:3] <= (rand_word() % 4 == 0) ? 3'(rand_word() % 6) : 3'd3;
      end
    end
  end

  tls_fv_pm u_pm (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_up_i      (3'b111 & ~(pm_raw[2:0] &{3{bias[31:28] == '0}})),
      .link_state_i   (pm_link_q),
      .answer_try_i   (pm_raw[14:12]),
      .answer_accept_i(pm_raw[17:15]),
      .pm_policy_i    ({3{8'd2, 8'd3, 8'd4, pm_raw[18]}}),
      .aspm_ctl_i     (pm_raw[24:19] | 6'b11_11_11),
      .d3hot_i        (pm_raw[27:25] & {3{bias[27]}}),
      .sec_bus_reset_i(pm_raw[30:28] & {3{bias[26:24] == '0}}),
      .rx_valid_i     (pm_raw[33:31] & ~pm_quiet_q),
      .upsize_busy_i  (pm_raw[36:34] & ~pm_quiet_q),
      .ingress_busy_i (pm_raw[39:37] & ~pm_quiet_q),
      .rx_complete_i  (pm_raw[42:40]),
      .buf_holds_i    (pm_raw[45:43] & ~pm_quiet_q),
      .fc_pending_i   (pm_raw[48:46] & ~pm_quiet_q),
      .queued_i       (pm_raw[51:49] & {3{bias[23:20] == '0}} & ~pm_quiet_q),
      .eg_busy_i      (pm_raw[54:52] & ~pm_quiet_q),
      .eg_wake_i      (pm_raw[57:55] & ~pm_quiet_q),
      .marker_owed_i  (pm_raw[60:58])
  );

  // REACHED CASES
  // Each property's condition must come up, or the run proves nothing.
  int unsigned seen_track_pop;
  int unsigned seen_track_waited;
  int unsigned seen_track_unlinked;
  int unsigned seen_unlink_kept;
  int unsigned seen_unlink_missed;
  int unsigned seen_unlink_popped;
  int unsigned seen_rx_idle;
  int unsigned seen_partner_idle;
  int unsigned seen_credit[10];
  int unsigned seen_credit_inv[10];
  int unsigned seen_up_l1;
  int unsigned seen_exit_due;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_track_pop <= seen_track_pop + 32'(u_order.track_pop);
      seen_track_waited <= seen_track_waited + 32'(u_order.t_at_head && !u_order.t_posted_left);
      seen_track_unlinked <= seen_track_unlinked + 32'(u_order.track_unlink);
      seen_unlink_kept <= seen_unlink_kept + 32'(u_order.unlinked_q[0] &&
          (u_order.mate_count[0][u_order.unlinked_cls_q[0]] != '0)) + 32'(u_order.unlinked_q[1] &&
          (u_order.mate_count[1][u_order.unlinked_cls_q[1]] != '0));
      seen_unlink_missed <= seen_unlink_missed +
          32'((u_order.unlink_valid & u_order.open_here_q & ~u_order.unlink_held) != '0);
      seen_unlink_popped <= seen_unlink_popped + 32'(u_order.pop_valid &&
          u_order.unlink_held[u_order.pop_src_i] &&
          (u_order.open_cls_q[u_order.pop_src_i] == u_order.pop_cls_i));
      seen_rx_idle <= seen_rx_idle + 32'(u_credit.rx_idle && !u_credit.fc_pending);
      seen_partner_idle <= seen_partner_idle + 32'(u_credit.partner_idle && (u_credit.freed_hdr_q != '0));
      seen_up_l1 <= seen_up_l1 + 32'(u_pm.up_l1_rise);
      seen_credit[0] <= seen_credit[0] + 32'(u_credit.count_valid && u_credit.return_hdr != '0);
      seen_credit[1] <= seen_credit[1] + 32'(u_credit.takeback_valid && u_credit.cur_dcred_q != '0);
      seen_credit[2] <= seen_credit[2] + 32'(u_credit.u_rx.room_hdr[u_credit.cls] == '0);
      seen_credit[3] <= seen_credit[3] + 32'(u_credit.open_q && !u_credit.cur_valid_q &&
          (u_credit.u_rx.room_hdr[u_credit.cls] != '0) && !u_credit.chk_ok);
      seen_credit[4] <= seen_credit[4] + 32'(u_credit.count_valid && u_credit.drop_seen_q &&
          (u_credit.stored_data != '0));
      seen_credit[5] <= seen_credit[5] + 32'(u_credit.consume_valid && u_credit.refund_valid);
      seen_credit[6] <= seen_credit[6] + 32'(u_credit.fc_valid && !u_credit.fc_init &&
          u_credit.consume_valid && (u_credit.init_data_q != '0));
      seen_credit[7] <= seen_credit[7] + 32'(u_credit.init_done_q &&
          (u_credit.init_hdr_q != '0) && (u_credit.avail_cls.hdr == '0));
      seen_credit[8] <= seen_credit[8] + 32'(u_credit.init_done_q && u_credit.consume_try_i &&
          (u_credit.init_data_q != '0) && (u_credit.avail_cls.data < 12'(u_credit.consume_dcred_i)));
      seen_credit[9] <= seen_credit[9] + 32'(u_credit.update_owed_q &&
          (u_credit.pend_hdr_q != '0) && (u_credit.held_hdr_q != '0));
      seen_credit_inv[0] <= seen_credit_inv[0] + 32'(
          (u_credit.consumed_hdr_q[u_credit.cls] != '0) && (u_credit.returned_hdr_q[u_credit.cls] != '0));
      seen_credit_inv[1] <= seen_credit_inv[1] + 32'(u_credit.cls != tls_pkg::CLS_P && u_credit.rx_inv);
      seen_credit_inv[2] <= seen_credit_inv[2] + 32'(u_credit.u_rx.out_valid_q &&
          !u_credit.u_rx.owed_q[u_credit.u_rx.out_type_q]);
      seen_credit_inv[3] <= seen_credit_inv[3] + 32'(u_credit.drop_seen_q);
      seen_credit_inv[4] <= seen_credit_inv[4] + 32'(u_credit.started_q && !u_credit.open_q);
      seen_credit_inv[5] <= seen_credit_inv[5] + 32'(u_credit.u_rx.out_valid_q &&
          (u_credit.u_rx.out_type_q == tls_pkg::CLS_CPL));
      seen_credit_inv[6] <= seen_credit_inv[6] + 32'(u_credit.init_done_q &&
          (u_credit.init_data_q != '0) && (u_credit.freed_data_q != '0) &&
          (u_credit.u_partner.limit_data_q[u_credit.cls] != u_credit.init_data_q));
      seen_credit_inv[7] <= seen_credit_inv[7] + 32'(u_credit.update_owed_q &&
          (u_credit.owed_data_q != '0));
      seen_credit_inv[8] <= seen_credit_inv[8] + 32'(u_credit.init_done_q &&
          (u_credit.init_hdr_q != '0) && (u_credit.partner_out_hdr == 10'(u_credit.init_hdr_q)));
      seen_credit_inv[9] <= seen_credit_inv[9] + 32'(u_credit.init_done_q &&
          (u_credit.init_data_q != '0) && (u_credit.partner_out_data == 14'(u_credit.init_data_q)));
      seen_exit_due <= seen_exit_due + 32'(u_pm.exit_due != '0);
    end
  end

  task automatic require(int unsigned count, string what);
    if (count == 0) begin
      $fatal(1, "case never reached: %s", what);
    end
  endtask

  // RUN
  // The tracked entry and class are drawn again at each reset.
  initial begin
    cycle = 0;
    seen_track_pop = 0;
    seen_track_waited = 0;
    seen_track_unlinked = 0;
    seen_unlink_kept = 0;
    seen_unlink_missed = 0;
    seen_unlink_popped = 0;
    seen_order = '{default: 0};
    seen_rx_idle = 0;
    seen_partner_idle = 0;
    seen_credit = '{default: 0};
    seen_credit_inv = '{default: 0};
    seen_up_l1 = 0;
    seen_exit_due = 0;
    rst_n = 1'b0;
    credit_cls = 2'($urandom_range(0, 2));
    credit_hold_q = 1'b0;
    order_track = 3'($urandom);
    pm_quiet_q = '0;
    pm_link_q = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      if (cycle % RESET_EVERY == 0) begin
        rst_n = 1'b0;
        credit_cls = 2'((credit_cls + 1) % 3);
        order_track = 3'($urandom);
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    require(seen_track_pop, "tracked entry popped");
    require(seen_track_waited, "tracked entry at its head behind a posted request");
    require(seen_track_unlinked, "tracked entry unlinked");
    require(seen_unlink_kept, "unlink that leaves its list holding entries");
    require(seen_unlink_missed, "unlink of an entry no longer queued");
    require(seen_unlink_popped, "unlink and pop of the same list in one cycle");
    require_order_cases();
    require(seen_rx_idle, "receive side idle with every update delivered");
    require(seen_partner_idle, "partner credits idle after a free");
    require(seen_credit[0], "receive count and return in one cycle");
    require(seen_credit[1], "receive takeback with data");
    require(seen_credit[2], "receive header room used up");
    require(seen_credit[3], "receive TLP refused for data credits");
    require(seen_credit[4], "receive count with a drop and stored data outstanding");
    require(seen_credit[5], "partner consume and refund in one cycle");
    require(seen_credit[6], "partner UpdateFC with a consume in one cycle");
    require(seen_credit[7], "partner header credits used up");
    require(seen_credit[8], "partner data credits short of a TLP");
    require(seen_credit[9], "partner update owed with TLPs pending and held");
    require(seen_credit_inv[0], "receive counts and returns both moved");
    require(seen_credit_inv[1], "receive invariants with class P at rest");
    require(seen_credit_inv[2], "receive update in flight and no longer owed");
    require(seen_credit_inv[3], "receive drop on its way to the counters");
    require(seen_credit_inv[4], "receive side closed after a reset");
    require(seen_credit_inv[5], "receive completion update in flight");
    require(seen_credit_inv[6], "partner limit moved by an UpdateFC");
    require(seen_credit_inv[7], "partner update owed with freed data");
    require(seen_credit_inv[8], "partner header credits all outstanding");
    require(seen_credit_inv[9], "partner data credits all outstanding");
    require(seen_up_l1, "upstream L1 requested");
    require(seen_exit_due, "port in a low state holding work");
    $display("%0d cycles, reached %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, seen_track_pop,
             seen_track_waited, seen_track_unlinked, seen_unlink_kept, seen_unlink_missed,
             seen_unlink_popped, seen_rx_idle, seen_partner_idle, seen_up_l1, seen_exit_due);
    $display("credit cases reached %p", seen_credit);
    $display("credit invariant cases reached %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             seen_credit_inv[0], seen_credit_inv[1], seen_credit_inv[2], seen_credit_inv[3],
             seen_credit_inv[4], seen_credit_inv[5], seen_credit_inv[6], seen_credit_inv[7],
             seen_credit_inv[8], seen_credit_inv[9]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
