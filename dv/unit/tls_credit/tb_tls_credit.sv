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
  localparam int unsigned MPS_DW = CFG.mps_bytes / 4;
  localparam int unsigned FREE_LAG = 24;  // cycles a released entry may stay counted as held
  localparam int unsigned DRAIN_CYCLES = 8;  // drain of a port reset before it takes effect

  // SPECIFICATION FIGURES
  // Flow-control table and buffer sizes of the interface specification, written out here
  // apart from the configuration package.
  localparam int unsigned SPEC_PH = (PORT == 0) ? 112 : 56;
  localparam int unsigned SPEC_PD = (PORT == 0) ? 1024 : 512;
  localparam int unsigned SPEC_NPH = (PORT == 0) ? 16 : 8;
  localparam int unsigned SPEC_NPD = 4;
  localparam int unsigned SPEC_SPARES = 4;
  localparam int unsigned MARKERS = (PORT == 0) ? 0 : 1;
  localparam int unsigned COLUMNS = CFG.mps_bytes / 64;  // chunks of one TLP at most
  localparam int unsigned PAY_WORDS = 2 * COLUMNS;

  function automatic int unsigned min_of(int unsigned a, int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Chunk bound of one class at its advertised credits
  function automatic int unsigned class_chunks(int cls);
    case (cls)
      CLS_P: return min_of((SPEC_PD + 3 * SPEC_PH) / 4, SPEC_PH * COLUMNS);
      CLS_CPL: return min_of((SPEC_PD + 2 * SPEC_PH) / 4, SPEC_PH * COLUMNS);
      default: return min_of(SPEC_NPD, SPEC_NPH * COLUMNS);
    endcase
  endfunction

  localparam int unsigned ENTRIES = 2 * SPEC_PH + SPEC_NPH + SPEC_SPARES + MARKERS;
  localparam int unsigned TLP_ENTRIES = ENTRIES - MARKERS;
  localparam int unsigned CHUNKS = class_chunks(CLS_P) + class_chunks(CLS_CPL) +
      class_chunks(CLS_NP) + SPEC_SPARES * COLUMNS;

  typedef enum int {
    MODE_RANDOM,
    MODE_QUIESCE,
    MODE_OVERFLOW,
    MODE_SPARE,
    MODE_FILL,
    MODE_UNLINK
  } mode_e;

  // ADVERTISED CREDITS
  int unsigned adv_hdr[NUM_CLASSES];
  int unsigned adv_data[NUM_CLASSES];


  // DUT
  logic rst_n;
  logic port_rst;
  logic rst_begin;
  logic marker_owed_out;
  logic [NUM_PORTS-1:0] port_live;
  logic in_valid;
  logic in_ready;
  tls_ing_word_t in_word;
  tls_desc_t in_desc;
  logic link_valid;
  tls_link_t link;
  logic unlink_valid;
  tls_link_t unlink;
  logic [NUM_PORTS-1:0] unlink_done;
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
  logic old;
  logic cut_owed;

  tls_credit #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .port_rst_i        (port_rst),
      .rst_begin_i       (rst_begin),
      .marker_owed_o     (marker_owed_out),
      .port_live_i       (port_live),
      .in_valid_i        (in_valid),
      .in_ready_o        (in_ready),
      .in_word_i         (in_word),
      .in_desc_i         (in_desc),
      .link_valid_o      (link_valid),
      .link_o            (link),
      .unlink_valid_o    (unlink_valid),
      .unlink_o          (unlink),
      .unlink_done_i     (unlink_done),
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
      .old_o             (old),
      .cut_owed_i        (cut_owed),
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
    tls_desc_t sent_desc;  // as presented at word 0, before the expected changes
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
    bit marker;
    bit taken_early;  // every egress chose it before its failure was known
    int linked_entry;  // kept after the entry is freed
    int unsigned rel_left;
    int unsigned chunks;  // reserved at its first word, from its header's length
    int unsigned epoch;  // port resets before its first word

    function automatic tlp_c replay(int unsigned new_id);
      tlp_c t;
      t = new();
      t.id = new_id;
      t.desc = sent_desc;
      // The replay is whole, even when the discarded copy was cut short or ran long.
      for (int unsigned k = 0; k < desc.info.nwords; k++) begin
        t.words.push_back((k < words.size()) ? words[k] : words[0] ^ tls_word_t'(k));
      end
      t.entry = -1;
      t.chunks = chunks;
      return t;
    endfunction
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
  tlp_c fill_q[$];
  tlp_c replay_tlp;
  bit port_rst_q;
  bit marker_due_model;  // the reset now draining owes a marker
  bit marker_owed;
  longint unsigned marker_due;  // cycle by which the owed marker must be linked
  tlp_c marker_tlp;  // marker of this port until it is released
  longint unsigned retired_at[$];  // cycles of recent frees, for the stall rule
  int unsigned retired_chunks[$];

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
  tlp_c exp_turn_off;  // dropped PME_Turn_Off, linked with an empty mask and no entry
  tlp_c exp_turn_off_next;
  tlp_c exp_err;
  tlp_c exp_err_next;
  tlp_c exp_unlink;
  tlp_c exp_unlink_next;
  tlp_c unlink_answer_tlp;  // answer decided at the last edge, driven in this cycle
  logic [NUM_PORTS-1:0] unlink_answer;
  tlp_c unlink_driven_tlp;
  bit unlink_prev;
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
  int unsigned n_cut_holds;  // openings that waited for cut-off requests alone
  bit cut_owed_q;
  bit cut_hold_seen;
  int unsigned n_fc_out;
  int unsigned n_multi_release;
  int unsigned n_stalls;
  int unsigned n_replays;
  int unsigned n_markers;
  int unsigned n_markers_merged;
  int unsigned n_markers_renewed;
  int unsigned n_turn_off_cut;
  int unsigned n_fills;
  int unsigned n_unlinks;
  int unsigned n_unlink_partial;  // broadcast taken by some egresses and unlinked at the others
  int unsigned n_unlink_none;  // every egress had taken it
  int unsigned n_unlink_reset;  // ended by a port reset
  int unsigned n_unlink_then_link;  // next TLP linked in the cycle after the unlink
  int unsigned n_unlink_run;
  int unsigned n_unlink_clean;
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
    exp_turn_off = null;
    exp_turn_off_next = null;
    exp_err = null;
    exp_err_next = null;
    exp_unlink = null;
    exp_unlink_next = null;
    unlink_answer_tlp = null;
    unlink_answer = '0;
    unlink_driven_tlp = null;
    unlink_prev = 1'b0;
    hold_pred = 1'b0;
    hold_pred_next = 1'b0;
    rd_check = 1'b0;
    open_seen = 1'b0;
    init_seq = 0;
    replay_tlp = null;
    port_rst_q = 1'b1;
    marker_due_model = 1'b0;
    marker_owed = 1'b0;
    marker_tlp = null;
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
    retired_at.delete();
    retired_chunks.delete();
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
      retired_at.push_back(cycle);
      retired_chunks.push_back(t.chunks);
      if (t.marker) begin
        marker_tlp = null;
        if (marker_owed) begin
          marker_due = cycle + FREE_LAG;
        end
      end
    end
  endfunction

  // BUFFER OCCUPANCY
  // Entries and chunks held by TLPs, counting frees of the last FREE_LAG cycles as still held
  // because the buffer frees them a few cycles after the release.
  function automatic int unsigned entries_held();
    int unsigned n;
    n = live_count - ((marker_tlp != null && marker_tlp.entry >= 0) ? 1 : 0);
    foreach (retired_at[i]) begin
      if (cycle <= retired_at[i] + FREE_LAG) n++;
    end
    return n;
  endfunction

  function automatic int unsigned chunks_held();
    int unsigned n;
    n = 0;
    for (int h = 0; h < ENTRIES; h++) begin
      if (live[h] != null) n += live[h].chunks;
    end
    foreach (retired_at[i]) begin
      if (cycle <= retired_at[i] + FREE_LAG) n += retired_chunks[i];
    end
    return n;
  endfunction

  function automatic void prune_retired();
    while (retired_at.size() != 0 && cycle > retired_at[0] + FREE_LAG) begin
      void'(retired_at.pop_front());
      void'(retired_chunks.pop_front());
    end
  endfunction

  // Chunks reserved by a TLP at its first word, whatever happens to it later.
  function automatic int unsigned need_of(tls_desc_t desc);
    return min_of(int'(desc.info.nwords) / 2, COLUMNS);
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
    hdr_dw = (pct(50) ? 4 : 3) + (pct(30) ? 1 : 0);  // a digest counts as a header dword here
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
    if (nwords > 31) nwords = 31;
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
      nsend = 1 + rnd(min_of(nwords + 1, PAY_WORDS + 1));
    end
    for (int unsigned k = 0; k < nsend; k++) begin
      t.words.push_back(rnd_word());
    end
    t.chunks = need_of(t.desc);
    return t;
  endfunction

  // One forwarded TLP with a given header size, digest and data length, for buffer fills.
  function automatic tlp_c fill_tlp(int cls, int unsigned hdr_dw, int unsigned len_dw);
    tlp_c t;
    t = gen_tlp(cls, 0, 1'b0);
    // No drop at word 0, so every fill TLP is stored.
    t.desc.info.turn_off = 1'b0;
    t.desc.info.unlock = 1'b0;
    t.desc.info.dcred = TLP_DCRED_W'((len_dw + 3) / 4);
    t.desc.info.nwords = tls_widx_t'((hdr_dw + len_dw + 7) / 8);
    t.desc.info.last_dwc = UP_DWC_W'((hdr_dw + len_dw - 1) % 8 + 1);
    t.desc.rx_dcred = RX_DCRED_W'((len_dw + 3) / 4);
    t.words.delete();
    for (int unsigned k = 0; k < (hdr_dw + len_dw + 7) / 8; k++) begin
      t.words.push_back(rnd_word());
    end
    t.chunks = need_of(t.desc);
    return t;
  endfunction

  // The mix that takes the most chunks. Requests get four-dword headers with a digest, so
  // word 0 carries three data dwords and lengths of 4j+1 credits end one dword into a chunk.
  // Completions have three-dword headers and the digest, so 4j+2 credits are their worst.
  function automatic void worst_mix(int cls, ref tlp_c mix[$]);
    int unsigned hdr;
    int unsigned data;
    int unsigned hdr_dw;
    int unsigned base;
    int unsigned big;
    int unsigned n_big;
    int unsigned rest;
    int unsigned total;
    hdr = adv_hdr[cls];
    data = adv_data[cls];
    hdr_dw = (cls == CLS_CPL) ? 4 : 5;
    base = (cls == CLS_CPL) ? 2 : 1;
    big = (CFG.mps_bytes / 16) - 4 + base;
    n_big = 0;
    rest = 0;
    if (data >= base * hdr) begin
      n_big = min_of((data - base * hdr) / (big - base), hdr);
      if (n_big < hdr) rest = data - n_big * big - (hdr - n_big) * base;
    end
    total = 0;
    for (int unsigned i = 0; i < hdr; i++) begin
      int unsigned k;
      if (data < base * hdr) begin
        k = (i < data) ? 1 : 0;
      end else if (i < n_big) begin
        k = big;
      end else begin
        k = base + ((i == n_big) ? rest : 0);
      end
      mix.push_back(fill_tlp(cls, hdr_dw, 4 * k));
      total += mix[$].chunks;
    end
    if (total != class_chunks(cls)) begin
      fail_now($sformatf("worst mix of class %0d takes %0d chunks, bound %0d", cls, total,
                         class_chunks(cls)));
    end
  endfunction

  // Posted writes of 144 and 208 bytes with 64-bit addresses and digests, which reach the
  // posted bound with nine and thirteen credits each. Builds whose payload stops short of
  // 208 bytes take the worst mix instead.
  function automatic void digest_mix(int cls, ref tlp_c mix[$]);
    int unsigned hdr;
    int unsigned data;
    int unsigned n_long;
    hdr  = adv_hdr[cls];
    data = adv_data[cls];
    if (cls != CLS_P || CFG.mps_bytes < 208 || data < 9 * hdr || data > 13 * hdr) begin
      worst_mix(cls, mix);
      return;
    end
    n_long = (data - 9 * hdr) / 4;
    for (int unsigned i = 0; i < hdr; i++) begin
      mix.push_back(fill_tlp(cls, 5, (i < n_long) ? 52 : 36));
    end
  endfunction

  // Lengths of 17 to 32 and 81 to 96 bytes among Max_Payload_Size ones, until the class's
  // header or data credits are used up.
  function automatic void rounding_mix(int cls, ref tlp_c mix[$]);
    int unsigned hdr_left;
    int unsigned data_left;
    hdr_left  = adv_hdr[cls];
    data_left = adv_data[cls];
    while (hdr_left != 0) begin
      int unsigned bytes;
      int unsigned len_dw;
      int unsigned roll;
      roll = rnd(3);
      bytes = (roll == 0) ? 17 + rnd(16) : (roll == 1) ? 81 + rnd(16) : CFG.mps_bytes;
      if (cls == CLS_NP) bytes = 17 + rnd(16);
      len_dw = (bytes + 3) / 4;
      if ((len_dw + 3) / 4 > data_left) len_dw = 4 * data_left;
      mix.push_back(fill_tlp(cls, (pct(50) ? 4 : 3) + (pct(50) ? 1 : 0), len_dw));
      hdr_left--;
      data_left -= (len_dw + 3) / 4;
    end
  endfunction

  // SAMPLE AT EVERY RISING EDGE
  function automatic bit stored_payload(tlp_c t, int unsigned k);
    return t.stored && (k >= 1) && (k < t.desc.info.nwords) && (k <= PAY_WORDS);
  endfunction

  function automatic void fail_now(string what);
    $fatal(1, "port %0d cycle %0d: %s", PORT, cycle, what);
  endfunction

  function automatic void check_marker_link();
    tlp_c t;
    tls_qinfo_t info_exp;
    tls_mask_t mask_exp;
    info_exp = '0;
    info_exp.action = ACT_CONSUME;
    info_exp.cls = CLS_P;
    info_exp.nwords = tls_widx_t'(1);
    info_exp.last_dwc = UP_DWC_W'(4);
    info_exp.marker = 1'b1;
    mask_exp = '0;
    mask_exp[0] = 1'b1;
    if (PORT == 0) fail_now("reset marker from the upstream port");
    if (!marker_owed) begin
      fail_now($sformatf("reset marker with no reset owing one (entry %0d, action %0d, mask %b)",
                         link.entry, link.info.action, link.egress_mask));
    end
    if (link.src != tls_port_t'(PORT)) fail_now("marker source");
    if (link.egress_mask != mask_exp) fail_now("marker egress mask");
    if (link.info != info_exp) fail_now($sformatf("marker info %p", link.info));
    if (32'(link.entry) >= ENTRIES) fail_now("marker entry beyond the header store");
    if (live[int'(link.entry)] != null) fail_now("marker linked into an entry in use");
    t = new();
    t.id = tlp_ids++;
    t.entry = int'(link.entry);
    t.desc = '0;
    t.desc.info = info_exp;
    t.desc.egress_mask = mask_exp;
    t.stored = 1'b1;
    t.started = 1'b1;
    t.complete = 1'b1;
    t.complete_cycle = cycle;
    t.noret = 1'b1;
    t.marker = 1'b1;
    t.rel_left = 1;
    t.chunks = 0;
    live[t.entry] = t;
    live_count++;
    eg_q[0].push_back(t);
    marker_tlp = t;
    marker_owed = 1'b0;
    n_markers++;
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
    exp_turn_off = exp_turn_off_next;
    exp_turn_off_next = null;
    exp_link_next = null;
    exp_err = exp_err_next;
    exp_err_next = null;
    exp_unlink = exp_unlink_next;
    exp_unlink_next = null;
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
      exp_link.linked_entry = int'(link.entry);
      live[int'(link.entry)] = exp_link;
      live_count++;
      exp_link.rel_left = 0;
      for (int e = 0; e < NUM_PORTS; e++) begin
        if (exp_link.desc.egress_mask[e]) begin
          eg_q[e].push_back(exp_link);
          exp_link.rel_left++;
        end
      end
      // A PME_Turn_Off whose every port left live goes nowhere and is freed once written.
      try_retire(exp_link);
    end else if (exp_turn_off != null) begin
      if (!link_valid) fail_now($sformatf("missing link of dropped PME_Turn_Off %0d", exp_turn_off.id));
      if (link.src != tls_port_t'(PORT)) fail_now("link source");
      if (link.egress_mask != '0) fail_now("dropped PME_Turn_Off linked with a nonempty mask");
      if (link.info != exp_turn_off.desc.info) fail_now("link info");
    end else if (link_valid && link.info.marker) begin
      check_marker_link();
    end else if (link_valid) begin
      fail_now("unexpected link");
    end

    // unlink answers driven in the last cycle count as releases
    if (unlink_done != '0) begin
      if (unlink_driven_tlp == null) fail_now("bench unlink answer with no TLP");
      for (int e = 0; e < NUM_PORTS; e++) begin
        if (unlink_done[e]) unlink_driven_tlp.rel_left--;
      end
      try_retire(unlink_driven_tlp);
    end

    // unlink due from the last cycle
    // The bench plays every order in the mask: a copy that its egress has not begun to read is
    // still queued and is taken out, and one that it has begun stays until its release.
    if (link_valid && unlink_prev && !link.info.marker) n_unlink_then_link++;
    unlink_prev = 1'b0;
    if (exp_unlink != null) begin
      tlp_c t;
      int unsigned taken;
      t = exp_unlink;
      if (!unlink_valid) fail_now($sformatf("missing unlink of TLP %0d", t.id));
      if (unlink.src != tls_port_t'(PORT)) fail_now("unlink source");
      if (32'(unlink.entry) != 32'(t.linked_entry)) begin
        fail_now($sformatf("unlink entry %0d, TLP %0d has %0d", unlink.entry, t.id,
                           t.linked_entry));
      end
      if (unlink.egress_mask != t.desc.egress_mask) fail_now("unlink egress mask");
      if (unlink.info != t.desc.info) fail_now("unlink info");
      unlink_answer = '0;
      taken = 0;
      for (int e = 0; e < NUM_PORTS; e++) begin
        if (t.desc.egress_mask[e]) begin
          int found;
          found = -1;
          foreach (eg_q[e][i]) begin
            if (eg_q[e][i] == t) found = i;
          end
          if (found < 0) fail_now($sformatf("TLP %0d gone from egress %0d before its release",
                                            t.id, e));
          if (t.taken_early || (found == 0 && (eg_k[e] != 0 || eg_done[e]))) begin
            taken++;
          end else begin
            eg_q[e].delete(found);
            unlink_answer[e] = 1'b1;
          end
        end
      end
      unlink_answer_tlp = t;
      unlink_prev = 1'b1;
      n_unlinks++;
      if (taken != 0 && unlink_answer != '0) n_unlink_partial++;
      if (unlink_answer == '0) n_unlink_none++;
    end else if (unlink_valid) begin
      fail_now("unexpected unlink");
    end

    if (marker_owed_out != marker_owed) begin
      fail_now($sformatf("marker owed shown as %0d, model %0d", marker_owed_out, marker_owed));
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

    // old entries
    // Every entry held must show old exactly when its TLP arrived before the last port reset.
    for (int h = 0; h < ENTRIES; h++) begin
      if (live[h] != null && !live[h].marker && (old != (live[h].epoch != n_port_rst))) begin
        fail_now($sformatf("entry %0d of TLP %0d shown %s", h, live[h].id, old ? "old" : "new"));
      end
    end
    if (PORT == 0 && old) fail_now("upstream port shows old entries");

    // A reset's cut-off requests keep the port closed until they are answered.
    if (fc_init_ready && !open_seen && cut_owed && cut_owed_q) begin
      fail_now("port opened while requests cut off at its egress were unanswered");
    end
    if (fc_init_ready && !open_seen && cut_hold_seen) n_cut_holds++;
    cut_hold_seen = cut_hold_seen && !fc_init_ready;
    if (cut_owed && !open_seen && !port_rst && live_count == 0 && !marker_owed) begin
      cut_hold_seen = 1'b1;
    end
    cut_owed_q = cut_owed;

    // port opening
    if (fc_init_ready && !open_seen) begin
      if (live_count != 0) fail_now("port opened with entries from before its reset");
      if (marker_owed) fail_now("port opened before its reset marker was linked");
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
          if (cur_tlp.desc.info.action == ACT_FORWARD) begin
            exp_unlink_next = cur_tlp;
            n_unlink_reset++;
          end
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
    // Receive may stall only behind the holding register, or at a first word when no header
    // entry or too few chunks are free, and never while a fill stays within the credits.
    prune_retired();
    if (in_valid && !in_ready && !port_rst && open_seen) begin
      bit short;
      n_stalls++;
      short = in_word.sop && (entries_held() >= TLP_ENTRIES ||
                              chunks_held() + need_of(in_desc) > CHUNKS);
      if (mode == MODE_FILL) begin
        fail_now($sformatf("receive stalled during a fill (%0d entries, %0d chunks held)",
                           entries_held(), chunks_held()));
      end
      if (mode == MODE_UNLINK && !hold_pred) begin
        fail_now($sformatf("receive stalled on failed TLPs no egress took (%0d entries held)",
                           entries_held()));
      end
      if (!hold_pred && !short) begin
        fail_now($sformatf(
                 "receive stalled with %0d entries and %0d chunks held, %0d needed",
                 entries_held(),
                 chunks_held(),
                 need_of(
                     in_desc
                 )
                 ));
      end
      if (mode == MODE_SPARE) spare_stalls++;
    end
    if (fire) begin
      tlp_c t;
      int   c;
      t = cur_tlp;
      if (t == null) fail_now("word taken with nothing presented");
      if (in_word.data != t.words[cur_idx]) fail_now("bench framing");
      c = int'(t.desc.rx_cls);
      if (cur_idx == 0) begin
        t.sent_desc = t.desc;
        // A PME_Turn_Off or Unlock whose header gives one word but which arrives longer has
        // the wrong length and is dropped.
        t.ovf = !fits(t);
        t.counted = !t.ovf;
        t.stored = t.counted && (t.desc.info.action != ACT_DROP) &&
            !((t.desc.info.turn_off || t.desc.info.unlock) && !in_word.eop &&
              t.desc.info.nwords == 1);
        // A PME_Turn_Off longer than its first word is linked as a plain message.
        if (!in_word.eop) t.desc.info.turn_off = 1'b0;
        // A PME_Turn_Off copy goes only to the ports live when its first word is taken.
        if (t.desc.info.turn_off) begin
          for (int e = 0; e < NUM_PORTS; e++) begin
            if (!port_live[e]) t.desc.egress_mask[e] = 1'b0;
          end
          if (t.desc.info.action == ACT_FORWARD && t.desc.egress_mask != in_desc.egress_mask) begin
            n_turn_off_cut++;
          end
        end
        t.started = 1'b1;
        t.epoch = n_port_rst;
        if (t.counted) begin
          cc_hdr[c]  = cc_hdr[c] + 1'b1;
          cc_data[c] = cc_data[c] + DCRED_W'(t.desc.rx_dcred);
        end
        // A one-word TLP that arrives failed is never linked.
        if (t.stored && t.desc.info.action == ACT_FORWARD && !(in_word.eop && t.fail)) begin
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
        if (t.rx_err) begin
          t.noret = 1'b1;
          if (mode == MODE_RANDOM) begin
            replay_tlp = t.replay(tlp_ids++);
          end
          // A stored copy that was never linked is freed at once.
          if (t.stored && (t.desc.info.action != ACT_FORWARD || cur_idx == 0)) begin
            retired_at.push_back(cycle);
            retired_chunks.push_back(t.chunks);
          end
        end
        if (t.stored && t.fail) begin
          t.aborted_exp = 1'b1;
          n_aborted++;
          if (t.desc.info.action == ACT_FORWARD && cur_idx != 0) begin
            exp_unlink_next = t;
          end
        end
        // A stored TLP of the wrong length that is never linked is freed at once with its
        // credits. A linked one returns them at its free.
        if (t.stored && t.fail && !t.rx_err &&
            (t.desc.info.action != ACT_FORWARD || cur_idx == 0)) begin
          retired_at.push_back(cycle);
          retired_chunks.push_back(t.chunks);
          give_back(t);
        end
        if (t.stored && t.desc.info.action != ACT_FORWARD && !t.fail) begin
          exp_link_next = t;
        end
        if (t.counted && !t.stored && !t.rx_err) begin
          give_back(t);
        end
        if (t.counted && !t.stored && !t.rx_err && !t.fail && t.desc.info.turn_off) begin
          exp_turn_off_next = t;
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

    // reset markers
    // The need for a marker is decided when the reset condition appears. Only a marker still
    // owed stands for the new reset as well.
    if (PORT != 0) begin
      if (rst_begin) begin
        marker_due_model = !marker_owed;
      end
      if (port_rst && !port_rst_q) begin
        if (!marker_due_model) n_markers_merged++;
        if (marker_due_model && (marker_owed || marker_tlp != null)) n_markers_renewed++;
        if (marker_due_model) begin
          marker_owed = 1'b1;
          marker_due  = cycle + FREE_LAG;
        end
        marker_due_model = 1'b0;
      end
      if (marker_owed && marker_tlp == null && cycle > marker_due) begin
        fail_now("reset marker not linked");
      end
    end
    port_rst_q = port_rst;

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
    if (mode == MODE_FILL && !fits(t)) fail_now("fill TLP beyond the credits");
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
      end else if (mode == MODE_FILL) begin
        if (fill_q.size() != 0) cur_tlp = fill_q.pop_front();
      end else if (mode == MODE_RANDOM && replay_tlp != null) begin
        // The DLL replays a discarded TLP while its copy may still be read.
        cur_tlp = replay_tlp;
        replay_tlp = null;
        n_replays++;
      end else if (mode == MODE_RANDOM || first_access) begin
        cur_tlp = gen_tlp(-1, 1, 1'b1);
      end else if (mode == MODE_SPARE) begin
        // Every one ends with the RX error flag, so it holds an entry but no credit. Two words
        // at least, because a one-word TLP with the flag is freed at once.
        cur_tlp = spare_multi ? fill_tlp(CLS_P, 5, MPS_DW) : fill_tlp(CLS_P, 4, 8);
        cur_tlp.rx_err = 1'b1;
        cur_tlp.fail = 1'b1;
        // The egresses took these before the failure, so they hold spares until released.
        cur_tlp.taken_early = 1'b1;
      end else if (mode == MODE_UNLINK) begin
        // Failed TLPs, none taken, with the egresses stopped as behind a blocked head. Some end
        // with the RX error flag and some short or long of their header, and a few clean
        // posted ones stay queued among them.
        if (pct(20) && n_unlink_clean < 8) begin
          cur_tlp = fill_tlp(CLS_P, 4, 8);
          n_unlink_clean++;
        end else begin
          int cls;
          cls = int'(rnd(3));
          cur_tlp = fill_tlp(cls, 4, (cls == CLS_NP) ? 1 + rnd(8) :
                             pct(50) ? MPS_DW : 8 + rnd(MPS_DW - 7));
          cur_tlp.fail = 1'b1;
          cur_tlp.rx_err = pct(60);
          if (!cur_tlp.rx_err) begin
            int unsigned n;
            n = (pct(50) && cur_tlp.words.size() > 1) ? cur_tlp.words.size() - 1 :
                cur_tlp.words.size() + 1;
            while (cur_tlp.words.size() > n) void'(cur_tlp.words.pop_back());
            while (cur_tlp.words.size() < n) cur_tlp.words.push_back(rnd_word());
          end
        end
        n_unlink_run++;
      end else if (mode == MODE_OVERFLOW && overflow_left != 0) begin
        cur_tlp = gen_tlp(overflow_cls, overflow_data, 1'b0);
        // A drop at word 0 returns credits before the partner hears of them, so none here.
        cur_tlp.desc.info.turn_off = 1'b0;
        cur_tlp.desc.info.unlock = 1'b0;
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
    if (!first_access && mode != MODE_FILL && pct(20)) begin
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
    unlink_done = rst_n ? unlink_answer : '0;
    unlink_driven_tlp = unlink_answer_tlp;
    unlink_answer = '0;
    unlink_answer_tlp = null;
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
      // Aborted and consumed entries are released without a read, as the egress does.
      if (aborted[t.entry] || t.desc.info.action == ACT_CONSUME) begin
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
    port_live = (mode == MODE_RANDOM && pct(20)) ? NUM_PORTS'(rnd(1 << NUM_PORTS)) : '1;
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
    int unsigned free_chunks;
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
      if (cur_tlp == null && replay_tlp == null && live_count == 0 && !holds && !fc_pending &&
          open_seen && !marker_owed &&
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
    // Leak check on the free lists themselves, against the sizes of the specification.
    free_entries = $countones(u_dut.u_entry_alloc.free_q) + 32'(u_dut.u_entry_alloc.next_valid_q);
    free_chunks = $countones(u_dut.u_store.u_chunk_alloc.free_q) +
        32'(u_dut.u_store.u_chunk_alloc.next_valid_q);
    if (free_entries != TLP_ENTRIES || free_chunks != CHUNKS ||
        32'(u_dut.u_store.room_q) != CHUNKS || u_dut.u_track.alloc_q != '0) begin
      fail_now($sformatf(
               "%s: %0d of %0d entries and %0d (room %0d) of %0d chunks free",
               where,
               free_entries,
               TLP_ENTRIES,
               free_chunks,
               u_dut.u_store.room_q,
               CHUNKS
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
    quiesce_and_check(multi ? "chunks exhausted" : "entries exhausted");
    mode = MODE_RANDOM;
  endtask

  // Failed TLPs that no egress took, far more than the spares, with every egress stopped.
  // Receive must never stall, and everything comes back at idle.
  task automatic unlink_run();
    int unsigned waited;
    quiesce_and_check("traffic");
    egress_pause = 1'b1;
    n_unlink_run = 0;
    n_unlink_clean = 0;
    mode = MODE_UNLINK;
    waited = 0;
    while (n_unlink_run < 3 * ENTRIES) begin
      @(posedge clk_i);
      if (++waited > 40 * ENTRIES) begin
        fail_now($sformatf(
                 "unlink run stuck after %0d TLPs (presented %0d, P %0d/%0d NP %0d/%0d Cpl %0d/%0d room)",
                 n_unlink_run, presented, room_hdr(0), room_data(0), room_hdr(1), room_data(1),
                 room_hdr(2), room_data(2)));
      end
    end
    mode = MODE_QUIESCE;
    quiesce_and_check("failed TLPs unlinked");
    mode = MODE_RANDOM;
  endtask

  // Fill every class to its advertised credits with releases held back. Nothing may stall.
  task automatic fill_run(int unsigned kind);
    tlp_c mix[$];
    int unsigned ovf_before;
    int unsigned held;
    int unsigned expected;
    quiesce_and_check("traffic");
    egress_pause = 1'b1;
    ovf_before = n_ovf;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      case (kind)
        0: worst_mix(c, mix);
        1: rounding_mix(c, mix);
        default: digest_mix(c, mix);
      endcase
    end
    expected = 0;
    foreach (mix[i]) begin
      expected += mix[i].chunks;
    end
    mix.shuffle();
    fill_q = mix;
    mode = MODE_FILL;
    while (fill_q.size() != 0 || cur_tlp != null) begin
      @(posedge clk_i);
    end
    wait_cycles(8);
    held = chunks_held();
    if (n_ovf != ovf_before) fail_now("overflow during a fill");
    if (held != expected) begin
      fail_now($sformatf("fill holds %0d chunks, %0d sent", held, expected));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (room_hdr(c) != 0) fail_now($sformatf("fill left class %0d header credits", c));
    end
    n_fills++;
    // A downstream port reset with every header entry in use still links its marker.
    if (PORT != 0 && kind == 0) begin
      port_reset(2);
      wait_cycles(FREE_LAG + 8);
      if (marker_tlp == null) fail_now("no marker after a reset with the buffer full");
      // The marker cannot leave while the egress is held, so a second reset owes one that waits
      // for the marker entry, and a third one beginning meanwhile adds none, even when the owed
      // marker is linked before the third reset takes effect.
      port_reset(1);
      wait_cycles(FREE_LAG + 8);
      if (n_markers_renewed == 0) fail_now("reset behind a waiting marker owes none");
      if (!marker_owed || marker_owed_out !== 1'b1) fail_now("second marker not owed");
      @(negedge clk_i);
      rst_begin = 1'b1;
      @(negedge clk_i);
      rst_begin = 1'b0;
      egress_pause = 1'b0;
      while (marker_owed) @(negedge clk_i);
      repeat (2) @(negedge clk_i);
      port_rst = 1'b1;
      n_port_rst++;
      @(negedge clk_i);
      port_rst = 1'b0;
      wait_cycles(FREE_LAG + 8);
      if (n_markers_merged == 0) fail_now("reset behind an owed marker not merged");
    end
    $display("port %0d: fill %0d holds %0d of %0d chunks with every header credit used", PORT,
             kind, held, CHUNKS);
    mode = MODE_QUIESCE;
    quiesce_and_check($sformatf("fill %0d", kind));
    mode = MODE_RANDOM;
  endtask

  task automatic core_reset(int unsigned cycles);
    @(negedge clk_i);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  // The condition appears, the port drains for a few cycles, and then it is held in reset.
  // Some resets leave requests cut off at the port's egress that stay unanswered for a while
  // after the reset ends.
  task automatic port_reset(int unsigned cycles);
    int unsigned owed_cycles;
    owed_cycles = pct(50) ? 1 + rnd(200) : 0;
    @(negedge clk_i);
    rst_begin = 1'b1;
    @(negedge clk_i);
    rst_begin = 1'b0;
    repeat (rnd(DRAIN_CYCLES)) @(negedge clk_i);
    port_rst = 1'b1;
    cut_owed = owed_cycles != 0;
    n_port_rst++;
    repeat (cycles) @(negedge clk_i);
    port_rst = 1'b0;
    fork
      begin
        repeat (owed_cycles) @(negedge clk_i);
        cut_owed = 1'b0;
      end
    join_none
  endtask

  // SEQUENCE
  initial begin
    adv_hdr[CLS_P] = SPEC_PH;
    adv_hdr[CLS_NP] = SPEC_NPH;
    adv_hdr[CLS_CPL] = SPEC_PH;
    adv_data[CLS_P] = SPEC_PD;
    adv_data[CLS_NP] = SPEC_NPD;
    adv_data[CLS_CPL] = SPEC_PD;
    if (tls_hdr_entries(CFG, PORT) != ENTRIES) begin
      $fatal(1, "port %0d: %0d header entries built, %0d specified", PORT,
             tls_hdr_entries(CFG, PORT), ENTRIES);
    end
    done_o = 1'b0;
    in_reset = 1'b0;
    cycle = 0;
    tlp_ids = 0;
    rst_n = 1'b0;
    port_rst = 1'b0;
    rst_begin = 1'b0;
    port_live = '1;
    cut_owed = 1'b0;
    in_valid = 1'b0;
    in_word = '0;
    in_desc = '0;
    rd_valid = 1'b0;
    rd_req = '0;
    rel_valid = '0;
    rel_entry = '0;
    unlink_done = '0;
    n_unlinks = 0;
    n_unlink_partial = 0;
    n_unlink_none = 0;
    n_unlink_reset = 0;
    n_unlink_then_link = 0;
    n_unlink_run = 0;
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

    fill_run(0);
    wait_cycles(500);
    fill_run(1);
    wait_cycles(500);
    fill_run(2);

    spare_run(1'b1);
    spare_run(1'b0);
    unlink_run();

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
        "port %0d: %0d TLPs (%0d stored, %0d dropped, %0d overflow, %0d replays), %0d reads, %0d holds, %0d aborted, %0d port resets, %0d markers (%0d merged, %0d renewed), %0d PME_Turn_Off copies cut, %0d fills, %0d updates, %0d multi-release cycles, %0d stalls",
        PORT, n_tlps, n_stored, n_dropped, n_ovf, n_replays, n_reads, n_holds, n_aborted,
        n_port_rst, n_markers, n_markers_merged, n_markers_renewed, n_turn_off_cut, n_fills, n_fc_out, n_multi_release, n_stalls);
    $display("port %0d: %0d openings held by cut-off requests alone", PORT, n_cut_holds);
    $display(
        "port %0d: %0d unlinks (%0d partly taken, %0d taken everywhere, %0d at a port reset, %0d followed by a link)",
        PORT, n_unlinks, n_unlink_partial, n_unlink_none, n_unlink_reset, n_unlink_then_link);
    if (n_unlinks == 0 || n_unlink_partial == 0 || n_unlink_none == 0 || n_unlink_then_link == 0)
    begin
      fail_now("an unlink case never occurred");
    end
    if (PORT != 0 && n_unlink_reset == 0) fail_now("no unlink at a port reset occurred");
    if (n_ovf == 0 || n_reads == 0 || n_aborted == 0 || n_multi_release == 0 || n_replays == 0 ||
        n_fills != 3 || n_turn_off_cut == 0) begin
      fail_now("a stimulus class never occurred");
    end
    if (PORT != 0 && (n_holds == 0 || n_port_rst == 0 || n_markers == 0 || n_cut_holds == 0)) begin
      fail_now("no holding-register, port-reset, marker or cut-off hold case occurred");
    end
    done_o = 1'b1;
  end

endmodule
