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
    input logic consume_valid_i,
    input tls_consume_t consume_i,
    input logic [NUM_PORTS-1:0][2:0] err_report_i,
    input logic pme_to_ack_req_i,
    input logic [NUM_PORTS-1:0] msi_req_i,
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

  // PENDING MESSAGES
  logic [NUM_PORTS-1:0][NUM_SEVERITIES-1:0] err_pending_q;
  logic ack_pending_q;
  logic [NUM_WIRES-1:0] intx_taken_q;  // wire levels last taken into the output register
  logic [NUM_WIRES-1:0] intx_level_q;
  logic [NUM_WIRES-1:0][1:0] intx_changes_q;  // changes not yet sent, at most two
  logic [NUM_WIRES-1:0] intx_pending;
  logic [NUM_PORTS-1:0] msi_pending_q;

  // STAGED MESSAGE
  // The flag of the message in the output register stays set until egress 0 takes it, so a
  // request of that kind while it waits for credits is merged into it.
  logic [NUM_PORTS-1:0][NUM_SEVERITIES-1:0] err_staged_q;
  logic ack_staged_q;
  logic [NUM_WIRES-1:0] intx_staged_q;
  logic [NUM_PORTS-1:0] msi_staged_q;
  logic leave;

  // A pulse shorter than the wait for egress 0 is still reported as Assert then Deassert,
  // so up to two changes of a wire are kept, a staged one included. A third cancels two.
  // When the oldest is staged, the other two are dropped instead, which leaves the same message.
  for (genvar w = 0; w < NUM_WIRES; w++) begin : g_intx_pending
    assign intx_pending[w] = intx_changes_q[w] > {1'b0, intx_staged_q[w]};
  end

  // SELECTION
  // Fixed priority: errors by severity, then PME_TO_Ack, then INTx A to D, then MSI by port.
  logic select_valid;
  logic select_msi;
  logic [63:0] select_addr;
  logic [15:0] select_data;
  logic [NUM_PORTS-1:0] msi_clear;
  tls_msg_route_e select_route;
  logic [7:0] select_code;
  tls_id_t select_id;
  logic [NUM_PORTS-1:0][NUM_SEVERITIES-1:0] err_clear;
  logic ack_clear;
  logic [NUM_WIRES-1:0] intx_clear;

  always_comb begin
    select_valid = 1'b0;
    select_msi = 1'b0;
    select_addr = '0;
    select_data = '0;
    msi_clear = '0;
    select_route = MSG_ROUTE_RC;
    select_code = '0;
    select_id = '0;
    err_clear = '0;
    ack_clear = 1'b0;
    intx_clear = '0;

    for (int s = NUM_SEVERITIES - 1; s >= 0; s--) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!select_valid && err_pending_q[p][s] && !err_staged_q[p][s]) begin
          select_valid = 1'b1;
          select_route = MSG_ROUTE_RC;
          select_code = err_code(s);
          select_id = bridge_id_i[p];
          err_clear[p][s] = 1'b1;
        end
      end
    end

    if (!select_valid && ack_pending_q && !ack_staged_q) begin
      select_valid = 1'b1;
      select_route = MSG_ROUTE_GATHER;
      select_code = MSG_PME_TO_ACK;
      select_id = bridge_id_i[0];
      ack_clear = 1'b1;
    end

    for (int w = 0; w < NUM_WIRES; w++) begin
      if (!select_valid && intx_pending[w]) begin
        select_valid = 1'b1;
        select_route = MSG_ROUTE_LOCAL;
        select_code = (intx_taken_q[w] ? MSG_DEASSERT_INTA : MSG_ASSERT_INTA) | 8'(w);
        select_id = bridge_id_i[0];
        intx_clear[w] = 1'b1;
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!select_valid && msi_pending_q[p] && !msi_staged_q[p]) begin
        select_valid = 1'b1;
        select_msi = 1'b1;
        select_id = bridge_id_i[p];
        select_addr = msi_addr_i[p];
        select_data = msi_data_i[p];
        msi_clear[p] = 1'b1;
      end
    end
  end

  // OUTPUT REGISTER
  logic load;
  logic msg_valid_q;
  logic msg_msi_q;
  logic [63:0] msg_addr_q;
  logic [15:0] msg_data_q;
  tls_msg_route_e msg_route_q;
  logic [7:0] msg_code_q;
  tls_id_t msg_id_q;

  assign load  = !msg_valid_q || msg_ready_i;
  assign leave = msg_valid_q && msg_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      msg_msi_q <= 1'b0;
      msg_addr_q <= '0;
      msg_data_q <= '0;
      msg_route_q <= MSG_ROUTE_RC;
      msg_code_q <= '0;
      msg_id_q <= '0;
      err_staged_q <= '0;
      ack_staged_q <= 1'b0;
      intx_staged_q <= '0;
      msi_staged_q <= '0;
    end else if (load) begin
      msg_valid_q   <= select_valid;
      err_staged_q  <= err_clear;
      ack_staged_q  <= ack_clear;
      intx_staged_q <= intx_clear;
      msi_staged_q  <= msi_clear;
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

  // PENDING FLAGS
  // A request in the cycle its message leaves sets the flag again, so it is never lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q  <= '0;
      ack_pending_q  <= 1'b0;
      msi_pending_q  <= '0;
      intx_taken_q   <= '0;
      intx_level_q   <= '0;
      intx_changes_q <= '0;
    end else begin
      intx_level_q  <= intx_level;
      err_pending_q <= (err_pending_q & ~(leave ? err_staged_q : '0)) | err_report_i;
      ack_pending_q <= (ack_pending_q && !(leave && ack_staged_q)) || pme_to_ack_req_i;
      msi_pending_q <= (msi_pending_q & ~(leave ? msi_staged_q : '0)) | msi_req_i;
      for (int w = 0; w < NUM_WIRES; w++) begin
        if (load && intx_clear[w]) begin
          intx_taken_q[w] <= !intx_taken_q[w];
        end
        case ({
          intx_level[w] != intx_level_q[w], leave && intx_staged_q[w]
        })
          2'b10: intx_changes_q[w] <= (intx_changes_q[w] == 2'd2) ? 2'd1 : intx_changes_q[w] + 2'd1;
          2'b01: intx_changes_q[w] <= intx_changes_q[w] - 2'd1;
          default: intx_changes_q[w] <= intx_changes_q[w];
        endcase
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

  assign msg_valid_o = msg_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar w = 0; w < NUM_WIRES; w++) begin : g_intx_assert
    a_intx_accounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (intx_taken_q[w] ^ intx_changes_q[w][0] ^ intx_staged_q[w]) == intx_level_q[w])
    else $error("tls_msg: wire %0d level not accounted by its reported changes", w);

    a_intx_staged_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        intx_staged_q[w] |-> intx_changes_q[w] != 2'd0)
    else $error("tls_msg: wire %0d staged with no change waiting", w);

    a_intx_two_changes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) intx_changes_q[w] != 2'd3)
    else $error("tls_msg: wire %0d holds three changes", w);
  end

  a_staged_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((err_staged_q & ~err_pending_q) == '0) && (!ack_staged_q || ack_pending_q)
      && ((msi_staged_q & ~msi_pending_q) == '0))
  else $error("tls_msg: staged message without its pending flag");

  a_staged_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
      {err_staged_q, ack_staged_q, intx_staged_q, msi_staged_q}
  ) == msg_valid_q)
  else $error("tls_msg: output register and staged flag disagree");

  a_msi_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_o && msg_msi_q |-> (msg_addr_q[1:0] == 2'b00))
  else $error("tls_msg: MSI address not dword aligned");

  a_msg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_o && !msg_ready_i |=> msg_valid_o && $stable(
      msg_word_o
  ) && $stable(
      msg_info_o
  ))
  else $error("tls_msg: message changed before it was taken");

  a_one_flag_per_message :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {err_clear, ack_clear, intx_clear, msi_clear}
  ))
  else $error("tls_msg: one message selected for two pending flags");

`endif

endmodule
