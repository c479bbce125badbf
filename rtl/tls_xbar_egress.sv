// Stream slots, read requests, crossbar select and output FIFO of one egress.
module tls_xbar_egress
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned PORT = 0,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input  logic                            clk_i,
    input  logic                            eg_clk_i,         // gated clock of the datapath
    input  logic                            rst_ni,
    input  logic                            port_rst_i,
    input  logic                            drain_i,
    input  logic                            choice_valid_i,   // a choice waits for its grant
    input  logic                            start_valid_i,
    input  logic                            start_msg_i,
    input  logic                            start_drop_i,
    input  tls_port_t                       start_src_i,
    input  tls_entry_t                      start_entry_i,
    /* verilator lint_off UNUSEDSIGNAL */  // ordering fields end at the arbiter
    input  tls_qinfo_t                      start_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tls_word_t                       msg_word_i,
    output logic                            cur_valid_o,
    output logic                            next_valid_o,
    output logic                            msg_pending_o,
    output logic                            req_valid_o,
    output tls_port_t                       req_src_o,
    output tls_rd_req_t                     req_o,
    input  logic                            gnt_i,
    input  tls_word_t       [NUM_PORTS-1:0] rd_data_i,
    input  logic            [NUM_PORTS-1:0] wr_active_i,
    input  tls_entry_t      [NUM_PORTS-1:0] wr_entry_i,
    input  tls_widx_t       [NUM_PORTS-1:0] wr_words_i,
    input  tls_entry_map_t  [NUM_PORTS-1:0] aborted_i,
    input  logic            [NUM_PORTS-1:0] fail_ahead_i,     // failed last beat not yet stored
    input  logic            [NUM_PORTS-1:0] fail_writing_i,   // owned by the entry being written
    input  logic            [NUM_PORTS-1:0] src_closed_i,     // source ports closing or in reset
    output logic                            rel_valid_o,
    output tls_release_t                    rel_o,
    output logic                            relink_valid_o,   // NP to answer with UR at its source
    output tls_release_t                    relink_o,
    input  logic                            relink_gnt_i,
    input  logic                            relink_old_i,     // its source reset since it arrived
    output logic                            cut_pending_o,    // relink register or held list taken
    output logic                            proxy_valid_o,    // release owed to another egress
    output tls_release_t                    proxy_o,
    output tls_port_t                       proxy_owner_o,
    input  logic                            proxy_gnt_i,
    output logic                            refund_valid_o,
    output tls_credit_use_t                 refund_o,
    output logic                            consume_valid_o,
    output tls_consume_t                    consume_o,
    output tls_word_t                       cpl_req_word_o,
    output logic            [          2:0] cpl_status_o,
    input  tls_word_t                       cpl_word_i,
    output logic                            tx_valid_o,
    input  logic                            tx_ready_i,
    output tls_beat_t                       tx_beat_o,
    output logic                            tx_mark_o,        // first word of a held-back NP
    input  logic                            tx_mark_sent_i,   // first beat of a marked word left
    output logic                            busy_o
);

  localparam int unsigned DEPTH = CFG.out_fifo_words;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam logic [UP_DWC_W-1:0] FULL_DWC = UP_DWC_W'(WORD_DW);
  localparam bit TAKES_CONSUME = (PORT == 0);
  // A downstream port can reset with a request still in its output FIFO, so a non-posted
  // request there is released only once its first beat has left, and answered with UR if not.
  localparam bit HOLDS_NP = (PORT != 0);
  // Marked words in the FIFO, the read stages and the downsizer, plus one sent-pulse stage
  localparam int unsigned NP_WAIT = DEPTH + 2;
  // Port 0 offers the FIFO head directly, a downstream port only once its downsizer takes it.
  localparam bit HEAD_OFFERED = (PORT == 0);
  localparam int unsigned SOP_W = $clog2(DEPTH + 3);

  // One TLP granted to this egress
  typedef struct packed {
    logic                   valid;
    logic                   msg;         // generated message, word held in msg_data_q
    logic                   drop;        // popped while draining
    tls_action_e            action;
    tls_port_t              src;
    tls_entry_t             entry;
    tls_class_e             cls;
    logic [TLP_DCRED_W-1:0] dcred;
    tls_widx_t              last_widx;
    logic [UP_DWC_W-1:0]    last_dwc;
    logic [2:0]             cpl_status;
    logic [7:0]             msg_code;
    logic                   marker;
    logic                   relinked;    // UR for a request cut off by a port reset
    tls_port_t              owner;       // egress that releases a relinked entry
    tls_widx_t              widx;        // next word to read
    logic                   started;     // word 0 read
    logic                   aborted;     // entry seen aborted one cycle ago
    logic                   word_ok;     // word widx seen written one cycle ago
    logic                   sop_sent;    // first beat of this NP has left the port
  } slot_t;

  // Word between the source read and the crossbar register
  typedef struct packed {
    logic valid;
    tls_port_t src;
    logic sop;
    logic eop;
    logic [UP_DWC_W-1:0] dw_count;
    logic poison;
    logic msg;
    logic cpl;
    logic [2:0] cpl_status;
    logic mark;
  } flight_t;

  slot_t           cur_q;
  slot_t           next_q;
  flight_t         flight_q;
  logic            x_valid_q;
  logic            x_cpl_q;
  logic      [2:0] x_cpl_status_q;
  tls_beat_t       x_beat_q;
  logic            x_mark_q;
  logic            clear;

  // The stream reacts to a drain one cycle after the arbiter, which keeps the link status
  // inputs off the read request path. A read issued in that cycle is ended like any other.
  logic            drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= drain_i;
    end
  end

  assign clear = port_rst_i && drain_q;

  // ENTRY LOOKUPS
  // Written and aborted state are both sampled one cycle before they are used, so a word
  // is read only if the entry was not yet aborted when that word was seen written. The last
  // word waits until the entry is finished, because a TLP that arrives longer than its header
  // must still end poisoned.
  // A TLP still arriving at a port that closes for a reset will be cut off, so its word 0 is
  // not read from then on and no egress starts it. The same holds while a failed last beat is
  // on its way to that buffer, because until it arrives the failing TLP cannot be told apart.
  function automatic logic word_written(logic active, tls_entry_t wr_entry, tls_widx_t wr_words,
                                        tls_entry_t entry, tls_widx_t widx, logic last,
                                        logic closed);
    logic arriving;
    arriving = active && (wr_entry == entry);
    return !arriving || ((widx < wr_words) && !last && !(closed && (widx == '0)));
  endfunction

  tls_port_t                      aux_src;
  tls_entry_t                     aux_entry;
  tls_entry_map_t                 cur_map;
  tls_entry_map_t                 aux_map;
  logic                           cur_fail_early;
  logic                           aux_fail_early;
  logic           [NUM_PORTS-1:0] word0_hold;
  logic                           cur_abort_seen;
  logic                           aux_abort_seen;
  logic                           cur_stay_ok;
  logic                           cur_adv_ok;
  logic                           aux_ok;
  logic                           aux_single;  // word 0 is the last word

  // The second lookup serves the arbiter's choice when there is one, and the waiting slot
  // otherwise. The waiting slot is empty while a choice is pending, and selecting on the
  // choice rather than its grant keeps the grant off the lookup path.
  assign aux_src = choice_valid_i ? start_src_i : next_q.src;
  assign aux_entry = choice_valid_i ? start_entry_i : next_q.entry;
  assign aux_single = choice_valid_i ?
      ((start_info_i.action != ACT_FORWARD) || (start_info_i.nwords <= tls_widx_t'(1))) :
      (next_q.last_widx == '0);

  assign word0_hold = src_closed_i | fail_ahead_i;

  always_comb begin
    cur_map = '0;
    aux_map = '0;
    cur_fail_early = 1'b0;
    aux_fail_early = 1'b0;
    cur_stay_ok = 1'b0;
    cur_adv_ok = 1'b0;
    aux_ok = 1'b0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (cur_q.src == tls_port_t'(s)) begin
        cur_map = aborted_i[s];
        cur_fail_early = fail_writing_i[s] && wr_active_i[s] && (wr_entry_i[s] == cur_q.entry);
        cur_stay_ok = word_written(
          wr_active_i[s],
          wr_entry_i[s],
          wr_words_i[s],
          cur_q.entry,
          cur_q.widx,
          cur_q.widx == cur_q.last_widx,
          word0_hold[s]
        );
        cur_adv_ok = word_written(
          wr_active_i[s],
          wr_entry_i[s],
          wr_words_i[s],
          cur_q.entry,
          cur_q.widx + 1'b1,
          cur_q.widx + 1'b1 == cur_q.last_widx,
          word0_hold[s]
        );
      end
      if (aux_src == tls_port_t'(s)) begin
        aux_map = aborted_i[s];
        aux_fail_early = fail_writing_i[s] && wr_active_i[s] && (wr_entry_i[s] == aux_entry);
        aux_ok = word_written(wr_active_i[s], wr_entry_i[s], wr_words_i[s], aux_entry, '0,
                              aux_single, word0_hold[s]);
      end
    end
    cur_abort_seen = cur_map[cur_q.entry] || cur_fail_early;
    aux_abort_seen = aux_map[aux_entry] || aux_fail_early;
  end

  // CURRENT TLP
  logic         [CNT_W-1:0] fifo_count;
  logic                     room;
  logic                     cur_stream;
  logic                     cur_quick;
  logic                     terminate;
  logic                     drop_now;
  logic                     inject_poison;
  logic                     cur_abandon;
  logic                     inject_msg;
  logic                     last_read;
  logic                     cur_done;
  logic                     release_now;
  logic                     refund_now;
  logic                     consume_now;
  logic                     cur_ends;
  logic                     cur_relink;
  logic                     cur_blocked;
  logic                     relink_now;
  logic                     proxy_now;
  logic                     relink_valid_q;
  tls_release_t             relink_q;
  logic                     proxy_valid_q;
  tls_release_t             proxy_q;
  tls_port_t                proxy_owner_q;

  // UNOFFERED FIRST WORDS
  // A TLP that fails before its first word is offered is taken back out of the stream instead
  // of being poisoned, so no egress starts a TLP that has already failed. Its first word is the
  // newest one not yet past the FIFO output, and nothing is read behind it until it is gone.
  logic         [SOP_W-1:0] sops_q;  // first words read and not yet past the FIFO output
  logic                     head_shown_q;  // port 0 offered the FIFO head last cycle
  logic                     head_valid;
  logic                     head_sop;
  logic                     head_pop;
  logic                     cur_sop_out;
  logic                     cur_hide;
  logic                     hide_head;
  logic                     drop_head;
  logic                     discard_q;
  logic                     dropping_q;  // the dropped TLP's first word is gone
  tls_widx_t                discard_left_q;  // its words still to drop

  assign cur_sop_out = (sops_q == '0) || (head_shown_q && head_sop && (sops_q == SOP_W'(1)));
  assign cur_hide = cur_stream && cur_q.aborted && cur_q.started && !drain_q && !cur_sop_out;
  assign hide_head = cur_hide && head_valid && head_sop && (sops_q == SOP_W'(1));
  assign drop_head = discard_q && head_valid && (dropping_q || (head_sop && (sops_q == SOP_W'(1))));

  // Reads in flight count against the FIFO, so a granted read always finds space.
  assign room = (32'(fifo_count) + 32'(flight_q.valid) + 32'(x_valid_q)) < DEPTH;

  assign cur_stream = cur_q.valid && !cur_q.msg && !cur_q.drop
      && ((cur_q.action == ACT_FORWARD) || (cur_q.action == ACT_CPL_GEN));
  assign cur_quick = cur_q.valid && !cur_q.msg && !cur_stream;
  assign terminate = cur_stream && (cur_q.aborted || drain_q);
  assign drop_now = terminate && !cur_q.started;
  assign inject_msg = cur_q.valid && cur_q.msg && room && !discard_q;

  // HELD-BACK REQUESTS
  // A non-posted request whose last word is read before its first beat has left waits here.
  // Sent pulses arrive in read order, so each one belongs to the oldest waiting request, or
  // to the request being read when none waits.
  logic                                 np_forward;
  logic                                 sent_pulse_q;
  logic                                 held_push;
  logic                                 held_pop;
  logic                                 held_full;
  logic                                 held_empty;
  tls_release_t                         held_head;
  logic                                 held_release;
  logic                                 held_relink;
  logic                                 flush_q;
  logic         [$clog2(NP_WAIT+1)-1:0] held_count;
  logic                                 pulse_to_cur;
  logic                                 cur_sop_sent;

  assign np_forward = (cur_q.action == ACT_FORWARD) && (cur_q.cls == CLS_NP);
  assign pulse_to_cur = sent_pulse_q && held_empty;
  assign cur_sop_sent = cur_q.sop_sent || pulse_to_cur;
  assign held_release = sent_pulse_q && !held_empty;
  assign held_relink = (drain_q || flush_q) && !held_empty && !sent_pulse_q && !relink_valid_q;
  assign held_pop = held_release || held_relink;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_pulse_q <= 1'b0;
      flush_q      <= 1'b0;
    end else begin
      sent_pulse_q <= HOLDS_NP && tx_mark_sent_i;
      flush_q      <= HOLDS_NP && (drain_q || flush_q) && !held_empty;
    end
  end

  tls_fifo #(
      .T    (tls_release_t),
      .DEPTH(NP_WAIT)
  ) u_held (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .push_i     (held_push),
      .push_data_i('{src: cur_q.src, entry: cur_q.entry}),
      .full_o     (held_full),
      .pop_i      (held_pop),
      .pop_data_o (held_head),
      .empty_o    (held_empty),
      .count_o    (held_count)
  );

  // END OF THE CURRENT TLP
  // A non-posted request dropped for a port reset is not released here but relinked to its
  // source's egress, which answers it with UR and then releases it on behalf of this egress.
  // That covers a request cut off before any of its beats left. Either step waits while its
  // register still holds the previous one, and nothing else ends while a held request is
  // released.
  logic cur_unsent;
  logic cur_hold_back;

  assign cur_unsent = HOLDS_NP && np_forward && !cur_q.aborted && terminate && cur_q.started
      && drain_q && !cur_sop_sent;
  assign cur_relink = (((cur_quick && cur_q.drop) || drop_now) && !cur_q.aborted && np_forward)
      || cur_unsent;
  // A poisoned or abandoned request still owns the mark on its first word, so it waits here as
  // well.
  assign cur_hold_back = HOLDS_NP && np_forward && (last_read || inject_poison || cur_abandon)
      && !cur_sop_sent;
  assign cur_blocked = (cur_relink && (relink_valid_q || held_relink))
      || (cur_q.relinked && proxy_valid_q) || held_release;

  // While held requests are flushed after a reset, no request is read that could join them.
  assign req_valid_o = cur_stream && !terminate && cur_q.word_ok && room && !cur_blocked
      && !discard_q && !(HOLDS_NP && np_forward && flush_q);
  assign req_src_o = cur_q.src;
  assign req_o = '{entry: cur_q.entry, widx: cur_q.widx};

  // A started TLP is abandoned without a poison word while the port drains. The port reset
  // clears only what was read before it, and a word read after the clear would reach the
  // downsizer and leave on the new link without its first beat.
  assign inject_poison = terminate && cur_q.started && room && !drain_q && !cur_blocked
      && !cur_hide;
  assign cur_abandon = terminate && cur_q.started && drain_q && !cur_unsent;
  assign last_read = gnt_i && (cur_q.widx == cur_q.last_widx);
  assign cur_ends = cur_quick || drop_now || inject_poison || cur_abandon || cur_unsent || last_read
      || cur_hide;
  assign cur_done = (cur_ends && !cur_blocked) || inject_msg;
  assign relink_now = cur_ends && !cur_blocked && cur_relink;
  assign held_push = cur_ends && !cur_blocked && cur_hold_back;
  assign release_now = (cur_ends && !cur_blocked && !cur_relink && !cur_q.relinked
      && !cur_hold_back) || held_release;
  assign proxy_now = cur_ends && !cur_blocked && cur_q.relinked;
  assign refund_now = (((drop_now || cur_hide) && !cur_blocked) || inject_poison) && !drain_q;
  assign consume_now = TAKES_CONSUME && cur_quick && !cur_q.drop && !cur_q.aborted
      && (cur_q.action == ACT_CONSUME);

  // SLOT UPDATE
  slot_t start_slot;
  slot_t cur_upd;
  slot_t next_upd;
  slot_t cur_d;
  slot_t next_d;
  logic  cur_free;

  always_comb begin
    start_slot = '0;
    start_slot.valid = start_valid_i;
    start_slot.msg = start_msg_i;
    start_slot.drop = start_drop_i;
    start_slot.action = start_info_i.action;
    start_slot.src = start_src_i;
    start_slot.entry = start_entry_i;
    start_slot.cls = start_info_i.cls;
    start_slot.dcred = start_info_i.dcred;
    start_slot.last_dwc = start_info_i.last_dwc;
    start_slot.cpl_status = start_info_i.cpl_status;
    start_slot.msg_code = start_info_i.msg_code;
    start_slot.marker = start_info_i.marker;
    start_slot.relinked = !start_msg_i && start_info_i.relinked;
    start_slot.owner = start_info_i.owner;
    if (start_msg_i || (start_info_i.action != ACT_FORWARD)) begin
      start_slot.last_widx = '0;
    end else begin
      start_slot.last_widx = start_info_i.nwords - 1'b1;
    end
    start_slot.aborted = !start_msg_i && aux_abort_seen;
    start_slot.word_ok = start_msg_i || aux_ok;
  end

  always_comb begin
    cur_upd = cur_q;
    cur_upd.aborted = cur_q.aborted || cur_abort_seen;
    cur_upd.sop_sent = cur_sop_sent;
    if (gnt_i) begin
      cur_upd.widx = cur_q.widx + 1'b1;
      cur_upd.started = 1'b1;
      cur_upd.word_ok = cur_adv_ok;
    end else begin
      // Word 0 is looked up again every cycle until it is read, so a close still stops it.
      cur_upd.word_ok = (cur_q.word_ok && cur_q.started) || cur_stay_ok;
    end

    next_upd = next_q;
    if (!choice_valid_i) begin
      next_upd.aborted = next_q.aborted || (!next_q.msg && aux_abort_seen);
      next_upd.word_ok = aux_ok;
    end
  end

  assign cur_free = !cur_q.valid || cur_done;

  always_comb begin
    if (!cur_free) begin
      cur_d  = cur_upd;
      next_d = next_q.valid ? next_upd : start_slot;
    end else if (next_q.valid) begin
      cur_d  = next_upd;
      next_d = start_slot;
    end else begin
      cur_d  = start_slot;
      next_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q  <= '0;
      next_q <= '0;
    end else begin
      cur_q  <= cur_d;
      next_q <= next_d;
    end
  end

  assign cur_valid_o = cur_q.valid;
  assign next_valid_o = next_q.valid;
  assign msg_pending_o = (cur_q.valid && cur_q.msg) || (next_q.valid && next_q.msg)
      || (flight_q.valid && flight_q.msg);

  // RELEASE, REFUND AND CONSUME
  logic            rel_valid_q;
  tls_release_t    rel_q;
  logic            refund_valid_q;
  tls_credit_use_t refund_q;
  logic            consume_valid_q;
  tls_consume_t    consume_q;

  // A request in the relink register whose source port has reset since it arrived gets no UR.
  // It is released here instead, in a cycle where this egress releases nothing else.
  logic            relink_discard;

  assign relink_discard = relink_valid_q && relink_old_i && !release_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q     <= 1'b0;
      rel_q           <= '0;
      refund_valid_q  <= 1'b0;
      refund_q        <= '0;
      consume_valid_q <= 1'b0;
      consume_q       <= '0;
    end else begin
      rel_valid_q     <= release_now || relink_discard;
      refund_valid_q  <= refund_now;
      consume_valid_q <= consume_now;
      if (held_release) begin
        rel_q <= held_head;
      end else if (release_now) begin
        rel_q <= '{src: cur_q.src, entry: cur_q.entry};
      end else if (relink_discard) begin
        rel_q <= relink_q;
      end
      if (refund_now) begin
        refund_q <= '{cls: cur_q.cls, dcred: cur_q.dcred};
      end
      if (consume_now) begin
        consume_q <= '{src: cur_q.src, code: cur_q.msg_code, marker: cur_q.marker};
      end
    end
  end

  assign rel_valid_o = rel_valid_q;
  assign rel_o = rel_q;

  // RELINK AND PROXY RELEASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relink_valid_q <= 1'b0;
      relink_q       <= '0;
      proxy_valid_q  <= 1'b0;
      proxy_q        <= '0;
      proxy_owner_q  <= '0;
    end else begin
      if (held_relink) begin
        relink_valid_q <= 1'b1;
        relink_q       <= held_head;
      end else if (relink_now) begin
        relink_valid_q <= 1'b1;
        relink_q       <= '{src: cur_q.src, entry: cur_q.entry};
      end else if (relink_gnt_i || relink_discard) begin
        relink_valid_q <= 1'b0;
      end
      if (proxy_now) begin
        proxy_valid_q <= 1'b1;
        proxy_q       <= '{src: cur_q.src, entry: cur_q.entry};
        proxy_owner_q <= cur_q.owner;
      end else if (proxy_gnt_i) begin
        proxy_valid_q <= 1'b0;
      end
    end
  end

  assign relink_valid_o = relink_valid_q;
  assign relink_o = relink_q;
  assign cut_pending_o = relink_valid_q || !held_empty;
  assign proxy_valid_o = proxy_valid_q;
  assign proxy_o = proxy_q;
  assign proxy_owner_o = proxy_owner_q;
  assign refund_valid_o = refund_valid_q;
  assign refund_o = refund_q;
  assign consume_valid_o = consume_valid_q;
  assign consume_o = consume_q;

  // READ IN FLIGHT
  flight_t flight_d;

  always_comb begin
    flight_d = '0;
    flight_d.valid = gnt_i || inject_poison || inject_msg;
    flight_d.src = cur_q.src;
    flight_d.sop = (cur_q.widx == '0) && !inject_poison;
    flight_d.eop = last_read || inject_poison || inject_msg;
    flight_d.dw_count = (last_read || inject_msg) ? cur_q.last_dwc : FULL_DWC;
    flight_d.poison = inject_poison;
    flight_d.msg = inject_msg;
    flight_d.cpl = cur_q.action == ACT_CPL_GEN;
    flight_d.cpl_status = cur_q.cpl_status;
    flight_d.mark = HOLDS_NP && gnt_i && (cur_q.widx == '0) && np_forward;
  end

  always_ff @(posedge eg_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (clear) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_d;
    end
  end

  // Generated message word, captured at its grant
  tls_word_t msg_data_q;

  always_ff @(posedge eg_clk_i) begin
    if (start_valid_i && start_msg_i) begin
      msg_data_q <= msg_word_i;
    end
  end

  // CROSSBAR SELECT
  tls_word_t select_data;

  always_comb begin
    select_data = '0;
    if (flight_q.msg) begin
      select_data = msg_data_q;
    end else if (!flight_q.poison) begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        if (flight_q.src == tls_port_t'(s)) begin
          select_data = rd_data_i[s];
        end
      end
    end
  end

  always_ff @(posedge eg_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q      <= 1'b0;
      x_cpl_q        <= 1'b0;
      x_cpl_status_q <= '0;
      x_mark_q       <= 1'b0;
    end else if (clear) begin
      x_valid_q      <= 1'b0;
      x_cpl_q        <= 1'b0;
      x_cpl_status_q <= '0;
      x_mark_q       <= 1'b0;
    end else begin
      x_valid_q <= flight_q.valid;
      if (flight_q.valid) begin
        x_cpl_q        <= flight_q.cpl;
        x_cpl_status_q <= flight_q.cpl_status;
        x_mark_q       <= flight_q.mark;
      end
    end
  end

  always_ff @(posedge eg_clk_i) begin
    if (flight_q.valid) begin
      x_beat_q <= '{
          sop: flight_q.sop,
          eop: flight_q.eop,
          dw_count: flight_q.dw_count,
          err: flight_q.poison,
          data: select_data
      };
    end
  end

  // A completion built by the switch replaces the request word it was read from.
  assign cpl_req_word_o = x_beat_q.data;
  assign cpl_status_o   = x_cpl_status_q;

  // OUTPUT FIFO
  typedef struct packed {
    logic      mark;
    tls_beat_t beat;
  } out_word_t;

  out_word_t push_word;
  out_word_t pop_word;
  logic      fifo_full;
  logic      fifo_empty;

  always_comb begin
    push_word.mark = x_mark_q;
    push_word.beat = x_beat_q;
    if (x_cpl_q) begin
      push_word.beat.data = cpl_word_i;
    end
  end

  tls_fifo #(
      .T    (out_word_t),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk_i      (eg_clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .push_i     (x_valid_q),
      .push_data_i(push_word),
      .full_o     (fifo_full),
      .pop_i      (head_pop),
      .pop_data_o (pop_word),
      .empty_o    (fifo_empty),
      .count_o    (fifo_count)
  );

  assign head_valid = !fifo_empty;
  assign head_sop   = pop_word.beat.sop;
  assign head_pop   = (tx_valid_o && tx_ready_i) || drop_head;
  assign tx_beat_o  = pop_word.beat;
  assign tx_mark_o  = pop_word.mark;
  assign tx_valid_o = head_valid && !hide_head && !drop_head;

  // DROP OF A FAILED TLP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sops_q         <= '0;
      head_shown_q   <= 1'b0;
      discard_q      <= 1'b0;
      dropping_q     <= 1'b0;
      discard_left_q <= '0;
    end else if (clear) begin
      sops_q         <= '0;
      head_shown_q   <= 1'b0;
      discard_q      <= 1'b0;
      dropping_q     <= 1'b0;
      discard_left_q <= '0;
    end else begin
      sops_q <= sops_q + SOP_W'(flight_d.valid && flight_d.sop) - SOP_W'(head_pop && head_sop);
      head_shown_q <= HEAD_OFFERED && tx_valid_o && !tx_ready_i;
      if (cur_hide && !cur_blocked) begin
        discard_q      <= 1'b1;
        dropping_q     <= 1'b0;
        discard_left_q <= cur_q.widx;
      end else if (drop_head) begin
        dropping_q     <= 1'b1;
        discard_left_q <= discard_left_q - 1'b1;
        if (discard_left_q == tls_widx_t'(1)) begin
          discard_q  <= 1'b0;
          dropping_q <= 1'b0;
        end
      end
    end
  end

  // BUSY
  // The downsizer has no busy output, so its word is tracked here to keep the clock running
  // until the last beat leaves. While it holds a word its ready is high only with that beat.
  logic down_holds_q;

  if (PORT != 0) begin : g_down_track
    always_ff @(posedge eg_clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        down_holds_q <= 1'b0;
      end else if (tx_valid_o && tx_ready_i) begin
        down_holds_q <= 1'b1;
      end else if (tx_ready_i) begin
        down_holds_q <= 1'b0;
      end
    end
  end else begin : g_no_down
    assign down_holds_q = 1'b0;
  end

  assign busy_o = cur_q.valid || next_q.valid || flight_q.valid || x_valid_q || !fifo_empty
      || rel_valid_q || refund_valid_q || consume_valid_q || down_holds_q || relink_valid_q
      || proxy_valid_q || !held_empty || sent_pulse_q || flush_q || discard_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_after_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> choice_valid_i);

  a_choice_next_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) choice_valid_i |-> !next_q.valid)
  else $error("tls_xbar_egress: choice pending with the waiting slot taken");

  a_start_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> !next_q.valid)
  else $error("tls_xbar_egress: grant with both slots taken");

  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> req_valid_o);

  a_forward_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && !start_msg_i && !start_drop_i && start_info_i.action == ACT_FORWARD
      |-> start_info_i.nwords != '0);

  if (!TAKES_CONSUME) begin : g_downstream_check
    a_no_consume :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(cur_quick && !cur_q.drop && cur_q.action == ACT_CONSUME))
    else $error("tls_xbar_egress: consumed message queued at a downstream egress");

    a_no_msg :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_valid_i && start_msg_i));
  end

  a_relink_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) relink_now |-> !relink_valid_q)
  else $error("tls_xbar_egress: relink while the previous one waits");

  a_proxy_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) proxy_now |-> !proxy_valid_q)
  else $error("tls_xbar_egress: proxy release while the previous one waits");

  a_no_read_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i || inject_poison |-> !drain_q)
  else $error("tls_xbar_egress: word read for a TLP the drain abandoned");

  // Nothing is offered from the clear of a port reset to the end of its drain.
  logic after_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_clear_q <= 1'b0;
    end else begin
      after_clear_q <= clear || (after_clear_q && drain_q);
    end
  end

  a_quiet_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) after_clear_q |-> !tx_valid_o)
  else $error("tls_xbar_egress: word offered after the clear of a port reset");

  a_poison_ends_tlp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_poison |-> cur_done)
  else $error("tls_xbar_egress: poison word for a TLP that does not end");

  a_held_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_push |-> !held_full)
  else $error("tls_xbar_egress: %0d requests held back already", held_count);

  a_pulse_has_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pulse_to_cur |-> cur_q.valid && cur_q.started && np_forward && !cur_q.sop_sent)
  else $error("tls_xbar_egress: first beat sent for no request waiting for it");

  if (!HOLDS_NP) begin : g_upstream_hold_check
    a_no_hold_upstream :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_empty && !flight_q.mark);
  end

  a_relink_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) relink_gnt_i |-> relink_valid_q);

  a_relink_gnt_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) relink_gnt_i |-> !relink_old_i)
  else $error("tls_xbar_egress: relink granted for a source that has reset since");

  a_proxy_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) proxy_gnt_i |-> proxy_valid_q);

  a_relinked_single_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_q.valid && cur_q.relinked |-> cur_q.action == ACT_CPL_GEN && cur_q.last_widx == '0);

  a_relinked_elsewhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_q.valid && cur_q.relinked |-> 32'(cur_q.owner) != PORT && 32'(cur_q.src) == PORT)
  else $error("tls_xbar_egress: relinked entry of source %0d owned by %0d", cur_q.src, cur_q.owner);

  a_widx_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_stream |-> cur_q.widx <= cur_q.last_widx);

  a_no_fifo_overflow :
  assert property (@(posedge eg_clk_i) disable iff (!rst_ni || clear) x_valid_q |-> !fifo_full)
  else $error("tls_xbar_egress: output FIFO overflow");

  // A downstream FIFO head not yet taken by the downsizer was never offered at the port.
  a_tx_stable :
  assert property (@(posedge eg_clk_i) disable iff (!rst_ni || clear)
      tx_valid_o && !tx_ready_i |=> (tx_valid_o && $stable(
      tx_beat_o
  )) || (!HEAD_OFFERED && (hide_head || drop_head)));

  a_offered_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
      head_shown_q |-> !hide_head && !drop_head)
  else $error("tls_xbar_egress: offered first word taken back");

  a_drop_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_hide && !cur_blocked |-> !discard_q)
  else $error("tls_xbar_egress: TLP dropped while an earlier one is still being dropped");

  a_no_read_while_dropping :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i || inject_msg |-> !discard_q);

  a_first_words_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(sops_q) <= DEPTH + 2)
  else $error("tls_xbar_egress: %0d first words counted in the stream", sops_q);

  a_drop_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_q |-> discard_left_q != '0);

  // POISONED REQUEST BEFORE A RESET
  // A request that ends poisoned before its first beat has left is held for its own pulse. The
  // window opens when that pulse releases it while a later request still waits for its first
  // beat, and closes at the next pulse.
  if (HOLDS_NP) begin : g_poison_cover
    logic [NP_WAIT-1:0] held_poisoned_q;  // per held request, head first
    logic [NP_WAIT-1:0] held_poisoned_d;
    logic later_unsent;
    logic window_q;

    assign later_unsent = (32'(held_count) > 1)
        || (cur_q.valid && cur_q.started && np_forward && !cur_q.sop_sent);

    always_comb begin
      held_poisoned_d = held_poisoned_q;
      if (held_pop) begin
        held_poisoned_d = held_poisoned_q >> 1;
      end
      if (held_push) begin
        held_poisoned_d[32'(held_count)-32'(held_pop)] = inject_poison;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_poisoned_q <= '0;
        window_q <= 1'b0;
      end else begin
        held_poisoned_q <= held_poisoned_d;
        if (held_release && held_poisoned_q[0] && later_unsent && !drain_q) begin
          window_q <= 1'b1;
        end else if (sent_pulse_q || drain_q) begin
          window_q <= 1'b0;
        end
      end
    end

    c_poison_np_held :
    cover property (@(posedge clk_i) disable iff (!rst_ni) held_push && inject_poison);

    c_poison_np_reset_window :
    cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        drain_q
    ) && window_q && !sent_pulse_q);
  end
`endif

endmodule
