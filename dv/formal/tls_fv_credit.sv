// Proof harness of the receive credit counters and the partner credit counters of one port.
module tls_fv_credit
  import tls_pkg::*;
#(
    parameter int unsigned PORT = 1,
    localparam int unsigned NUM_PORTS = 3
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   port_rst_i,
    input logic [            1:0] active_cls_i,     // held constant, the class that moves
    // receive side
    input logic                   open_try_i,
    input logic                   sop_try_i,
    input logic [ RX_DCRED_W-1:0] sop_dcred_i,
    input logic                   single_i,         // one-word TLP, ends with its first word
    input logic                   end_try_i,
    input logic [            1:0] end_kind_i,
    input logic                   ret_try_i,
    input logic [TLP_DCRED_W-1:0] ret_dcred_i,
    input logic                   fc_out_ready_i,
    // partner side
    input logic                   fc_try_i,
    input logic [    HCRED_W-1:0] init_hdr_i,
    input logic [    DCRED_W-1:0] init_data_i,
    input logic                   consume_try_i,
    input logic [TLP_DCRED_W-1:0] consume_dcred_i,
    input logic                   leave_try_i,
    input logic                   leave_refund_i,   // refunded instead of sent
    input logic [TLP_DCRED_W-1:0] leave_dcred_i,
    input logic                   free_try_i,
    input logic [TLP_DCRED_W-1:0] free_dcred_i
);

  localparam tls_cfg_t CFG = tls_cfg_build(NUM_PORTS - 1, 256);

  typedef enum logic [1:0] {
    END_WAIT,
    END_TAKEBACK,
    END_DROP,
    END_STORE
  } end_e;

  localparam int unsigned HALF_HDR = 1 << (HCRED_W - 1);
  localparam int unsigned HALF_DATA = 1 << (DCRED_W - 1);

  typedef logic [HCRED_W-1:0] hcred_t;
  typedef logic [DCRED_W-1:0] dcred_t;

  localparam logic [NUM_CLASSES-1:0][HCRED_W-1:0] ADV_HDR = (PORT == 0) ?
      {HCRED_W'(CFG.up_cplh), HCRED_W'(CFG.up_nph), HCRED_W'(CFG.up_ph)} :
      {HCRED_W'(CFG.dn_cplh), HCRED_W'(CFG.dn_nph), HCRED_W'(CFG.dn_ph)};
  localparam logic [NUM_CLASSES-1:0][DCRED_W-1:0] ADV_DATA = (PORT == 0) ?
      {DCRED_W'(CFG.up_cpld), DCRED_W'(CFG.up_npd), DCRED_W'(CFG.up_pd)} :
      {DCRED_W'(CFG.dn_cpld), DCRED_W'(CFG.dn_npd), DCRED_W'(CFG.dn_pd)};

  // One class carries every event, so the counters of the other two stay at rest. The three
  // classes run the same generate branch, and the class is chosen freely.
  logic [1:0] active_q;
  logic started_q;
  tls_class_e cls;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= '0;
      started_q <= 1'b0;
    end else begin
      active_q  <= active_cls_i;
      started_q <= 1'b1;
    end
  end

  assign cls = tls_class_e'(active_cls_i);

  // RECEIVE STIMULUS
  // The port opens only with nothing held from before its reset. A TLP is counted at its first
  // word when the credits cover it, and then ends with the RX error flag (its credits are
  // taken back), is dropped (returned at once) or is stored (returned when freed).
  logic open_q;
  logic open_rise;
  logic chk_ok;
  logic cur_valid_q;
  logic [RX_DCRED_W-1:0] cur_dcred_q;
  logic count_valid;
  logic end_valid;
  end_e end_kind;
  logic takeback_valid;
  logic drop_valid;
  logic [RX_DCRED_W-1:0] drop_dcred;
  logic ret_valid;
  hcred_t [NUM_CLASSES-1:0] consumed_hdr_q;  // counted less taken back
  dcred_t [NUM_CLASSES-1:0] consumed_data_q;
  hcred_t [NUM_CLASSES-1:0] returned_hdr_q;  // returns and drops as the counters see them
  dcred_t [NUM_CLASSES-1:0] returned_data_q;
  hcred_t stored_hdr;  // stored TLPs not yet returned
  dcred_t stored_data;
  logic drop_seen_q;  // dropped last cycle, its credits arrive in this one
  logic [RX_DCRED_W-1:0] drop_seen_dcred_q;
  logic live;

  assign live = rst_ni && started_q && !port_rst_i;
  assign end_kind = end_e'(end_kind_i);
  // What is stored is what was consumed and neither returned nor still on its way. Deriving it
  // from the shadow keeps the induction free of a second sum of the same credits.
  assign stored_hdr = consumed_hdr_q[cls] - returned_hdr_q[cls] - hcred_t'(cur_valid_q) -
      hcred_t'(drop_seen_q);
  assign stored_data = consumed_data_q[cls] - returned_data_q[cls] -
      (cur_valid_q ? dcred_t'(cur_dcred_q) : '0) - (drop_seen_q ? dcred_t'(drop_seen_dcred_q) : '0);
  assign open_rise = live && !open_q && open_try_i && !cur_valid_q && (stored_hdr == '0);
  assign count_valid = live && open_q && sop_try_i && !cur_valid_q && (active_cls_i != 2'd3) &&
      chk_ok && !(single_i && ((end_kind == END_WAIT) || (end_kind == END_TAKEBACK))) &&
      !(single_i && (end_kind == END_STORE) && (32'(sop_dcred_i) >= (1 << TLP_DCRED_W)));
  assign end_valid = live && cur_valid_q && end_try_i && (end_kind != END_WAIT) &&
      !((end_kind == END_STORE) && (32'(cur_dcred_q) >= (1 << TLP_DCRED_W)));
  assign takeback_valid = end_valid && (end_kind == END_TAKEBACK);
  assign drop_valid = (end_valid || (count_valid && single_i)) && (end_kind == END_DROP);
  assign drop_dcred = cur_valid_q ? cur_dcred_q : sop_dcred_i;

  // A return frees one stored TLP, so the last one returns whatever data is left.
  assign ret_valid = live && ret_try_i && (stored_hdr != '0) &&
      ((stored_hdr == hcred_t'(1)) ? (dcred_t'(ret_dcred_i) == stored_data) :
                                      (dcred_t'(ret_dcred_i) <= stored_data));

  logic [NUM_CLASSES-1:0][HCRED_W-1:0] ret_hdr;
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] ret_data;

  always_comb begin
    ret_hdr  = '0;
    ret_data = '0;
    if (ret_valid) begin
      ret_hdr[cls]  = hcred_t'(1);
      ret_data[cls] = dcred_t'(ret_dcred_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q            <= 1'b0;
      cur_valid_q       <= 1'b0;
      cur_dcred_q       <= '0;
      drop_seen_q       <= 1'b0;
      drop_seen_dcred_q <= '0;
    end else if (port_rst_i) begin
      open_q      <= 1'b0;
      cur_valid_q <= 1'b0;
      drop_seen_q <= 1'b0;
    end else begin
      drop_seen_q <= drop_valid;
      drop_seen_dcred_q <= drop_dcred;
      if (open_rise) begin
        open_q <= 1'b1;
      end
      if (count_valid && !single_i) begin
        cur_valid_q <= 1'b1;
        cur_dcred_q <= sop_dcred_i;
      end else if (end_valid) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  // RECEIVE COUNTERS
  logic fc_out_valid;
  tls_class_e fc_out_type;
  hcred_t fc_out_hdr;
  dcred_t fc_out_data;
  logic fc_pending;
  logic rx_busy;

  tls_credit_rx #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_rst_i      (port_rst_i),
      .open_i          (open_q),
      .open_rise_i     (open_rise),
      .chk_cls_i       (cls),
      .chk_dcred_i     (sop_dcred_i),
      .chk_ok_o        (chk_ok),
      .count_valid_i   (count_valid),
      .count_cls_i     (cls),
      .count_dcred_i   (sop_dcred_i),
      .takeback_valid_i(takeback_valid),
      .takeback_cls_i  (cls),
      .takeback_dcred_i(cur_dcred_q),
      .drop_valid_i    (drop_valid),
      .drop_cls_i      (cls),
      .drop_dcred_i    (drop_dcred),
      .ret_hdr_i       (ret_hdr),
      .ret_data_i      (ret_data),
      .fc_out_valid_o  (fc_out_valid),
      .fc_out_ready_i  (fc_out_ready_i),
      .fc_out_type_o   (fc_out_type),
      .fc_out_hdr_o    (fc_out_hdr),
      .fc_out_data_o   (fc_out_data),
      .fc_pending_o    (fc_pending),
      .busy_o          (rx_busy)
  );

  // RECEIVE SHADOW
  // Credits consumed are the counted TLPs less those taken back, and credits returned are the
  // returns and drops as the counters see them. Credits delivered are the last value of each
  // class that the partner took.
  hcred_t [NUM_CLASSES-1:0] delivered_hdr_q;
  dcred_t [NUM_CLASSES-1:0] delivered_data_q;
  logic fc_out_take;
  hcred_t return_hdr;
  dcred_t return_data;

  assign fc_out_take = rst_ni && !port_rst_i && fc_out_valid && fc_out_ready_i;
  assign return_hdr = hcred_t'(ret_valid) + hcred_t'(drop_seen_q);
  assign return_data = (ret_valid ? dcred_t'(ret_dcred_i) : '0) +
      (drop_seen_q ? dcred_t'(drop_seen_dcred_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_hdr_q   <= '0;
      consumed_data_q  <= '0;
      returned_hdr_q   <= '0;
      returned_data_q  <= '0;
      delivered_hdr_q  <= '0;
      delivered_data_q <= '0;
    end else if (port_rst_i) begin
      consumed_hdr_q   <= '0;
      consumed_data_q  <= '0;
      returned_hdr_q   <= '0;
      returned_data_q  <= '0;
      delivered_hdr_q  <= '0;
      delivered_data_q <= '0;
    end else begin
      if (count_valid) begin
        consumed_hdr_q[cls]  <= consumed_hdr_q[cls] + hcred_t'(1);
        consumed_data_q[cls] <= consumed_data_q[cls] + dcred_t'(sop_dcred_i);
      end else if (takeback_valid) begin
        consumed_hdr_q[cls]  <= consumed_hdr_q[cls] - hcred_t'(1);
        consumed_data_q[cls] <= consumed_data_q[cls] - dcred_t'(cur_dcred_q);
      end
      returned_hdr_q[cls]  <= returned_hdr_q[cls] + return_hdr;
      returned_data_q[cls] <= returned_data_q[cls] + return_data;
      if (fc_out_take) begin
        delivered_hdr_q[fc_out_type]  <= fc_out_hdr;
        delivered_data_q[fc_out_type] <= fc_out_data;
      end
    end
  end

  // PARTNER STIMULUS
  // The partner sends one InitFC for the class after each reset and then UpdateFC values that
  // carry its own credits allocated, the InitFC value plus what it has freed. An InitFC of
  // zero is infinite. The egress consumes only what the counters show, and each consumed TLP
  // either leaves on the link or is refunded. The partner frees only TLPs it has received.
  logic init_done_q;
  hcred_t init_hdr_q;
  dcred_t init_data_q;
  hcred_t freed_hdr_q;  // freed by the partner since the InitFC
  dcred_t freed_data_q;
  logic update_owed_q;
  hcred_t pend_hdr_q;  // consumed, neither sent nor refunded
  dcred_t pend_data_q;
  hcred_t held_hdr_q;  // sent, not yet freed by the partner
  dcred_t held_data_q;
  hcred_t owed_hdr_q;  // freed, not yet carried by an UpdateFC
  dcred_t owed_data_q;
  logic [HCRED_W:0] flight_hdr;  // consumed, neither refunded nor freed
  logic [DCRED_W:0] flight_data;

  tls_credit_avail_t [NUM_CLASSES-1:0] avail;
  tls_credit_avail_t avail_cls;
  logic fc_valid;
  logic fc_init;
  logic fc_update;
  hcred_t fc_hdr;
  dcred_t fc_data;
  logic consume_valid;
  logic leave_valid;
  logic refund_valid;
  logic send_valid;
  logic free_valid;
  tls_credit_use_t consume;
  tls_credit_use_t refund;

  // The credits outstanding are kept as three counts, each moved by its own events. With
  // finite credits none of them can wrap, so the bounds are sums of small counts.
  assign flight_hdr = (HCRED_W + 1)'(pend_hdr_q) + (HCRED_W + 1)'(held_hdr_q);
  assign flight_data = (DCRED_W + 1)'(pend_data_q) + (DCRED_W + 1)'(held_data_q);
  assign avail_cls = avail[cls];
  assign fc_init = !init_done_q;
  assign fc_valid = live && fc_try_i && (active_cls_i != 2'd3) && (!fc_init ||
      ((init_hdr_i < hcred_t'(HALF_HDR)) && (init_data_i < dcred_t'(HALF_DATA))));
  assign fc_update = fc_valid && !fc_init;
  assign fc_hdr = fc_init ? init_hdr_i : ((init_hdr_q == '0) ? '0 : init_hdr_q + freed_hdr_q);
  assign fc_data = fc_init ? init_data_i : ((init_data_q == '0) ? '0 : init_data_q + freed_data_q);

  // With infinite credits nothing bounds the TLPs in flight, so the shadow keeps them below
  // half of each field to count them exactly.
  assign consume_valid = live && consume_try_i && (active_cls_i != 2'd3) &&
      (flight_hdr < (HCRED_W + 1)'(HALF_HDR - 1)) &&
      (flight_data + (DCRED_W + 1)'(consume_dcred_i) < (DCRED_W + 1)'(HALF_DATA)) &&
      (avail_cls.hdr_inf || (avail_cls.hdr != '0)) &&
      (avail_cls.data_inf || (avail_cls.data >= dcred_t'(consume_dcred_i)));
  assign leave_valid = live && leave_try_i && (pend_hdr_q != '0) &&
      ((pend_hdr_q == hcred_t'(1)) ? (dcred_t'(leave_dcred_i) == pend_data_q) :
                                      (dcred_t'(leave_dcred_i) <= pend_data_q));
  assign refund_valid = leave_valid && leave_refund_i;
  assign send_valid = leave_valid && !leave_refund_i;
  assign free_valid = live && free_try_i && (held_hdr_q != '0) &&
      ((held_hdr_q == hcred_t'(1)) ? (dcred_t'(free_dcred_i) == held_data_q) :
                                      (dcred_t'(free_dcred_i) <= held_data_q));

  always_comb begin
    consume.cls   = cls;
    consume.dcred = consume_dcred_i;
    refund.cls    = cls;
    refund.dcred  = leave_dcred_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q   <= 1'b0;
      init_hdr_q    <= '0;
      init_data_q   <= '0;
      freed_hdr_q   <= '0;
      freed_data_q  <= '0;
      update_owed_q <= 1'b0;
      pend_hdr_q    <= '0;
      pend_data_q   <= '0;
      held_hdr_q    <= '0;
      held_data_q   <= '0;
      owed_hdr_q    <= '0;
      owed_data_q   <= '0;
    end else if (port_rst_i) begin
      init_done_q   <= 1'b0;
      freed_hdr_q   <= '0;
      freed_data_q  <= '0;
      update_owed_q <= 1'b0;
      pend_hdr_q    <= '0;
      pend_data_q   <= '0;
      held_hdr_q    <= '0;
      held_data_q   <= '0;
      owed_hdr_q    <= '0;
      owed_data_q   <= '0;
    end else begin
      if (fc_valid && fc_init) begin
        init_done_q <= 1'b1;
        init_hdr_q  <= init_hdr_i;
        init_data_q <= init_data_i;
      end
      if (free_valid) begin
        freed_hdr_q  <= freed_hdr_q + hcred_t'(1);
        freed_data_q <= freed_data_q + dcred_t'(free_dcred_i);
      end
      if (free_valid) begin
        update_owed_q <= 1'b1;
      end else if (fc_update) begin
        update_owed_q <= 1'b0;
      end
      pend_hdr_q <= pend_hdr_q + hcred_t'(consume_valid) - hcred_t'(leave_valid);
      pend_data_q <= pend_data_q + (consume_valid ? dcred_t'(consume_dcred_i) : '0) -
          (leave_valid ? dcred_t'(leave_dcred_i) : '0);
      held_hdr_q <= held_hdr_q + hcred_t'(send_valid) - hcred_t'(free_valid);
      held_data_q <= held_data_q + (send_valid ? dcred_t'(leave_dcred_i) : '0) -
          (free_valid ? dcred_t'(free_dcred_i) : '0);
      owed_hdr_q <= (fc_update ? '0 : owed_hdr_q) + hcred_t'(free_valid);
      owed_data_q <= (fc_update ? '0 : owed_data_q) + (free_valid ? dcred_t'(free_dcred_i) : '0);
    end
  end

  // PARTNER COUNTERS
  tls_credit_partner u_partner (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .port_rst_i        (port_rst_i),
      .fc_in_valid_i     (fc_valid),
      .fc_in_init_i      (fc_init),
      .fc_in_type_i      (cls),
      .fc_in_hdr_i       (fc_hdr),
      .fc_in_data_i      (fc_data),
      .eg_avail_o        (avail),
      .eg_consume_valid_i(consume_valid),
      .eg_consume_i      (consume),
      .eg_refund_valid_i (refund_valid),
      .eg_refund_i       (refund)
  );

  // PROPERTY TERMS
  // The receive room and the credits shown to the egress must each equal their conservation
  // sum, and stay between zero and the advertised value. The fields count modulo their width,
  // so a room below zero or past the advertised value shows above the advertised value.
  logic check;
  logic stable_cls;
  hcred_t [NUM_CLASSES-1:0] rx_sum_hdr;
  dcred_t [NUM_CLASSES-1:0] rx_sum_data;
  logic [NUM_CLASSES-1:0] rx_hdr_sum_here;
  logic [NUM_CLASSES-1:0] rx_data_sum_here;
  logic [NUM_CLASSES-1:0] rx_hdr_field_here;
  logic [NUM_CLASSES-1:0] rx_data_field_here;
  logic [NUM_CLASSES-1:0] room_full;
  logic [NUM_CLASSES-1:0] delivered_full;
  logic rx_hdr_sum_ok;
  logic rx_data_sum_ok;
  logic rx_hdr_field_ok;
  logic rx_data_field_ok;
  logic rx_idle;
  logic rx_at_advertised;

  assign check = rst_ni;
  assign stable_cls = (active_cls_i == active_q) && (active_cls_i != 2'd3);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rx_sum_hdr[c] = ADV_HDR[c] - consumed_hdr_q[c] + returned_hdr_q[c];
      rx_sum_data[c] = ADV_DATA[c] - consumed_data_q[c] + returned_data_q[c];
      rx_hdr_sum_here[c] = (u_rx.room_hdr[c] == rx_sum_hdr[c]);
      rx_data_sum_here[c] = (u_rx.room_data[c] == rx_sum_data[c]);
      rx_hdr_field_here[c] = (u_rx.room_hdr[c] <= ADV_HDR[c]);
      rx_data_field_here[c] = (u_rx.room_data[c] <= ADV_DATA[c]);
      room_full[c] = (u_rx.room_hdr[c] == ADV_HDR[c]) && (u_rx.room_data[c] == ADV_DATA[c]);
      delivered_full[c] = (delivered_hdr_q[c] - consumed_hdr_q[c] == ADV_HDR[c]) &&
          (delivered_data_q[c] - consumed_data_q[c] == ADV_DATA[c]);
    end
  end

  assign rx_hdr_sum_ok = &rx_hdr_sum_here;
  assign rx_data_sum_ok = &rx_data_sum_here;
  assign rx_hdr_field_ok = &rx_hdr_field_here;
  assign rx_data_field_ok = &rx_data_field_here;
  assign rx_idle = open_q && !cur_valid_q && (stored_hdr == '0) && !drop_seen_q;
  assign rx_at_advertised = (&room_full) && (fc_pending || (&delivered_full));

  // With finite credits the partner's last value less the egress's use is the InitFC value
  // less the credits outstanding. With infinite credits the field shows the use negated.
  // Classes with no InitFC show nothing.
  logic [HCRED_W+1:0] partner_out_hdr;
  logic [DCRED_W+1:0] partner_out_data;
  hcred_t partner_used_hdr;
  dcred_t partner_used_data;
  hcred_t partner_limit_hdr;
  dcred_t partner_limit_data;
  hcred_t partner_sum_hdr;
  dcred_t partner_sum_data;
  logic [NUM_CLASSES-1:0] partner_hdr_sum_here;
  logic [NUM_CLASSES-1:0] partner_data_sum_here;
  logic partner_hdr_sum_ok;
  logic partner_data_sum_ok;
  logic partner_hdr_field_ok;
  logic partner_data_field_ok;
  logic partner_idle;
  logic partner_at_advertised;

  assign partner_out_hdr = (HCRED_W + 2)'(flight_hdr) + (HCRED_W + 2)'(owed_hdr_q);
  assign partner_out_data = (DCRED_W + 2)'(flight_data) + (DCRED_W + 2)'(owed_data_q);
  assign partner_used_hdr = freed_hdr_q + pend_hdr_q + held_hdr_q;
  assign partner_used_data = freed_data_q + pend_data_q + held_data_q;
  assign partner_limit_hdr = (init_hdr_q == '0) ? '0 : init_hdr_q + freed_hdr_q - owed_hdr_q;
  assign partner_limit_data = (init_data_q == '0) ? '0 : init_data_q + freed_data_q - owed_data_q;
  assign partner_sum_hdr = (init_hdr_q == '0) ? -partner_used_hdr :
      init_hdr_q - hcred_t'(partner_out_hdr);
  assign partner_sum_data = (init_data_q == '0) ? -partner_used_data :
      init_data_q - dcred_t'(partner_out_data);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if ((c == 32'(cls)) && init_done_q) begin
        partner_hdr_sum_here[c] = (avail[c].hdr == partner_sum_hdr) &&
            (avail[c].hdr_inf == (init_hdr_q == '0));
        partner_data_sum_here[c] = (avail[c].data == partner_sum_data) &&
            (avail[c].data_inf == (init_data_q == '0));
      end else begin
        partner_hdr_sum_here[c]  = (avail[c].hdr == '0) && !avail[c].hdr_inf;
        partner_data_sum_here[c] = (avail[c].data == '0) && !avail[c].data_inf;
      end
    end
  end

  assign partner_hdr_sum_ok = &partner_hdr_sum_here;
  assign partner_data_sum_ok = &partner_data_sum_here;
  assign partner_hdr_field_ok = (init_hdr_q == '0) || (avail_cls.hdr <= init_hdr_q);
  assign partner_data_field_ok = (init_data_q == '0) || (avail_cls.data <= init_data_q);
  assign partner_idle = init_done_q && (pend_hdr_q == '0) && (held_hdr_q == '0) && !update_owed_q;
  assign partner_at_advertised = (avail_cls.hdr_inf || (avail_cls.hdr == init_hdr_q)) &&
      (avail_cls.data_inf || (avail_cls.data == init_data_q));

  // INVARIANTS
  // The counters against the shadow, so that the properties are inductive. Credits
  // outstanding at the receiver are the TLP being received, the stored ones and a drop whose
  // return is still on its way.
  logic [HCRED_W:0] rx_out_hdr;
  logic [DCRED_W:0] rx_out_data;
  logic [NUM_CLASSES-1:0] rx_count_here;
  logic [NUM_CLASSES-1:0] rx_rest_here;
  logic [NUM_CLASSES-1:0] fc_link_ok;
  logic rx_count_ok;
  logic rx_rest_ok;
  logic rx_out_hdr_ok;
  logic rx_out_data_ok;
  logic rx_drop_ok;
  logic rx_closed_ok;
  logic rx_codes_ok;
  logic rx_inv;

  assign rx_out_hdr  = (HCRED_W + 1)'(hcred_t'(consumed_hdr_q[cls] - returned_hdr_q[cls]));
  assign rx_out_data = (DCRED_W + 1)'(dcred_t'(consumed_data_q[cls] - returned_data_q[cls]));

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic out_here;
      rx_count_here[c] = (u_rx.cr_hdr_q[c] == consumed_hdr_q[c]) &&
          (u_rx.cr_data_q[c] == consumed_data_q[c]) &&
          (u_rx.ca_hdr_q[c] == ADV_HDR[c] + returned_hdr_q[c]) &&
          (u_rx.ca_data_q[c] == ADV_DATA[c] + returned_data_q[c]);
      rx_rest_here[c] = (c == 32'(cls)) || ((consumed_hdr_q[c] == '0) &&
          (consumed_data_q[c] == '0) && (returned_hdr_q[c] == '0) && (returned_data_q[c] == '0));
      out_here = u_rx.out_valid_q && (u_rx.out_type_q == tls_class_e'(c));
      fc_link_ok[c] = !open_q || ((!u_rx.init_q[c] || u_rx.owed_q[c]) &&
          (u_rx.owed_q[c] || (out_here ?
          ((u_rx.out_hdr_q == u_rx.ca_hdr_q[c]) && (u_rx.out_data_q == u_rx.ca_data_q[c])) :
          ((delivered_hdr_q[c] == u_rx.ca_hdr_q[c]) &&
           (delivered_data_q[c] == u_rx.ca_data_q[c])))));
    end
  end

  assign rx_count_ok = &rx_count_here;
  assign rx_rest_ok = &rx_rest_here;
  assign rx_out_hdr_ok = (rx_out_hdr <= (HCRED_W + 1)'(ADV_HDR[cls])) &&
      ((HCRED_W + 1)'(cur_valid_q) + (HCRED_W + 1)'(drop_seen_q) <= rx_out_hdr);
  assign rx_out_data_ok = (rx_out_data <= (DCRED_W + 1)'(ADV_DATA[cls])) &&
      ((cur_valid_q ? (DCRED_W + 1)'(cur_dcred_q) : '0) +
       (drop_seen_q ? (DCRED_W + 1)'(drop_seen_dcred_q) : '0) <= rx_out_data) &&
      ((stored_hdr != '0) || (stored_data == '0));
  assign rx_drop_ok = (u_rx.drop_valid_q == drop_seen_q) && (!drop_seen_q ||
      ((u_rx.drop_cls_q == cls) && (u_rx.drop_dcred_q == drop_seen_dcred_q)));
  assign rx_closed_ok = open_q || ((u_rx.owed_q == '0) && !u_rx.out_valid_q &&
      (u_rx.init_q == '0) && !cur_valid_q && !drop_seen_q && (consumed_hdr_q == '0) && (consumed_data_q == '0) &&
      (returned_hdr_q == '0) && (returned_data_q == '0));
  assign rx_codes_ok = (u_rx.out_type_q != tls_class_e'(3)) && (u_rx.next_cls_q != tls_class_e'(3));
  assign rx_inv = rx_count_ok && rx_rest_ok && rx_out_hdr_ok && (&fc_link_ok) && rx_drop_ok &&
      rx_closed_ok && rx_codes_ok;

  // Credits outstanding at the partner are those consumed and neither sent nor refunded,
  // those sent and not yet freed, and those freed but not yet carried by an UpdateFC.
  logic partner_link_ok;
  logic partner_rest_ok;
  logic partner_hdr_out_ok;
  logic partner_data_out_ok;
  logic partner_inv;

  assign partner_link_ok =
      (u_partner.init_done_q == (init_done_q ? (NUM_CLASSES'(1) << cls) : '0)) &&
      (!init_done_q || ((u_partner.hdr_inf_q[cls] == (init_hdr_q == '0)) &&
                        (u_partner.data_inf_q[cls] == (init_data_q == '0)) &&
                        (u_partner.used_hdr_q[cls] == partner_used_hdr) &&
                        (u_partner.used_data_q[cls] == partner_used_data) &&
                        (u_partner.limit_hdr_q[cls] == partner_limit_hdr) &&
                        (u_partner.limit_data_q[cls] == partner_limit_data)));
  assign partner_rest_ok = (init_done_q || ((pend_hdr_q == '0) && (pend_data_q == '0) &&
      (held_hdr_q == '0) && (held_data_q == '0) && (freed_hdr_q == '0) &&
      (freed_data_q == '0) && !update_owed_q)) &&
      (update_owed_q || ((owed_hdr_q == '0) && (owed_data_q == '0))) &&
      (init_hdr_q < hcred_t'(HALF_HDR)) && (init_data_q < dcred_t'(HALF_DATA));
  assign partner_hdr_out_ok = (flight_hdr < (HCRED_W + 1)'(HALF_HDR)) &&
      ((init_hdr_q == '0) || (partner_out_hdr <= (HCRED_W + 2)'(init_hdr_q)));
  assign partner_data_out_ok = (flight_data < (DCRED_W + 1)'(HALF_DATA)) &&
      ((init_data_q == '0) || (partner_out_data <= (DCRED_W + 2)'(init_data_q))) &&
      ((pend_hdr_q != '0) || (pend_data_q == '0)) && ((held_hdr_q != '0) || (held_data_q == '0));
  assign partner_inv = partner_link_ok && partner_rest_ok && partner_hdr_out_ok &&
      partner_data_out_ok;

  // PROPERTIES
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (active_cls_i != 2'd3);
    if (started_q) assume (stable_cls);
  end

  // The receive side is proved in two tasks, because no solver returns on the induction step
  // of its data bound together with the other properties. One task asserts the bound and
  // assumes the rest held in the cycle before, the other the reverse. The first failure of
  // either would break one of the two steps, so together they make an unbounded proof.
  logic rx_rest_held_q;
  logic rx_bound_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_rest_held_q  <= 1'b1;
      rx_bound_held_q <= 1'b1;
    end else begin
      rx_rest_held_q <= rx_hdr_sum_ok && rx_data_sum_ok && rx_hdr_field_ok && rx_data_field_ok &&
          (!rx_idle || rx_at_advertised) && rx_inv;
      rx_bound_held_q <= rx_out_data_ok;
    end
  end

  // Receive counters
`ifdef FV_RX
  always_comb begin
    assume (rx_bound_held_q);
    if (check) begin
      a_rx_hdr_sum : assert (rx_hdr_sum_ok);
      a_rx_data_sum : assert (rx_data_sum_ok);
      a_rx_hdr_field : assert (rx_hdr_field_ok);
      a_rx_data_field : assert (rx_data_field_ok);
      a_rx_idle : assert (!rx_idle || rx_at_advertised);
      a_rx_invariant : assert (rx_inv);
      a_rx_count : assert (rx_count_ok);
      a_rx_rest : assert (rx_rest_ok);
      a_rx_out_hdr : assert (rx_out_hdr_ok);
      a_rx_fc_link : assert (&fc_link_ok);
      a_rx_drop : assert (rx_drop_ok);
      a_rx_closed : assert (rx_closed_ok);
      a_rx_codes : assert (rx_codes_ok);
    end
  end
`endif
`ifdef FV_RX_BOUND
  always_comb begin
    assume (rx_rest_held_q);
    if (check) begin
      a_rx_data_bound : assert (rx_out_data_ok);
    end
  end
`endif

  // Partner counters
`ifdef FV_PARTNER
  always_comb begin
    if (check) begin
      a_partner_hdr_sum : assert (partner_hdr_sum_ok);
      a_partner_data_sum : assert (partner_data_sum_ok);
      a_partner_hdr_field : assert (partner_hdr_field_ok);
      a_partner_data_field : assert (partner_data_field_ok);
      a_partner_idle : assert (!partner_idle || partner_at_advertised);
      a_partner_invariant : assert (partner_inv);
      a_partner_link : assert (partner_link_ok);
      a_partner_rest : assert (partner_rest_ok);
      a_partner_hdr_out : assert (partner_hdr_out_ok);
      a_partner_data_out : assert (partner_data_out_ok);
    end
  end
`endif

  // One full credit cycle of the class: the header credits used up, freed, carried by an
  // UpdateFC and shown at the InitFC value again with the limit moved
`ifdef FV_PARTNER_CYCLE
  logic cycle_empty_q;
  logic cycle_update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_empty_q  <= 1'b0;
      cycle_update_q <= 1'b0;
    end else begin
      if (init_done_q && (init_hdr_q != '0) && (avail_cls.hdr == '0)) begin
        cycle_empty_q <= 1'b1;
      end
      if (cycle_empty_q && fc_update && (freed_hdr_q != '0)) begin
        cycle_update_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (check) begin
      c_partner_cycle :
      cover (cycle_update_q && partner_idle && partner_at_advertised &&
          (u_partner.limit_hdr_q[cls] != init_hdr_q));
    end
  end
`endif

  // The bounds on the credits outstanding alone, for test bugs that break a sum first
`ifdef FV_PARTNER_OUT
  always_comb begin
    if (check) begin
      a_partner_hdr_out : assert (partner_hdr_out_ok);
      a_partner_data_out : assert (partner_data_out_ok);
    end
  end
`endif
`else
  a_rx_hdr_sum :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_hdr_sum_ok);

  a_rx_data_sum :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_data_sum_ok);

  a_rx_hdr_field :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_hdr_field_ok);

  a_rx_data_field :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_data_field_ok);

  a_rx_idle :
  assert property (@(posedge clk_i) disable iff (!check) rx_idle |-> rx_at_advertised);

  a_rx_invariant :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_inv);

  a_rx_data_bound :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_out_data_ok);

  a_rx_count :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_count_ok);

  a_rx_rest :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_rest_ok);

  a_rx_out_hdr :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_out_hdr_ok);

  a_rx_fc_link :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> &fc_link_ok);

  a_rx_drop :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_drop_ok);

  a_rx_closed :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_closed_ok);

  a_rx_codes :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> rx_codes_ok);

  a_partner_hdr_sum :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> partner_hdr_sum_ok);

  a_partner_data_sum :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> partner_data_sum_ok);

  a_partner_hdr_field :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> partner_hdr_field_ok);

  a_partner_data_field :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> partner_data_field_ok);

  a_partner_idle :
  assert property (@(posedge clk_i) disable iff (!check) partner_idle |-> partner_at_advertised);

  a_partner_invariant :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> partner_inv);

  a_partner_link :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> partner_link_ok);

  a_partner_rest :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> partner_rest_ok);

  a_partner_hdr_out :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> partner_hdr_out_ok);

  a_partner_data_out :
  assert property (@(posedge clk_i) disable iff (!check) 1'b1 |-> partner_data_out_ok);

  a_class_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !started_q) stable_cls);
`endif

endmodule
