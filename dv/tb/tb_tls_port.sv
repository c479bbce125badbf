// Data link layer and LTSSM model of one switch port.
module tb_tls_port
  import tb_tls_tlp_pkg::*;
  import tb_tls_model_pkg::*;
  import tb_tls_agent_pkg::*;
  import tb_tls_test_pkg::core_rst_n;
#(
    parameter int unsigned PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    // to the switch
    output logic         rx_valid,
    output logic         rx_sop,
    output logic         rx_eop,
    output logic [  3:0] rx_dw_count,
    output logic         rx_err,
    output logic [255:0] rx_data,
    output logic         tx_ready,
    output logic         fc_in_valid,
    output logic         fc_in_init,
    output logic [  1:0] fc_in_type,
    output logic [  7:0] fc_in_hdr,
    output logic [ 11:0] fc_in_data,
    output logic         fc_out_ready,
    output logic         link_up,
    output logic [  2:0] link_state,
    output logic         pm_accept,
    output logic         pm_refuse,
    output logic         hot_reset,
    // from the switch
    input  logic         rx_ready,
    input  logic         tx_valid,
    input  logic         tx_sop,
    input  logic         tx_eop,
    input  logic [  3:0] tx_dw_count,
    input  logic         tx_poison,
    input  logic [255:0] tx_data,
    input  logic         fc_out_valid,
    input  logic [  1:0] fc_out_type,
    input  logic [  7:0] fc_out_hdr,
    input  logic [ 11:0] fc_out_data,
    input  logic         fc_init_ready,
    input  logic [  1:0] pm_req,
    input  logic         pm_exit,
    input  logic         hot_reset_out
);

  localparam int unsigned LANES = (PORT == 0) ? 8 : 4;

  typedef enum int {
    PM_IDLE,
    PM_WAIT,
    PM_ENTER,
    PM_SETTLE
  } pm_phase_e;

  class tb_credit_return;
    longint unsigned due;
    int unsigned cls;
    int unsigned data;
  endclass

  tb_port_ctl ctl;
  bit trace;  // +trace prints every beat and power handshake of the port

  // receive side state
  tb_tlp rx_tlp;
  int unsigned rx_pos;
  bit rx_err_now;
  int unsigned rx_need_data;
  bit rx_eager;  // the TLP was offered before the switch's InitFC
  bit eager_owed[3];  // its credits are counted once the InitFC arrives
  int unsigned eager_data[3];
  int unsigned rx_rate_acc;
  bit rx_slot;  // this port's link may carry a receive beat in the next cycle
  int unsigned tx_rate_acc;

  // transmit side state
  tb_tlp tx_tlp;
  bit tx_in;
  longint unsigned tx_first;
  bit tx_unc;
  bit tx_offered;
  bit tx_hold;  // a beat was offered and not taken in the last cycle
  logic [255:0] tx_hold_data;
  logic [3:0] tx_hold_count;
  logic tx_hold_sop;
  logic tx_hold_eop;
  int unsigned tx_beat_count;  // beats of the current TLP taken

  // partner credits advertised to the switch
  bit my_init_sent[3];
  int unsigned my_alloc_hdr[3];
  int unsigned my_alloc_data[3];
  int unsigned my_used_hdr[3];
  int unsigned my_used_data[3];
  bit my_dirty[3];
  bit my_infinite;  // partner credit mode latched with the InitFC values
  int unsigned init_step;
  tb_credit_return returns[$];
  logic prev_fc_init_ready;
  tb_credit_return fc_late[$];  // UpdateFC values still crossing the link, in order
  bit link_reset_seen;  // the link or the whole DLL was reset since the last InitFC

  // link and power state
  int unsigned train_count;
  int unsigned exit_count;
  int unsigned pm_count;
  longint unsigned refuse_cycle;  // last refusal of a power request, 0 if none since link up
  int unsigned pm_kind;
  pm_phase_e pm_phase;
  int unsigned hot_count;
  logic [1:0] prev_pm_req;
  logic prev_pm_exit;

  initial begin
    ctl   = null;
    trace = $test$plusargs("trace");
    wait (env != null);
    ctl = env.model.port[PORT];
  end

  function automatic bit port_in_reset();
    if (!link_up || link_state == 3'(LINK_HOT_RESET)) return 1;
    if (PORT != 0 && hot_reset_out) return 1;
    if (PORT == 0 && hot_reset) return 1;
    return 0;
  endfunction

  // A whole-switch reset clears pm_exit whatever the link state
  function automatic bit switch_in_reset();
    tb_port_ctl up = env.model.port[0];
    return !core_rst_n || up.in_reset || !up.link_up;
  endfunction

  function automatic bit credits_ok(tb_tlp t);
    int unsigned c = t.cls();
    int unsigned avail_hdr;
    int unsigned avail_data;
    if (!ctl.sw_init[c]) return 0;
    avail_hdr  = (ctl.sw_alloc_hdr[c] - ctl.sw_cons_hdr[c]) & 8'hff;
    avail_data = (ctl.sw_alloc_data[c] - ctl.sw_cons_data[c]) & 12'hfff;
    if (ctl.sw_init_hdr[c] != 0 && avail_hdr < 1) return 0;
    if (ctl.sw_init_data[c] != 0 && avail_data < t.data_credits()) return 0;
    return 1;
  endfunction

  function automatic void drive_beat();
    bit bad = rx_err_now && rx_tlp.bad_dw.size() == rx_tlp.dw.size();
    int unsigned n = rx_tlp.dw.size() - rx_pos;
    logic [255:0] data;
    if (n > LANES) n = LANES;
    for (int i = 0; i < 8; i++)
    data[32*i+:32] = (i >= n) ? $urandom() : (bad ? rx_tlp.bad_dw[rx_pos+i] : rx_tlp.dw[rx_pos+i]);
    rx_valid <= 1'b1;
    rx_sop <= (rx_pos == 0);
    rx_eop <= (rx_pos + n >= rx_tlp.dw.size());
    rx_dw_count <= 4'(n);
    rx_err <= (rx_pos + n >= rx_tlp.dw.size()) && rx_err_now;
    rx_data <= data;
  endfunction

  function automatic void idle_rx();
    rx_valid <= 1'b0;
    rx_sop <= 1'b0;
    rx_eop <= 1'b0;
    rx_err <= 1'b0;
    rx_dw_count <= 4'($urandom_range(LANES, 1));
    rx_data <= {8{$urandom()}};
  endfunction

  // RECEIVE STREAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_rx();
      rx_tlp = null;
      rx_pos = 0;
      rx_err_now = 0;
      rx_eager = 0;
      rx_rate_acc = 0;
      rx_slot = 1;
      for (int c = 0; c < 3; c++) eager_owed[c] = 0;
    end else if (ctl != null) begin
      if (rx_valid) ctl.rx_offered++;
      ctl.note_stall(STALL_RX, rx_valid && !rx_ready, cycle);
      ctl.rx_open = rx_ready;
      ctl.rx_first_wait = rx_valid && rx_sop && !rx_ready;
      ctl.rx_sample = cycle;

      // link rate pacing
      rx_slot = 1;
      if (ctl.rate_den != 0) begin
        rx_rate_acc += ctl.rate_num;
        rx_slot = (rx_rate_acc >= ctl.rate_den);
        if (rx_slot) rx_rate_acc -= ctl.rate_den;
        if (rx_slot && (rx_tlp != null || ctl.send_q.size() != 0)) ctl.rate_slots++;
      end

      if (rx_valid && rx_ready) begin
        ctl.rx_taken++;
        if (rx_sop) begin
          rx_tlp.sop_cycle  = cycle;
          rx_tlp.head_cycle = 0;
        end
        // The header can be routed once the first 256 bits are in: one upstream beat, two downstream.
        if (rx_tlp.head_cycle == 0 && (PORT == 0 || rx_eop || !rx_sop)) rx_tlp.head_cycle = cycle;
        if (rx_eop) begin
          if (rx_err) begin
            automatic int unsigned c = rx_tlp.cls();
            if (rx_tlp.bad_dw.size() == rx_tlp.dw.size())
              env.model.note_failed(rx_tlp, rx_tlp.bad_dw, cycle);
            else env.model.note_failed(rx_tlp, rx_tlp.dw, cycle);
            ctl.sw_cons_hdr[c]  = (ctl.sw_cons_hdr[c] - 1) & 8'hff;
            ctl.sw_cons_data[c] = (ctl.sw_cons_data[c] - rx_need_data) & 12'hfff;
            ctl.errs_injected++;
            rx_tlp.inject_err = 0;
            if (ctl.replay_hold) ctl.replay_q.push_back(rx_tlp);
            else ctl.send_q.push_front(rx_tlp);
          end else begin
            ctl.tlps_in++;
            env.ingress_done(rx_tlp);
          end
          rx_tlp   = null;
          rx_pos   = 0;
          rx_eager = 0;
        end else begin
          rx_pos += LANES;
        end
      end

      if ((port_in_reset() || !fc_init_ready) && rx_tlp != null && !rx_eager) begin
        // The port was reset under the TLP, so the partner lost it with everything it queued.
        if (rx_pos != 0) env.model.note_failed(rx_tlp, rx_tlp.dw, cycle);
        rx_tlp = null;
        rx_pos = 0;
        idle_rx();
      end else if (!(rx_valid && !rx_ready)) begin
        if (rx_tlp != null) begin
          if ((chance(ctl.idle_pct) || !rx_slot || (ctl.hold_beat != 0 &&
                                                    rx_pos == ctl.hold_beat * LANES)) && !rx_eager)
            idle_rx();
          else drive_beat();
        end else if (ctl.send_q.size() != 0 && ctl.eager && link_up) begin
          automatic int unsigned c = ctl.send_q[0].cls();
          rx_tlp = ctl.send_q.pop_front();
          rx_pos = 0;
          rx_err_now = 0;
          rx_eager = 1;
          rx_need_data = rx_tlp.data_credits();
          ctl.eager = 0;
          if (ctl.sw_init[c]) begin
            ctl.sw_cons_hdr[c]  = (ctl.sw_cons_hdr[c] + 1) & 8'hff;
            ctl.sw_cons_data[c] = (ctl.sw_cons_data[c] + rx_need_data) & 12'hfff;
          end else begin
            eager_owed[c] = 1;
            eager_data[c] = rx_need_data;
          end
          drive_beat();
        end else if (ctl.send_q.size() != 0 && !port_in_reset() && fc_init_ready &&
                     link_state == 3'(LINK_L0)) begin
          automatic tb_tlp t = ctl.send_q[0];
          automatic bit overflow = !credits_ok(t) && ctl.overflow_next;
          if (!credits_ok(t) && !overflow) begin
            ctl.credit_wait++;
            idle_rx();
          end else if (chance(ctl.idle_pct) || !rx_slot) begin
            idle_rx();
          end else begin
            automatic int unsigned c = t.cls();
            void'(ctl.send_q.pop_front());
            rx_tlp = t;
            rx_pos = 0;
            rx_err_now = (t.inject_err || chance(ctl.err_pct)) && !overflow;
            rx_need_data = t.data_credits();
            // A TLP beyond the credits is neither counted by the switch nor returned
            if (overflow) begin
              ctl.overflow_next = 0;
              env.model.overflowed.push_back(t);
            end else begin
              ctl.sw_cons_hdr[c]  = (ctl.sw_cons_hdr[c] + 1) & 8'hff;
              ctl.sw_cons_data[c] = (ctl.sw_cons_data[c] + rx_need_data) & 12'hfff;
            end
            drive_beat();
          end
        end else begin
          idle_rx();
        end
      end
      ctl.rx_busy = (rx_tlp != null);
    end
  end

  // TRANSMIT STREAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ready <= 1'b0;
      tx_tlp  = null;
      tx_in   = 0;
      if (ctl != null) ctl.tx_current = null;
      tx_hold = 0;
      tx_rate_acc = 0;
      tx_beat_count = 0;
    end else if (ctl != null) begin

      if (trace && (tx_valid || rx_valid))
        $display(
            "[%0d] port %0d rx v%0d r%0d s%0d e%0d n%0d err%0d %08h tx v%0d r%0d s%0d e%0d n%0d p%0d %08h",
            cycle,
            PORT,
            rx_valid,
            rx_ready,
            rx_sop,
            rx_eop,
            rx_dw_count,
            rx_err,
            rx_data[31:0],
            tx_valid,
            tx_ready,
            tx_sop,
            tx_eop,
            tx_dw_count,
            tx_poison,
            tx_data[31:0]
        );

      // nothing is offered while the port is closed
      if (tx_valid && (!fc_init_ready || port_in_reset()))
        $fatal(1, "[%0d] port %0d: tx_valid with the port closed (fc_init_ready %0d, reset %0d, %s)",
               cycle, PORT, fc_init_ready, port_in_reset(), tx_sop ? "tx_sop" : "no tx_sop");

      // handshake rules, which a reset of the port or of the whole switch ends
      if (tx_hold && !port_in_reset() && fc_init_ready) begin
        if (!tx_valid)
          $fatal(1, "[%0d] port %0d: tx_valid dropped before the beat moved", cycle, PORT);
        if (tx_sop !== tx_hold_sop || tx_eop !== tx_hold_eop || tx_dw_count !== tx_hold_count)
          $fatal(
              1, "[%0d] port %0d: transmit beat changed while waiting for tx_ready", cycle, PORT
          );
        for (int i = 0; i < 8; i++)
        if (i < tx_hold_count && tx_data[32*i+:32] !== tx_hold_data[32*i+:32])
          $fatal(
              1, "[%0d] port %0d: transmit data changed while waiting for tx_ready", cycle, PORT
          );
      end
      if (tx_valid && tx_sop && !tx_hold && link_state != 3'(LINK_L0))
        $fatal(
            1, "[%0d] port %0d: TLP started while the link state is %0d", cycle, PORT, link_state
        );
      if (tx_valid && tx_sop && !tx_hold && pm_req != 2'd0)
        $fatal(1, "[%0d] port %0d: TLP started while power request %0d is outstanding", cycle,
               PORT, pm_req);
      if (tx_valid && !tx_hold && tx_sop && !tx_offered) begin
        tx_first = cycle;
        tx_unc = tx_ready;
        tx_offered = 1;
        ctl.tx_offer_cycle = cycle;
        for (int i = 0; i < 3; i++) ctl.tx_offer_head[i] = tx_data[32*i+:32];
      end

      // a TLP in flight is abandoned by a reset of the port
      if (tx_in && (port_in_reset() || !fc_init_ready) && !tx_valid) begin
        ctl.abandoned_q.push_back(tx_tlp);
        ctl.tx_current = null;
        tx_in = 0;
        tx_tlp = null;
        tx_offered = 0;
        tx_beat_count = 0;
      end

      if (tx_valid && tx_ready) begin
        if (tx_dw_count == 0 || tx_dw_count > LANES)
          $fatal(1, "[%0d] port %0d: tx_dw_count %0d", cycle, PORT, tx_dw_count);
        if (tx_sop == tx_in) $fatal(1, "[%0d] port %0d: tx_sop out of place", cycle, PORT);
        if (!tx_eop && tx_dw_count != LANES)
          $fatal(1, "[%0d] port %0d: partial beat before the last", cycle, PORT);
        if (tx_sop) begin
          tx_tlp = new();
          tx_in  = 1;
          tx_beat_count = 0;
        end
        tx_beat_count++;
        for (int i = 0; i < 8; i++) if (i < tx_dw_count) tx_tlp.dw.push_back(tx_data[32*i+:32]);
        if (tx_sop) partner_consume(tx_tlp);
        ctl.tx_current = tx_tlp;
        if (tx_eop) begin
          ctl.tx_current = null;
          tx_in = 0;
          tx_offered = 0;
          tx_beat_count = 0;
          if (tx_poison) begin
            ctl.poisoned_out++;
            if (ctl.stop_on_poison) ctl.ready_pct = 0;
            partner_unconsume(tx_tlp);
            env.model.observe_poisoned(PORT, tx_tlp, tx_first);
          end else begin
            if (tx_tlp.dw.size() != tx_tlp.wire_dws())
              $fatal(
                  1,
                  "[%0d] port %0d: %0d dwords sent for a header of %0d: %s",
                  cycle,
                  PORT,
                  tx_tlp.dw.size(),
                  tx_tlp.wire_dws(),
                  tx_tlp.describe()
              );
            ctl.tlps_out++;
            schedule_return(tx_tlp);
            env.egress_done(PORT, tx_tlp, tx_first, tx_unc);
          end
          tx_tlp = null;
        end
      end

      ctl.note_stall(STALL_TX, tx_valid && !tx_ready, cycle);
      tx_hold = tx_valid && !tx_ready && !port_in_reset();
      tx_hold_data = tx_data;
      tx_hold_count = tx_dw_count;
      tx_hold_sop = tx_sop;
      tx_hold_eop = tx_eop;
      ctl.tx_busy = tx_in || tx_offered;
      ctl.tx_beats = tx_beat_count;
      ctl.tx_waiting = tx_valid && !tx_ready;
      begin
        bit slot;
        bit stop;
        slot = 1;
        stop = ctl.tx_stop_beat != 0 && tx_beat_count + 1 == ctl.tx_stop_beat;
        if (ctl.rate_den != 0) begin
          tx_rate_acc += ctl.rate_num;
          slot = (tx_rate_acc >= ctl.rate_den);
          if (slot) tx_rate_acc -= ctl.rate_den;
        end
        tx_ready <= (link_state == 3'(LINK_L0)) && link_up && chance(ctl.ready_pct) && slot &&
            !stop;
      end
    end
  end

  // PARTNER CREDITS
  function automatic void partner_consume(tb_tlp t);
    int unsigned c = t.cls();
    int unsigned need = t.data_credits();
    if (c > 2) return;
    if (!my_init_sent[c])
      $fatal(1, "[%0d] port %0d: %s sent before its InitFC", cycle, PORT, t.describe());
    if (!my_infinite) begin
      int unsigned avail_hdr = (my_alloc_hdr[c] - my_used_hdr[c]) & 8'hff;
      int unsigned avail_data = (my_alloc_data[c] - my_used_data[c]) & 12'hfff;
      if (avail_hdr < 1 || avail_data < need)
        $fatal(
            1,
            "[%0d] port %0d: %s sent beyond the partner's credits (%0d/%0d left)",
            cycle,
            PORT,
            t.describe(),
            avail_hdr,
            avail_data
        );
    end
    my_used_hdr[c]  = (my_used_hdr[c] + 1) & 8'hff;
    my_used_data[c] = (my_used_data[c] + need) & 12'hfff;
  endfunction

  function automatic void partner_unconsume(tb_tlp t);
    int unsigned c = t.cls();
    my_used_hdr[c]  = (my_used_hdr[c] - 1) & 8'hff;
    my_used_data[c] = (my_used_data[c] - t.data_credits()) & 12'hfff;
  endfunction

  function automatic void schedule_return(tb_tlp t);
    tb_credit_return r = new();
    r.due  = cycle + rand_range(0, ctl.return_delay_max);
    r.cls  = t.cls();
    r.data = t.data_credits();
    returns.push_back(r);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_in_valid <= 1'b0;
      fc_in_init <= 1'b0;
      fc_in_type <= 2'd0;
      fc_in_hdr <= 8'd0;
      fc_in_data <= 12'd0;
      fc_out_ready <= 1'b0;
      for (int c = 0; c < 3; c++) begin
        my_init_sent[c] = 0;
        my_alloc_hdr[c] = 0;
        my_alloc_data[c] = 0;
        my_used_hdr[c] = 0;
        my_used_data[c] = 0;
        my_dirty[c] = 0;
      end
      init_step   = 0;
      my_infinite = 1;
      link_reset_seen = 1;
      returns.delete();
      fc_late.delete();
      prev_fc_init_ready <= 1'b0;
    end else if (ctl != null) begin
      ctl.fc_init_ready = fc_init_ready;
      ctl.note_stall(STALL_FC, fc_out_valid && !fc_out_ready, cycle);

      // switch credit values
      if (fc_out_valid && (!fc_init_ready || port_in_reset()) && fc_out_ready)
        $fatal(1, "[%0d] port %0d: credit value offered during reset", cycle, PORT);
      if (fc_out_valid && fc_out_ready) take_switch_value();
      while (fc_late.size() != 0 && fc_late[0].due <= cycle) begin
        automatic tb_credit_return v = fc_late.pop_front();
        apply_update(v.cls, v.data >> 12, v.data & 12'hfff);
      end

      // forget the partner credits when the port resets
      if (!fc_init_ready && prev_fc_init_ready) begin
        for (int c = 0; c < 3; c++) begin
          my_init_sent[c] = 0;
          my_dirty[c] = 0;
        end
        init_step = 0;
        returns.delete();
        fc_late.delete();
        ctl.clear_switch_credits();
      end

      // release consumed TLPs
      for (int i = 0; i < returns.size(); i++) begin
        automatic tb_credit_return r = returns[i];
        if (r.due <= cycle && cycle >= ctl.hold_until && !(ctl.np_hold && r.cls == 1)) begin
          my_alloc_hdr[r.cls] = (my_alloc_hdr[r.cls] + 1) & 8'hff;
          my_alloc_data[r.cls] = (my_alloc_data[r.cls] + r.data) & 12'hfff;
          my_dirty[r.cls] = !my_infinite;
          returns.delete(i);
          i--;
        end
      end

      // A DLL starts flow control again only after its link was reset (down or hot reset) or
      // the chip was reset. A port reset that the link never showed leaves the partner with
      // its old credit state, so it sends no InitFC and the port cannot be used.
      if (port_in_reset() || !core_rst_n) link_reset_seen = 1;
      if (fc_init_ready && prev_fc_init_ready && init_step == 0 && !link_reset_seen)
        $fatal(1, "[%0d] port %0d: fc_init_ready rose after a port reset %s", cycle, PORT,
               "that the link never showed (no link down or hot reset), so no InitFC follows");

      fc_in_valid <= 1'b0;
      fc_in_init  <= 1'b0;
      if (fc_init_ready && link_up && !port_in_reset() && init_step < 3 && link_reset_seen) begin
        automatic int unsigned c = init_step;
        automatic int unsigned h = ctl.partner_infinite ? 0 : ctl.partner_hdr[c];
        automatic int unsigned d = ctl.partner_infinite ? 0 : ctl.partner_data[c];
        if (c == 0) my_infinite = ctl.partner_infinite;
        fc_in_valid <= 1'b1;
        fc_in_init  <= 1'b1;
        fc_in_type  <= 2'(c);
        fc_in_hdr   <= 8'(h);
        fc_in_data  <= 12'(d);
        my_alloc_hdr[c]  = h;
        my_alloc_data[c] = d;
        my_used_hdr[c]   = 0;
        my_used_data[c]  = 0;
        my_init_sent[c]  = 1;
        init_step++;
        if (init_step == 3) link_reset_seen = 0;
      end else if (init_step == 3 && link_state == 3'(LINK_L0)) begin
        for (int c = 0; c < 3; c++) begin
          if (my_dirty[c]) begin
            fc_in_valid <= 1'b1;
            fc_in_type  <= 2'(c);
            fc_in_hdr   <= 8'(my_alloc_hdr[c]);
            fc_in_data  <= 12'(my_alloc_data[c]);
            my_dirty[c] = 0;
            break;
          end
        end
      end
      fc_out_ready <= chance(ctl.fc_ready_pct);
      prev_fc_init_ready <= fc_init_ready;
    end
  end

  function automatic void take_switch_value();
    int unsigned c = fc_out_type;
    if (c > 2) $fatal(1, "[%0d] port %0d: credit type %0d", cycle, PORT, c);
    if (ctl.sw_values_seen < 3) begin
      int unsigned want_hdr = spec_credit(PORT, ctl.sw_values_seen, 0);
      int unsigned want_data = spec_credit(PORT, ctl.sw_values_seen, 1);
      if (c != ctl.sw_values_seen)
        $fatal(
            1,
            "[%0d] port %0d: InitFC of type %0d arrived in place of type %0d",
            cycle,
            PORT,
            c,
            ctl.sw_values_seen
        );
      if (fc_out_hdr != 8'(want_hdr) || fc_out_data != 12'(want_data))
        $fatal(
            1,
            "[%0d] port %0d: InitFC type %0d is %0d/%0d, the specification gives %0d/%0d",
            cycle,
            PORT,
            c,
            fc_out_hdr,
            fc_out_data,
            want_hdr,
            want_data
        );
      ctl.sw_init[c] = 1;
      ctl.sw_init_hdr[c] = want_hdr;
      ctl.sw_init_data[c] = want_data;
      ctl.sw_alloc_hdr[c] = want_hdr;
      ctl.sw_alloc_data[c] = want_data;
      ctl.sw_cons_hdr[c] = eager_owed[c] ? 1 : 0;
      ctl.sw_cons_data[c] = eager_owed[c] ? eager_data[c] : 0;
      eager_owed[c] = 0;
      ctl.sw_values_seen++;
    end else if (ctl.fc_delay != 0 || fc_late.size() != 0) begin
      tb_credit_return v = new();
      v.due  = cycle + ctl.fc_delay;
      v.cls  = c;
      v.data = {fc_out_hdr, fc_out_data};
      fc_late.push_back(v);
    end else begin
      apply_update(c, fc_out_hdr, fc_out_data);
    end
  endfunction

  // UpdateFC of the switch as it reaches the sender
  function automatic void apply_update(int unsigned c, logic [7:0] hdr, logic [11:0] data);
    int unsigned avail_hdr = (hdr - ctl.sw_cons_hdr[c]) & 8'hff;
    int unsigned avail_data = (data - ctl.sw_cons_data[c]) & 12'hfff;
    int unsigned step_hdr = (hdr - ctl.sw_alloc_hdr[c]) & 8'hff;
    int unsigned step_data = (data - ctl.sw_alloc_data[c]) & 12'hfff;
    if (avail_hdr > ctl.sw_init_hdr[c] || avail_data > ctl.sw_init_data[c])
      $fatal(
          1,
          "[%0d] port %0d: UpdateFC type %0d leaves %0d/%0d credits, above InitFC %0d/%0d",
          cycle,
          PORT,
          c,
          avail_hdr,
          avail_data,
          ctl.sw_init_hdr[c],
          ctl.sw_init_data[c]
      );
    if (step_hdr > ctl.sw_init_hdr[c] || step_data > ctl.sw_init_data[c])
      $fatal(1, "[%0d] port %0d: UpdateFC type %0d went backwards", cycle, PORT, c);
    ctl.sw_alloc_hdr[c]  = hdr;
    ctl.sw_alloc_data[c] = data;
  endfunction

  // LINK AND POWER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up <= 1'b0;
      link_state <= 3'(LINK_DOWN);
      pm_accept <= 1'b0;
      pm_refuse <= 1'b0;
      hot_reset <= 1'b0;
      train_count = 4;
      exit_count = 0;
      pm_phase = PM_IDLE;
      pm_count = 0;
      pm_kind = 0;
      hot_count = 0;
      prev_pm_req <= 2'd0;
      prev_pm_exit <= 1'b0;
    end else if (ctl != null) begin
      pm_accept <= 1'b0;
      pm_refuse <= 1'b0;
      hot_reset <= (PORT == 0) && ctl.hot_reset_drive && ctl.hot_reset_mode != 2;
      if (port_in_reset()) ctl.cond_last = cycle;
      ctl.note_stall(STALL_PM, pm_req != 2'd0, cycle);
      if ((port_in_reset() || !fc_init_ready) && !ctl.closed) ctl.close_rise = cycle;
      ctl.closed = port_in_reset() || !fc_init_ready;
      if (!core_rst_n) ctl.core_rst_last = cycle;
      ctl.hot_reset_out = (PORT != 0) && hot_reset_out;

      if (trace && (pm_req != 0 || pm_exit || link_state != 3'(LINK_L0)))
        $display(
            "[%0d] port %0d link %0d pm_req %0d pm_exit %0d",
            cycle,
            PORT,
            link_state,
            pm_req,
            pm_exit
        );

      // power request rules
      if (pm_req == 2'd3) $fatal(1, "[%0d] port %0d: pm_req 3", cycle, PORT);
      if (pm_req != 0 && prev_pm_req == 0 && link_up) check_request();
      if (prev_pm_exit && !pm_exit && link_up && !port_in_reset() && !switch_in_reset() &&
          link_state != 3'(LINK_L0))
        $fatal(1, "[%0d] port %0d: pm_exit dropped in link state %0d", cycle, PORT, link_state);
      // A reset of the port or of the whole switch ends a request that has no answer yet
      if (pm_phase == PM_WAIT && pm_req == 2'd0 &&
          (port_in_reset() || switch_in_reset() || !fc_init_ready))
        pm_phase = PM_IDLE;
      if (pm_phase == PM_WAIT && pm_req != 2'(pm_kind))
        $fatal(
            1,
            "[%0d] port %0d: pm_req changed from %0d to %0d before the answer",
            cycle,
            PORT,
            pm_kind,
            pm_req
        );

      if (!ctl.link_enable) begin
        link_up <= 1'b0;
        link_state <= 3'(LINK_DOWN);
        train_count = ctl.quick_train ? 0 : rand_range(4, 8);
        pm_phase = PM_IDLE;
      end else if (!link_up) begin
        if (train_count == 0) begin
          link_up <= 1'b1;
          link_state <= 3'(LINK_L0);
        end else train_count--;
      end else if ((PORT != 0 && (hot_reset_out || ctl.hot_reset_drive)) ||
                   (PORT == 0 && ctl.hot_reset_drive && ctl.hot_reset_mode != 1)) begin
        link_state <= 3'(LINK_HOT_RESET);
        hot_count = ctl.quick_hot_exit ? 0 : rand_range(2, 6);
        pm_phase  = PM_IDLE;
      end else if (link_state == 3'(LINK_HOT_RESET)) begin
        if (hot_count == 0) link_state <= 3'(LINK_L0);
        else hot_count--;
      end else begin
        power_step();
      end
      if (link_state inside {3'(LINK_L0S), 3'(LINK_L1)} &&
          !(ctl.link_state inside {LINK_L0S, LINK_L1}))
        ctl.low_since = cycle;
      ctl.link_up = link_up;
      ctl.link_state = link_state;
      if (!link_up || link_state == 3'(LINK_L1)) ctl.rest_cycle = cycle;
      if (port_in_reset() && !ctl.in_reset) ctl.reset_rise = cycle;
      ctl.in_reset = port_in_reset();
      ctl.pm_exit  = pm_exit;
      ctl.pm_req   = pm_req;
      prev_pm_req <= pm_req;
      prev_pm_exit <= pm_exit && !switch_in_reset();
    end
  end

  // A request is allowed only with its ASPM enable, or in D3hot for L1
  function automatic void check_request();
    tb_bridge b = env.model.bridge[PORT];
    if (pm_req == 2'd1 && !b.aspm() [0])
      $fatal(1, "[%0d] port %0d: L0s requested with ASPM L0s disabled", cycle, PORT);
    if (pm_req == 2'd2 && !b.aspm() [1] && !b.d3hot())
      $fatal(1, "[%0d] port %0d: L1 requested with ASPM L1 disabled", cycle, PORT);
    if (PORT == 0 && pm_req == 2'd2) begin
      for (int p = 0; p < NUM_PORTS; p++)
      if (env.model.pending_count(p, 0) != 0)
        $fatal(
            1,
            "[%0d] port 0: L1 requested while %0d TLPs are due at port %0d",
            cycle,
            env.model.pending_count(
                p, 0
            ),
            p
        );
      for (int p = 1; p < NUM_PORTS; p++) begin
        tb_port_ctl other = env.model.port[p];
        // one cycle of slack covers a partner that leaves L1 in the cycle of the request
        if (cycle > other.rest_cycle + 2)
          $fatal(
              1,
              "[%0d] port 0: L1 requested while port %0d is in state %0d",
              cycle,
              p,
              other.link_state
          );
      end
    end
  endfunction

  function automatic bit wants_link();
    return ctl.send_q.size() != 0 || my_dirty[0] || my_dirty[1] || my_dirty[2] || ctl.wake;
  endfunction

  // A refused request is retried only after the Hysteresis field of the bridge's power policy
  // register. A reset of the port in between starts the machine over.
  function automatic void check_hysteresis();
    bit [31:0] policy;
    if (refuse_cycle == 0) return;
    policy = env.model.bridge[PORT].regs.exists(82) ? env.model.bridge[PORT].regs[82] : 32'h0;
    if (cycle - refuse_cycle < longint'(policy[23:16]))
      $fatal(1, "[%0d] port %0d: power request %0d cycles after a refusal, hysteresis is %0d",
             cycle, PORT, cycle - refuse_cycle, policy[23:16]);
    refuse_cycle = 0;
  endfunction

  function automatic void power_step();
    if (port_in_reset() || switch_in_reset()) refuse_cycle = 0;
    case (pm_phase)
      PM_IDLE: begin
        if (pm_req != 0 && link_state inside {3'(LINK_L0), 3'(LINK_L0S)}) begin
          check_hysteresis();
          pm_kind  = pm_req;
          pm_count = rand_range(ctl.pm_delay_min, ctl.pm_delay_max);
          pm_phase = PM_WAIT;
        end
      end
      PM_WAIT: begin
        if (pm_count == 0) begin
          if (chance(ctl.pm_accept_pct)) begin
            pm_accept <= 1'b1;
            pm_phase = PM_ENTER;
            pm_count = rand_range(0, 1);
          end else begin
            pm_refuse <= 1'b1;
            ctl.refusals++;
            refuse_cycle = cycle;
            pm_phase = PM_SETTLE;
          end
        end else pm_count--;
      end
      PM_ENTER: begin
        if (pm_count == 0) begin
          if (pm_kind == 2) begin
            link_state <= 3'(LINK_L1);
            ctl.l1_entries++;
          end else begin
            link_state <= 3'(LINK_L0S);
            ctl.l0s_entries++;
          end
          exit_count = 0;
          pm_phase   = PM_SETTLE;
        end else pm_count--;
      end
      default: pm_phase = PM_IDLE;
    endcase

    // exit from a low-power state, asked by the switch or by this side
    if (link_state inside {3'(LINK_L0S), 3'(LINK_L1)} && pm_phase != PM_ENTER) begin
      if (pm_exit || wants_link()) begin
        if (exit_count == 0) exit_count = rand_range(1, ctl.exit_delay_max) + 1;
        else if (exit_count == 1) begin
          link_state <= (link_state == 3'(LINK_L1)) ? 3'(LINK_RECOVERY) : 3'(LINK_L0);
          exit_count = 0;
        end else exit_count--;
      end
    end else if (link_state == 3'(LINK_RECOVERY)) begin
      link_state <= 3'(LINK_L0);
    end
  endfunction

endmodule
