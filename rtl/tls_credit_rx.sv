// Receive credit counters of one port and the flow-control updates it sends.
module tls_credit_rx
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned PORT = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_i,
    input logic open_i,  // port takes TLPs
    input logic open_rise_i,  // InitFC values are due
    input tls_class_e chk_cls_i,
    input logic [RX_DCRED_W-1:0] chk_dcred_i,
    output logic chk_ok_o,  // credits cover the TLP
    input logic count_valid_i,
    input tls_class_e count_cls_i,
    input logic [RX_DCRED_W-1:0] count_dcred_i,
    input logic takeback_valid_i,  // ended with the RX error flag
    input tls_class_e takeback_cls_i,
    input logic [RX_DCRED_W-1:0] takeback_dcred_i,
    input logic drop_valid_i,  // dropped, credits come back now
    input tls_class_e drop_cls_i,
    input logic [RX_DCRED_W-1:0] drop_dcred_i,
    input logic [NUM_CLASSES-1:0][HCRED_W-1:0] ret_hdr_i,
    input logic [NUM_CLASSES-1:0][DCRED_W-1:0] ret_data_i,
    output logic fc_out_valid_o,
    input logic fc_out_ready_i,
    output tls_class_e fc_out_type_o,
    output logic [HCRED_W-1:0] fc_out_hdr_o,
    output logic [DCRED_W-1:0] fc_out_data_o,
    output logic fc_pending_o,
    output logic busy_o
);

  // ADVERTISED CREDITS
  localparam logic [NUM_CLASSES-1:0][HCRED_W-1:0] ADV_HDR = (PORT == 0) ?
      {HCRED_W'(CFG.up_cplh), HCRED_W'(CFG.up_nph), HCRED_W'(CFG.up_ph)} :
      {HCRED_W'(CFG.dn_cplh), HCRED_W'(CFG.dn_nph), HCRED_W'(CFG.dn_ph)};
  localparam logic [NUM_CLASSES-1:0][DCRED_W-1:0] ADV_DATA = (PORT == 0) ?
      {DCRED_W'(CFG.up_cpld), DCRED_W'(CFG.up_npd), DCRED_W'(CFG.up_pd)} :
      {DCRED_W'(CFG.dn_cpld), DCRED_W'(CFG.dn_npd), DCRED_W'(CFG.dn_pd)};

  // CREDIT COUNTERS
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] ca_hdr_q;  // credits allocated
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] ca_data_q;
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] cr_hdr_q;  // credits received
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] cr_data_q;
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] room_hdr;
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] room_data;
  logic drop_valid_q;
  tls_class_e drop_cls_q;
  logic [RX_DCRED_W-1:0] drop_dcred_q;
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] add_hdr;
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] add_data;
  logic [NUM_CLASSES-1:0] ca_change;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      room_hdr[c]  = ca_hdr_q[c] - cr_hdr_q[c];
      room_data[c] = ca_data_q[c] - cr_data_q[c];
    end
  end

  // A class code outside P, NP and Cpl finds no room and is counted as an overflow.
  always_comb begin
    chk_ok_o = 1'b0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (chk_cls_i == tls_class_e'(c)) begin
        chk_ok_o = (room_hdr[c] != '0) && (room_data[c] >= DCRED_W'(chk_dcred_i));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= 1'b0;
      drop_cls_q   <= CLS_P;
      drop_dcred_q <= '0;
    end else begin
      drop_valid_q <= drop_valid_i && !port_rst_i;
      drop_cls_q   <= drop_cls_i;
      drop_dcred_q <= drop_dcred_i;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      logic drop_here;
      drop_here = drop_valid_q && (drop_cls_q == tls_class_e'(c));
      add_hdr[c] = ret_hdr_i[c] + HCRED_W'(drop_here);
      add_data[c] = ret_data_i[c] + (drop_here ? DCRED_W'(drop_dcred_q) : '0);
      ca_change[c] = (add_hdr[c] != '0) || (add_data[c] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        ca_hdr_q[c]  <= ADV_HDR[c];
        ca_data_q[c] <= ADV_DATA[c];
      end
      cr_hdr_q  <= '0;
      cr_data_q <= '0;
    end else if (port_rst_i) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        ca_hdr_q[c]  <= ADV_HDR[c];
        ca_data_q[c] <= ADV_DATA[c];
      end
      cr_hdr_q  <= '0;
      cr_data_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        ca_hdr_q[c]  <= ca_hdr_q[c] + add_hdr[c];
        ca_data_q[c] <= ca_data_q[c] + add_data[c];
        if (count_valid_i && (count_cls_i == tls_class_e'(c))) begin
          cr_hdr_q[c]  <= cr_hdr_q[c] + HCRED_W'(1);
          cr_data_q[c] <= cr_data_q[c] + DCRED_W'(count_dcred_i);
        end else if (takeback_valid_i && (takeback_cls_i == tls_class_e'(c))) begin
          cr_hdr_q[c]  <= cr_hdr_q[c] - HCRED_W'(1);
          cr_data_q[c] <= cr_data_q[c] - DCRED_W'(takeback_dcred_i);
        end
      end
    end
  end

  // UPDATE SCHEDULING
  // An owed class sends its counter as it stands when loaded, so updates coalesce. A load in
  // the cycle the counter moves takes the old value, and the class stays owed. The InitFC of a
  // class always carries the advertised value, and a return that came in before it is sent
  // as an update afterwards.
  logic [NUM_CLASSES-1:0] owed_q;
  logic [NUM_CLASSES-1:0] init_q;  // InitFC of the class not yet sent
  tls_class_e next_cls_q;  // rotation start
  logic out_valid_q;
  tls_class_e out_type_q;
  logic [HCRED_W-1:0] out_hdr_q;
  logic [DCRED_W-1:0] out_data_q;
  logic load;
  tls_class_e load_cls;
  logic load_found;

  function automatic tls_class_e cls_after(tls_class_e cls);
    case (cls)
      CLS_P:   return CLS_NP;
      CLS_NP:  return CLS_CPL;
      default: return CLS_P;
    endcase
  endfunction

  always_comb begin
    tls_class_e cand;
    load_found = 1'b0;
    load_cls = next_cls_q;
    cand = next_cls_q;
    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      if (!load_found && owed_q[cand]) begin
        load_found = 1'b1;
        load_cls   = cand;
      end
      cand = cls_after(cand);
    end
  end

  assign load = open_i && load_found && (!out_valid_q || fc_out_ready_i);

  logic [NUM_CLASSES-1:0] load_here;
  logic [NUM_CLASSES-1:0] ca_moved;  // away from the advertised value

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      load_here[c] = load && (load_cls == tls_class_e'(c));
      ca_moved[c]  = (ca_hdr_q[c] != ADV_HDR[c]) || (ca_data_q[c] != ADV_DATA[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q      <= '0;
      init_q      <= '0;
      next_cls_q  <= CLS_P;
      out_valid_q <= 1'b0;
      out_type_q  <= CLS_P;
      out_hdr_q   <= '0;
      out_data_q  <= '0;
    end else if (port_rst_i) begin
      owed_q      <= '0;
      init_q      <= '0;
      next_cls_q  <= CLS_P;
      out_valid_q <= 1'b0;
    end else if (open_rise_i) begin
      owed_q     <= '1;
      init_q     <= '1;
      next_cls_q <= CLS_P;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (ca_change[c] || (load_here[c] && init_q[c] && ca_moved[c])) begin
          owed_q[c] <= 1'b1;
        end else if (load_here[c]) begin
          owed_q[c] <= 1'b0;
        end
        if (load_here[c]) begin
          init_q[c] <= 1'b0;
        end
      end
      if (load) begin
        out_valid_q <= 1'b1;
        out_type_q  <= load_cls;
        out_hdr_q   <= init_q[load_cls] ? ADV_HDR[load_cls] : ca_hdr_q[load_cls];
        out_data_q  <= init_q[load_cls] ? ADV_DATA[load_cls] : ca_data_q[load_cls];
        next_cls_q  <= cls_after(load_cls);
      end else if (fc_out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign fc_out_valid_o = out_valid_q;
  assign fc_out_type_o = out_type_q;
  assign fc_out_hdr_o = out_hdr_q;
  assign fc_out_data_o = out_data_q;
  assign fc_pending_o = (owed_q != '0) || out_valid_q;
  assign busy_o = drop_valid_q || (ca_change != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_room_check
    a_room_bounded_hdr :
    assert property (@(posedge clk_i) disable iff (!rst_ni) room_hdr[c] <= ADV_HDR[c])
    else
      $error("tls_credit_rx: class %0d header room %0d above the advertised value", c, room_hdr[c]);

    a_room_bounded_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni) room_data[c] <= ADV_DATA[c])
    else
      $error("tls_credit_rx: class %0d data room %0d above the advertised value", c, room_data[c]);
  end

  a_count_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(count_valid_i && takeback_valid_i));

  a_fc_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      fc_out_valid_o && !fc_out_ready_i |=> fc_out_valid_o && $stable(
      {fc_out_type_o, fc_out_hdr_o, fc_out_data_o}
  ))
  else $error("tls_credit_rx: flow-control update changed before it was taken");
`endif

endmodule
