// Top-level testbench of the switch: the design, one link model per port and the checker.

module tb_tls_switch;
  import tb_tls_tlp_pkg::*;
  import tb_tls_model_pkg::*;
  import tb_tls_agent_pkg::*;
  import tb_tls_test_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic tb_rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  assign rst_n = core_rst_n;

  // DEVICE UNDER TEST
  tls_pkg::tls_up_req_t up_req;
  tls_pkg::tls_up_rsp_t up_rsp;
  tls_pkg::tls_dn_req_t [NUM_DSP-1:0] dn_req;
  tls_pkg::tls_dn_rsp_t [NUM_DSP-1:0] dn_rsp;

  tls_switch #(
      .CFG(tls_pkg::CFG_DEFAULT)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .test_en_i(1'b0),
      .up_req_i(up_req),
      .up_rsp_o(up_rsp),
      .dn_req_i(dn_req),
      .dn_rsp_o(dn_rsp)
  );

  // PORT MODELS
  logic up_rx_valid;
  logic up_rx_sop;
  logic up_rx_eop;
  logic [3:0] up_rx_dw_count;
  logic up_rx_err;
  logic [255:0] up_rx_data;
  logic up_tx_ready;
  logic up_fc_in_valid;
  logic up_fc_in_init;
  logic [1:0] up_fc_in_type;
  logic [7:0] up_fc_in_hdr;
  logic [11:0] up_fc_in_data;
  logic up_fc_out_ready;
  logic up_link_up;
  logic [2:0] up_link_state;
  logic up_pm_accept;
  logic up_pm_refuse;
  logic up_hot_reset;

  assign up_req.rx_valid = up_rx_valid;
  assign up_req.rx_sop = up_rx_sop;
  assign up_req.rx_eop = up_rx_eop;
  assign up_req.rx_dw_count = up_rx_dw_count;
  assign up_req.rx_err = up_rx_err;
  assign up_req.rx_data = up_rx_data;
  assign up_req.tx_ready = up_tx_ready;
  assign up_req.fc_in_valid = up_fc_in_valid;
  assign up_req.fc_in_init = up_fc_in_init;
  assign up_req.fc_in_type = tls_pkg::tls_class_e'(up_fc_in_type);
  assign up_req.fc_in_hdr = up_fc_in_hdr;
  assign up_req.fc_in_data = up_fc_in_data;
  assign up_req.fc_out_ready = up_fc_out_ready;
  assign up_req.link_up = up_link_up;
  assign up_req.link_state = tls_pkg::tls_link_e'(up_link_state);
  assign up_req.pm_accept = up_pm_accept;
  assign up_req.pm_refuse = up_pm_refuse;
  assign up_req.hot_reset = up_hot_reset;

  tb_tls_port #(
      .PORT(0)
  ) u_port_up (
      .clk(clk),
      .rst_n(tb_rst_n),
      .rx_valid(up_rx_valid),
      .rx_sop(up_rx_sop),
      .rx_eop(up_rx_eop),
      .rx_dw_count(up_rx_dw_count),
      .rx_err(up_rx_err),
      .rx_data(up_rx_data),
      .tx_ready(up_tx_ready),
      .fc_in_valid(up_fc_in_valid),
      .fc_in_init(up_fc_in_init),
      .fc_in_type(up_fc_in_type),
      .fc_in_hdr(up_fc_in_hdr),
      .fc_in_data(up_fc_in_data),
      .fc_out_ready(up_fc_out_ready),
      .link_up(up_link_up),
      .link_state(up_link_state),
      .pm_accept(up_pm_accept),
      .pm_refuse(up_pm_refuse),
      .hot_reset(up_hot_reset),
      .rx_ready(up_rsp.rx_ready),
      .tx_valid(up_rsp.tx_valid),
      .tx_sop(up_rsp.tx_sop),
      .tx_eop(up_rsp.tx_eop),
      .tx_dw_count(up_rsp.tx_dw_count),
      .tx_poison(up_rsp.tx_poison),
      .tx_data(up_rsp.tx_data),
      .fc_out_valid(up_rsp.fc_out_valid),
      .fc_out_type(up_rsp.fc_out_type),
      .fc_out_hdr(up_rsp.fc_out_hdr),
      .fc_out_data(up_rsp.fc_out_data),
      .fc_init_ready(up_rsp.fc_init_ready),
      .pm_req(up_rsp.pm_req),
      .pm_exit(up_rsp.pm_exit),
      .hot_reset_out(up_rsp.hot_reset_out)
  );

  for (genvar d = 0; d < NUM_DSP; d++) begin : g_dn
    logic rx_valid;
    logic rx_sop;
    logic rx_eop;
    logic [3:0] rx_dw_count;
    logic rx_err;
    logic [255:0] rx_data;
    logic tx_ready;
    logic fc_in_valid;
    logic fc_in_init;
    logic [1:0] fc_in_type;
    logic [7:0] fc_in_hdr;
    logic [11:0] fc_in_data;
    logic fc_out_ready;
    logic link_up;
    logic [2:0] link_state;
    logic pm_accept;
    logic pm_refuse;
    logic hot_reset;

    assign dn_req[d].rx_valid = rx_valid;
    assign dn_req[d].rx_sop = rx_sop;
    assign dn_req[d].rx_eop = rx_eop;
    assign dn_req[d].rx_dw_count = rx_dw_count[2:0];
    assign dn_req[d].rx_err = rx_err;
    assign dn_req[d].rx_data = rx_data[127:0];
    assign dn_req[d].tx_ready = tx_ready;
    assign dn_req[d].fc_in_valid = fc_in_valid;
    assign dn_req[d].fc_in_init = fc_in_init;
    assign dn_req[d].fc_in_type = tls_pkg::tls_class_e'(fc_in_type);
    assign dn_req[d].fc_in_hdr = fc_in_hdr;
    assign dn_req[d].fc_in_data = fc_in_data;
    assign dn_req[d].fc_out_ready = fc_out_ready;
    assign dn_req[d].link_up = link_up;
    assign dn_req[d].link_state = tls_pkg::tls_link_e'(link_state);
    assign dn_req[d].pm_accept = pm_accept;
    assign dn_req[d].pm_refuse = pm_refuse;
    assign dn_req[d].hot_reset = hot_reset;

    tb_tls_port #(
        .PORT(d + 1)
    ) u_port (
        .clk(clk),
        .rst_n(tb_rst_n),
        .rx_valid(rx_valid),
        .rx_sop(rx_sop),
        .rx_eop(rx_eop),
        .rx_dw_count(rx_dw_count),
        .rx_err(rx_err),
        .rx_data(rx_data),
        .tx_ready(tx_ready),
        .fc_in_valid(fc_in_valid),
        .fc_in_init(fc_in_init),
        .fc_in_type(fc_in_type),
        .fc_in_hdr(fc_in_hdr),
        .fc_in_data(fc_in_data),
        .fc_out_ready(fc_out_ready),
        .link_up(link_up),
        .link_state(link_state),
        .pm_accept(pm_accept),
        .pm_refuse(pm_refuse),
        .hot_reset(hot_reset),
        .rx_ready(dn_rsp[d].rx_ready),
        .tx_valid(dn_rsp[d].tx_valid),
        .tx_sop(dn_rsp[d].tx_sop),
        .tx_eop(dn_rsp[d].tx_eop),
        .tx_dw_count({1'b0, dn_rsp[d].tx_dw_count}),
        .tx_poison(dn_rsp[d].tx_poison),
        .tx_data({128'h0, dn_rsp[d].tx_data}),
        .fc_out_valid(dn_rsp[d].fc_out_valid),
        .fc_out_type(dn_rsp[d].fc_out_type),
        .fc_out_hdr(dn_rsp[d].fc_out_hdr),
        .fc_out_data(dn_rsp[d].fc_out_data),
        .fc_init_ready(dn_rsp[d].fc_init_ready),
        .pm_req(dn_rsp[d].pm_req),
        .pm_exit(dn_rsp[d].pm_exit),
        .hot_reset_out(dn_rsp[d].hot_reset_out)
    );
  end

`ifdef TB_COVER
  tb_tls_cover u_cover (.clk(clk));
`endif

  // TEST STATE
  string test_name;
  int unsigned seed;
  tb_model model;
  tb_test test;
  int unsigned exit_wait[MAX_PORTS];
  longint unsigned last_activity;

  // Activity on any port, for the idle measurement
  function automatic bit port_activity();
    bit busy = (up_rx_valid && up_rsp.rx_ready) || (up_rsp.tx_valid && up_tx_ready) ||
        up_fc_in_valid || (up_rsp.fc_out_valid && up_fc_out_ready);
    for (int d = 0; d < NUM_DSP; d++) begin
      busy |= (dn_req[d].rx_valid && dn_rsp[d].rx_ready) || (dn_rsp[d].tx_valid && dn_req[d].tx_ready);
      busy |= dn_req[d].fc_in_valid || (dn_rsp[d].fc_out_valid && dn_req[d].fc_out_ready);
    end
    return busy;
  endfunction

  // Handshake signals of the cycle in progress, so a test can act in the cycle it sees them
  function automatic void publish_handshakes();
    model.port[0].rx_valid_now = up_rx_valid;
    model.port[0].rx_ready_now = up_rsp.rx_ready;
    model.port[0].tx_valid_now = up_rsp.tx_valid;
    model.port[0].tx_ready_now = up_tx_ready;
    for (int d = 0; d < NUM_DSP; d++) begin
      model.port[d+1].rx_valid_now = dn_req[d].rx_valid;
      model.port[d+1].rx_ready_now = dn_rsp[d].rx_ready;
      model.port[d+1].tx_valid_now = dn_rsp[d].tx_valid;
      model.port[d+1].tx_ready_now = dn_req[d].tx_ready;
    end
  endfunction

  // CHECKER
  // Runs between clock edges: predictions, scoreboard, exit bound and watchdog.
  logic [1:0] prev_up_pm_req;
  always @(negedge clk) begin
    cycle++;
    if (env != null && model != null) begin
      model.track_liveness();
      env.step();
      publish_handshakes();
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic tb_port_ctl c = model.port[p];
        automatic tb_expect   late = model.wake_overdue(p);
        if (c.link_up && (c.link_state == LINK_L0S || c.link_state == LINK_L1) && !c.pm_exit &&
            late != null) begin
          exit_wait[p]++;
          if (exit_wait[p] > 1)
            $fatal(
                1,
                "[%0d] power: port %0d in state %0d without pm_exit, %0d cycles after %s entered",
                cycle,
                p,
                c.link_state,
                cycle - late.head_cycle,
                late.tlp.describe()
            );
        end else exit_wait[p] = 0;
      end
      if (port_activity()) last_activity = cycle;
      if (measure_up_l1 && up_rsp.pm_req == 2'd2 && prev_up_pm_req != 2'd2) begin
        automatic longint unsigned waited = cycle - last_activity;
        up_l1_requests++;
        if (waited > up_l1_worst) up_l1_worst = waited;
        $display("[%0d] power: upstream L1 requested %0d cycles after the switch went idle", cycle,
                 waited);
      end
      prev_up_pm_req <= up_rsp.pm_req;
      if (measure_clk_en) begin
        clk_en_cycles++;
        for (int p = 0; p < NUM_PORTS; p++) if (u_dut.dp_clk_en[p]) clk_en_on[p]++;
      end
    end
    ->tick; ->tick_neg;
    if (cycle > WATCHDOG_CYCLES)
      $fatal(1, "[%0d] watchdog: test %s still running", cycle, test_name);
  end

  // MAIN
  // Assertions start once reset has cleared the random power-up state.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end

  initial begin
    int unsigned dummy;
    core_rst_n = 1'b0;
    tb_rst_n = 1'b0;
    cycle = 0;
    last_activity = 0;
    measure_up_l1 = 0;
    up_l1_requests = 0;
    up_l1_worst = 0;
    prev_up_pm_req = 2'd0;
    measure_clk_en = 0;
    clk_en_cycles = 0;
    foreach (clk_en_on[p]) clk_en_on[p] = 0;
    foreach (exit_wait[p]) exit_wait[p] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    dummy = $urandom(seed);
    if (tls_pkg::CFG_DEFAULT.num_dsp != NUM_DSP || tls_pkg::CFG_DEFAULT.mps_bytes != MPS_BYTES)
      $fatal(1, "build: testbench and design disagree on the build");
    env   = new();
    model = env.model;
    test  = new(test_name);
    $display("test %s seed %0d build N=%0d MPS=%0d", test_name, seed, NUM_DSP, MPS_BYTES);
    if ($test$plusargs("verbose")) model.verbose = 1;
    repeat (2) @(posedge clk);
    tb_rst_n = 1'b1;
    test.run();
  end

endmodule
