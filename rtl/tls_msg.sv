// Internal source: completions built by the switch, generated messages and MSI writes.
module tls_msg
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input tls_id_t [NUM_PORTS-1:0] bridge_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // no generated message depends on the bridge windows
    input tls_route_t [NUM_PORTS-1:0] route_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input tls_word_t [NUM_PORTS-1:0] cpl_req_word_i,  // word 0 of the request, per egress
    input logic [NUM_PORTS-1:0][2:0] cpl_status_i,
    output tls_word_t [NUM_PORTS-1:0] cpl_word_o,  // completion, combinational
    output logic msg_valid_o,
    output tls_word_t msg_word_o,
    output tls_qinfo_t msg_info_o,
    input logic msg_ready_i,
    input logic msg_chosen_i,  // egress 0 grants or drops the offered message in this cycle
    input logic consume_valid_i,
    input tls_consume_t consume_i,
    input logic [NUM_PORTS-1:0][2:0] err_report_i,
    input logic pme_to_ack_req_i,
    input logic [NUM_PORTS-1:0] msi_req_i,
    input logic [NUM_PORTS-1:0] msi_cond_next_i,  // the MSI AND of each bridge in the next cycle
    input logic [NUM_PORTS-1:0][63:0] msi_addr_i,
    input logic [NUM_PORTS-1:0][15:0] msi_data_i
);

  localparam int unsigned NUM_WIRES = 4;
  localparam int unsigned NUM_SEVERITIES = 3;  // correctable, nonfatal, fatal
  localparam int unsigned DW_W = 32;
  localparam logic [1:0] MSG_TYPE_TOP = 2'b10;  // Type[4:3] of every message
  localparam logic [UP_DWC_W-1:0] MSG_DWC = UP_DWC_W'(4);
  localparam logic [UP_DWC_W-1:0] MSI_DWC_3DW = UP_DWC_W'(4);  // header and one data dword
  localparam logic [UP_DWC_W-1:0] MSI_DWC_4DW = UP_DWC_W'(5);

  function automatic logic [7:0] err_code(int unsigned severity);
    case (severity)
      0: return MSG_ERR_COR;
      1: return MSG_ERR_NONFATAL;
      default: return MSG_ERR_FATAL;
    endcase
  endfunction

  // COMPLETION BUILDERS
  // Configuration requests reach the switch only at port 0. Type 0 addresses the upstream bridge
  // and Type 1 the downstream bridge of its device number, which answers with its own ID.
  logic [4:0] cfg_type;
  logic [4:0] cfg_device;
  tls_id_t cfg_completer_id;

  assign cfg_type   = cpl_req_word_i[0][28:24];
  assign cfg_device = cpl_req_word_i[0][87:83];

  always_comb begin
    cfg_completer_id = bridge_id_i[0];
    if (cfg_type == TYPE_CFG1) begin
      for (int unsigned p = 1; p < NUM_PORTS; p++) begin
        if (32'(cfg_device) == p - 1) begin
          cfg_completer_id = bridge_id_i[p];
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_cpl
    tls_msg_cpl u_cpl (
        .req_word_i        (cpl_req_word_i[e]),
        .status_i          (cpl_status_i[e]),
        .completer_id_i    (bridge_id_i[e]),
        .cfg_completer_id_i(cfg_completer_id),
        .cpl_word_o        (cpl_word_o[e])
    );
  end

  // VIRTUAL WIRES
  logic [NUM_WIRES-1:0] intx_level;

  tls_msg_intx #(
      .CFG(CFG)
  ) u_intx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .consume_valid_i(consume_valid_i),
      .consume_i      (consume_i),
      .level_o        (intx_level)
  );

  // KINDS IN PRIORITY ORDER
  // Every message kind has one bit, highest priority in bit 0: errors by severity (fatal first)
  // and then by port, the PME_TO_Ack, INTx wires A to D, and MSI by port.
  localparam int unsigned NUM_ERR_KINDS = NUM_SEVERITIES * NUM_PORTS;
  localparam int unsigned ACK_KIND = NUM_ERR_KINDS;
  localparam int unsigned INTX_BASE = ACK_KIND + 1;
  localparam int unsigned MSI_BASE = INTX_BASE + NUM_WIRES;
  localparam int unsigned NUM_KINDS = MSI_BASE + NUM_PORTS;

  function automatic int unsigned err_kind(int unsigned port, int unsigned severity);
    return (NUM_SEVERITIES - 1 - severity) * NUM_PORTS + port;
  endfunction

  // PENDING MESSAGES
  logic [NUM_PORTS-1:0][NUM_SEVERITIES-1:0] err_pending_q;
  logic [NUM_PORTS-1:0][NUM_SEVERITIES-1:0] err_pending_d;
  logic ack_pending_q;
  logic ack_pending_d;
  logic [NUM_PORTS-1:0] msi_pending_q;
  logic [NUM_PORTS-1:0] msi_pending_d;
  logic [NUM_WIRES-1:0] intx_sent_q;  // wire levels last granted at egress 0
  logic [NUM_WIRES-1:0] intx_sent_d;
  logic [NUM_WIRES-1:0] intx_level_q;
  logic [NUM_WIRES-1:0][1:0] intx_changes_q;  // changes not yet granted, at most two
  logic [NUM_WIRES-1:0][1:0] intx_changes_d;
  logic [NUM_KINDS-1:0] pending;
  logic [NUM_KINDS-1:0] requested;  // kinds that are pending in the next cycle in any case
  logic [NUM_KINDS-1:0] kept;  // kinds still pending after the staged message leaves
  logic [NUM_KINDS-1:0] allowed;  // kinds that can be pending in the next cycle

  // STAGED MESSAGE
  // The kind in the output register keeps its pending flag until egress 0 grants it, so a
  // request of that kind while it waits merges into it.
  logic [NUM_KINDS-1:0] staged_q;
  logic [NUM_KINDS-1:0] staged_d;
  logic higher_q;  // a kind of higher priority than the staged one is pending
  logic msg_valid_q;
  logic leave;
  logic withdraw;
  logic load;

  // The staged message is granted one cycle after egress 0 chooses it, and must not change
  // between the two. Any other cycle it can be withdrawn, so it is offered only while no
  // higher-priority kind waits and, for an MSI, while it matches its bridge's registers and
  // AND. The output register reloads at the end of a withdrawal cycle.
  logic msi_stale_q;  // the staged MSI differs from its bridge's registers
  logic msi_off_q;  // the MSI AND of the staged MSI's bridge is 0
  logic msi_cancel;

  assign leave      = msg_valid_q && msg_ready_i;
  assign withdraw   = msg_valid_q && (higher_q || msi_stale_q || msi_off_q) && !msg_chosen_i;
  assign load       = !msg_valid_q || msg_ready_i || withdraw;
  assign msi_cancel = withdraw && msi_off_q;

  // PENDING FLAGS
  // A request in the cycle its message is granted sets the flag again, because that message
  // has begun and cannot carry it. An MSI flag falls with the AND of its bridge, except while
  // the MSI is staged. A staged MSI is withdrawn instead, in the first cycle it is not chosen.
  logic [NUM_WIRES-1:0] intx_change;
  logic [NUM_WIRES-1:0] intx_leave;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SEVERITIES; s++) begin
        err_pending_d[p][s] = (err_pending_q[p][s] && !(leave && staged_q[err_kind(p, s)])) ||
            err_report_i[p][s];
      end
      msi_pending_d[p] = ((msi_pending_q[p] && !((leave || msi_cancel) && staged_q[MSI_BASE+p])) ||
          msi_req_i[p]) && (msi_cond_next_i[p] || staged_d[MSI_BASE+p]);
    end
    ack_pending_d = (ack_pending_q && !(leave && staged_q[ACK_KIND])) || pme_to_ack_req_i;
  end

  // Up to two changes of a wire wait, so a pulse shorter than the wait for egress 0 is still
  // reported as Assert then Deassert. A third change cancels the oldest two, which leaves one
  // change toward the level opposite the one last granted. A staged INTx message is always
  // that change, so a cancellation never alters it.
  for (genvar w = 0; w < NUM_WIRES; w++) begin : g_intx_count
    logic [1:0] remaining;

    assign intx_change[w] = intx_level[w] != intx_level_q[w];
    assign intx_leave[w] = leave && staged_q[INTX_BASE+w];
    assign remaining = intx_changes_q[w] - {1'b0, intx_leave[w]};
    assign intx_sent_d[w] = intx_sent_q[w] ^ intx_leave[w];

    always_comb begin
      intx_changes_d[w] = remaining;
      if (intx_change[w]) begin
        intx_changes_d[w] = (remaining == 2'd2) ? 2'd1 : remaining + 2'd1;
      end
    end
  end

  always_comb begin
    pending   = '0;
    requested = '0;
    kept      = '0;
    allowed   = '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SEVERITIES; s++) begin
        pending[err_kind(p, s)]   = err_pending_q[p][s];
        requested[err_kind(p, s)] = err_report_i[p][s];
      end
      pending[MSI_BASE+p]   = msi_pending_q[p];
      requested[MSI_BASE+p] = msi_req_i[p];
      allowed[MSI_BASE+p]   = msi_cond_next_i[p];
    end
    pending[ACK_KIND]   = ack_pending_q;
    requested[ACK_KIND] = pme_to_ack_req_i;
    for (int w = 0; w < NUM_WIRES; w++) begin
      pending[INTX_BASE+w]   = intx_changes_q[w] != 2'd0;
      requested[INTX_BASE+w] = intx_change[w];
      kept[INTX_BASE+w]      = intx_changes_q[w] == 2'd2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q  <= '0;
      ack_pending_q  <= 1'b0;
      msi_pending_q  <= '0;
      intx_sent_q    <= '0;
      intx_level_q   <= '0;
      intx_changes_q <= '0;
    end else begin
      err_pending_q  <= err_pending_d;
      ack_pending_q  <= ack_pending_d;
      msi_pending_q  <= msi_pending_d;
      intx_sent_q    <= intx_sent_d;
      intx_level_q   <= intx_level;
      intx_changes_q <= intx_changes_d;
    end
  end

  // SELECTION
  // The staged kind is left out when it leaves or makes way for a higher one. A stale MSI
  // with nothing above it is selected again, with the registers' current values.
  logic [NUM_KINDS-1:0] candidates;
  logic [NUM_KINDS-1:0] pick;
  logic select_valid;
  logic select_msi;
  logic [63:0] select_addr;
  logic [15:0] select_data;
  tls_msg_route_e select_route;
  logic [7:0] select_code;
  tls_id_t select_id;

  logic [NUM_KINDS-1:0] above_pick;  // kinds of higher priority than the pick

  logic msi_refresh;

  assign msi_refresh = withdraw && !higher_q && !msi_off_q;
  assign candidates = pending & ~(msi_refresh ? '0 : staged_q);
  assign pick = candidates & (~candidates + NUM_KINDS'(1));  // lowest set bit
  assign above_pick = ~candidates & (candidates - NUM_KINDS'(1));
  assign select_valid = candidates != '0;

  always_comb begin
    select_msi = |pick[MSI_BASE+:NUM_PORTS];
    select_addr = '0;
    select_data = '0;
    select_route = MSG_ROUTE_RC;
    select_code = '0;
    select_id = '0;

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SEVERITIES; s++) begin
        select_code |= {8{pick[err_kind(p, s)]}} & err_code(s);
        select_id |= {$bits(tls_id_t) {pick[err_kind(p, s)]}} & bridge_id_i[p];
      end
      select_id |= {$bits(tls_id_t) {pick[MSI_BASE+p]}} & bridge_id_i[p];
      select_addr |= {64{pick[MSI_BASE+p]}} & msi_addr_i[p];
      select_data |= {16{pick[MSI_BASE+p]}} & msi_data_i[p];
    end

    if (pick[ACK_KIND]) begin
      select_route = MSG_ROUTE_GATHER;
    end
    select_code |= {8{pick[ACK_KIND]}} & MSG_PME_TO_ACK;

    if (pick[INTX_BASE+:NUM_WIRES] != '0) begin
      select_route = MSG_ROUTE_LOCAL;
    end
    for (int w = 0; w < NUM_WIRES; w++) begin
      select_code |= {8{pick[INTX_BASE+w]}}
          & ((intx_sent_q[w] ? MSG_DEASSERT_INTA : MSG_ASSERT_INTA) | 8'(w));
    end

    if (pick[ACK_KIND] || (pick[INTX_BASE+:NUM_WIRES] != '0)) begin
      select_id = bridge_id_i[0];
    end
  end

  // OUTPUT REGISTER
  logic msg_msi_q;
  logic [63:0] msg_addr_q;
  logic [15:0] msg_data_q;
  tls_msg_route_e msg_route_q;
  logic [7:0] msg_code_q;
  tls_id_t msg_id_q;

  assign staged_d = load ? pick : staged_q;

  // STAGED MSI ENABLES
  // The flag is registered from the next-cycle AND, so it equals the AND in every cycle in
  // which egress 0 can choose the MSI and stays off the arbiter's path.
  logic msi_off_d;

  assign msi_off_d = (staged_d[MSI_BASE+:NUM_PORTS] & ~msi_cond_next_i) != '0;

  // STAGED MSI REFRESH
  // An MSI waits here for port 0's posted credits, so a configuration write can change its
  // address, data or ID meanwhile. A difference is registered and withdraws the MSI in the
  // next cycle unless it was chosen, so the compare stays off the egress arbiter's path.
  logic [63:0] staged_msi_addr;
  logic [15:0] staged_msi_data;
  tls_id_t staged_msi_id;
  logic msi_stale_d;

  always_comb begin
    staged_msi_addr = '0;
    staged_msi_data = '0;
    staged_msi_id = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      staged_msi_addr |= {64{staged_q[MSI_BASE+p]}} & msi_addr_i[p];
      staged_msi_data |= {16{staged_q[MSI_BASE+p]}} & msi_data_i[p];
      staged_msi_id |= {$bits(tls_id_t) {staged_q[MSI_BASE+p]}} & bridge_id_i[p];
    end
  end

  assign msi_stale_d = msg_valid_q && msg_msi_q && !load
      && ((staged_msi_addr != msg_addr_q) || (staged_msi_data != msg_data_q)
      || (staged_msi_id != msg_id_q));

  // HIGHER-PRIORITY FLAG
  // Both outcomes are prepared from registers and requests, and the grant only selects one,
  // because it arrives late in the cycle. After a load the old staged kind counts with its
  // state after leaving. When it is withdrawn for a higher kind, it lies below the new one and
  // does not matter. An MSI withdrawn for its AND is no longer pending.
  logic [NUM_KINDS-1:0] pending_after_load;
  logic higher_after_load;
  logic higher_kept;

  assign pending_after_load = ((pending & ~staged_q) | (staged_q & kept) | requested) & allowed;
  assign higher_after_load = select_valid && ((pending_after_load & above_pick) != '0);
  assign higher_kept = (staged_q != '0)
      && (((pending | requested) & allowed & (staged_q - NUM_KINDS'(1))) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      msg_msi_q <= 1'b0;
      msg_addr_q <= '0;
      msg_data_q <= '0;
      msg_route_q <= MSG_ROUTE_RC;
      msg_code_q <= '0;
      msg_id_q <= '0;
      staged_q <= '0;
      higher_q <= 1'b0;
      msi_stale_q <= 1'b0;
      msi_off_q <= 1'b0;
    end else begin
      staged_q <= staged_d;
      msi_stale_q <= msi_stale_d;
      msi_off_q <= msi_off_d;
      higher_q <= load ? higher_after_load : higher_kept;
      if (load) begin
        msg_valid_q <= select_valid;
        if (select_valid) begin
          msg_msi_q <= select_msi;
          msg_addr_q <= select_addr;
          msg_data_q <= select_data;
          msg_route_q <= select_route;
          msg_code_q <= select_code;
          msg_id_q <= select_id;
        end
      end
    end
  end

  // MESSAGE WORD
  // An MSI uses the 3-dword header when the upper address is zero. Its data dword carries
  // Message Data little-endian, byte 0 in bits 31:24 as on the link.
  tls_hdr_dw0_t msg_dw0;
  tls_req_dw1_t msg_dw1;
  logic msi_long;
  logic [DW_W-1:0] msi_dword;

  assign msi_long  = (msg_addr_q[63:32] != '0);
  assign msi_dword = {msg_data_q[7:0], msg_data_q[15:8], 16'h0000};

  always_comb begin
    msg_dw0 = '0;
    msg_dw1.requester_id = msg_id_q;
    msg_dw1.tag = '0;
    msg_word_o = '0;

    if (msg_msi_q) begin
      msg_dw0.fmt = msi_long ? FMT_4DW_DATA : FMT_3DW_DATA;
      msg_dw0.tlp_type = TYPE_MEM;
      msg_dw0.length = 10'd1;
      msg_dw1.last_be = 4'h0;
      msg_dw1.first_be = 4'hf;
      if (msi_long) begin
        msg_word_o[2*DW_W+:DW_W] = msg_addr_q[63:32];
        msg_word_o[3*DW_W+:DW_W] = msg_addr_q[31:0];
        msg_word_o[4*DW_W+:DW_W] = msi_dword;
      end else begin
        msg_word_o[2*DW_W+:DW_W] = msg_addr_q[31:0];
        msg_word_o[3*DW_W+:DW_W] = msi_dword;
      end
    end else begin
      msg_dw0.fmt = FMT_4DW;
      msg_dw0.tlp_type = {MSG_TYPE_TOP, msg_route_q};
      {msg_dw1.last_be, msg_dw1.first_be} = msg_code_q;
    end

    msg_word_o[0*DW_W+:DW_W] = msg_dw0;
    msg_word_o[1*DW_W+:DW_W] = msg_dw1;
  end

  always_comb begin
    msg_info_o = '0;
    msg_info_o.action = ACT_FORWARD;
    msg_info_o.cls = CLS_P;
    msg_info_o.nwords = tls_widx_t'(1);
    msg_info_o.last_dwc = !msg_msi_q ? MSG_DWC : (msi_long ? MSI_DWC_4DW : MSI_DWC_3DW);
    msg_info_o.dcred = TLP_DCRED_W'(msg_msi_q);
  end

  assign msg_valid_o = msg_valid_q && !withdraw;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar w = 0; w < NUM_WIRES; w++) begin : g_intx_assert
    a_intx_accounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (intx_sent_q[w] ^ intx_changes_q[w][0]) == intx_level_q[w])
    else $error("tls_msg: wire %0d level not accounted by its granted and waiting changes", w);

    a_intx_two_changes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) intx_changes_q[w] != 2'd3)
    else $error("tls_msg: wire %0d holds three changes", w);

    a_intx_staged_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        staged_q[INTX_BASE+w] |->
        msg_code_q == ((intx_sent_q[w] ? MSG_DEASSERT_INTA : MSG_ASSERT_INTA) | 8'(w)))
    else $error("tls_msg: staged message of wire %0d is not its next change", w);
  end

  a_staged_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (staged_q & ~pending) == '0)
  else $error("tls_msg: staged message without its pending flag");

  a_staged_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      staged_q
  ) && ((staged_q != '0) == msg_valid_q))
  else $error("tls_msg: output register and staged kind disagree");

  a_higher_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_q |-> higher_q == ((pending & (staged_q - NUM_KINDS'(1))) != '0))
  else $error("tls_msg: higher-priority flag out of step with the pending kinds");

  a_msi_refresh_self :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msi_refresh |-> pick == staged_q)
  else $error("tls_msg: a stale MSI was not selected again");

  // MSI enables: a waiting MSI needs the AND of its bridge, and egress 0 chooses no MSI in a
  // cycle in which that AND is 0.
  a_msi_pending_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (msi_pending_q & ~staged_q[MSI_BASE+:NUM_PORTS] & ~$past(
      msi_cond_next_i
  )) == '0)
  else $error("tls_msg: MSI pending while the AND of its bridge is 0");

  a_msi_chosen_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_chosen_i && msg_msi_q |-> ($past(
      staged_q[MSI_BASE+:NUM_PORTS]
  ) & $past(
      msi_cond_next_i, 2
  )) != '0)
  else $error("tls_msg: MSI chosen while the AND of its bridge was 0");

  a_msi_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_o && msg_msi_q |-> (msg_addr_q[1:0] == 2'b00))
  else $error("tls_msg: MSI address not dword aligned");

  // Handshake with egress 0: a message offered and not taken is unchanged in the next cycle,
  // and a chosen message is offered until its grant.
  a_msg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_valid_o && !msg_ready_i |=> $stable(
      msg_word_o
  ) && $stable(
      msg_info_o
  ))
  else $error("tls_msg: message changed before it was taken");

  a_chosen_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_chosen_i |-> msg_valid_o)
  else $error("tls_msg: chosen message withdrawn before its grant");

  a_ready_chosen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_ready_i |-> msg_chosen_i)
  else $error("tls_msg: message granted without being chosen");

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick))
  else $error("tls_msg: two kinds selected for one message");

  // Order of generated messages: nothing of higher priority was pending when the message
  // was chosen, one cycle before its grant.
  a_priority_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_ready_i |-> $past(
      (pending & (staged_q - NUM_KINDS'(1))) == '0
  ))
  else $error("tls_msg: message granted while a higher-priority kind was pending at its choice");
`endif

endmodule
