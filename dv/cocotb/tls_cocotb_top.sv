// Switch top with its port structs flattened into plain signals for cocotb.
module tls_cocotb_top
  import tls_pkg::*;
#(
    localparam int unsigned NUM_DSP = CFG_DEFAULT.num_dsp
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // UPSTREAM PORT, DLL TO SWITCH
    input logic                 up_rx_valid,
    input logic                 up_rx_sop,
    input logic                 up_rx_eop,
    input logic [ UP_DWC_W-1:0] up_rx_dw_count,
    input logic                 up_rx_err,
    input logic [UP_DATA_W-1:0] up_rx_data,
    input logic                 up_tx_ready,
    input logic                 up_fc_in_valid,
    input logic                 up_fc_in_init,
    input logic [          1:0] up_fc_in_type,
    input logic [  HCRED_W-1:0] up_fc_in_hdr,
    input logic [  DCRED_W-1:0] up_fc_in_data,
    input logic                 up_fc_out_ready,
    input logic                 up_link_up,
    input logic [          2:0] up_link_state,
    input logic                 up_pm_accept,
    input logic                 up_pm_refuse,
    input logic                 up_hot_reset,

    // UPSTREAM PORT, SWITCH TO DLL
    output logic                 up_rx_ready,
    output logic                 up_tx_valid,
    output logic                 up_tx_sop,
    output logic                 up_tx_eop,
    output logic [ UP_DWC_W-1:0] up_tx_dw_count,
    output logic                 up_tx_poison,
    output logic [UP_DATA_W-1:0] up_tx_data,
    output logic                 up_fc_out_valid,
    output logic [          1:0] up_fc_out_type,
    output logic [  HCRED_W-1:0] up_fc_out_hdr,
    output logic [  DCRED_W-1:0] up_fc_out_data,
    output logic                 up_fc_init_ready,
    output logic [          1:0] up_pm_req,
    output logic                 up_pm_exit,
    output logic                 up_hot_reset_out,

    // DOWNSTREAM PORTS, DLL TO SWITCH
    input logic [NUM_DSP-1:0]                dn_rx_valid,
    input logic [NUM_DSP-1:0]                dn_rx_sop,
    input logic [NUM_DSP-1:0]                dn_rx_eop,
    input logic [NUM_DSP-1:0][ DN_DWC_W-1:0] dn_rx_dw_count,
    input logic [NUM_DSP-1:0]                dn_rx_err,
    input logic [NUM_DSP-1:0][DN_DATA_W-1:0] dn_rx_data,
    input logic [NUM_DSP-1:0]                dn_tx_ready,
    input logic [NUM_DSP-1:0]                dn_fc_in_valid,
    input logic [NUM_DSP-1:0]                dn_fc_in_init,
    input logic [NUM_DSP-1:0][          1:0] dn_fc_in_type,
    input logic [NUM_DSP-1:0][  HCRED_W-1:0] dn_fc_in_hdr,
    input logic [NUM_DSP-1:0][  DCRED_W-1:0] dn_fc_in_data,
    input logic [NUM_DSP-1:0]                dn_fc_out_ready,
    input logic [NUM_DSP-1:0]                dn_link_up,
    input logic [NUM_DSP-1:0][          2:0] dn_link_state,
    input logic [NUM_DSP-1:0]                dn_pm_accept,
    input logic [NUM_DSP-1:0]                dn_pm_refuse,
    input logic [NUM_DSP-1:0]                dn_hot_reset,

    // DOWNSTREAM PORTS, SWITCH TO DLL
    output logic [NUM_DSP-1:0]                dn_rx_ready,
    output logic [NUM_DSP-1:0]                dn_tx_valid,
    output logic [NUM_DSP-1:0]                dn_tx_sop,
    output logic [NUM_DSP-1:0]                dn_tx_eop,
    output logic [NUM_DSP-1:0][ DN_DWC_W-1:0] dn_tx_dw_count,
    output logic [NUM_DSP-1:0]                dn_tx_poison,
    output logic [NUM_DSP-1:0][DN_DATA_W-1:0] dn_tx_data,
    output logic [NUM_DSP-1:0]                dn_fc_out_valid,
    output logic [NUM_DSP-1:0][          1:0] dn_fc_out_type,
    output logic [NUM_DSP-1:0][  HCRED_W-1:0] dn_fc_out_hdr,
    output logic [NUM_DSP-1:0][  DCRED_W-1:0] dn_fc_out_data,
    output logic [NUM_DSP-1:0]                dn_fc_init_ready,
    output logic [NUM_DSP-1:0][          1:0] dn_pm_req,
    output logic [NUM_DSP-1:0]                dn_pm_exit,
    output logic [NUM_DSP-1:0]                dn_hot_reset_out
);

  tls_up_req_t up_req;
  tls_up_rsp_t up_rsp;
  tls_dn_req_t [NUM_DSP-1:0] dn_req;
  tls_dn_rsp_t [NUM_DSP-1:0] dn_rsp;

  // UPSTREAM PACKING
  always_comb begin
    up_req = '0;
    up_req.rx_valid = up_rx_valid;
    up_req.rx_sop = up_rx_sop;
    up_req.rx_eop = up_rx_eop;
    up_req.rx_dw_count = up_rx_dw_count;
    up_req.rx_err = up_rx_err;
    up_req.rx_data = up_rx_data;
    up_req.tx_ready = up_tx_ready;
    up_req.fc_in_valid = up_fc_in_valid;
    up_req.fc_in_init = up_fc_in_init;
    up_req.fc_in_type = tls_class_e'(up_fc_in_type);
    up_req.fc_in_hdr = up_fc_in_hdr;
    up_req.fc_in_data = up_fc_in_data;
    up_req.fc_out_ready = up_fc_out_ready;
    up_req.link_up = up_link_up;
    up_req.link_state = tls_link_e'(up_link_state);
    up_req.pm_accept = up_pm_accept;
    up_req.pm_refuse = up_pm_refuse;
    up_req.hot_reset = up_hot_reset;
  end

  assign up_rx_ready = up_rsp.rx_ready;
  assign up_tx_valid = up_rsp.tx_valid;
  assign up_tx_sop = up_rsp.tx_sop;
  assign up_tx_eop = up_rsp.tx_eop;
  assign up_tx_dw_count = up_rsp.tx_dw_count;
  assign up_tx_poison = up_rsp.tx_poison;
  assign up_tx_data = up_rsp.tx_data;
  assign up_fc_out_valid = up_rsp.fc_out_valid;
  assign up_fc_out_type = up_rsp.fc_out_type;
  assign up_fc_out_hdr = up_rsp.fc_out_hdr;
  assign up_fc_out_data = up_rsp.fc_out_data;
  assign up_fc_init_ready = up_rsp.fc_init_ready;
  assign up_pm_req = up_rsp.pm_req;
  assign up_pm_exit = up_rsp.pm_exit;
  assign up_hot_reset_out = up_rsp.hot_reset_out;

  // DOWNSTREAM PACKING
  for (genvar d = 0; d < NUM_DSP; d++) begin : g_dn
    always_comb begin
      dn_req[d] = '0;
      dn_req[d].rx_valid = dn_rx_valid[d];
      dn_req[d].rx_sop = dn_rx_sop[d];
      dn_req[d].rx_eop = dn_rx_eop[d];
      dn_req[d].rx_dw_count = dn_rx_dw_count[d];
      dn_req[d].rx_err = dn_rx_err[d];
      dn_req[d].rx_data = dn_rx_data[d];
      dn_req[d].tx_ready = dn_tx_ready[d];
      dn_req[d].fc_in_valid = dn_fc_in_valid[d];
      dn_req[d].fc_in_init = dn_fc_in_init[d];
      dn_req[d].fc_in_type = tls_class_e'(dn_fc_in_type[d]);
      dn_req[d].fc_in_hdr = dn_fc_in_hdr[d];
      dn_req[d].fc_in_data = dn_fc_in_data[d];
      dn_req[d].fc_out_ready = dn_fc_out_ready[d];
      dn_req[d].link_up = dn_link_up[d];
      dn_req[d].link_state = tls_link_e'(dn_link_state[d]);
      dn_req[d].pm_accept = dn_pm_accept[d];
      dn_req[d].pm_refuse = dn_pm_refuse[d];
      dn_req[d].hot_reset = dn_hot_reset[d];
    end

    assign dn_rx_ready[d] = dn_rsp[d].rx_ready;
    assign dn_tx_valid[d] = dn_rsp[d].tx_valid;
    assign dn_tx_sop[d] = dn_rsp[d].tx_sop;
    assign dn_tx_eop[d] = dn_rsp[d].tx_eop;
    assign dn_tx_dw_count[d] = dn_rsp[d].tx_dw_count;
    assign dn_tx_poison[d] = dn_rsp[d].tx_poison;
    assign dn_tx_data[d] = dn_rsp[d].tx_data;
    assign dn_fc_out_valid[d] = dn_rsp[d].fc_out_valid;
    assign dn_fc_out_type[d] = dn_rsp[d].fc_out_type;
    assign dn_fc_out_hdr[d] = dn_rsp[d].fc_out_hdr;
    assign dn_fc_out_data[d] = dn_rsp[d].fc_out_data;
    assign dn_fc_init_ready[d] = dn_rsp[d].fc_init_ready;
    assign dn_pm_req[d] = dn_rsp[d].pm_req;
    assign dn_pm_exit[d] = dn_rsp[d].pm_exit;
    assign dn_hot_reset_out[d] = dn_rsp[d].hot_reset_out;
  end

  tls_switch #(
      .CFG(CFG_DEFAULT)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .test_en_i(test_en_i),
      .up_req_i(up_req),
      .up_rsp_o(up_rsp),
      .dn_req_i(dn_req),
      .dn_rsp_o(dn_rsp)
  );

endmodule
