// Reset and traffic test of the synthesized switch, started from unknown state.
`timescale 1ps / 1ps
module tb_tls_gate;

  // BUILD
`ifdef TLS_NUM_DSP
  localparam int unsigned NUM_DSP = `TLS_NUM_DSP;
`else
  localparam int unsigned NUM_DSP = 4;
`endif
  localparam int unsigned NUM_PORTS = NUM_DSP + 1;
  localparam int unsigned SWITCH_SOURCE = NUM_PORTS;  // completions built by the switch

  // TIMING
  localparam int unsigned HALF_PERIOD = 938;  // 533 MHz
  localparam int unsigned SETTLE = HALF_PERIOD / 2;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned LINK_CYCLE = 8;
  localparam int unsigned OPEN_CYCLES = 200;
  localparam int unsigned STEP_CYCLES = 1500;
  localparam int unsigned IDLE_CYCLES = 64;
  localparam int unsigned WATCHDOG_CYCLES = 5000;
  localparam int unsigned RETURN_DELAY = 12;
  localparam int unsigned MAX_PRINTED = 30;

  // PORT LAYOUT
  // Only tls_pkg defines the port structs, and Icarus cannot elaborate it, so the fields are
  // packed here in the order of the port tables. A width that differs from the netlist's
  // ports stops the gate target at build time.
  localparam int unsigned UP_DW = 8;
  localparam int unsigned DN_DW = 4;
  localparam int unsigned UP_DWC_W = 4;
  localparam int unsigned DN_DWC_W = 3;
  localparam int unsigned REQ_FIXED_W = 37;
  localparam int unsigned RSP_FIXED_W = 33;
  localparam int unsigned UP_REQ_W = REQ_FIXED_W + UP_DWC_W + 32 * UP_DW;
  localparam int unsigned DN_REQ_W = REQ_FIXED_W + DN_DWC_W + 32 * DN_DW;
  localparam int unsigned UP_RSP_W = RSP_FIXED_W + UP_DWC_W + 32 * UP_DW;
  localparam int unsigned DN_RSP_W = RSP_FIXED_W + DN_DWC_W + 32 * DN_DW;

  localparam logic [2:0] LINK_DOWN = 3'd0;
  localparam logic [2:0] LINK_L0 = 3'd1;
  localparam logic [2:0] LINK_HOT_RESET = 3'd5;
  localparam int unsigned UP_RESET_REACH = 2;  // last sample age that may show a hot reset below

  // TLP FIELDS
  localparam logic [2:0] FMT_3DW = 3'b000;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [31:0] CPL_COPY_MASK = 32'h00f4_3000;  // tag bits 9 and 8, TC, IDO, RO, NS
  localparam int unsigned CLASS_P = 0;
  localparam int unsigned CLASS_NP = 1;
  localparam int unsigned CLASS_CPL = 2;
  localparam int unsigned NUM_CLASSES = 3;

  // CREDITS
  localparam int unsigned UP_HDR_CREDITS = 112;
  localparam int unsigned UP_DATA_CREDITS = 1024;
  localparam int unsigned DN_HDR_CREDITS = 56;
  localparam int unsigned DN_DATA_CREDITS = 512;
  localparam int unsigned UP_NP_HDR_CREDITS = 16;
  localparam int unsigned DN_NP_HDR_CREDITS = 8;
  localparam int unsigned NP_DATA_CREDITS = 4;
  localparam int unsigned PARTNER_HDR_CREDITS = 4;  // small, so that the switch must wait
  localparam int unsigned PARTNER_DATA_CREDITS = 16;
  localparam int unsigned PARTNER_NP_CREDITS = 2;

  // REGISTERS
  localparam logic [31:0] VENDOR_DEVICE_ID = 32'h7e50_1d0f;
  localparam int unsigned REG_ID = 0;
  localparam int unsigned REG_COMMAND = 1;
  localparam int unsigned REG_BAR0 = 4;  // endpoint only
  localparam int unsigned REG_BUS = 6;
  localparam int unsigned REG_MEMORY = 8;
  localparam int unsigned REG_PREFETCH = 9;
  localparam int unsigned REG_PREFETCH_BASE_UPPER = 10;
  localparam int unsigned REG_PREFETCH_LIMIT_UPPER = 11;
  localparam int unsigned NUM_REGS = 16;

  // HIERARCHY
  localparam logic [15:0] ROOT_ID = 16'h0000;
  localparam logic [7:0] UP_BUS = 8'd1;  // bus of the upstream bridge, captured from Type 0
  localparam logic [7:0] INNER_BUS = 8'd2;  // secondary bus of the upstream bridge
  localparam logic [31:0] WINDOW_BASE = 32'h8000_0000;
  localparam logic [31:0] WINDOW_SIZE = 32'h0010_0000;
  localparam logic [63:0] PREFETCH_BASE = 64'h2_0000_0000;
  localparam logic [31:0] HOST_BASE = 32'h4000_0000;  // outside every window, so upstream

  // BUFFERS
  localparam int unsigned MAX_DW = 40;
  localparam int unsigned SEND_DEPTH = 64;
  localparam int unsigned RETURN_DEPTH = 64;
  localparam int unsigned MAX_EXPECT = 160;
  localparam int unsigned MEM_DW = 1024;
  localparam int unsigned SPLIT_DW = 16;  // endpoint completions carry at most 64 bytes

  logic clk;
  logic rst_n;
  int unsigned up_reset_age;  // samples since the upstream link was down or in hot reset
  wire [UP_REQ_W-1:0] up_req;
  wire [UP_RSP_W-1:0] up_rsp;
  wire [NUM_DSP*DN_REQ_W-1:0] dn_req;
  wire [NUM_DSP*DN_RSP_W-1:0] dn_rsp;

  // DLL AND LTSSM SIDE OF EVERY PORT
  // Index 0 is the upstream port. Downstream ports use the low dwords and count bits.
  logic rx_valid[NUM_PORTS];
  logic rx_sop[NUM_PORTS];
  logic rx_eop[NUM_PORTS];
  logic [3:0] rx_dw_count[NUM_PORTS];
  logic rx_err[NUM_PORTS];
  logic [255:0] rx_data[NUM_PORTS];
  logic tx_ready[NUM_PORTS];
  logic fc_in_valid[NUM_PORTS];
  logic fc_in_init[NUM_PORTS];
  logic [1:0] fc_in_type[NUM_PORTS];
  logic [7:0] fc_in_hdr[NUM_PORTS];
  logic [11:0] fc_in_data[NUM_PORTS];
  logic fc_out_ready[NUM_PORTS];
  logic link_up[NUM_PORTS];
  logic [2:0] link_state[NUM_PORTS];
  logic pm_accept[NUM_PORTS];
  logic pm_refuse[NUM_PORTS];
  logic hot_reset[NUM_PORTS];

  wire rx_ready[NUM_PORTS];
  wire tx_valid[NUM_PORTS];
  wire tx_sop[NUM_PORTS];
  wire tx_eop[NUM_PORTS];
  wire [3:0] tx_dw_count[NUM_PORTS];
  wire tx_poison[NUM_PORTS];
  wire [255:0] tx_data[NUM_PORTS];
  wire fc_out_valid[NUM_PORTS];
  wire [1:0] fc_out_type[NUM_PORTS];
  wire [7:0] fc_out_hdr[NUM_PORTS];
  wire [11:0] fc_out_data[NUM_PORTS];
  wire fc_init_ready[NUM_PORTS];
  wire [1:0] pm_req[NUM_PORTS];
  wire pm_exit[NUM_PORTS];
  wire hot_reset_out[NUM_PORTS];

  assign up_req = {
    rx_valid[0],
    rx_sop[0],
    rx_eop[0],
    rx_dw_count[0],
    rx_err[0],
    rx_data[0],
    tx_ready[0],
    fc_in_valid[0],
    fc_in_init[0],
    fc_in_type[0],
    fc_in_hdr[0],
    fc_in_data[0],
    fc_out_ready[0],
    link_up[0],
    link_state[0],
    pm_accept[0],
    pm_refuse[0],
    hot_reset[0]
  };

  assign {rx_ready[0],
          tx_valid[0],
          tx_sop[0],
          tx_eop[0],
          tx_dw_count[0],
          tx_poison[0],
          tx_data[0],
          fc_out_valid[0],
          fc_out_type[0],
          fc_out_hdr[0],
          fc_out_data[0],
          fc_init_ready[0],
          pm_req[0],
          pm_exit[0],
          hot_reset_out[0]} = up_rsp;

  for (genvar d = 0; d < NUM_DSP; d++) begin : g_downstream
    assign dn_req[d*DN_REQ_W+:DN_REQ_W] = {
      rx_valid[d+1],
      rx_sop[d+1],
      rx_eop[d+1],
      rx_dw_count[d+1][DN_DWC_W-1:0],
      rx_err[d+1],
      rx_data[d+1][32*DN_DW-1:0],
      tx_ready[d+1],
      fc_in_valid[d+1],
      fc_in_init[d+1],
      fc_in_type[d+1],
      fc_in_hdr[d+1],
      fc_in_data[d+1],
      fc_out_ready[d+1],
      link_up[d+1],
      link_state[d+1],
      pm_accept[d+1],
      pm_refuse[d+1],
      hot_reset[d+1]
    };

    assign {rx_ready[d+1],
            tx_valid[d+1],
            tx_sop[d+1],
            tx_eop[d+1],
            tx_dw_count[d+1][DN_DWC_W-1:0],
            tx_poison[d+1],
            tx_data[d+1][32*DN_DW-1:0],
            fc_out_valid[d+1],
            fc_out_type[d+1],
            fc_out_hdr[d+1],
            fc_out_data[d+1],
            fc_init_ready[d+1],
            pm_req[d+1],
            pm_exit[d+1],
            hot_reset_out[d+1]} = dn_rsp[d*DN_RSP_W+:DN_RSP_W];
    assign tx_dw_count[d+1][3] = 1'b0;
    assign tx_data[d+1][255:32*DN_DW] = '0;
  end

  tls_switch u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .test_en_i(1'b0),
      .up_req_i (up_req),
      .up_rsp_o (up_rsp),
      .dn_req_i (dn_req),
      .dn_rsp_o (dn_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // TESTBENCH STATE
  int unsigned cycle;
  int unsigned errors;
  logic links_on;
  logic finished;
  logic port_open[NUM_PORTS];
  logic pm_reported[NUM_PORTS];

  // TLPs offered to the switch, a ring per port
  logic [31:0] send_dw[NUM_PORTS][SEND_DEPTH][MAX_DW];
  int unsigned send_len[NUM_PORTS][SEND_DEPTH];
  int unsigned send_wr[NUM_PORTS];
  int unsigned send_rd[NUM_PORTS];
  int unsigned send_pos[NUM_PORTS];
  logic send_holding[NUM_PORTS];

  // TLPs taken from the switch
  logic [31:0] recv_dw[NUM_PORTS][MAX_DW];
  int unsigned recv_len[NUM_PORTS];
  logic recv_busy[NUM_PORTS];

  // Credits of the switch, counted by its link partner
  int unsigned switch_init_count[NUM_PORTS];
  int unsigned switch_init_hdr[NUM_PORTS][NUM_CLASSES];
  int unsigned switch_init_data[NUM_PORTS][NUM_CLASSES];
  int unsigned switch_alloc_hdr[NUM_PORTS][NUM_CLASSES];
  int unsigned switch_alloc_data[NUM_PORTS][NUM_CLASSES];
  int unsigned sent_hdr[NUM_PORTS][NUM_CLASSES];
  int unsigned sent_data[NUM_PORTS][NUM_CLASSES];

  // Credits of the link partners, which are this testbench
  int unsigned partner_init_sent[NUM_PORTS];
  int unsigned partner_alloc_hdr[NUM_PORTS][NUM_CLASSES];
  int unsigned partner_alloc_data[NUM_PORTS][NUM_CLASSES];
  int unsigned partner_used_hdr[NUM_PORTS][NUM_CLASSES];
  int unsigned partner_used_data[NUM_PORTS][NUM_CLASSES];
  int unsigned tx_class[NUM_PORTS];
  int unsigned tx_data_credits[NUM_PORTS];
  int unsigned return_class[NUM_PORTS][RETURN_DEPTH];
  int unsigned return_data[NUM_PORTS][RETURN_DEPTH];
  int unsigned return_due[NUM_PORTS][RETURN_DEPTH];
  int unsigned return_wr[NUM_PORTS];
  int unsigned return_rd[NUM_PORTS];

  // Expected TLPs, in the order their sources sent them
  logic [31:0] expect_dw[MAX_EXPECT][MAX_DW];
  int unsigned expect_len[MAX_EXPECT];
  int unsigned expect_port[MAX_EXPECT];
  int unsigned expect_source[MAX_EXPECT];
  logic expect_open[MAX_EXPECT];
  int unsigned expect_count;
  int unsigned matched_count;

  // Bridge registers as software has written them
  logic [31:0] bridge_reg[NUM_PORTS][NUM_REGS];
  logic [15:0] captured_id;

  // Root complex: its outstanding requests by tag, and what it wrote below
  logic [7:0] next_tag;
  logic root_open[256];
  logic root_read[256];
  int unsigned root_port[256];
  int unsigned root_index[256];
  int unsigned root_len[256];
  int unsigned root_got[256];
  logic [31:0] root_value[256];
  logic [31:0] root_copy[NUM_PORTS][MEM_DW];

  // Endpoints behind the downstream ports
  logic [31:0] endpoint_mem[NUM_PORTS][MEM_DW];
  logic [31:0] endpoint_cfg[NUM_PORTS][NUM_REGS];
  logic endpoint_open[NUM_PORTS];
  logic [7:0] endpoint_tag[NUM_PORTS];
  logic [31:0] endpoint_addr[NUM_PORTS];
  int unsigned endpoint_len[NUM_PORTS];
  int unsigned endpoint_got[NUM_PORTS];

  // Checks that ran
  int unsigned reads_planned;
  int unsigned reads_checked;
  int unsigned writes_planned;
  int unsigned writes_completed;
  int unsigned init_checks;
  int unsigned final_checks;
  int unsigned known_samples;
  int unsigned steps_done;

  // TLP under construction
  logic [31:0] tlp_dw[MAX_DW];
  int unsigned tlp_len;
  logic [31:0] payload[MAX_DW];

  // HELPERS
  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_PRINTED) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int unsigned port_dwords(input int unsigned port);
    return (port == 0) ? UP_DW : DN_DW;
  endfunction

  function automatic logic [31:0] byte_swap(input logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  function automatic int unsigned tlp_class(input logic [31:0] dw0);
    if (dw0[28:24] == TYPE_CPL) begin
      return CLASS_CPL;
    end
    if (dw0[28:27] == 2'b10 || (dw0[28:24] == TYPE_MEM && dw0[30])) begin
      return CLASS_P;
    end
    return CLASS_NP;
  endfunction

  function automatic int unsigned payload_dwords(input logic [31:0] dw0);
    if (!dw0[30]) begin
      return 0;
    end
    return (dw0[9:0] == 10'd0) ? 1024 : int'(dw0[9:0]);
  endfunction

  function automatic int unsigned data_credits(input logic [31:0] dw0);
    return (payload_dwords(dw0) + 3) / 4;
  endfunction

  function automatic int unsigned tlp_dwords(input logic [31:0] dw0);
    return (dw0[29] ? 4 : 3) + payload_dwords(dw0) + int'(dw0[15]);
  endfunction

  // Credit test of the PCI Express flow-control rules, modulo the field width
  function automatic logic credits_fit(input int unsigned limit, input int unsigned used,
                                       input int unsigned need, input int unsigned width);
    int unsigned modulus;
    modulus = 1 << width;
    return ((limit - used - need) % modulus) <= (modulus / 2);
  endfunction

  function automatic int unsigned switch_hdr_credits(input int unsigned port,
                                                     input int unsigned cls);
    if (cls == CLASS_NP) begin
      return (port == 0) ? UP_NP_HDR_CREDITS : DN_NP_HDR_CREDITS;
    end
    return (port == 0) ? UP_HDR_CREDITS : DN_HDR_CREDITS;
  endfunction

  function automatic int unsigned switch_data_credits(input int unsigned port,
                                                      input int unsigned cls);
    if (cls == CLASS_NP) begin
      return NP_DATA_CREDITS;
    end
    return (port == 0) ? UP_DATA_CREDITS : DN_DATA_CREDITS;
  endfunction

  function automatic int unsigned partner_hdr_credits(input int unsigned cls);
    return (cls == CLASS_NP) ? PARTNER_NP_CREDITS : PARTNER_HDR_CREDITS;
  endfunction

  function automatic int unsigned partner_data_credits(input int unsigned cls);
    return (cls == CLASS_NP) ? PARTNER_NP_CREDITS : PARTNER_DATA_CREDITS;
  endfunction

  function automatic logic [31:0] pattern(input int unsigned seed, input int unsigned index);
    return (seed * 32'h9e37_79b9) ^ (index * 32'h85eb_ca6b) ^ 32'h5a5a_0f0f;
  endfunction

  function automatic logic [31:0] host_memory(input logic [31:0] addr);
    return {addr[15:0], ~addr[15:0]} ^ 32'hc0de_0000;
  endfunction

  function automatic logic [15:0] endpoint_id(input int unsigned port);
    return {8'(2 * port + 1), 8'h00};
  endfunction

  // BRIDGE REGISTER MODEL
  function automatic logic [7:0] secondary_bus(input int unsigned bridge);
    return bridge_reg[bridge][REG_BUS][15:8];
  endfunction

  function automatic logic [7:0] subordinate_bus(input int unsigned bridge);
    return bridge_reg[bridge][REG_BUS][23:16];
  endfunction

  function automatic logic claims_bus(input int unsigned bridge, input logic [7:0] bus);
    return secondary_bus(bridge) != 0 && secondary_bus(bridge) <= subordinate_bus(bridge) &&
        bus >= secondary_bus(bridge) && bus <= subordinate_bus(bridge);
  endfunction

  function automatic logic memory_enabled(input int unsigned bridge);
    return bridge_reg[bridge][REG_COMMAND][1];
  endfunction

  function automatic logic bus_master(input int unsigned bridge);
    return bridge_reg[bridge][REG_COMMAND][2];
  endfunction

  function automatic logic window_hit(input int unsigned bridge, input logic [63:0] addr);
    logic [63:0] base;
    logic [63:0] limit;
    logic hit;
    base = {32'h0, bridge_reg[bridge][REG_MEMORY][15:4], 20'h00000};
    limit = {32'h0, bridge_reg[bridge][REG_MEMORY][31:20], 20'hfffff};
    hit = base <= limit && addr >= base && addr <= limit;
    base = {
      bridge_reg[bridge][REG_PREFETCH_BASE_UPPER], bridge_reg[bridge][REG_PREFETCH][15:4], 20'h00000
    };
    limit = {
      bridge_reg[bridge][REG_PREFETCH_LIMIT_UPPER],
      bridge_reg[bridge][REG_PREFETCH][31:20],
      20'hfffff
    };
    return hit || (base <= limit && addr >= base && addr <= limit);
  endfunction

  function automatic logic [15:0] bridge_id(input int unsigned bridge);
    if (bridge == 0) begin
      return captured_id;
    end
    return {secondary_bus(0), 5'(bridge - 1), 3'b000};
  endfunction

  function automatic logic [31:0] write_mask(input int unsigned index);
    case (index)
      REG_COMMAND: return 32'h0000_0547;
      REG_BUS: return 32'h00ff_ffff;
      REG_MEMORY, REG_PREFETCH: return 32'hfff0_fff0;
      REG_PREFETCH_BASE_UPPER, REG_PREFETCH_LIMIT_UPPER: return 32'hffff_ffff;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] register_value(input int unsigned bridge,
                                                 input int unsigned index);
    case (index)
      REG_ID: return VENDOR_DEVICE_ID;
      REG_COMMAND: return bridge_reg[bridge][index] | 32'h0010_0000;
      REG_PREFETCH: return bridge_reg[bridge][index] | 32'h0001_0001;
      default: return bridge_reg[bridge][index];
    endcase
  endfunction

  function automatic logic register_modeled(input int unsigned index);
    return index == REG_ID || write_mask(index) != 0;
  endfunction

  // TLP CONSTRUCTION
  task automatic build_cfg(input logic write, input logic type1, input logic [7:0] tag,
                           input logic [15:0] target, input int unsigned index,
                           input logic [31:0] wire_data);
    tlp_dw[0] = {write ? FMT_3DW_DATA : FMT_3DW, type1 ? TYPE_CFG1 : TYPE_CFG0, 14'h0, 10'd1};
    tlp_dw[1] = {ROOT_ID, tag, 4'b0000, 4'b1111};
    tlp_dw[2] = {target, 4'h0, 4'(index >> 6), 6'(index), 2'b00};
    tlp_dw[3] = wire_data;
    tlp_len   = write ? 4 : 3;
  endtask

  // Memory request with its data in payload, a 4-dword header above 4 GB
  task automatic build_mem(input logic write, input logic [15:0] requester, input logic [7:0] tag,
                           input logic [63:0] addr, input int unsigned length,
                           input logic [13:0] flags);
    logic wide;
    int unsigned header;
    wide = addr[63:32] != 0;
    header = wide ? 4 : 3;
    tlp_dw[0] = {1'b0, write, wide, TYPE_MEM, flags, 10'(length)};
    tlp_dw[1] = {requester, tag, (length == 1) ? 4'b0000 : 4'b1111, 4'b1111};
    if (wide) begin
      tlp_dw[2] = addr[63:32];
      tlp_dw[3] = {addr[31:2], 2'b00};
    end else begin
      tlp_dw[2] = {addr[31:2], 2'b00};
    end
    tlp_len = header;
    if (write) begin
      for (int unsigned i = 0; i < length; i++) begin
        tlp_dw[header+i] = payload[i];
      end
      tlp_len = header + length;
    end
  endtask

  task automatic build_cpl(input logic [15:0] completer, input logic [15:0] requester,
                           input logic [7:0] tag, input int unsigned byte_count,
                           input logic [6:0] lower_addr, input int unsigned length);
    tlp_dw[0] = {(length != 0) ? FMT_3DW_DATA : FMT_3DW, TYPE_CPL, 14'h0, 10'(length)};
    tlp_dw[1] = {completer, 3'b000, 1'b0, 12'(byte_count)};
    tlp_dw[2] = {requester, tag, 1'b0, lower_addr};
    for (int unsigned i = 0; i < length; i++) begin
      tlp_dw[3+i] = payload[i];
    end
    tlp_len = 3 + length;
  endtask

  // EXPECTATIONS
  task automatic expect_scratch(input int unsigned port, input int unsigned source);
    if (expect_count == MAX_EXPECT) begin
      fail("expectation list full");
    end else begin
      for (int unsigned i = 0; i < tlp_len; i++) begin
        expect_dw[expect_count][i] = tlp_dw[i];
      end
      expect_len[expect_count] = tlp_len;
      expect_port[expect_count] = port;
      expect_source[expect_count] = source;
      expect_open[expect_count] = 1'b1;
      expect_count++;
    end
  endtask

  // The switch completes a configuration request to one of its bridges
  task automatic expect_bridge_cpl(input int unsigned bridge, input logic write,
                                   input int unsigned index);
    logic [31:0] request0;
    logic [31:0] request1;
    logic [31:0] read_value;
    request0 = tlp_dw[0];
    request1 = tlp_dw[1];
    if (!register_modeled(index)) begin
      fail($sformatf("configuration of register 0x%0h is outside the gate test", 4 * index));
    end
    if (write) begin
      bridge_reg[bridge][index] = (bridge_reg[bridge][index] & ~write_mask(index)) |
          (byte_swap(tlp_dw[3]) & write_mask(index));
    end
    read_value = register_value(bridge, index);
    tlp_dw[0] = {write ? FMT_3DW : FMT_3DW_DATA, TYPE_CPL, 14'h0, write ? 10'd0 : 10'd1} |
        (request0 & CPL_COPY_MASK);
    tlp_dw[1] = {bridge_id(bridge), 3'b000, 1'b0, 12'd4};
    tlp_dw[2] = {request1[31:16], request1[15:8], 1'b0, 7'd0};
    tlp_dw[3] = byte_swap(read_value);
    tlp_len = write ? 3 : 4;
    expect_scratch(0, SWITCH_SOURCE);
  endtask

  // Routing of the specification's tables, for the kinds of TLP this test sends
  task automatic predict(input int unsigned source);
    logic [4:0] tlp_type;
    logic [15:0] target;
    logic [63:0] addr;
    logic [7:0] bus;
    int unsigned index;
    int unsigned egress;
    egress   = NUM_PORTS;
    tlp_type = tlp_dw[0][28:24];
    if (tlp_type == TYPE_CFG0 || tlp_type == TYPE_CFG1) begin
      target = tlp_dw[2][31:16];
      index  = {tlp_dw[2][11:8], tlp_dw[2][7:2]};
      if (source != 0) begin
        fail("configuration request from a downstream port is outside the gate test");
      end else if (tlp_type == TYPE_CFG0) begin
        if (target[2:0] != 0) begin
          fail("Type 0 request to a function other than 0 is outside the gate test");
        end else begin
          if (tlp_dw[0][30]) begin
            captured_id = {target[15:3], 3'b000};
          end
          expect_bridge_cpl(0, tlp_dw[0][30], index);
        end
      end else if (target[15:8] == secondary_bus(0)) begin
        if (target[7:3] < NUM_DSP && target[2:0] == 0) begin
          expect_bridge_cpl(target[7:3] + 1, tlp_dw[0][30], index);
        end else begin
          fail("request to an absent bridge is outside the gate test");
        end
      end else begin
        for (int unsigned p = 1; p < NUM_PORTS; p++) begin
          if (claims_bus(p, target[15:8]) && target[15:8] == secondary_bus(p)) begin
            egress = p;
          end
        end
        if (egress < NUM_PORTS) begin
          if (target[7:3] != 0) begin
            fail("Type 1 request to a device above 0 is outside the gate test");
          end else begin
            tlp_dw[0][28:24] = TYPE_CFG0;
            expect_scratch(egress, 0);
          end
        end else begin
          for (int unsigned p = 1; p < NUM_PORTS; p++) begin
            if (claims_bus(p, target[15:8])) begin
              egress = p;
            end
          end
          if (egress < NUM_PORTS) begin
            expect_scratch(egress, 0);
          end else begin
            fail("configuration request that ends in UR is outside the gate test");
          end
        end
      end
    end else if (tlp_type == TYPE_MEM) begin
      addr = tlp_dw[0][29] ? {tlp_dw[2], tlp_dw[3][31:2], 2'b00} : {32'h0, tlp_dw[2][31:2], 2'b00};
      for (int unsigned p = 1; p < NUM_PORTS; p++) begin
        if (window_hit(p, addr)) begin
          egress = p;
        end
      end
      if (source == 0) begin
        if (egress < NUM_PORTS && memory_enabled(0) && memory_enabled(egress)) begin
          expect_scratch(egress, source);
        end else begin
          fail("memory request that ends in UR is outside the gate test");
        end
      end else if (!bus_master(source) || egress == source || window_hit(0, addr)) begin
        fail("memory request that ends in UR is outside the gate test");
      end else if (egress < NUM_PORTS) begin
        if (memory_enabled(egress)) begin
          expect_scratch(egress, source);
        end else begin
          fail("memory request that ends in UR is outside the gate test");
        end
      end else if (bus_master(0)) begin
        expect_scratch(0, source);
      end else begin
        fail("memory request that ends in UR is outside the gate test");
      end
    end else if (tlp_type == TYPE_CPL) begin
      bus = tlp_dw[2][31:24];
      for (int unsigned p = 1; p < NUM_PORTS; p++) begin
        if (p != source && claims_bus(p, bus)) begin
          egress = p;
        end
      end
      if (source == 0) begin
        if (egress < NUM_PORTS) begin
          expect_scratch(egress, source);
        end else begin
          fail("completion that the switch drops is outside the gate test");
        end
      end else if (egress < NUM_PORTS) begin
        expect_scratch(egress, source);
      end else if (claims_bus(source, bus) || tlp_dw[2][31:16] == bridge_id(0)) begin
        fail("completion that the switch drops is outside the gate test");
      end else begin
        for (int unsigned p = 1; p < NUM_PORTS; p++) begin
          if (tlp_dw[2][31:16] == bridge_id(p)) begin
            fail("completion that the switch drops is outside the gate test");
          end
        end
        expect_scratch(0, source);
      end
    end else begin
      fail("TLP type outside the gate test");
    end
  endtask

  // Queue the TLP under construction at a port and predict where it goes
  task automatic send(input int unsigned port);
    int unsigned slot;
    if (send_wr[port] - send_rd[port] == SEND_DEPTH) begin
      fail($sformatf("send queue of port %0d full", port));
    end else begin
      slot = send_wr[port] % SEND_DEPTH;
      for (int unsigned i = 0; i < tlp_len; i++) begin
        send_dw[port][slot][i] = tlp_dw[i];
      end
      send_len[port][slot] = tlp_len;
      send_wr[port]++;
      predict(port);
    end
  endtask

  // ROOT COMPLEX REQUESTS
  task automatic root_cfg_write(input logic type1, input logic [15:0] target,
                                input int unsigned index, input logic [31:0] value);
    root_open[next_tag] = 1'b1;
    root_read[next_tag] = 1'b0;
    writes_planned++;
    root_port[next_tag] = 0;
    build_cfg(1'b1, type1, next_tag, target, index, byte_swap(value));
    next_tag++;
    send(0);
  endtask

  // A read of a bridge register expects the value software wrote and the reset fields
  task automatic root_cfg_read(input logic type1, input logic [15:0] target,
                               input int unsigned index, input logic [31:0] value);
    root_open[next_tag]  = 1'b1;
    root_read[next_tag]  = 1'b1;
    root_port[next_tag]  = 0;
    root_index[next_tag] = 0;
    root_len[next_tag]   = 1;
    root_got[next_tag]   = 0;
    root_value[next_tag] = byte_swap(value);
    reads_planned++;
    build_cfg(1'b0, type1, next_tag, target, index, 32'h0);
    next_tag++;
    send(0);
  endtask

  task automatic root_mem_write(input int unsigned port, input logic [63:0] addr,
                                input int unsigned length, input logic [13:0] flags);
    for (int unsigned i = 0; i < length; i++) begin
      payload[i] = pattern(next_tag + 256 * port, i);
      root_copy[port][(addr[11:2]+i)%MEM_DW] = payload[i];
    end
    build_mem(1'b1, ROOT_ID, 8'h00, addr, length, flags);
    send(0);
  endtask

  task automatic root_mem_read(input int unsigned port, input logic [63:0] addr,
                               input int unsigned length);
    root_open[next_tag]  = 1'b1;
    root_read[next_tag]  = 1'b1;
    root_port[next_tag]  = port;
    root_index[next_tag] = addr[11:2];
    root_len[next_tag]   = length;
    root_got[next_tag]   = 0;
    reads_planned++;
    build_mem(1'b0, ROOT_ID, next_tag, addr, length, 14'h0);
    next_tag++;
    send(0);
  endtask

  // ENDPOINT REQUESTS
  task automatic endpoint_write(input int unsigned port, input logic [31:0] addr,
                                input int unsigned length);
    for (int unsigned i = 0; i < length; i++) begin
      payload[i] = pattern(1000 + port, i);
    end
    build_mem(1'b1, endpoint_id(port), 8'h00, {32'h0, addr}, length, 14'h0);
    send(port);
  endtask

  task automatic endpoint_read(input int unsigned port, input logic [31:0] addr,
                               input int unsigned length);
    endpoint_open[port] = 1'b1;
    endpoint_tag[port]  = 8'(8'h80 + port);
    endpoint_addr[port] = addr;
    endpoint_len[port]  = length;
    endpoint_got[port]  = 0;
    reads_planned++;
    build_mem(1'b0, endpoint_id(port), endpoint_tag[port], {32'h0, addr}, length, 14'h0);
    send(port);
  endtask

  // ANSWERS OF ROOT AND ENDPOINTS
  task automatic root_receive();
    logic [31:0] header0;
    logic [31:0] header1;
    logic [31:0] header2;
    logic [7:0] tag;
    int unsigned length;
    logic [31:0] addr;
    header0 = recv_dw[0][0];
    header1 = recv_dw[0][1];
    header2 = recv_dw[0][2];
    length  = payload_dwords(header0);
    if (header0[28:24] == TYPE_CPL) begin
      tag = header2[15:8];
      if (header2[31:16] != ROOT_ID || !root_open[tag]) begin
        fail($sformatf("completion with tag 0x%0h at port 0 answers no request", tag));
      end else if (header1[15:13] != 3'b000) begin
        fail($sformatf("completion with tag 0x%0h has status %0d", tag, header1[15:13]));
        root_open[tag] = 1'b0;
      end else if (!root_read[tag]) begin
        if (length != 0) begin
          fail($sformatf("write completion with tag 0x%0h carries data", tag));
        end
        root_open[tag] = 1'b0;
        writes_completed++;
      end else if (root_port[tag] == 0) begin
        // Configuration read, of a bridge or of an endpoint
        if (length != 1 || recv_dw[0][3] !== root_value[tag]) begin
          fail($sformatf(
               "register read with tag 0x%0h returned %h, wanted %h",
               tag,
               recv_dw[0][3],
               root_value[tag]
               ));
        end
        root_open[tag] = 1'b0;
        reads_checked++;
      end else begin
        for (int unsigned i = 0; i < length; i++) begin
          if (root_got[tag] + i >= root_len[tag]) begin
            fail($sformatf("read with tag 0x%0h returned too much data", tag));
          end else if (recv_dw[0][3+i] !== root_copy[root_port[tag]][(root_index[tag]+
                                                                      root_got[tag]+i)%MEM_DW]) begin
            fail($sformatf(
                 "read with tag 0x%0h, dword %0d: got %h, wrote %h",
                 tag,
                 root_got[tag] + i,
                 recv_dw[0][3+i],
                 root_copy[root_port[tag]][(root_index[tag]+root_got[tag]+i)%MEM_DW]
                 ));
          end
        end
        root_got[tag] += length;
        if (root_got[tag] >= root_len[tag]) begin
          root_open[tag] = 1'b0;
          reads_checked++;
        end
      end
    end else if (header0[28:24] == TYPE_MEM && !header0[30]) begin
      addr = {header2[31:2], 2'b00};
      for (int unsigned i = 0; i < header0[9:0]; i++) begin
        payload[i] = host_memory(addr + 4 * i);
      end
      build_cpl(ROOT_ID, header1[31:16], header1[15:8], 4 * header0[9:0], addr[6:0], header0[9:0]);
      send(0);
    end else if (!(header0[28:24] == TYPE_MEM && header0[30])) begin
      fail("port 0 received a TLP kind the root does not take");
    end
  endtask

  task automatic endpoint_receive(input int unsigned port);
    logic [31:0] header0;
    logic [31:0] header1;
    logic [31:0] header2;
    logic [63:0] addr;
    int unsigned length;
    int unsigned header;
    int unsigned index;
    int unsigned done;
    int unsigned chunk;
    header0 = recv_dw[port][0];
    header1 = recv_dw[port][1];
    header2 = recv_dw[port][2];
    header = header0[29] ? 4 : 3;
    addr = header0[29] ? {header2, recv_dw[port][3][31:2], 2'b00} : {32'h0, header2[31:2], 2'b00};
    length = (header0[9:0] == 0) ? 1024 : header0[9:0];
    if (header0[28:24] == TYPE_MEM && header0[30]) begin
      for (int unsigned i = 0; i < length; i++) begin
        endpoint_mem[port][(addr[11:2]+i)%MEM_DW] = recv_dw[port][header+i];
      end
    end else if (header0[28:24] == TYPE_MEM) begin
      done = 0;
      while (done < length) begin
        chunk = (length - done > SPLIT_DW) ? SPLIT_DW : length - done;
        for (int unsigned i = 0; i < chunk; i++) begin
          payload[i] = endpoint_mem[port][(addr[11:2]+done+i)%MEM_DW];
        end
        build_cpl(endpoint_id(port), header1[31:16], header1[15:8], 4 * (length - done),
                  7'(addr[6:0] + 4 * done), chunk);
        send(port);
        done += chunk;
      end
    end else if (header0[28:24] == TYPE_CFG0) begin
      index = {header2[11:8], header2[7:2]};
      if (index >= NUM_REGS) begin
        fail("endpoint register outside the gate test");
      end else if (header0[30]) begin
        endpoint_cfg[port][index] = recv_dw[port][3];
        build_cpl(endpoint_id(port), header1[31:16], header1[15:8], 4, 7'd0, 0);
        send(port);
      end else begin
        payload[0] = endpoint_cfg[port][index];
        build_cpl(endpoint_id(port), header1[31:16], header1[15:8], 4, 7'd0, 1);
        send(port);
      end
    end else if (header0[28:24] == TYPE_CPL) begin
      if (!endpoint_open[port] || header2[31:16] != endpoint_id(
              port
          ) || header2[15:8] != endpoint_tag[port] || header1[15:13] != 3'b000) begin
        fail($sformatf("completion at port %0d answers no request", port));
      end else begin
        for (int unsigned i = 0; i < payload_dwords(header0); i++) begin
          if (recv_dw[port][3+i] !== host_memory(
                  endpoint_addr[port] + 4 * (endpoint_got[port] + i)
              )) begin
            fail($sformatf(
                 "endpoint %0d read, dword %0d: got %h, wanted %h",
                 port,
                 endpoint_got[port] + i,
                 recv_dw[port][3+i],
                 host_memory(
                     endpoint_addr[port] + 4 * (endpoint_got[port] + i)
                 )
                 ));
          end
        end
        endpoint_got[port] += payload_dwords(header0);
        if (endpoint_got[port] >= endpoint_len[port]) begin
          endpoint_open[port] = 1'b0;
          reads_checked++;
        end
      end
    end else begin
      fail($sformatf("port %0d received a TLP kind the endpoint does not take", port));
    end
  endtask

  // TLP CHECK
  // Earlier TLPs of the same source to the same port bound the order: nothing passes a
  // posted request, and completions keep their order.
  task automatic tlp_arrived(input int unsigned port);
    int unsigned found;
    logic same;
    int unsigned cls;
    found = MAX_EXPECT;
    for (int unsigned e = 0; e < expect_count && found == MAX_EXPECT; e++) begin
      if (expect_open[e] && expect_port[e] == port && expect_len[e] == recv_len[port]) begin
        same = 1'b1;
        for (int unsigned i = 0; i < recv_len[port]; i++) begin
          if (recv_dw[port][i] !== expect_dw[e][i]) begin
            same = 1'b0;
          end
        end
        if (same) begin
          found = e;
        end
      end
    end
    if (found == MAX_EXPECT) begin
      fail($sformatf(
           "unexpected TLP at port %0d: %h %h %h %h, %0d dwords",
           port,
           recv_dw[port][0],
           recv_dw[port][1],
           recv_dw[port][2],
           recv_dw[port][3],
           recv_len[port]
           ));
    end else begin
      cls = tlp_class(recv_dw[port][0]);
      for (int unsigned e = 0; e < found; e++) begin
        if (expect_open[e] && expect_port[e] == port &&
            expect_source[e] == expect_source[found] &&
            (tlp_class(
                expect_dw[e][0]
            ) == CLASS_P || cls == CLASS_CPL && tlp_class(
                expect_dw[e][0]
            ) == CLASS_CPL)) begin
          fail($sformatf(
               "TLP %h at port %0d passed the earlier %h of the same source",
               recv_dw[port][0],
               port,
               expect_dw[e][0]
               ));
        end
      end
      expect_open[found] = 1'b0;
      matched_count++;
      if (port == 0) begin
        root_receive();
      end else begin
        endpoint_receive(port);
      end
    end
  endtask

  // PORT SAMPLING
  // Icarus misjudges $isunknown of a concatenation of indexed array words, so the fields
  // are copied into plain vectors first.
  task automatic check_known(input int unsigned port);
    logic in_reset;
    logic [8:0] control;
    logic [6:0] framing;
    logic [31:0] word;
    logic [21:0] credit;
    in_reset = !rst_n || !link_up[0] || !link_up[port];
    known_samples++;
    control = {
      rx_ready[port],
      tx_valid[port],
      fc_out_valid[port],
      fc_init_ready[port],
      pm_req[port],
      pm_exit[port],
      hot_reset_out[port]
    };
    if ($isunknown(control)) begin
      fail($sformatf("unknown control output on port %0d", port));
    end
    if (tx_valid[port] === 1'b1) begin
      framing = {tx_sop[port], tx_eop[port], tx_dw_count[port], tx_poison[port]};
      if ($isunknown(framing)) begin
        fail($sformatf("unknown framing of a transmit beat on port %0d", port));
      end
      for (int unsigned i = 0; i < port_dwords(port); i++) begin
        word = tx_data[port][32*i+:32];
        if (i < tx_dw_count[port] && $isunknown(word)) begin
          fail($sformatf("unknown dword %0d of a transmit beat on port %0d", i, port));
        end
      end
    end
    credit = {fc_out_type[port], fc_out_hdr[port], fc_out_data[port]};
    if (fc_out_valid[port] === 1'b1 && $isunknown(credit)) begin
      fail($sformatf("unknown credit value on port %0d", port));
    end
    if (in_reset && (rx_ready[port] !== 1'b0 || tx_valid[port] !== 1'b0 ||
                     fc_out_valid[port] !== 1'b0)) begin
      fail($sformatf("port %0d offers a transfer while in reset", port));
    end
    if (pm_req[port] !== 2'd0 && !pm_reported[port]) begin
      pm_reported[port] = 1'b1;
      fail($sformatf("port %0d requests a power state with ASPM disabled", port));
    end
    // An upstream link down or hot reset state sends a hot reset below in the three cycles
    // after it, and nothing else of this test may.
    if (port != 0 && hot_reset_out[port] !== 1'b0 && up_reset_age > UP_RESET_REACH) begin
      fail($sformatf("port %0d drives hot reset", port));
    end
  endtask

  task automatic take_tx_beat(input int unsigned port);
    int unsigned count;
    int unsigned cls;
    int unsigned need;
    if (tx_sop[port] === 1'b1) begin
      if (recv_busy[port]) begin
        fail($sformatf("port %0d starts a TLP inside another", port));
      end
      recv_busy[port] = 1'b1;
      recv_len[port] = 0;
      cls = tlp_class(tx_data[port][31:0]);
      need = data_credits(tx_data[port][31:0]);
      if (partner_init_sent[port] <= cls) begin
        fail($sformatf("port %0d sends class %0d before its InitFC", port, cls));
      end else if (!credits_fit(
              partner_alloc_hdr[port][cls], partner_used_hdr[port][cls], 1, 8
          ) || !credits_fit(
              partner_alloc_data[port][cls], partner_used_data[port][cls], need, 12
          )) begin
        fail($sformatf("port %0d sends class %0d beyond the partner's credits", port, cls));
      end
      partner_used_hdr[port][cls] += 1;
      partner_used_data[port][cls] += need;
      tx_class[port] = cls;
      tx_data_credits[port] = need;
    end
    if (!recv_busy[port]) begin
      fail($sformatf("port %0d sends a beat outside a TLP", port));
    end else begin
      count = tx_dw_count[port];
      if (count == 0 || count > port_dwords(
              port
          ) || (tx_eop[port] !== 1'b1 && count != port_dwords(
              port
          ))) begin
        fail($sformatf("port %0d sends a beat of %0d dwords", port, count));
      end
      for (int unsigned i = 0; i < count && i < port_dwords(port); i++) begin
        if (recv_len[port] < MAX_DW) begin
          recv_dw[port][recv_len[port]] = tx_data[port][32*i+:32];
        end
        recv_len[port]++;
      end
      if (tx_eop[port] === 1'b1) begin
        recv_busy[port] = 1'b0;
        if (return_wr[port] - return_rd[port] < RETURN_DEPTH) begin
          return_class[port][return_wr[port]%RETURN_DEPTH] = tx_class[port];
          return_data[port][return_wr[port]%RETURN_DEPTH]  = tx_data_credits[port];
          return_due[port][return_wr[port]%RETURN_DEPTH]   = cycle + RETURN_DELAY;
          return_wr[port]++;
        end else begin
          fail("credit return queue full");
        end
        if (tx_poison[port] !== 1'b0) begin
          fail($sformatf("port %0d ends a TLP poisoned", port));
        end else if (recv_len[port] > MAX_DW || recv_len[port] != tlp_dwords(
                recv_dw[port][0]
            )) begin
          fail($sformatf(
               "port %0d sends %0d dwords for header %h", port, recv_len[port], recv_dw[port][0]));
        end else begin
          tlp_arrived(port);
        end
      end
    end
  endtask

  task automatic take_credit_value(input int unsigned port);
    int unsigned cls;
    cls = fc_out_type[port];
    if (cls >= NUM_CLASSES) begin
      fail($sformatf("port %0d sends a credit value of type %0d", port, cls));
    end else if (!port_open[port]) begin
      fail($sformatf("port %0d sends a credit value before fc_init_ready", port));
    end else if (switch_init_count[port] < NUM_CLASSES) begin
      if (cls != switch_init_count[port] || fc_out_hdr[port] != switch_hdr_credits(
              port, cls
          ) || fc_out_data[port] != switch_data_credits(
              port, cls
          )) begin
        fail($sformatf(
             "port %0d InitFC %0d is type %0d, %0d header and %0d data credits",
             port,
             switch_init_count[port],
             cls,
             fc_out_hdr[port],
             fc_out_data[port]
             ));
      end
      switch_init_hdr[port][cls]   = fc_out_hdr[port];
      switch_init_data[port][cls]  = fc_out_data[port];
      switch_alloc_hdr[port][cls]  = fc_out_hdr[port];
      switch_alloc_data[port][cls] = fc_out_data[port];
      switch_init_count[port]++;
      init_checks++;
    end else begin
      if (((fc_out_hdr[port] - switch_init_hdr[port][cls]) % 256) > (sent_hdr[port][cls] % 256) ||
          ((fc_out_data[port] - switch_init_data[port][cls]) % 4096) >
          (sent_data[port][cls] % 4096)) begin
        fail($sformatf("port %0d returns more class %0d credits than it received", port, cls));
      end
      switch_alloc_hdr[port][cls]  = fc_out_hdr[port];
      switch_alloc_data[port][cls] = fc_out_data[port];
    end
  endtask

  // Handshakes are read a quarter period before the rising edge, when every zero-delay path
  // has settled. Inputs change only at the falling edge.
  task automatic sample_ports();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_known(p);
      if (rx_valid[p] && rx_ready[p] === 1'b1) begin
        send_pos[p] += rx_dw_count[p];
        send_holding[p] = 1'b0;
        if (rx_eop[p]) begin
          send_rd[p]++;
          send_pos[p] = 0;
        end
      end else begin
        send_holding[p] = rx_valid[p];
      end
      if (fc_init_ready[p] === 1'b1) begin
        port_open[p] = 1'b1;
      end else if (port_open[p]) begin
        fail($sformatf("port %0d drops fc_init_ready", p));
        port_open[p] = 1'b0;
      end
      if (tx_ready[p] && tx_valid[p] === 1'b1) begin
        take_tx_beat(p);
      end
      if (fc_out_ready[p] && fc_out_valid[p] === 1'b1) begin
        take_credit_value(p);
      end
    end
    if (!link_up[0] || link_state[0] == LINK_HOT_RESET) begin
      up_reset_age = 0;
    end else if (up_reset_age <= UP_RESET_REACH) begin
      up_reset_age++;
    end
  endtask

  // PORT DRIVING
  task automatic drive_receive(input int unsigned port);
    int unsigned slot;
    int unsigned length;
    int unsigned count;
    int unsigned cls;
    int unsigned need;
    logic start;
    if (!send_holding[port]) begin
      rx_valid[port] = 1'b0;
      rx_sop[port] = 1'b0;
      rx_eop[port] = 1'b0;
      rx_dw_count[port] = '0;
      rx_data[port] = '0;
      slot = send_rd[port] % SEND_DEPTH;
      start = send_rd[port] != send_wr[port] && port_open[port] && links_on &&
          (cycle + 3 * port) % 7 != 3;
      if (start && send_pos[port] == 0) begin
        cls = tlp_class(send_dw[port][slot][0]);
        need = data_credits(send_dw[port][slot][0]);
        start = switch_init_count[port] == NUM_CLASSES &&
            credits_fit(switch_alloc_hdr[port][cls], sent_hdr[port][cls], 1, 8) &&
            credits_fit(switch_alloc_data[port][cls], sent_data[port][cls], need, 12);
        if (start) begin
          sent_hdr[port][cls] += 1;
          sent_data[port][cls] += need;
        end
      end
      if (start) begin
        length = send_len[port][slot];
        count  = length - send_pos[port];
        if (count > port_dwords(port)) begin
          count = port_dwords(port);
        end
        for (int unsigned i = 0; i < count; i++) begin
          rx_data[port][32*i+:32] = send_dw[port][slot][send_pos[port]+i];
        end
        rx_valid[port] = 1'b1;
        rx_sop[port] = send_pos[port] == 0;
        rx_eop[port] = send_pos[port] + count == length;
        rx_dw_count[port] = 4'(count);
      end
    end
  endtask

  task automatic drive_credits(input int unsigned port);
    int unsigned slot;
    int unsigned cls;
    fc_in_valid[port] = 1'b0;
    fc_in_init[port]  = 1'b0;
    if (port_open[port] && links_on) begin
      slot = return_rd[port] % RETURN_DEPTH;
      if (partner_init_sent[port] < NUM_CLASSES) begin
        cls = partner_init_sent[port];
        partner_alloc_hdr[port][cls] = partner_hdr_credits(cls);
        partner_alloc_data[port][cls] = partner_data_credits(cls);
        fc_in_valid[port] = 1'b1;
        fc_in_init[port] = 1'b1;
        fc_in_type[port] = 2'(cls);
        fc_in_hdr[port] = 8'(partner_hdr_credits(cls));
        fc_in_data[port] = 12'(partner_data_credits(cls));
        partner_init_sent[port]++;
      end else if (return_rd[port] != return_wr[port] && return_due[port][slot] <= cycle) begin
        cls = return_class[port][slot];
        partner_alloc_hdr[port][cls] += 1;
        partner_alloc_data[port][cls] += return_data[port][slot];
        fc_in_valid[port] = 1'b1;
        fc_in_type[port]  = 2'(cls);
        fc_in_hdr[port]   = 8'(partner_alloc_hdr[port][cls]);
        fc_in_data[port]  = 12'(partner_alloc_data[port][cls]);
        return_rd[port]++;
      end
    end
  endtask

  task automatic drive_ports();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      link_up[p] = links_on;
      link_state[p] = links_on ? LINK_L0 : LINK_DOWN;
      tx_ready[p] = links_on && (cycle + p) % 5 != 0;
      fc_out_ready[p] = 1'b1;
      drive_receive(p);
      drive_credits(p);
    end
  endtask

  initial begin : p_ports
    cycle = 0;
    links_on = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rx_valid[p] = 1'b0;
      rx_sop[p] = 1'b0;
      rx_eop[p] = 1'b0;
      rx_dw_count[p] = '0;
      rx_err[p] = 1'b0;
      rx_data[p] = '0;
      tx_ready[p] = 1'b0;
      fc_in_valid[p] = 1'b0;
      fc_in_init[p] = 1'b0;
      fc_in_type[p] = '0;
      fc_in_hdr[p] = '0;
      fc_in_data[p] = '0;
      fc_out_ready[p] = 1'b0;
      link_up[p] = 1'b0;
      link_state[p] = LINK_DOWN;
      pm_accept[p] = 1'b0;
      pm_refuse[p] = 1'b0;
      hot_reset[p] = 1'b0;
      port_open[p] = 1'b0;
      pm_reported[p] = 1'b0;
      send_wr[p] = 0;
      send_rd[p] = 0;
      send_pos[p] = 0;
      send_holding[p] = 1'b0;
      recv_len[p] = 0;
      recv_busy[p] = 1'b0;
      switch_init_count[p] = 0;
      partner_init_sent[p] = 0;
      return_wr[p] = 0;
      return_rd[p] = 0;
      endpoint_open[p] = 1'b0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        sent_hdr[p][c] = 0;
        sent_data[p][c] = 0;
        partner_used_hdr[p][c] = 0;
        partner_used_data[p][c] = 0;
      end
      for (int unsigned r = 0; r < NUM_REGS; r++) begin
        bridge_reg[p][r]   = 32'h0;
        endpoint_cfg[p][r] = 32'h0;
      end
    end
    forever begin
      @(negedge clk);
      cycle++;
      drive_ports();
      #(SETTLE);
      sample_ports();
    end
  end

  // TEST SEQUENCE
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic report_and_finish();
    if (!finished) begin
      finished = 1'b1;
      $display(
          "gate: %0d cycles, %0d of %0d expected TLPs seen, %0d of %0d reads checked, %0d of %0d writes completed",
          cycle, matched_count, expect_count, reads_checked, reads_planned, writes_completed,
          writes_planned);
      if (errors == 0 && steps_done == 4 && expect_count > 0 && matched_count == expect_count &&
          reads_planned > 0 && reads_checked == reads_planned && writes_planned > 0 &&
          writes_completed == writes_planned && init_checks == NUM_CLASSES * NUM_PORTS &&
          final_checks == 2 * NUM_CLASSES * NUM_PORTS && known_samples > 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors, %0d of 4 steps", errors, steps_done);
      end
      $finish;
    end
  endtask

  task automatic report_open();
    for (int unsigned e = 0; e < expect_count; e++) begin
      if (expect_open[e]) begin
        fail($sformatf(
             "missing TLP at port %0d from source %0d: %h %h %h",
             expect_port[e],
             expect_source[e],
             expect_dw[e][0],
             expect_dw[e][1],
             expect_dw[e][2]
             ));
      end
    end
  endtask

  function automatic logic quiet();
    logic busy;
    busy = matched_count != expect_count;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      busy = busy || send_rd[p] != send_wr[p] || recv_busy[p] || endpoint_open[p] ||
          return_rd[p] != return_wr[p];
    end
    for (int unsigned t = 0; t < 256; t++) begin
      busy = busy || root_open[t];
    end
    return !busy;
  endfunction

  task automatic wait_quiet(input string step);
    int unsigned waited;
    waited = 0;
    while (!quiet() && waited < STEP_CYCLES) begin
      next_cycle();
      waited++;
    end
    if (!quiet()) begin
      fail($sformatf("%s did not finish within %0d cycles", step, STEP_CYCLES));
      report_open();
      report_and_finish();
    end
    $display("gate: %s done at cycle %0d", step, cycle);
    steps_done++;
  endtask

  task automatic configure();
    logic [31:0] memory;
    logic [63:0] prefetch_limit;
    logic [15:0] bridge;
    memory = {WINDOW_BASE[31:20] + 12'(NUM_DSP + 1) - 12'd1, 4'h0, WINDOW_BASE[31:20], 4'h0};
    root_cfg_write(1'b0, {UP_BUS, 8'h00}, REG_BUS, {8'h00, 8'(2 * NUM_DSP + 2), INNER_BUS, UP_BUS});
    root_cfg_write(1'b0, {UP_BUS, 8'h00}, REG_MEMORY, memory);
    root_cfg_write(1'b0, {UP_BUS, 8'h00}, REG_COMMAND, 32'h0000_0006);
    for (int unsigned p = 1; p < NUM_PORTS; p++) begin
      bridge = {INNER_BUS, 5'(p - 1), 3'b000};
      memory = WINDOW_BASE + p * WINDOW_SIZE;
      root_cfg_write(1'b1, bridge, REG_BUS, {8'h00, 8'(2 * p + 2), 8'(2 * p + 1), INNER_BUS});
      root_cfg_write(1'b1, bridge, REG_MEMORY, {memory[31:20], 4'h0, memory[31:20], 4'h0});
      root_cfg_write(1'b1, bridge, REG_COMMAND, 32'h0000_0006);
    end
    bridge = {INNER_BUS, 5'(NUM_DSP - 1), 3'b000};
    prefetch_limit = PREFETCH_BASE + WINDOW_SIZE - 1;
    root_cfg_write(1'b1, bridge, REG_PREFETCH, {
                   prefetch_limit[31:20], 4'h0, PREFETCH_BASE[31:20], 4'h0});
    root_cfg_write(1'b1, bridge, REG_PREFETCH_BASE_UPPER, PREFETCH_BASE[63:32]);
    root_cfg_write(1'b1, bridge, REG_PREFETCH_LIMIT_UPPER, prefetch_limit[63:32]);

    // Read back through both request types
    root_cfg_read(1'b0, {UP_BUS, 8'h00}, REG_ID, VENDOR_DEVICE_ID);
    root_cfg_read(1'b0, {UP_BUS, 8'h00}, REG_BUS, {8'h00, 8'(2 * NUM_DSP + 2), INNER_BUS, UP_BUS});
    root_cfg_read(1'b1, {INNER_BUS, 8'h00}, REG_BUS, {8'h00, 8'd4, 8'd3, INNER_BUS});
    root_cfg_read(1'b1, bridge, REG_PREFETCH, {
                  prefetch_limit[31:20], 4'h1, PREFETCH_BASE[31:20], 4'h1});
  endtask

  // Each downstream port gets a write and its read-back, a Type 1 write and read of its
  // endpoint, and the last port a 64-bit write and read as well. Every endpoint writes
  // upstream, and port 1 also reads upstream.
  task automatic run_traffic();
    logic [63:0] addr;
    int unsigned length;
    for (int unsigned p = 1; p < NUM_PORTS; p++) begin
      addr = {32'h0, WINDOW_BASE + p * WINDOW_SIZE + 32'h100};
      case ((p - 1) % 4)
        0: length = 1;
        1: length = 8;
        2: length = 32;
        default: length = 5;
      endcase
      root_mem_write(p, addr, length, (p == 2) ? 14'h0c0c : 14'h0);
      root_mem_read(p, addr, length);
      root_cfg_write(1'b1, {8'(2 * p + 1), 8'h00}, REG_BAR0, 32'hf000_0000 | (p << 20));
      root_cfg_read(1'b1, {8'(2 * p + 1), 8'h00}, REG_BAR0, 32'hf000_0000 | (p << 20));
    end
    addr = PREFETCH_BASE + 64'h400;
    root_mem_write(NUM_DSP, addr, 12, 14'h0);
    root_mem_read(NUM_DSP, addr, 12);
    for (int unsigned p = 1; p < NUM_PORTS; p++) begin
      endpoint_write(p, HOST_BASE + p * 32'h100, 2 * p);
    end
    endpoint_read(1, HOST_BASE + 32'h800, 4);
  endtask

  task automatic check_credits();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (switch_alloc_hdr[p][c] != (switch_init_hdr[p][c] + sent_hdr[p][c]) % 256 ||
            switch_alloc_data[p][c] != (switch_init_data[p][c] + sent_data[p][c]) % 4096) begin
          fail($sformatf(
               "port %0d class %0d credits end at %0d and %0d, not %0d and %0d",
               p,
               c,
               switch_alloc_hdr[p][c],
               switch_alloc_data[p][c],
               (switch_init_hdr[p][c] + sent_hdr[p][c]) % 256,
               (switch_init_data[p][c] + sent_data[p][c]) % 4096
               ));
        end
        final_checks++;
        if (partner_alloc_hdr[p][c] != partner_hdr_credits(
                c
            ) + partner_used_hdr[p][c] || partner_alloc_data[p][c] != partner_data_credits(
                c
            ) + partner_used_data[p][c]) begin
          fail($sformatf("port %0d class %0d partner credits not all returned", p, c));
        end
        final_checks++;
      end
    end
  endtask

  initial begin : p_test
    errors = 0;
    finished = 1'b0;
    rst_n = 1'b0;
    up_reset_age = 0;
    captured_id = 16'h0000;
    next_tag = 8'h01;
    expect_count = 0;
    matched_count = 0;
    reads_planned = 0;
    reads_checked = 0;
    writes_planned = 0;
    writes_completed = 0;
    init_checks = 0;
    final_checks = 0;
    known_samples = 0;
    steps_done = 0;
    for (int unsigned t = 0; t < 256; t++) begin
      root_open[t] = 1'b0;
    end

    // Reset, then every link comes up in L0
    repeat (RESET_CYCLES) next_cycle();
    rst_n = 1'b1;
    repeat (LINK_CYCLE - RESET_CYCLES) next_cycle();
    links_on = 1'b1;
    begin : wait_open
      int unsigned waited;
      logic open;
      waited = 0;
      open   = 1'b0;
      while (!open && waited < OPEN_CYCLES) begin
        next_cycle();
        waited++;
        open = 1'b1;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          open = open && port_open[p] && switch_init_count[p] == NUM_CLASSES &&
              partner_init_sent[p] == NUM_CLASSES;
        end
      end
      if (!open) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          fail($sformatf(
               "port %0d: fc_init_ready %b, %0d InitFC values sent, %0d received",
               p,
               fc_init_ready[p],
               switch_init_count[p],
               partner_init_sent[p]
               ));
        end
        report_and_finish();
      end
    end
    $display("gate: every port open at cycle %0d", cycle);
    steps_done++;

    configure();
    wait_quiet("configuration");
    run_traffic();
    wait_quiet("traffic");
    repeat (IDLE_CYCLES) next_cycle();
    check_credits();
    steps_done++;
    report_and_finish();
  end

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail($sformatf("watchdog after %0d cycles", WATCHDOG_CYCLES));
    report_open();
    report_and_finish();
  end

endmodule
