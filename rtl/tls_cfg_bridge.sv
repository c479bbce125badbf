// Configuration registers and error logging of one virtual PCI-to-PCI bridge.
module tls_cfg_bridge
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned PORT = 0,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic por_rst_ni,
    input logic sticky_hold_i,  // whole-switch reset under way
    input logic bus_reset_i,  // Secondary Bus Reset above this bridge
    input logic acc_valid_i,
    input logic acc_write_i,
    input logic [CFG_REG_W-1:0] acc_reg_i,
    input logic [3:0] acc_be_i,
    input logic [31:0] acc_wdata_i,
    output logic [31:0] rdata_o,  // zero unless this bridge was read
    input logic [4:0] dev_num_i,
    input logic link_up_i,
    input tls_link_e link_state_i,
    input logic rx_valid_i,  // one-word TLP taken at this port, no error
    /* verilator lint_off UNUSEDSIGNAL */  // Fmt, Type and the message code are decoded
    input tls_hdr_dw0_t rx_dw0_i,
    input tls_req_dw1_t rx_dw1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] err_valid_i,  // ingress, buffer
    input tls_err_t [1:0] err_i,
    output tls_route_t route_o,
    output logic [NUM_PORTS-1:0][3:0] arb_weight_o,  // [source]
    output tls_pm_policy_t pm_policy_o,
    output logic [1:0] aspm_ctl_o,
    output logic [2:0] err_report_o,  // fatal, nonfatal, correctable
    output logic msi_req_o,
    output logic msi_cond_next_o,  // the MSI AND as it will be in the next cycle
    output logic [63:0] msi_addr_o,
    output logic [15:0] msi_data_o
);

  // CONSTANTS
  localparam bit IS_UP = (PORT == 0);
  localparam int unsigned WORD_IDX_W = 7;
  localparam int unsigned WORDS = 1 << WORD_IDX_W;
  localparam int unsigned ARB_PER_WORD = 8;
  localparam int unsigned AER_WORDS = 10;
  localparam int unsigned AER_IDX_W = 4;

  localparam logic [WORD_IDX_W-1:0] REG_ID = 7'h00;
  localparam logic [WORD_IDX_W-1:0] REG_CMD = 7'h01;
  localparam logic [WORD_IDX_W-1:0] REG_CLASS = 7'h02;
  localparam logic [WORD_IDX_W-1:0] REG_HDR = 7'h03;
  localparam logic [WORD_IDX_W-1:0] REG_BUS = 7'h06;
  localparam logic [WORD_IDX_W-1:0] REG_IO = 7'h07;
  localparam logic [WORD_IDX_W-1:0] REG_MEM = 7'h08;
  localparam logic [WORD_IDX_W-1:0] REG_PREF = 7'h09;
  localparam logic [WORD_IDX_W-1:0] REG_PREF_BASE_UP = 7'h0a;
  localparam logic [WORD_IDX_W-1:0] REG_PREF_LIMIT_UP = 7'h0b;
  localparam logic [WORD_IDX_W-1:0] REG_IO_UP = 7'h0c;
  localparam logic [WORD_IDX_W-1:0] REG_CAP_PTR = 7'h0d;
  localparam logic [WORD_IDX_W-1:0] REG_INTR = 7'h0f;
  localparam logic [WORD_IDX_W-1:0] REG_PM_CAP = 7'h10;
  localparam logic [WORD_IDX_W-1:0] REG_PM_CSR = 7'h11;
  localparam logic [WORD_IDX_W-1:0] REG_EXP_CAP = 7'h12;
  localparam logic [WORD_IDX_W-1:0] REG_DEV_CAP = 7'h13;
  localparam logic [WORD_IDX_W-1:0] REG_DEV_CTL = 7'h14;
  localparam logic [WORD_IDX_W-1:0] REG_LINK_CAP = 7'h15;
  localparam logic [WORD_IDX_W-1:0] REG_LINK_CTL = 7'h16;
  localparam logic [WORD_IDX_W-1:0] REG_SLOT_CAP = 7'h17;
  localparam logic [WORD_IDX_W-1:0] REG_SLOT_CTL = 7'h18;
  localparam logic [WORD_IDX_W-1:0] REG_LINK_CAP2 = 7'h1d;
  localparam logic [WORD_IDX_W-1:0] REG_LINK_CTL2 = 7'h1e;
  localparam logic [WORD_IDX_W-1:0] REG_MSI_CTL = 7'h21;
  localparam logic [WORD_IDX_W-1:0] REG_MSI_ADDR = 7'h22;
  localparam logic [WORD_IDX_W-1:0] REG_MSI_ADDR_UP = 7'h23;
  localparam logic [WORD_IDX_W-1:0] REG_MSI_DATA = 7'h24;
  localparam logic [WORD_IDX_W-1:0] REG_AER_HDR = 7'h40;
  localparam logic [WORD_IDX_W-1:0] REG_AER_FIRST = 7'h41;  // Uncorrectable Error Status
  localparam logic [WORD_IDX_W-1:0] REG_AER_LAST = 7'h4a;  // Header Log dword 3
  localparam logic [WORD_IDX_W-1:0] REG_VSEC_HDR = 7'h50;
  localparam logic [WORD_IDX_W-1:0] REG_VSEC_ID = 7'h51;
  localparam logic [WORD_IDX_W-1:0] REG_PM_POLICY = 7'h52;
  localparam logic [WORD_IDX_W-1:0] REG_ARB_LOW = 7'h53;
  localparam logic [WORD_IDX_W-1:0] REG_ARB_HIGH = 7'h54;
  localparam logic [WORD_IDX_W-1:0] REG_ACS = 7'h55;
  localparam logic [WORD_IDX_W-1:0] REG_CREDIT_P = 7'h56;
  localparam logic [WORD_IDX_W-1:0] REG_CREDIT_NP = 7'h57;
  localparam logic [WORD_IDX_W-1:0] REG_CREDIT_CPL = 7'h58;

  // Identity and capabilities
  localparam logic [3:0] PORT_TYPE = IS_UP ? 4'h5 : 4'h6;
  localparam logic [5:0] LINK_WIDTH = IS_UP ? 6'd8 : 6'd4;
  localparam logic [3:0] LINK_SPEED_16G = 4'h4;
  localparam logic [2:0] MPS_SUPPORTED = (CFG.mps_bytes >= 512) ? 3'd2 :
      (CFG.mps_bytes >= 256) ? 3'd1 : 3'd0;
  localparam logic [7:0] CAP_PTR_PM = 8'h40;
  localparam logic [7:0] CAP_PTR_EXP = 8'h48;
  localparam logic [7:0] CAP_PTR_MSI = 8'h84;
  localparam logic [11:0] EXT_PTR_VSEC = 12'h140;
  localparam logic [15:0] VSEC_ID = 16'h0001;
  localparam logic [11:0] VSEC_LENGTH = 12'h024;

  // Advertised credits
  localparam logic [HCRED_W-1:0] CREDIT_PH = HCRED_W'(IS_UP ? CFG.up_ph : CFG.dn_ph);
  localparam logic [DCRED_W-1:0] CREDIT_PD = DCRED_W'(IS_UP ? CFG.up_pd : CFG.dn_pd);
  localparam logic [HCRED_W-1:0] CREDIT_NPH = HCRED_W'(IS_UP ? CFG.up_nph : CFG.dn_nph);
  localparam logic [DCRED_W-1:0] CREDIT_NPD = DCRED_W'(IS_UP ? CFG.up_npd : CFG.dn_npd);
  localparam logic [HCRED_W-1:0] CREDIT_CPLH = HCRED_W'(IS_UP ? CFG.up_cplh : CFG.dn_cplh);
  localparam logic [DCRED_W-1:0] CREDIT_CPLD = DCRED_W'(IS_UP ? CFG.up_cpld : CFG.dn_cpld);

  // REGISTER STATE
  typedef struct packed {
    logic io_en;
    logic mem_en;
    logic bus_master;
    logic parity_resp;
    logic serr_en;
    logic intx_disable;
    logic master_parity;
    logic sig_target_abort;
    logic sig_system_error;
    logic det_parity;
    logic [7:0] cache_line;
    logic [7:0] pri_bus;
    logic [7:0] sec_bus;
    logic [7:0] sub_bus;
    logic [3:0] io_base;
    logic [3:0] io_limit;
    logic sec_master_parity;
    logic sec_sig_target_abort;
    logic sec_det_parity;
    logic sec_system_error;
    logic [11:0] mem_base;
    logic [11:0] mem_limit;
    logic [11:0] pref_base;
    logic [11:0] pref_limit;
    logic [31:0] pref_base_upper;
    logic [31:0] pref_limit_upper;
    logic [15:0] io_base_upper;
    logic [15:0] io_limit_upper;
    logic [7:0] int_line;
    logic sec_parity_resp;
    logic sec_serr_en;
    logic sec_bus_reset;
    logic [1:0] power_state;
    logic pme_en;
    logic cor_report_en;
    logic nonfatal_report_en;
    logic fatal_report_en;
    logic ur_report_en;
    logic relaxed_order_en;
    logic [2:0] mps;
    logic ext_tag_en;
    logic no_snoop_en;
    logic [2:0] mrrs;
    logic cor_detected;
    logic nonfatal_detected;
    logic fatal_detected;
    logic ur_detected;
    logic [1:0] aspm;
    logic common_clock;
    logic ext_synch;
    logic [3:0] target_speed;
    logic msi_en;
    logic [2:0] msi_mme;
    logic [29:0] msi_addr;
    logic [31:0] msi_addr_upper;
    logic [15:0] msi_data;
    logic [7:0] l0s_entry;
    logic [7:0] l1_entry;
    logic [7:0] hysteresis;
    logic clock_gate_en;
    logic [NUM_PORTS-1:0][3:0] arb_weight;
    logic acs_src_valid;
    logic acs_req_redirect;
    logic acs_cpl_redirect;
  } regs_t;

  function automatic regs_t regs_reset();
    regs_t regs;
    regs = '0;
    regs.relaxed_order_en = 1'b1;
    regs.no_snoop_en = 1'b1;
    regs.mrrs = 3'd2;
    regs.target_speed = LINK_SPEED_16G;
    regs.l0s_entry = 8'(CFG.l0s_entry);
    regs.l1_entry = IS_UP ? 8'(CFG.up_l1_entry) : 8'(CFG.l1_entry);
    regs.hysteresis = 8'(CFG.pm_hysteresis);
    regs.clock_gate_en = 1'b1;
    for (int s = 0; s < NUM_PORTS; s++) begin
      regs.arb_weight[s] = 4'(CFG.arb_weight);
    end
    return regs;
  endfunction

  localparam regs_t REGS_RESET = regs_reset();

  regs_t regs_q;
  regs_t regs_d;

  // REGISTER WORDS
  logic [WORDS-1:0][31:0] word;
  logic [AER_WORDS-1:0][31:0] aer_word;
  logic [31:0] slot_cap_word;
  logic [31:0] slot_ctl_word;

  always_comb begin
    word = '0;

    word[REG_ID] = {16'(CFG.device_id), 16'(CFG.vendor_id)};

    word[REG_CMD][0] = regs_q.io_en;
    word[REG_CMD][1] = regs_q.mem_en;
    word[REG_CMD][2] = regs_q.bus_master;
    word[REG_CMD][6] = regs_q.parity_resp;
    word[REG_CMD][8] = regs_q.serr_en;
    word[REG_CMD][10] = regs_q.intx_disable;
    word[REG_CMD][20] = 1'b1;  // capabilities list
    word[REG_CMD][24] = regs_q.master_parity;
    word[REG_CMD][27] = regs_q.sig_target_abort;
    word[REG_CMD][30] = regs_q.sig_system_error;
    word[REG_CMD][31] = regs_q.det_parity;

    word[REG_CLASS] = {24'h060400, 8'(CFG.revision_id)};
    word[REG_HDR] = {8'h00, 8'h01, 8'h00, regs_q.cache_line};
    word[REG_BUS] = {8'h00, regs_q.sub_bus, regs_q.sec_bus, regs_q.pri_bus};

    word[REG_IO][3:0] = 4'h1;
    word[REG_IO][7:4] = regs_q.io_base;
    word[REG_IO][11:8] = 4'h1;
    word[REG_IO][15:12] = regs_q.io_limit;
    word[REG_IO][24] = regs_q.sec_master_parity;
    word[REG_IO][27] = regs_q.sec_sig_target_abort;
    word[REG_IO][30] = regs_q.sec_system_error;
    word[REG_IO][31] = regs_q.sec_det_parity;

    word[REG_MEM] = {regs_q.mem_limit, 4'h0, regs_q.mem_base, 4'h0};
    word[REG_PREF] = {regs_q.pref_limit, 4'h1, regs_q.pref_base, 4'h1};
    word[REG_PREF_BASE_UP] = regs_q.pref_base_upper;
    word[REG_PREF_LIMIT_UP] = regs_q.pref_limit_upper;
    word[REG_IO_UP] = {regs_q.io_limit_upper, regs_q.io_base_upper};
    word[REG_CAP_PTR] = {24'h0, CAP_PTR_PM};

    word[REG_INTR][7:0] = regs_q.int_line;
    word[REG_INTR][16] = regs_q.sec_parity_resp;
    word[REG_INTR][17] = regs_q.sec_serr_en;
    word[REG_INTR][22] = regs_q.sec_bus_reset;

    // Power management, version 3, no PME and no D1 or D2
    word[REG_PM_CAP] = {16'h0003, CAP_PTR_EXP, 8'h01};
    word[REG_PM_CSR][1:0] = regs_q.power_state;
    word[REG_PM_CSR][3] = 1'b1;  // no soft reset
    word[REG_PM_CSR][8] = regs_q.pme_en;

    // PCI Express
    word[REG_EXP_CAP] = {7'h00, !IS_UP, PORT_TYPE, 4'h2, CAP_PTR_MSI, 8'h10};
    word[REG_DEV_CAP][2:0] = MPS_SUPPORTED;
    word[REG_DEV_CAP][5] = 1'b1;  // extended tags
    word[REG_DEV_CAP][15] = 1'b1;  // role-based error reporting

    word[REG_DEV_CTL][0] = regs_q.cor_report_en;
    word[REG_DEV_CTL][1] = regs_q.nonfatal_report_en;
    word[REG_DEV_CTL][2] = regs_q.fatal_report_en;
    word[REG_DEV_CTL][3] = regs_q.ur_report_en;
    word[REG_DEV_CTL][4] = regs_q.relaxed_order_en;
    word[REG_DEV_CTL][7:5] = regs_q.mps;
    word[REG_DEV_CTL][8] = regs_q.ext_tag_en;
    word[REG_DEV_CTL][11] = regs_q.no_snoop_en;
    word[REG_DEV_CTL][14:12] = regs_q.mrrs;
    word[REG_DEV_CTL][16] = regs_q.cor_detected;
    word[REG_DEV_CTL][17] = regs_q.nonfatal_detected;
    word[REG_DEV_CTL][18] = regs_q.fatal_detected;
    word[REG_DEV_CTL][19] = regs_q.ur_detected;

    word[REG_LINK_CAP][3:0] = LINK_SPEED_16G;
    word[REG_LINK_CAP][9:4] = LINK_WIDTH;
    word[REG_LINK_CAP][11:10] = 2'b11;  // L0s and L1
    word[REG_LINK_CAP][14:12] = 3'b011;  // L0s exit latency
    word[REG_LINK_CAP][17:15] = 3'b010;  // L1 exit latency
    word[REG_LINK_CAP][20] = !IS_UP;  // link active reporting
    word[REG_LINK_CAP][22] = 1'b1;  // ASPM optionality compliance
    word[REG_LINK_CAP][31:24] = 8'(PORT);

    word[REG_LINK_CTL][1:0] = regs_q.aspm;
    word[REG_LINK_CTL][6] = regs_q.common_clock;
    word[REG_LINK_CTL][7] = regs_q.ext_synch;
    word[REG_LINK_CTL][19:16] = link_up_i ? LINK_SPEED_16G : 4'h0;
    word[REG_LINK_CTL][25:20] = link_up_i ? LINK_WIDTH : 6'd0;
    word[REG_LINK_CTL][27] = !IS_UP && (link_state_i == LINK_RECOVERY);
    word[REG_LINK_CTL][29] = !IS_UP && link_up_i;

    word[REG_SLOT_CAP] = slot_cap_word;
    word[REG_SLOT_CTL] = slot_ctl_word;

    word[REG_LINK_CAP2][7:1] = 7'b0001111;
    word[REG_LINK_CTL2][3:0] = regs_q.target_speed;

    // MSI, 64-bit address, one vector
    word[REG_MSI_CTL] = {8'h00, 1'b1, regs_q.msi_mme, 3'b000, regs_q.msi_en, 8'h00, 8'h05};
    word[REG_MSI_ADDR] = {regs_q.msi_addr, 2'b00};
    word[REG_MSI_ADDR_UP] = regs_q.msi_addr_upper;
    word[REG_MSI_DATA] = {16'h0000, regs_q.msi_data};

    // AER
    word[REG_AER_HDR] = {EXT_PTR_VSEC, 4'h2, 16'h0001};
    for (int i = 0; i < AER_WORDS; i++) begin
      word[REG_AER_FIRST+WORD_IDX_W'(i)] = aer_word[i];
    end

    // Vendor-specific
    word[REG_VSEC_HDR] = {12'h000, 4'h1, 16'h000b};
    word[REG_VSEC_ID] = {VSEC_LENGTH, 4'h1, VSEC_ID};
    word[REG_PM_POLICY] = {
      7'h00, regs_q.clock_gate_en, regs_q.hysteresis, regs_q.l1_entry, regs_q.l0s_entry
    };
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (s < ARB_PER_WORD) begin
        word[REG_ARB_LOW][4*s+:4] = regs_q.arb_weight[s];
      end else begin
        word[REG_ARB_HIGH][4*(s-ARB_PER_WORD)+:4] = regs_q.arb_weight[s];
      end
    end
    word[REG_ACS][0] = regs_q.acs_src_valid;
    word[REG_ACS][1] = regs_q.acs_req_redirect;
    word[REG_ACS][2] = regs_q.acs_cpl_redirect;
    word[REG_CREDIT_P] = {12'h000, CREDIT_PD, CREDIT_PH};
    word[REG_CREDIT_NP] = {12'h000, CREDIT_NPD, CREDIT_NPH};
    word[REG_CREDIT_CPL] = {12'h000, CREDIT_CPLD, CREDIT_CPLH};
  end

  // READ
  logic in_range;
  logic [WORD_IDX_W-1:0] word_idx;

  assign in_range = (acc_reg_i[CFG_REG_W-1:WORD_IDX_W] == '0);
  assign word_idx = acc_reg_i[WORD_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_o <= '0;
    end else if (acc_valid_i && !acc_write_i && in_range) begin
      rdata_o <= word[word_idx];
    end else begin
      rdata_o <= '0;
    end
  end

  // WRITE DECODE
  logic write;
  logic [31:0] be_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // only the RW1C bit positions are read
  logic [31:0] clear;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write   = acc_valid_i && acc_write_i && in_range && !bus_reset_i;
  assign be_mask = {{8{acc_be_i[3]}}, {8{acc_be_i[2]}}, {8{acc_be_i[1]}}, {8{acc_be_i[0]}}};
  assign clear   = acc_wdata_i & be_mask;

  // ERROR LOGGING
  logic aer_write;
  logic cor_detected;
  logic nonfatal_detected;
  logic fatal_detected;
  logic ur_detected;
  logic poisoned;
  logic target_abort;
  logic nonfatal_request;
  logic fatal_request;

  assign aer_write = write && (word_idx >= REG_AER_FIRST) && (word_idx <= REG_AER_LAST);

  tls_cfg_aer u_aer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .por_rst_ni          (por_rst_ni),
      .sticky_hold_i       (sticky_hold_i),
      .err_valid_i         (err_valid_i),
      .err_i               (err_i),
      .wr_valid_i          (aer_write),
      .wr_idx_i            (AER_IDX_W'(word_idx - REG_AER_FIRST)),
      .wr_data_i           (acc_wdata_i),
      .wr_mask_i           (be_mask),
      .word_o              (aer_word),
      .cor_report_en_i     (regs_q.cor_report_en),
      .nonfatal_report_en_i(regs_q.nonfatal_report_en),
      .fatal_report_en_i   (regs_q.fatal_report_en),
      .ur_report_en_i      (regs_q.ur_report_en),
      .serr_en_i           (regs_q.serr_en),
      .cor_detected_o      (cor_detected),
      .nonfatal_detected_o (nonfatal_detected),
      .fatal_detected_o    (fatal_detected),
      .ur_detected_o       (ur_detected),
      .poisoned_o          (poisoned),
      .target_abort_o      (target_abort),
      .nonfatal_request_o  (nonfatal_request),
      .fatal_request_o     (fatal_request),
      .err_report_o        (err_report_o)
  );

  // ERROR MESSAGES FROM BELOW
  logic err_msg_received;

  assign err_msg_received = !IS_UP && rx_valid_i && (rx_dw0_i.fmt == FMT_4DW) &&
      (rx_dw0_i.tlp_type == {TYPE_MSG_HI[2:1], MSG_ROUTE_RC}) &&
      (({rx_dw1_i.last_be, rx_dw1_i.first_be} == MSG_ERR_NONFATAL) ||
       ({rx_dw1_i.last_be, rx_dw1_i.first_be} == MSG_ERR_FATAL));

  // REGISTER UPDATE
  function automatic logic [31:0] merge(logic [31:0] current, logic [31:0] wdata,
                                        logic [31:0] mask);
    return (current & ~mask) | (wdata & mask);
  endfunction

  always_comb begin
    logic [31:0] m;
    regs_d = regs_q;
    m = merge(word[word_idx], acc_wdata_i, be_mask);

    // Configuration writes
    if (write) begin
      unique case (word_idx)
        REG_CMD: begin
          regs_d.io_en = m[0];
          regs_d.mem_en = m[1];
          regs_d.bus_master = m[2];
          regs_d.parity_resp = m[6];
          regs_d.serr_en = m[8];
          regs_d.intx_disable = m[10];
          regs_d.master_parity = regs_q.master_parity && !clear[24];
          regs_d.sig_target_abort = regs_q.sig_target_abort && !clear[27];
          regs_d.sig_system_error = regs_q.sig_system_error && !clear[30];
          regs_d.det_parity = regs_q.det_parity && !clear[31];
        end
        REG_HDR: regs_d.cache_line = m[7:0];
        REG_BUS: begin
          regs_d.pri_bus = m[7:0];
          regs_d.sec_bus = m[15:8];
          regs_d.sub_bus = m[23:16];
        end
        REG_IO: begin
          regs_d.io_base = m[7:4];
          regs_d.io_limit = m[15:12];
          regs_d.sec_master_parity = regs_q.sec_master_parity && !clear[24];
          regs_d.sec_sig_target_abort = regs_q.sec_sig_target_abort && !clear[27];
          regs_d.sec_system_error = regs_q.sec_system_error && !clear[30];
          regs_d.sec_det_parity = regs_q.sec_det_parity && !clear[31];
        end
        REG_MEM: begin
          regs_d.mem_base  = m[15:4];
          regs_d.mem_limit = m[31:20];
        end
        REG_PREF: begin
          regs_d.pref_base  = m[15:4];
          regs_d.pref_limit = m[31:20];
        end
        REG_PREF_BASE_UP: regs_d.pref_base_upper = m;
        REG_PREF_LIMIT_UP: regs_d.pref_limit_upper = m;
        REG_IO_UP: begin
          regs_d.io_base_upper  = m[15:0];
          regs_d.io_limit_upper = m[31:16];
        end
        REG_INTR: begin
          regs_d.int_line = m[7:0];
          regs_d.sec_parity_resp = m[16];
          regs_d.sec_serr_en = m[17];
          regs_d.sec_bus_reset = m[22];
        end
        REG_PM_CSR: begin
          // D1 and D2 are not supported, so a write of either leaves PowerState as it was.
          if (m[1:0] != 2'b01 && m[1:0] != 2'b10) begin
            regs_d.power_state = m[1:0];
          end
          regs_d.pme_en = m[8];
        end
        REG_DEV_CTL: begin
          regs_d.cor_report_en = m[0];
          regs_d.nonfatal_report_en = m[1];
          regs_d.fatal_report_en = m[2];
          regs_d.ur_report_en = m[3];
          regs_d.relaxed_order_en = m[4];
          regs_d.mps = m[7:5];
          regs_d.ext_tag_en = m[8];
          regs_d.no_snoop_en = m[11];
          regs_d.mrrs = m[14:12];
          regs_d.cor_detected = regs_q.cor_detected && !clear[16];
          regs_d.nonfatal_detected = regs_q.nonfatal_detected && !clear[17];
          regs_d.fatal_detected = regs_q.fatal_detected && !clear[18];
          regs_d.ur_detected = regs_q.ur_detected && !clear[19];
        end
        REG_LINK_CTL: begin
          regs_d.aspm = m[1:0];
          regs_d.common_clock = m[6];
          regs_d.ext_synch = m[7];
        end
        REG_LINK_CTL2: regs_d.target_speed = m[3:0];
        REG_MSI_CTL: begin
          regs_d.msi_en  = m[16];
          regs_d.msi_mme = m[22:20];
        end
        REG_MSI_ADDR: regs_d.msi_addr = m[31:2];
        REG_MSI_ADDR_UP: regs_d.msi_addr_upper = m;
        REG_MSI_DATA: regs_d.msi_data = m[15:0];
        REG_PM_POLICY: begin
          regs_d.l0s_entry = m[7:0];
          regs_d.l1_entry = m[15:8];
          regs_d.hysteresis = m[23:16];
          regs_d.clock_gate_en = m[24];
        end
        REG_ARB_LOW: begin
          for (int s = 0; s < NUM_PORTS && s < ARB_PER_WORD; s++) begin
            regs_d.arb_weight[s] = m[4*s+:4];
          end
        end
        REG_ARB_HIGH: begin
          for (int s = ARB_PER_WORD; s < NUM_PORTS; s++) begin
            regs_d.arb_weight[s] = m[4*(s-ARB_PER_WORD)+:4];
          end
        end
        REG_ACS: begin
          regs_d.acs_src_valid = m[0];
          regs_d.acs_req_redirect = m[1];
          regs_d.acs_cpl_redirect = m[2];
        end
        default: ;
      endcase
    end

    // Error status, after the writes so that a set wins over a clear
    if (cor_detected) begin
      regs_d.cor_detected = 1'b1;
    end
    if (nonfatal_detected) begin
      regs_d.nonfatal_detected = 1'b1;
    end
    if (fatal_detected) begin
      regs_d.fatal_detected = 1'b1;
    end
    if (ur_detected) begin
      regs_d.ur_detected = 1'b1;
    end
    if (poisoned) begin
      if (IS_UP) begin
        regs_d.det_parity = 1'b1;
        regs_d.master_parity = regs_d.master_parity || regs_q.parity_resp;
      end else begin
        regs_d.sec_det_parity = 1'b1;
        regs_d.sec_master_parity = regs_d.sec_master_parity || regs_q.sec_parity_resp;
      end
    end
    if (target_abort) begin
      if (IS_UP) begin
        regs_d.sig_target_abort = 1'b1;
      end else begin
        regs_d.sec_sig_target_abort = 1'b1;
      end
    end
    if ((nonfatal_request || fatal_request) && regs_q.serr_en) begin
      regs_d.sig_system_error = 1'b1;
    end
    if (err_msg_received) begin
      regs_d.sec_system_error = 1'b1;
    end

    if (bus_reset_i) begin
      regs_d = REGS_RESET;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= REGS_RESET;
    end else begin
      regs_q <= regs_d;
    end
  end

  // OUTPUTS
  always_comb begin
    route_o = '0;
    route_o.pri_bus = regs_q.pri_bus;
    route_o.sec_bus = regs_q.sec_bus;
    route_o.sub_bus = regs_q.sub_bus;
    route_o.dev_num = dev_num_i;
    route_o.mem_base = {regs_q.mem_base, 20'h00000};
    route_o.mem_limit = {regs_q.mem_limit, 20'hfffff};
    route_o.pref_base = {regs_q.pref_base_upper, regs_q.pref_base, 20'h00000};
    route_o.pref_limit = {regs_q.pref_limit_upper, regs_q.pref_limit, 20'hfffff};
    route_o.io_base = {regs_q.io_base_upper, regs_q.io_base, 12'h000};
    route_o.io_limit = {regs_q.io_limit_upper, regs_q.io_limit, 12'hfff};
    route_o.mem_en = regs_q.mem_en;
    route_o.io_en = regs_q.io_en;
    route_o.bus_master = regs_q.bus_master;
    route_o.serr_en = regs_q.sec_serr_en;  // forwarding of error messages from below
    route_o.sec_bus_reset = regs_q.sec_bus_reset;
    route_o.mps_code = regs_q.mps;
    route_o.acs_src_valid = regs_q.acs_src_valid;
    route_o.acs_req_redirect = regs_q.acs_req_redirect;
    route_o.acs_cpl_redirect = regs_q.acs_cpl_redirect;
    route_o.d3hot = (regs_q.power_state == 2'b11);
  end

  assign arb_weight_o = regs_q.arb_weight;
  assign pm_policy_o = '{
          l0s_entry: regs_q.l0s_entry,
          l1_entry: regs_q.l1_entry,
          hysteresis: regs_q.hysteresis,
          clock_gate_en: regs_q.clock_gate_en
      };
  assign aspm_ctl_o = regs_q.aspm;

  // HOT-PLUG SLOT AND MSI
  if (IS_UP) begin : g_no_slot
    assign slot_cap_word = '0;
    assign slot_ctl_word = '0;
    assign msi_req_o = 1'b0;
    assign msi_cond_next_o = 1'b0;
  end else begin : g_slot
    tls_cfg_slot #(
        .PORT(PORT)
    ) u_slot (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .bus_reset_i      (bus_reset_i),
        .link_up_i        (link_up_i),
        .wr_valid_i       (write && (word_idx == REG_SLOT_CTL)),
        .wr_data_i        (acc_wdata_i),
        .wr_mask_i        (be_mask),
        .cap_word_o       (slot_cap_word),
        .ctl_word_o       (slot_ctl_word),
        .msi_en_i         (regs_q.msi_en),
        .bus_master_i     (regs_q.bus_master),
        .d0_i             (regs_q.power_state == 2'b00),
        .msi_en_next_i    (regs_d.msi_en),
        .bus_master_next_i(regs_d.bus_master),
        .d0_next_i        (regs_d.power_state == 2'b00),
        .msi_req_o        (msi_req_o),
        .msi_cond_next_o  (msi_cond_next_o)
    );
  end

  assign msi_addr_o = {regs_q.msi_addr_upper, regs_q.msi_addr, 2'b00};
  assign msi_data_o = regs_q.msi_data;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_acc_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_valid_i |-> !$isunknown(
      {acc_write_i, acc_reg_i, acc_be_i}
  ))
  else $error("tls_cfg_bridge: unknown access fields");

  a_rdata_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      acc_valid_i && !acc_write_i
  ) |-> (rdata_o == '0))
  else $error("tls_cfg_bridge: read data without a read");

  if (IS_UP) begin : g_up_assert
    a_upstream_no_system_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !regs_q.sec_system_error)
    else $error("tls_cfg_bridge: Received System Error set in the upstream bridge");
  end

  if (!IS_UP) begin : g_slot_assert
    a_msi_cond_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> $past(
        msi_cond_next_o
    ) == (word[REG_MSI_CTL][16] && word[REG_CMD][2] && (word[REG_PM_CSR][1:0] == 2'b00) &&
          word[REG_SLOT_CTL][5] && word[REG_SLOT_CTL][12] && word[REG_SLOT_CTL][24]))
    else $error("tls_cfg_bridge: next-cycle MSI AND differs from the registers one cycle later");
  end

  a_power_state_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (regs_q.power_state == 2'b00) || (regs_q.power_state == 2'b11))
  else $error("tls_cfg_bridge: PowerState holds D1 or D2");

  a_bus_reset_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      bus_reset_i
  ) |-> (regs_q == REGS_RESET))
  else $error("tls_cfg_bridge: registers not at reset after Secondary Bus Reset");
`endif

endmodule
