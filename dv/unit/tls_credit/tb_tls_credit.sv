// Unit testbench of the source buffer, credit counters and partner credits.
module tb_tls_credit;
  import tls_pkg::*;

  localparam int unsigned MAX_CYCLES = 600000;
  localparam int unsigned SEED = 32'h7e50_c0de;

  logic clk;
  logic [1:0] done;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One bench on the upstream port, where the writer takes its bank, and one on a downstream
  // port, where the writer yields to reads through the holding register.
  tb_tls_credit_bench #(
      .PORT(0)
  ) u_up (
      .clk_i (clk),
      .done_o(done[0])
  );

  tb_tls_credit_bench #(
      .PORT(1)
  ) u_dn (
      .clk_i (clk),
      .done_o(done[1])
  );

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    while (done != 2'b11) begin
      @(posedge clk);
      cycle++;
      if (cycle > longint'(MAX_CYCLES)) begin
        $fatal(1, "watchdog: no finish after %0d cycles (done %b)", MAX_CYCLES, done);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

module tb_tls_credit_bench
  import tls_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic clk_i,
    output logic done_o
);

  localparam tls_cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned NUM_PORTS = CFG.num_dsp + 1;
  localparam int unsigned ENTRIES = tls_hdr_entries(CFG, PORT);
  localparam int unsigned SLOTS = tls_slots(CFG, PORT);
  localparam int unsigned SLOT_WORDS = tls_slot_words(CFG);
  localparam int unsigned MPS_DW = CFG.mps_bytes / 4;

  typedef enum int {
    MODE_RANDOM,
    MODE_QUIESCE,
    MODE_OVERFLOW,
    MODE_SPARE
  } mode_e;

  // ADVERTISED CREDITS, FROM THE CONFIGURATION
  int unsigned adv_hdr[NUM_CLASSES];
  int unsigned adv_data[NUM_CLASSES];


  // DUT
  logic rst_n;
  logic port_rst;
  logic in_valid;
  logic in_ready;
  tls_ing_word_t in_word;
  tls_desc_t in_desc;
  logic link_valid;
  tls_link_t link;
  logic rd_valid;
  tls_rd_req_t rd_req;
  tls_word_t rd_data;
  logic [1:0] bank_busy;
  logic wr_active;
  tls_entry_t wr_entry;
  tls_widx_t wr_words;
  tls_entry_map_t aborted;
  logic [NUM_PORTS-1:0] rel_valid;
  tls_entry_t [NUM_PORTS-1:0] rel_entry;
  logic fc_out_valid;
  logic fc_out_ready;
  tls_class_e fc_out_type;
  logic [HCRED_W-1:0] fc_out_hdr;
  logic [DCRED_W-1:0] fc_out_data;
  logic fc_init_ready;
  logic fc_in_valid;
  logic fc_in_init;
  tls_class_e fc_in_type;
  logic [HCRED_W-1:0] fc_in_hdr;
  logic [DCRED_W-1:0] fc_in_data;
  tls_credit_avail_t [NUM_CLASSES-1:0] eg_avail;
  logic eg_consume_valid;
  tls_credit_use_t eg_consume;
  logic eg_refund_valid;
  tls_credit_use_t eg_refund;
  logic err_valid;
  tls_err_t err;
  logic holds;
  logic fc_pending;

  tls_credit #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .port_rst_i        (port_rst),
      .in_valid_i        (in_valid),
      .in_ready_o        (in_ready),
      .in_word_i         (in_word),
      .in_desc_i         (in_desc),
      .link_valid_o      (link_valid),
      .link_o            (link),
      .rd_valid_i        (rd_valid),
      .rd_req_i          (rd_req),
      .rd_data_o         (rd_data),
      .bank_busy_o       (bank_busy),
      .wr_active_o       (wr_active),
      .wr_entry_o        (wr_entry),
      .wr_words_o        (wr_words),
      .aborted_o         (aborted),
      .rel_valid_i       (rel_valid),
      .rel_entry_i       (rel_entry),
      .fc_out_valid_o    (fc_out_valid),
      .fc_out_ready_i    (fc_out_ready),
      .fc_out_type_o     (fc_out_type),
      .fc_out_hdr_o      (fc_out_hdr),
      .fc_out_data_o     (fc_out_data),
      .fc_init_ready_o   (fc_init_ready),
      .fc_in_valid_i     (fc_in_valid),
      .fc_in_init_i      (fc_in_init),
      .fc_in_type_i      (fc_in_type),
      .fc_in_hdr_i       (fc_in_hdr),
      .fc_in_data_i      (fc_in_data),
      .eg_avail_o        (eg_avail),
      .eg_consume_valid_i(eg_consume_valid),
      .eg_consume_i      (eg_consume),
      .eg_refund_valid_i (eg_refund_valid),
      .eg_refund_i       (eg_refund),
      .err_valid_o       (err_valid),
      .err_o             (err),
      .holds_o           (holds),
      .fc_pending_o      (fc_pending)
  );

  // TLP RECORD
  class tlp_c;
    int unsigned id;
    tls_desc_t desc;
    tls_word_t words[$];  // words to send, fewer or more than nwords when the length is wrong
    bit fail;
    bit rx_err;
    int unsigned sent;
    bit started;
    bit ovf;
    bit counted;
    bit stored;
    int entry;
    bit complete;
    longint unsigned complete_cycle;
    bit aborted_exp;
    bit noret;
    int unsigned rel_left;
  endclass

  // RANDOM HELPERS
  function automatic int unsigned rnd(int unsigned n);
    return (n == 0) ? 0 : $urandom_range(n - 1, 0);
  endfunction

  function automatic bit pct(int unsigned p);
    return $urandom_range(99, 0) < p;
  endfunction

  function automatic tls_word_t rnd_word();
    tls_word_t w;
    for (int i = 0; i < 8; i++) begin
      w[32*i+:32] = $urandom;
    end
    return w;
  endfunction

  // MODEL STATE
  longint unsigned cycle;
  bit in_reset;
  mode_e mode;
  bit egress_pause;
  int overflow_cls;
  int overflow_data;
  int unsigned overflow_left;
  bit spare_multi;
  int unsigned spare_stalls;

  logic [HCRED_W-1:0] cl_hdr[NUM_CLASSES];  // partner's view of our allocated credits
  logic [DCRED_W-1:0] cl_data[NUM_CLASSES];
  logic [HCRED_W-1:0] cc_hdr[NUM_CLASSES];  // credits we sent against them
  logic [DCRED_W-1:0] cc_data[NUM_CLASSES];
  logic [HCRED_W-1:0] ca_hdr_model[NUM_CLASSES];  // advertised plus every return so far
  logic [DCRED_W-1:0] ca_data_model[NUM_CLASSES];

  tlp_c live[ENTRIES];
  int unsigned live_count;
  tlp_c cur_tlp;
  int unsigned cur_idx;
  bit presented;
  bit first_access;
  tlp_c exp_link;
  tlp_c exp_link_next;
  tlp_c exp_err;
  tlp_c exp_err_next;
  bit hold_pred;
  bit hold_pred_bank;
  bit hold_pred_next;
  bit hold_pred_bank_next;
  bit rd_check;
  tlp_c rd_check_tlp;
  int unsigned rd_check_k;
  bit open_seen;
  int unsigned init_seq;
  bit early_return;
  bit stall_updates;  // next opening starts with a dropped Cpl and a stalled update channel
  longint unsigned open_cycle;

  tlp_c eg_q[NUM_PORTS][$];
  int unsigned eg_k[NUM_PORTS];
  bit eg_done[NUM_PORTS];
  longint unsigned eg_rel_at[NUM_PORTS];

  // partner credits
  bit pt_init[NUM_CLASSES];
  bit pt_hdr_inf[NUM_CLASSES];
  bit pt_data_inf[NUM_CLASSES];
  logic [HCRED_W-1:0] pt_lim_hdr[NUM_CLASSES];
  logic [DCRED_W-1:0] pt_lim_data[NUM_CLASSES];
  logic [HCRED_W-1:0] pt_used_hdr[NUM_CLASSES];
  logic [DCRED_W-1:0] pt_used_data[NUM_CLASSES];
  int unsigned pt_init_hdr[NUM_CLASSES];
  int unsigned pt_init_data[NUM_CLASSES];
  int unsigned pt_out[NUM_CLASSES][$];  // consumed data credits that may be refunded
  bit pt_early_update_sent;

  // statistics
  int unsigned n_tlps;
  int unsigned n_stored;
  int unsigned n_dropped;
  int unsigned n_ovf;
  int unsigned n_err_seen;
  int unsigned n_reads;
  int unsigned n_holds;
  int unsigned n_aborted;
  int unsigned n_port_rst;
  int unsigned n_fc_out;
  int unsigned n_multi_release;
  int unsigned n_stalls;
  int unsigned tlp_ids;

  function automatic void reset_model();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cl_hdr[c] = '0;
      cl_data[c] = '0;
      cc_hdr[c] = '0;
      cc_data[c] = '0;
      ca_hdr_model[c] = HCRED_W'(adv_hdr[c]);
      ca_data_model[c] = DCRED_W'(adv_data[c]);
    end
    cur_tlp = null;
    cur_idx = 0;
    presented = 1'b0;
    first_access = 1'b0;
    exp_link = null;
    exp_link_next = null;
    exp_err = null;
    exp_err_next = null;
    hold_pred = 1'b0;
    hold_pred_next = 1'b0;
    rd_check = 1'b0;
    open_seen = 1'b0;
    init_seq = 0;
    reset_partner();
  endfunction

  function automatic void reset_partner();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pt_init[c] = 1'b0;
      pt_hdr_inf[c] = 1'b0;
      pt_data_inf[c] = 1'b0;
      pt_lim_hdr[c] = '0;
      pt_lim_data[c] = '0;
      pt_used_hdr[c] = '0;
      pt_used_data[c] = '0;
      pt_out[c].delete();
    end
    pt_early_update_sent = 1'b0;
  endfunction

  function automatic void forget_entries();
    for (int h = 0; h < ENTRIES; h++) begin
      live[h] = null;
    end
    live_count = 0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      eg_q[e].delete();
      eg_k[e] = 0;
      eg_done[e] = 1'b0;
    end
  endfunction

  // CREDIT ARITHMETIC
  function automatic logic [HCRED_W-1:0] room_hdr(int c);
    return cl_hdr[c] - cc_hdr[c];
  endfunction

  function automatic logic [DCRED_W-1:0] room_data(int c);
    return cl_data[c] - cc_data[c];
  endfunction

  function automatic bit fits(tlp_c t);
    int c;
    c = int'(t.desc.rx_cls);
    return (room_hdr(c) >= 1) && (room_data(c) >= DCRED_W'(t.desc.rx_dcred));
  endfunction

  function automatic void give_back(tlp_c t);
    int c;
    c = int'(t.desc.rx_cls);
    ca_hdr_model[c] = ca_hdr_model[c] + 1'b1;
    ca_data_model[c] = ca_data_model[c] + DCRED_W'(t.desc.rx_dcred);
  endfunction

  // An entry leaves the model once every egress released it and its last word is in.
  function automatic void try_retire(tlp_c t);
    if (t.entry >= 0 && t.complete && t.rel_left == 0) begin
      live[t.entry] = null;
      live_count--;
      if (!t.noret) begin
        give_back(t);
      end
      t.entry = -1;
    end
  endfunction

  // TLP GENERATOR
  function automatic tlp_c gen_tlp(int forced_cls, int data_mode, bit allow_err);
    tlp_c t;
    int unsigned roll;
    int unsigned hdr_dw;
    int unsigned len_dw;
    int unsigned nwords;
    int unsigned nsend;
    int unsigned dcred;
    tls_action_e action;
    tls_class_e cls;
    logic [95:0] noise;
    t = new();
    t.id = tlp_ids++;
    t.entry = -1;
    roll = rnd(100);
    if (forced_cls >= 0) begin
      action = ACT_FORWARD;
      cls = tls_class_e'(forced_cls);
    end else if (roll < 62) begin
      action = ACT_FORWARD;
      cls = tls_class_e'(rnd(3));
    end else if (roll < 74) begin
      action = ACT_DROP;
      cls = pct(50) ? CLS_P : CLS_CPL;
    end else if (roll < 88) begin
      action = ACT_CPL_GEN;
      cls = CLS_NP;
    end else begin
      action = ACT_CONSUME;
      cls = CLS_P;
    end
    hdr_dw = pct(50) ? 4 : 3;
    if (cls == CLS_NP) begin
      len_dw = pct(60) ? 0 : 1 + rnd(8);
    end else begin
      len_dw = pct(25) ? 0 : 1 + rnd(MPS_DW);
    end
    if (action == ACT_CONSUME || data_mode == 0) begin
      len_dw = 0;
    end else if (data_mode == 2) begin
      len_dw = 8 + rnd(MPS_DW - 7);
    end
    nwords = (hdr_dw + len_dw + 7) / 8;
    // A dropped TLP may be far longer than Max_Payload_Size, so count its data credits apart.
    dcred  = (len_dw + 3) / 4;
    if (action == ACT_DROP && pct(30)) begin
      dcred = 1 + rnd(adv_data[cls]);
    end
    noise = {$urandom, $urandom, $urandom};
    t.desc = noise[$bits(tls_desc_t)-1:0];
    t.desc.info.action = action;
    t.desc.info.cls = cls;
    t.desc.info.dcred = TLP_DCRED_W'((len_dw + 3) / 4);
    t.desc.info.nwords = tls_widx_t'(nwords);
    t.desc.info.last_dwc = UP_DWC_W'((hdr_dw + len_dw - 1) % 8 + 1);
    t.desc.rx_cls = cls;
    t.desc.rx_dcred = RX_DCRED_W'(dcred);
    t.desc.egress_mask = '0;
    case (action)
      ACT_FORWARD: begin
        if (pct(60)) begin
          t.desc.egress_mask[rnd(NUM_PORTS)] = 1'b1;
        end else begin
          while (t.desc.egress_mask == '0) begin
            t.desc.egress_mask = tls_mask_t'(rnd(1 << NUM_PORTS));
          end
        end
      end
      ACT_CPL_GEN: t.desc.egress_mask[PORT] = 1'b1;
      ACT_CONSUME: t.desc.egress_mask[0] = 1'b1;
      default: t.desc.egress_mask = tls_mask_t'(rnd(1 << NUM_PORTS));
    endcase
    if (allow_err) begin
      t.rx_err = pct(5);
      t.fail   = t.rx_err || pct(4);
    end
    nsend = nwords;
    if (t.fail && pct(60)) begin
      nsend = 1 + rnd((nwords + 1 < SLOT_WORDS + 1) ? nwords + 1 : SLOT_WORDS + 1);
    end
    for (int unsigned k = 0; k < nsend; k++) begin
      t.words.push_back(rnd_word());
    end
    return t;
  endfunction

  // SAMPLE AT EVERY RISING EDGE
  function automatic bit stored_payload(tlp_c t, int unsigned k);
    return t.stored && (k >= 1) && (k < t.desc.info.nwords) && (k <= SLOT_WORDS);
  endfunction

  function automatic void fail_now(string what);
    $fatal(1, "port %0d cycle %0d: %s", PORT, cycle, what);
  endfunction

  task automatic sample ();
    bit fire;
    logic [1:0] busy_exp;

    cycle++;
    if (!rst_n) begin
      // Flops start from random values and clear at the first edge in reset.
      if (in_reset && (fc_init_ready || in_ready || link_valid || err_valid || fc_out_valid || holds)) begin
        fail_now("outputs active in reset");
      end
      if (in_reset && eg_avail != '0) begin
        fail_now("partner credits shown in reset");
      end
      reset_model();
      forget_entries();
      in_reset = 1'b1;
      return;
    end
    in_reset = 1'b0;

    // links and errors due from the last cycle
    exp_link = exp_link_next;
    exp_link_next = null;
    exp_err = exp_err_next;
    exp_err_next = null;
    hold_pred = hold_pred_next;
    hold_pred_bank = hold_pred_bank_next;
    hold_pred_next = 1'b0;

    if (exp_link != null) begin
      if (!link_valid) fail_now($sformatf("missing link of TLP %0d", exp_link.id));
      if (link.src != tls_port_t'(PORT)) fail_now("link source");
      if (link.egress_mask != exp_link.desc.egress_mask) fail_now("link egress mask");
      if (link.info != exp_link.desc.info) fail_now("link info");
      if (32'(link.entry) >= ENTRIES) fail_now("link entry beyond the header store");
      if (live[int'(link.entry)] != null) begin
        fail_now($sformatf(
                 "entry %0d linked while TLP %0d holds it", link.entry, live[int'(link.entry)].id));
      end
      exp_link.entry = int'(link.entry);
      live[int'(link.entry)] = exp_link;
      live_count++;
      exp_link.rel_left = 0;
      for (int e = 0; e < NUM_PORTS; e++) begin
        if (exp_link.desc.egress_mask[e]) begin
          eg_q[e].push_back(exp_link);
          exp_link.rel_left++;
        end
      end
    end else if (link_valid) begin
      fail_now("unexpected link");
    end

    if (exp_err != null) begin
      if (!err_valid) fail_now($sformatf("missing overflow report of TLP %0d", exp_err.id));
      if (err.code != ERR_OVERFLOW) fail_now("error code");
      if (err.hdr_log != exp_err.words[0][127:0]) fail_now("overflow header log");
      n_err_seen++;
    end else if (err_valid) begin
      fail_now("unexpected error report");
    end

    // buffer state as of the end of the last cycle
    if ((live_count != 0 || (cur_tlp != null && cur_tlp.started)) && !holds) begin
      fail_now("holds low while the buffer holds a TLP");
    end

    // write progress
    if (wr_active && live[int'(wr_entry)] != null) begin
      tlp_c t;
      t = live[int'(wr_entry)];
      if (32'(wr_words) > t.sent || wr_words > t.desc.info.nwords) begin
        fail_now($sformatf(
                 "entry %0d shows %0d words written, TLP %0d has %0d of %0d",
                 wr_entry,
                 wr_words,
                 t.id,
                 t.sent,
                 t.desc.info.nwords
                 ));
      end
    end

    // read data due from the last cycle
    if (rd_check) begin
      if (rd_check_k >= rd_check_tlp.sent) begin
        fail_now($sformatf(
                 "read of word %0d of TLP %0d, only %0d received",
                 rd_check_k,
                 rd_check_tlp.id,
                 rd_check_tlp.sent
                 ));
      end
      if (rd_data != rd_check_tlp.words[rd_check_k]) begin
        fail_now($sformatf("data of TLP %0d word %0d", rd_check_tlp.id, rd_check_k));
      end
      rd_check = 1'b0;
    end

    // port opening
    if (fc_init_ready && !open_seen) begin
      if (live_count != 0) fail_now("port opened with entries from before its reset");
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (ca_hdr_model[c] != HCRED_W'(adv_hdr[c]) ||
            ca_data_model[c] != DCRED_W'(adv_data[c])) begin
          fail_now("credit model not at the advertised values on opening");
        end
        cl_hdr[c]  = HCRED_W'(adv_hdr[c]);
        cl_data[c] = DCRED_W'(adv_data[c]);
        cc_hdr[c]  = '0;
        cc_data[c] = '0;
      end
      open_seen  = 1'b1;
      init_seq   = 0;
      open_cycle = cycle;
    end else if (!fc_init_ready && open_seen && !port_rst) begin
      fail_now("port closed without a reset");
    end

    // port reset
    if (port_rst) begin
      if (in_ready) fail_now("input ready in port reset");
      if (cur_tlp != null && cur_tlp.started && !cur_tlp.complete) begin
        cur_tlp.complete = 1'b1;
        cur_tlp.complete_cycle = cycle;
        if (cur_tlp.stored) begin
          cur_tlp.aborted_exp = 1'b1;
          n_aborted++;
        end
        try_retire(cur_tlp);
      end
      cur_tlp   = null;
      cur_idx   = 0;
      presented = 1'b0;
      for (int h = 0; h < ENTRIES; h++) begin
        if (live[h] != null) begin
          live[h].noret = 1'b1;
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ca_hdr_model[c]  = HCRED_W'(adv_hdr[c]);
        ca_data_model[c] = DCRED_W'(adv_data[c]);
        cl_hdr[c]        = '0;
        cl_data[c]       = '0;
        cc_hdr[c]        = '0;
        cc_data[c]       = '0;
      end
      open_seen = 1'b0;
    end

    // bank rules
    fire = in_valid && in_ready;
    busy_exp = '0;
    if (PORT == 0) begin
      if (fire && cur_tlp != null && !in_word.sop && stored_payload(cur_tlp, cur_idx)) begin
        busy_exp[(cur_idx-1)%2] = 1'b1;
      end
    end else if (hold_pred) begin
      busy_exp[hold_pred_bank] = 1'b1;
      if (in_ready) fail_now("input ready while the holding register is full");
      n_holds++;
    end
    if (bank_busy != busy_exp) begin
      fail_now($sformatf("bank_busy %b, expected %b", bank_busy, busy_exp));
    end

    // ingress
    if (in_valid && !in_ready && !port_rst) n_stalls++;
    if (mode == MODE_SPARE && in_valid && !in_ready) begin
      int unsigned slots_held;
      slots_held = 0;
      for (int h = 0; h < ENTRIES; h++) begin
        if (live[h] != null && live[h].desc.info.nwords > 1) slots_held++;
      end
      if (!(live_count == ENTRIES || (in_word.sop && in_desc.info.nwords > 1 && slots_held == SLOTS)))
      begin
        fail_now($sformatf(
                 "input stalled with %0d entries and %0d slots held", live_count, slots_held));
      end
      spare_stalls++;
    end
    if (fire) begin
      tlp_c t;
      int   c;
      t = cur_tlp;
      if (t == null) fail_now("word taken with nothing presented");
      if (in_word.data != t.words[cur_idx]) fail_now("bench framing");
      c = int'(t.desc.rx_cls);
      if (cur_idx == 0) begin
        t.started = 1'b1;
        t.ovf = !fits(t);
        t.counted = !t.ovf;
        t.stored = t.counted && (t.desc.info.action != ACT_DROP);
        if (t.counted) begin
          cc_hdr[c]  = cc_hdr[c] + 1'b1;
          cc_data[c] = cc_data[c] + DCRED_W'(t.desc.rx_dcred);
        end
        if (t.stored && t.desc.info.action == ACT_FORWARD) begin
          exp_link_next = t;
        end
        n_tlps++;
        if (t.ovf) n_ovf++;
        if (t.stored) n_stored++;
        if (!t.stored && !t.ovf) n_dropped++;
      end
      if (PORT != 0 && rd_valid && rd_req.widx != 0 && stored_payload(
              t, cur_idx
          ) && ((rd_req.widx - 1) % 2 == (cur_idx - 1) % 2)) begin
        hold_pred_next = 1'b1;
        hold_pred_bank_next = 1'((cur_idx - 1) % 2);
      end
      t.sent++;
      if (in_word.eop) begin
        t.complete = 1'b1;
        t.complete_cycle = cycle;
        if (t.rx_err && t.counted) begin
          cc_hdr[c]  = cc_hdr[c] - 1'b1;
          cc_data[c] = cc_data[c] - DCRED_W'(t.desc.rx_dcred);
        end
        if (t.rx_err) t.noret = 1'b1;
        if (t.stored && t.fail) begin
          t.aborted_exp = 1'b1;
          n_aborted++;
        end
        if (t.stored && t.desc.info.action != ACT_FORWARD && !t.rx_err) begin
          exp_link_next = t;
        end
        if (t.counted && !t.stored && !t.rx_err) begin
          give_back(t);
        end
        if (t.ovf && !t.rx_err) begin
          exp_err_next = t;
        end
        try_retire(t);
        cur_tlp = null;
        cur_idx = 0;
      end else begin
        cur_idx++;
      end
      presented = 1'b0;
    end

    // reads issued this cycle
    if (rd_valid) begin
      tlp_c t;
      t = live[int'(rd_req.entry)];
      if (t == null) fail_now("bench read of a free entry");
      rd_check = 1'b1;
      rd_check_tlp = t;
      rd_check_k = rd_req.widx;
      n_reads++;
    end

    // releases issued this cycle
    if ($countones(rel_valid) > 1) n_multi_release++;
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (rel_valid[e]) begin
        tlp_c t;
        t = live[int'(rel_entry[e])];
        if (t == null) fail_now("bench release of a free entry");
        t.rel_left--;
        try_retire(t);
      end
    end

    // flow-control updates
    if (fc_out_valid && !fc_init_ready) fail_now("update before the port is ready");
    if (fc_out_valid && !fc_pending) fail_now("update sent while nothing is pending");
    if (fc_out_valid && fc_out_ready && !port_rst && open_seen) begin
      int c;
      c = int'(fc_out_type);
      n_fc_out++;
      if (c >= NUM_CLASSES) fail_now("update type");
      if (init_seq < NUM_CLASSES) begin
        if (c != int'(init_seq)) fail_now("InitFC order");
        if (fc_out_hdr != HCRED_W'(adv_hdr[c]) || fc_out_data != DCRED_W'(adv_data[c])) begin
          fail_now("InitFC values");
        end
        init_seq++;
      end else begin
        if (HCRED_W'(fc_out_hdr - cl_hdr[c]) > HCRED_W'(ca_hdr_model[c] - cl_hdr[c]) ||
            DCRED_W'(fc_out_data - cl_data[c]) > DCRED_W'(ca_data_model[c] - cl_data[c])) begin
          fail_now($sformatf("update of class %0d ahead of the credits returned", c));
        end
        cl_hdr[c]  = fc_out_hdr;
        cl_data[c] = fc_out_data;
      end
    end

    // aborted map and hold flag
    for (int h = 0; h < ENTRIES; h++) begin
      if (live[h] != null) begin
        if (wr_active && int'(wr_entry) == h) begin
          if (aborted[h]) fail_now($sformatf("entry %0d marked aborted while written", h));
        end else if (live[h].aborted_exp && live[h].complete && cycle > live[h].complete_cycle)
        begin
          if (!aborted[h]) fail_now($sformatf("entry %0d not marked aborted", h));
        end else if (!live[h].aborted_exp && aborted[h]) begin
          fail_now($sformatf("entry %0d marked aborted", h));
        end
      end
    end

    // partner credits
    for (int c = 0; c < NUM_CLASSES; c++) begin
      tls_credit_avail_t exp;
      exp = '0;
      if (pt_init[c]) begin
        exp.hdr = pt_lim_hdr[c] - pt_used_hdr[c];
        exp.data = pt_lim_data[c] - pt_used_data[c];
        exp.hdr_inf = pt_hdr_inf[c];
        exp.data_inf = pt_data_inf[c];
      end
      if (eg_avail[c] != exp) begin
        fail_now($sformatf("partner credits of class %0d: %p, expected %p", c, eg_avail[c], exp));
      end
    end
    if (!port_rst) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bit fc_here;
        fc_here = fc_in_valid && (int'(fc_in_type) == c);
        if (fc_here && fc_in_init) begin
          pt_init[c] = 1'b1;
          pt_hdr_inf[c] = (fc_in_hdr == '0);
          pt_data_inf[c] = (fc_in_data == '0);
          pt_lim_hdr[c] = fc_in_hdr;
          pt_lim_data[c] = fc_in_data;
          pt_used_hdr[c] = '0;
          pt_used_data[c] = '0;
        end else begin
          if (fc_here && pt_init[c]) begin
            pt_lim_hdr[c]  = fc_in_hdr;
            pt_lim_data[c] = fc_in_data;
          end
          if (eg_consume_valid && int'(eg_consume.cls) == c) begin
            pt_used_hdr[c]  = pt_used_hdr[c] + 1'b1;
            pt_used_data[c] = pt_used_data[c] + DCRED_W'(eg_consume.dcred);
          end
          if (eg_refund_valid && int'(eg_refund.cls) == c) begin
            pt_used_hdr[c]  = pt_used_hdr[c] - 1'b1;
            pt_used_data[c] = pt_used_data[c] - DCRED_W'(eg_refund.dcred);
          end
        end
      end
    end else begin
      reset_partner();
    end
  endtask

  // DRIVE AFTER EVERY FALLING EDGE
  function automatic bit may_present_sop(tlp_c t);
    if (first_access) return 1'b1;
    if (mode == MODE_OVERFLOW) return 1'b1;
    return open_seen && fits(t);
  endfunction

  task automatic drive_ingress();
    if (!rst_n || port_rst || !fc_init_ready) begin
      in_valid  = 1'b0;
      presented = 1'b0;
      return;
    end
    if (presented) begin
      return;
    end
    if (cur_tlp != null && !cur_tlp.started && mode == MODE_QUIESCE) begin
      cur_tlp = null;
    end
    if (cur_tlp == null) begin
      if (!open_seen && fc_init_ready) begin
        first_access = 1'b1;
      end
      if (first_access && early_return) begin
        cur_tlp = gen_tlp(CLS_CPL, 0, 1'b0);
        cur_tlp.desc.info.action = ACT_DROP;
        early_return = 1'b0;
      end else if (mode == MODE_RANDOM || first_access) begin
        cur_tlp = gen_tlp(-1, 1, 1'b1);
      end else if (mode == MODE_SPARE) begin
        // Every one ends with the RX error flag, so it holds an entry but no credit.
        cur_tlp = gen_tlp(CLS_P, spare_multi ? 2 : 0, 1'b0);
        cur_tlp.rx_err = 1'b1;
        cur_tlp.fail = 1'b1;
      end else if (mode == MODE_OVERFLOW && overflow_left != 0) begin
        cur_tlp = gen_tlp(overflow_cls, overflow_data, 1'b0);
        if (!fits(cur_tlp)) begin
          overflow_left--;
          // The first overflow of a run always ends cleanly, so a report is due.
          if (overflow_left == 0 && pct(30)) begin
            cur_tlp.rx_err = 1'b1;
            cur_tlp.fail   = 1'b1;
          end
        end
      end
      cur_idx = 0;
    end
    in_valid = 1'b0;
    if (cur_tlp == null) begin
      return;
    end
    if (cur_idx == 0 && !may_present_sop(cur_tlp)) begin
      return;
    end
    if (!first_access && pct(20)) begin
      return;
    end
    first_access = 1'b0;
    presented = 1'b1;
    in_valid = 1'b1;
    in_word.sop = (cur_idx == 0);
    in_word.eop = (cur_idx == cur_tlp.words.size() - 1);
    in_word.fail = in_word.eop && cur_tlp.fail;
    in_word.rx_err = in_word.eop && cur_tlp.rx_err;
    in_word.data = cur_tlp.words[cur_idx];
    in_desc = cur_tlp.desc;
  endtask

  // Each egress in the mask reads its copy in order, then releases it after a random delay.
  task automatic drive_egress();
    int unsigned candidates[$];
    rd_valid  = 1'b0;
    rel_valid = '0;
    if (!rst_n || egress_pause) begin
      return;
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      tlp_c t;
      int unsigned target;
      int unsigned k;
      if (eg_q[e].size() == 0) continue;
      t = eg_q[e][0];
      if (eg_done[e]) begin
        if (cycle >= eg_rel_at[e] && pct(70)) begin
          rel_valid[e] = 1'b1;
          rel_entry[e] = tls_entry_t'(t.entry);
          void'(eg_q[e].pop_front());
          eg_done[e] = 1'b0;
          eg_k[e] = 0;
        end
        continue;
      end
      if (aborted[t.entry]) begin
        eg_done[e]   = 1'b1;
        eg_rel_at[e] = cycle + 1 + rnd(6);
        continue;
      end
      target = (t.desc.info.action == ACT_FORWARD) ? t.desc.info.nwords : 1;
      k = eg_k[e];
      // The last word waits until the entry is finished, as the crossbar's scheduler does.
      if (wr_active && int'(wr_entry) == t.entry && (k >= wr_words || k + 1 == target)) continue;
      if (k > 0 && bank_busy[(k-1)%2]) continue;
      if (pct(35)) continue;
      candidates.push_back(e);
    end
    if (candidates.size() != 0) begin
      int unsigned e;
      tlp_c t;
      int unsigned target;
      e = candidates[rnd(candidates.size())];
      t = eg_q[e][0];
      target = (t.desc.info.action == ACT_FORWARD) ? t.desc.info.nwords : 1;
      rd_valid = 1'b1;
      rd_req.entry = tls_entry_t'(t.entry);
      rd_req.widx = tls_widx_t'(eg_k[e]);
      eg_k[e]++;
      if (eg_k[e] >= target) begin
        eg_done[e]   = 1'b1;
        eg_rel_at[e] = cycle + 1 + rnd(12);
      end
    end
  endtask

  task automatic drive_partner();
    fc_in_valid = 1'b0;
    eg_consume_valid = 1'b0;
    eg_refund_valid = 1'b0;
    if (!rst_n || port_rst) begin
      return;
    end
    if (pct(6)) begin
      int c;
      c = rnd(3);
      fc_in_valid = 1'b1;
      fc_in_type = tls_class_e'(c);
      if (!pt_init[c]) begin
        // One UpdateFC goes out before any InitFC and must be ignored.
        fc_in_init = pt_early_update_sent;
        pt_early_update_sent = 1'b1;
        pt_init_hdr[c] = pct(20) ? 0 : 1 + rnd(40);
        pt_init_data[c] = pct(20) ? 0 : 1 + rnd(600);
        fc_in_hdr = HCRED_W'(pt_init_hdr[c]);
        fc_in_data = DCRED_W'(pt_init_data[c]);
      end else begin
        fc_in_init = 1'b0;
        fc_in_hdr  = pt_lim_hdr[c];
        fc_in_data = pt_lim_data[c];
        if (!pt_hdr_inf[c] && (pt_lim_hdr[c] - pt_used_hdr[c]) < HCRED_W'(pt_init_hdr[c])) begin
          fc_in_hdr = pt_lim_hdr[c] + HCRED_W'(rnd(6));
        end
        if (!pt_data_inf[c] && (pt_lim_data[c] - pt_used_data[c]) < DCRED_W'(pt_init_data[c])) begin
          fc_in_data = pt_lim_data[c] + DCRED_W'(rnd(80));
        end
      end
    end
    if (pct(30)) begin
      int c;
      int unsigned room;
      c = rnd(3);
      room = pt_data_inf[c] ? 32 : int'(DCRED_W'(pt_lim_data[c] - pt_used_data[c]));
      if (pt_init[c] && (pt_hdr_inf[c] || pt_lim_hdr[c] != pt_used_hdr[c]) &&
          !(fc_in_valid && int'(fc_in_type) == c)) begin
        eg_consume_valid = 1'b1;
        eg_consume.cls   = tls_class_e'(c);
        eg_consume.dcred = TLP_DCRED_W'(rnd(((room < 32) ? room : 32) + 1));
        pt_out[c].push_back(eg_consume.dcred);
      end
    end
    if (pct(12)) begin
      int c;
      c = rnd(3);
      if (pt_out[c].size() != 0 && !(fc_in_valid && int'(fc_in_type) == c)) begin
        int unsigned i;
        i = rnd(pt_out[c].size());
        eg_refund_valid = 1'b1;
        eg_refund.cls = tls_class_e'(c);
        eg_refund.dcred = TLP_DCRED_W'(pt_out[c][i]);
        pt_out[c].delete(i);
      end
    end
  endtask

  always @(posedge clk_i) begin
    sample ();
  end

  always @(negedge clk_i) begin
    logic [1:0] busy_before;
    fc_out_ready = pct(60) && !(open_seen && cycle < open_cycle + 8 && stall_updates);
    drive_ingress();
    #1;
    busy_before = bank_busy;
    drive_egress();
    drive_partner();
    #1;
    if (bank_busy != busy_before) begin
      fail_now("bank_busy follows the read request");
    end
  end

  // CHECKS AT IDLE
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic quiesce_and_check(string where);
    int unsigned quiet;
    int unsigned waited;
    int unsigned free_entries;
    int unsigned free_slots;
    mode = MODE_QUIESCE;
    egress_pause = 1'b0;
    quiet = 0;
    waited = 0;
    while (quiet < 16) begin
      @(posedge clk_i);
      waited++;
      if (waited > 20000) begin
        fail_now($sformatf(
                 "%s: no idle after %0d cycles (%0d entries live, holds %b)",
                 where,
                 waited,
                 live_count,
                 holds
                 ));
      end
      if (cur_tlp == null && live_count == 0 && !holds && !fc_pending && open_seen &&
          init_seq == NUM_CLASSES) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (cl_hdr[c] != ca_hdr_model[c] || cl_data[c] != ca_data_model[c]) begin
        fail_now($sformatf(
                 "%s: class %0d updates %0d/%0d, model %0d/%0d",
                 where,
                 c,
                 cl_hdr[c],
                 cl_data[c],
                 ca_hdr_model[c],
                 ca_data_model[c]
                 ));
      end
      if (room_hdr(c) != HCRED_W'(adv_hdr[c]) || room_data(c) != DCRED_W'(adv_data[c])) begin
        fail_now($sformatf(
                 "%s: class %0d credits %0d/%0d not back to %0d/%0d",
                 where,
                 c,
                 room_hdr(
                     c
                 ),
                 room_data(
                     c
                 ),
                 adv_hdr[c],
                 adv_data[c]
                 ));
      end
    end
    if (aborted != '0) begin
      fail_now($sformatf("%s: aborted flags left on free entries", where));
    end
    free_entries = $countones(u_dut.u_entry_alloc.free_q) + 32'(u_dut.u_entry_alloc.next_valid_q);
    free_slots   = $countones(u_dut.u_slot_alloc.free_q) + 32'(u_dut.u_slot_alloc.next_valid_q);
    if (free_entries != ENTRIES || free_slots != SLOTS) begin
      fail_now($sformatf(
               "%s: %0d of %0d entries and %0d of %0d slots free",
               where,
               free_entries,
               ENTRIES,
               free_slots,
               SLOTS
               ));
    end
    $display("port %0d: idle after %s at cycle %0d, every credit and entry back", PORT, where,
             cycle);
  endtask

  // Fill one class with releases held back, then send past its credits.
  task automatic overflow_run(int cls, int data_mode);
    int unsigned seen_before;
    quiesce_and_check("traffic");
    seen_before = n_err_seen;
    egress_pause = 1'b1;
    overflow_cls = cls;
    overflow_data = data_mode;
    overflow_left = 2;
    mode = MODE_OVERFLOW;
    while (overflow_left != 0 || cur_tlp != null) begin
      @(posedge clk_i);
    end
    wait_cycles(4);
    if (n_err_seen == seen_before) begin
      fail_now("overflow run reported nothing");
    end
    quiesce_and_check($sformatf("overflow of class %0d", cls));
    mode = MODE_RANDOM;
  endtask

  // Hold entries that carry no credits until the buffer runs out, which must stall the input.
  task automatic spare_run(bit multi);
    quiesce_and_check("traffic");
    egress_pause = 1'b1;
    spare_multi = multi;
    spare_stalls = 0;
    mode = MODE_SPARE;
    while (spare_stalls < 10) begin
      @(posedge clk_i);
    end
    mode = MODE_QUIESCE;
    quiesce_and_check(multi ? "slots exhausted" : "entries exhausted");
    mode = MODE_RANDOM;
  endtask

  task automatic core_reset(int unsigned cycles);
    @(negedge clk_i);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  task automatic port_reset(int unsigned cycles);
    @(negedge clk_i);
    port_rst = 1'b1;
    n_port_rst++;
    repeat (cycles) @(negedge clk_i);
    port_rst = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    adv_hdr[CLS_P] = (PORT == 0) ? CFG.up_ph : CFG.dn_ph;
    adv_hdr[CLS_NP] = (PORT == 0) ? CFG.up_nph : CFG.dn_nph;
    adv_hdr[CLS_CPL] = (PORT == 0) ? CFG.up_cplh : CFG.dn_cplh;
    adv_data[CLS_P] = (PORT == 0) ? CFG.up_pd : CFG.dn_pd;
    adv_data[CLS_NP] = (PORT == 0) ? CFG.up_npd : CFG.dn_npd;
    adv_data[CLS_CPL] = (PORT == 0) ? CFG.up_cpld : CFG.dn_cpld;
    done_o = 1'b0;
    in_reset = 1'b0;
    cycle = 0;
    tlp_ids = 0;
    rst_n = 1'b0;
    port_rst = 1'b0;
    in_valid = 1'b0;
    in_word = '0;
    in_desc = '0;
    rd_valid = 1'b0;
    rd_req = '0;
    rel_valid = '0;
    rel_entry = '0;
    fc_out_ready = 1'b0;
    fc_in_valid = 1'b0;
    fc_in_init = 1'b0;
    fc_in_type = CLS_P;
    fc_in_hdr = '0;
    fc_in_data = '0;
    eg_consume_valid = 1'b0;
    eg_consume = '0;
    eg_refund_valid = 1'b0;
    eg_refund = '0;
    egress_pause = 1'b0;
    mode = MODE_RANDOM;
    overflow_left = 0;
    spare_multi = 1'b0;
    spare_stalls = 0;
    early_return = 1'b0;
    stall_updates = 1'b0;
    open_cycle = 0;
    forget_entries();
    reset_model();
    wait_cycles(5);
    @(negedge clk_i);
    rst_n = 1'b1;

    wait_cycles(6000);
    core_reset(3);
    wait_cycles(4000);
    quiesce_and_check("core reset");

    // A return that lands before its class's InitFC goes out must follow as an update.
    early_return  = 1'b1;
    stall_updates = 1'b1;
    core_reset(2);
    quiesce_and_check("early return");
    stall_updates = 1'b0;
    mode = MODE_RANDOM;
    wait_cycles(2000);

    for (int c = 0; c < NUM_CLASSES; c++) begin
      overflow_run(c, 0);
      wait_cycles(300);
      overflow_run(c, 1);
      wait_cycles(300);
    end

    spare_run(1'b1);
    spare_run(1'b0);

    if (PORT != 0) begin
      for (int i = 0; i < 12; i++) begin
        wait_cycles(200 + rnd(400));
        port_reset(1 + rnd(4));
      end
      wait_cycles(2000);
    end

    wait_cycles(6000);
    quiesce_and_check("final traffic");
    $display(
        "port %0d: %0d TLPs (%0d stored, %0d dropped, %0d overflow), %0d reads, %0d holds, %0d aborted, %0d port resets, %0d updates, %0d multi-release cycles, %0d stalls",
        PORT, n_tlps, n_stored, n_dropped, n_ovf, n_reads, n_holds, n_aborted, n_port_rst,
        n_fc_out, n_multi_release, n_stalls);
    if (n_ovf == 0 || n_reads == 0 || n_aborted == 0 || n_multi_release == 0) begin
      fail_now("a stimulus class never occurred");
    end
    if (PORT != 0 && (n_holds == 0 || n_port_rst == 0)) begin
      fail_now("no holding-register or port-reset case occurred");
    end
    done_o = 1'b1;
  end

endmodule
