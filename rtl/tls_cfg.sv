// Type 1 configuration space of every bridge in the switch.
module tls_cfg
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input logic clk_i,
    input logic rst_ni,  // core reset
    input logic por_rst_ni,  // power-on reset, for sticky bits
    input logic sticky_hold_i,  // whole-switch reset under way
    input logic cfg_req_valid_i,
    input tls_cfg_req_t cfg_req_i,
    output logic cfg_rsp_valid_o,
    output tls_cfg_rsp_t cfg_rsp_o,
    output tls_route_t [NUM_PORTS-1:0] route_o,
    output tls_id_t [NUM_PORTS-1:0] bridge_id_o,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0][3:0] arb_weight_o,  // [egress][source]
    output tls_pm_policy_t [NUM_PORTS-1:0] pm_policy_o,
    output logic [NUM_PORTS-1:0][1:0] aspm_ctl_o,  // Link Control ASPM L1, L0s
    input logic [NUM_PORTS-1:0] link_up_i,
    input tls_link_e [NUM_PORTS-1:0] link_state_i,
    input logic [NUM_PORTS-1:0] rx_valid_i,  // one-word TLP taken at the port, no error
    input tls_hdr_dw0_t [NUM_PORTS-1:0] rx_dw0_i,
    input tls_req_dw1_t [NUM_PORTS-1:0] rx_dw1_i,
    input logic [NUM_PORTS-1:0] ing_err_valid_i,
    input tls_err_t [NUM_PORTS-1:0] ing_err_i,
    input logic [NUM_PORTS-1:0] buf_err_valid_i,
    input tls_err_t [NUM_PORTS-1:0] buf_err_i,
    output logic [NUM_PORTS-1:0][2:0] err_report_o,  // fatal, nonfatal, correctable
    output logic [NUM_PORTS-1:0] msi_req_o,
    output logic [NUM_PORTS-1:0] msi_cond_next_o,  // the MSI AND of each bridge in the next cycle
    output logic [NUM_PORTS-1:0][63:0] msi_addr_o,
    output logic [NUM_PORTS-1:0][15:0] msi_data_o
);

  // REQUEST STAGE
  logic req_valid_q;
  tls_cfg_req_t req_q;
  logic read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      req_valid_q <= cfg_req_valid_i;
      if (cfg_req_valid_i) begin
        req_q <= cfg_req_i;
      end
    end
  end

  // CAPTURED BUS AND DEVICE
  logic [7:0] captured_bus_q;
  logic [4:0] captured_dev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_bus_q <= '0;
      captured_dev_q <= '0;
    end else if (req_valid_q && req_q.write && req_q.type0) begin
      captured_bus_q <= req_q.target_id[15:8];
      captured_dev_q <= req_q.target_id[7:3];
    end
  end

  // BRIDGES
  logic [NUM_PORTS-1:0][31:0] bridge_rdata;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bridge
    logic bus_reset;
    logic [4:0] dev_num;

    if (p == 0) begin : g_up
      assign bus_reset = 1'b0;
      assign dev_num = captured_dev_q;
      assign bridge_id_o[p] = {captured_bus_q, captured_dev_q, 3'b000};
    end else begin : g_down
      // Downstream bridges sit on the upstream bridge's secondary bus.
      assign bus_reset = route_o[0].sec_bus_reset;
      assign dev_num = 5'(p - 1);
      assign bridge_id_o[p] = {route_o[0].sec_bus, dev_num, 3'b000};
    end

    tls_cfg_bridge #(
        .CFG (CFG),
        .PORT(p)
    ) u_bridge (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .por_rst_ni     (por_rst_ni),
        .sticky_hold_i  (sticky_hold_i),
        .bus_reset_i    (bus_reset),
        .acc_valid_i    (req_valid_q && (req_q.func == PORT_W'(p))),
        .acc_write_i    (req_q.write),
        .acc_reg_i      (req_q.reg_num),
        .acc_be_i       (req_q.be),
        .acc_wdata_i    (req_q.wdata),
        .rdata_o        (bridge_rdata[p]),
        .dev_num_i      (dev_num),
        .link_up_i      (link_up_i[p]),
        .link_state_i   (link_state_i[p]),
        .rx_valid_i     (rx_valid_i[p]),
        .rx_dw0_i       (rx_dw0_i[p]),
        .rx_dw1_i       (rx_dw1_i[p]),
        .err_valid_i    ({buf_err_valid_i[p], ing_err_valid_i[p]}),
        .err_i          ({buf_err_i[p], ing_err_i[p]}),
        .route_o        (route_o[p]),
        .arb_weight_o   (arb_weight_o[p]),
        .pm_policy_o    (pm_policy_o[p]),
        .aspm_ctl_o     (aspm_ctl_o[p]),
        .err_report_o   (err_report_o[p]),
        .msi_req_o      (msi_req_o[p]),
        .msi_cond_next_o(msi_cond_next_o[p]),
        .msi_addr_o     (msi_addr_o[p]),
        .msi_data_o     (msi_data_o[p])
    );
  end

  // RESPONSE
  logic [31:0] rdata;

  always_comb begin
    rdata = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rdata = rdata | bridge_rdata[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      cfg_rsp_valid_o <= 1'b0;
      cfg_rsp_o <= '0;
    end else begin
      read_valid_q <= req_valid_q;
      cfg_rsp_valid_o <= read_valid_q;
      cfg_rsp_o.rdata <= rdata;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(cfg_req_valid_i))
  else $error("tls_cfg: unknown request valid");

  a_func_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_req_valid_i |-> (32'(cfg_req_i.func) < NUM_PORTS))
  else $error("tls_cfg: request to function %0d beyond the last bridge", cfg_req_i.func);

  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_req_valid_i |-> !req_valid_q && !read_valid_q)
  else $error("tls_cfg: request while another is outstanding");

  a_answer_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_req_valid_i |-> ##3 cfg_rsp_valid_o)
  else $error("tls_cfg: request not answered in three cycles");

  a_answer_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rsp_valid_o |-> $past(
      cfg_req_valid_i, 3
  ))
  else $error("tls_cfg: answer without a request");

  a_write_visible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_q && req_q.write && (req_q.func == '0) && (req_q.reg_num == 10'h006) &&
      (req_q.be == 4'hf) |=> (route_o[0].pri_bus == $past(
      req_q.wdata[7:0]
  )))
  else $error("tls_cfg: bus number write not visible on the routing output");
`endif

endmodule
