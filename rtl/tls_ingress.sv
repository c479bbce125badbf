// Ingress header decode, checks and routing of one port.
module tls_ingress
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned PORT = 0,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input  logic                          clk_i,            // gated datapath clock of the port
    input  logic                          rst_ni,
    input  logic                          port_rst_i,
    input  logic                          in_valid_i,
    output logic                          in_ready_o,
    input  tls_beat_t                     in_beat_i,
    input  tls_route_t    [NUM_PORTS-1:0] route_i,
    input  logic          [NUM_PORTS-1:0] in_live_i,        // ports open when the word was taken
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output tls_ing_word_t                 out_word_o,
    output tls_desc_t                     out_desc_o,       // valid with the first word
    output logic          [NUM_PORTS-1:0] routed_o,         // per egress, word 0 that may go there
    output logic                          cfg_req_valid_o,
    output tls_cfg_req_t                  cfg_req_o,
    input  logic                          cfg_rsp_valid_i,
    input  tls_cfg_rsp_t                  cfg_rsp_i,
    output logic                          err_valid_o,
    output tls_err_t                      err_o,
    output logic                          busy_o,
    output logic                          complete_o        // a received last word not yet taken
);

  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned PIPE_DEPTH = SKID_DEPTH + 3;  // skid and three stages
  localparam int unsigned PIPE_CNT_W = $clog2(PIPE_DEPTH + 1);
  localparam int unsigned LEN_W = 11;  // dwords of one TLP, at most 1029
  localparam int unsigned NWORDS_W = 8;
  localparam int unsigned HDR_DW_W = 3;
  localparam int unsigned MPS_CMP_W = 13;  // programmed size in dwords, up to 4096
  localparam int unsigned MPS_DW = CFG.mps_bytes / 4;
  localparam int unsigned LOG_W = 128;
  localparam logic [LEN_W-1:0] PAGE_DW = LEN_W'(1024);
  localparam logic [NWORDS_W-1:0] NWORDS_MAX = '1;
  localparam logic [TLP_DCRED_W-1:0] DCRED_MAX = '1;
  localparam logic [UP_DWC_W-1:0] CPL_HDR_DW = UP_DWC_W'(3);
  localparam logic [UP_DWC_W-1:0] MSG_HDR_DW = UP_DWC_W'(4);
  localparam tls_mask_t PORT_MASK = tls_mask_t'({NUM_PORTS{1'b1}});
  localparam logic [NUM_PORTS-1:0] SELF_OR_UP = NUM_PORTS'(1) | (NUM_PORTS'(1) << PORT);

  // Stage 1 results
  typedef struct packed {
    logic [NWORDS_W-1:0] nwords;
    logic [UP_DWC_W-1:0] last_dwc;
    logic [RX_DCRED_W-1:0] dcred;
    logic over_mps;
    logic cross_4k;
    logic length_mismatch;  // known from word 0 alone
    logic req_bus_outside;
    logic bridge_id_hit;
    logic cfg_fence;
  } early_t;

  // Stage 2 results
  typedef struct packed {
    logic [NWORDS_W-1:0] nwords;
    logic [UP_DWC_W-1:0] last_dwc;
    logic [RX_DCRED_W-1:0] dcred;
    logic malformed;
    logic req_bus_outside;
    logic bridge_id_hit;
    logic cfg_fence;
  } decoded_t;

  // Configuration registers count bytes from bit 0, while a TLP dword carries its first byte on top.
  function automatic logic [31:0] byte_swap(logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  function automatic logic fmt_type_ok(logic [2:0] fmt_bits, logic [4:0] tlp_type);
    logic ok;
    case (tlp_type)
      TYPE_MEM: ok = 1'b1;
      TYPE_MEM_LOCKED: ok = !fmt_bits[1];
      TYPE_IO, TYPE_CFG0, TYPE_CFG1, TYPE_CPL, TYPE_CPL_LOCKED: ok = !fmt_bits[0];
      TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS: ok = fmt_bits[1];
      default: ok = (tlp_type[4:3] == TYPE_MSG_HI[2:1]) && fmt_bits[0] && (tlp_type[2:1] != 2'b11);
    endcase
    return ok && !fmt_bits[2];
  endfunction

  // Skid entry, with the ports open when the word was taken
  typedef struct packed {
    tls_beat_t beat;
    logic [NUM_PORTS-1:0] live;
  } skid_t;

  // PIPELINE CONTROL
  logic accept_en_q;  // low during and right after reset
  logic skid_full;
  logic skid_empty;
  logic skid_push;
  logic skid_pop;
  logic [SKID_CNT_W-1:0] skid_count;
  skid_t skid_in;
  skid_t skid_head;
  logic in_fire;
  logic src_valid;
  tls_beat_t src_beat;
  logic [NUM_PORTS-1:0] src_live;
  logic fence;
  logic s1_ready;
  logic s2_ready;
  logic s3_ready;
  logic s1_load;
  logic s2_load;
  logic s3_load;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic cfg_wait_q;
  logic out_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_en_q <= 1'b0;
    end else begin
      accept_en_q <= 1'b1;
    end
  end

  assign in_ready_o = accept_en_q && !skid_full && !port_rst_i;
  assign in_fire = in_valid_i && in_ready_o;

  // The skid takes a word only when stage 1 cannot, so an empty skid adds no latency.
  assign src_valid = !skid_empty || in_fire;
  assign src_beat = skid_empty ? in_beat_i : skid_head.beat;
  assign src_live = skid_empty ? in_live_i : skid_head.live;
  assign skid_push = in_fire && !(skid_empty && s1_load);
  assign skid_pop = s1_load && !skid_empty;
  assign skid_in.beat = in_beat_i;
  assign skid_in.live = in_live_i;

  tls_fifo #(
      .T    (skid_t),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (port_rst_i),
      .push_i     (skid_push),
      .push_data_i(skid_in),
      .full_o     (skid_full),
      .pop_i      (skid_pop),
      .pop_data_o (skid_head),
      .empty_o    (skid_empty),
      .count_o    (skid_count)
  );

  assign out_valid_o = s3_valid_q && !cfg_wait_q && !port_rst_i;
  assign out_fire = out_valid_o && out_ready_i;
  assign s3_ready = !s3_valid_q || out_fire;
  assign s2_ready = !s2_valid_q || s3_ready;
  assign s1_ready = !s1_valid_q || s2_ready;
  assign s1_load = src_valid && s1_ready && !fence && !port_rst_i;
  assign s2_load = s1_valid_q && s2_ready;
  assign s3_load = s2_valid_q && s3_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else if (port_rst_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      if (s1_ready) begin
        s1_valid_q <= s1_load;
      end
      if (s2_ready) begin
        s2_valid_q <= s1_valid_q;
      end
      if (s3_ready) begin
        s3_valid_q <= s2_valid_q;
      end
    end
  end

  assign busy_o = !skid_empty || s1_valid_q || s2_valid_q || s3_valid_q || cfg_wait_q;

  // COMPLETE TLPS
  logic [PIPE_CNT_W-1:0] complete_count_q;  // last words between the input and the buffer
  logic in_last;
  logic out_last;

  assign in_last  = in_fire && in_beat_i.eop;
  assign out_last = out_fire && out_word_o.eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_count_q <= '0;
    end else if (port_rst_i) begin
      complete_count_q <= '0;
    end else if (in_last && !out_last) begin
      complete_count_q <= complete_count_q + 1'b1;
    end else if (!in_last && out_last) begin
      complete_count_q <= complete_count_q - 1'b1;
    end
  end

  assign complete_o = complete_count_q != '0;

  // STAGE 1 LENGTHS AND BUS CHECKS
  /* verilator lint_off UNUSEDSIGNAL */ tls_hdr_dw0_t src_dw0;  /* verilator lint_on UNUSEDSIGNAL */  // header view
  /* verilator lint_off UNUSEDSIGNAL */ tls_req_dw1_t src_dw1;  /* verilator lint_on UNUSEDSIGNAL */  // header view
  logic [31:0] src_dw2;
  /* verilator lint_off UNUSEDSIGNAL */ logic [31:0] src_dw3;  /* verilator lint_on UNUSEDSIGNAL */  // address bits 1:0 are reserved
  logic [63:0] src_addr;
  logic src_has_data;
  logic [LEN_W-1:0] src_len_dw;
  logic [HDR_DW_W-1:0] src_hdr_dw;  // header and digest dwords
  logic [LEN_W-1:0] src_total_dw;
  logic [MPS_CMP_W-1:0] mps_programmed_dw;
  tls_id_t src_target_id;
  early_t early_d;
  early_t s1_early_q;
  tls_beat_t s1_beat_q;

  assign src_dw0 = src_beat.data[31:0];
  assign src_dw1 = src_beat.data[63:32];
  assign src_dw2 = src_beat.data[95:64];
  assign src_dw3 = src_beat.data[127:96];
  assign src_has_data = src_dw0.fmt[1];
  assign src_addr = src_dw0.fmt[0] ? {src_dw2, src_dw3[31:2], 2'b00} :
      {32'h0, src_dw2[31:2], 2'b00};
  assign src_len_dw = (src_dw0.length == '0) ? PAGE_DW : LEN_W'(src_dw0.length);
  assign src_hdr_dw = HDR_DW_W'(3) + HDR_DW_W'(src_dw0.fmt[0]) + HDR_DW_W'(src_dw0.td);
  assign src_total_dw = (src_has_data ? src_len_dw : '0) + LEN_W'(src_hdr_dw);
  assign mps_programmed_dw = MPS_CMP_W'(32) << route_i[PORT].mps_code;
  assign src_target_id = src_dw2[31:16];

  always_comb begin
    early_d.nwords = src_total_dw[LEN_W-1:3] + NWORDS_W'(src_total_dw[2:0] != 3'd0);
    early_d.last_dwc = {src_total_dw[2:0] == 3'd0, src_total_dw[2:0]};
    early_d.dcred = src_has_data ? RX_DCRED_W'((src_len_dw + LEN_W'(3)) >> 2) : '0;
    early_d.over_mps = src_has_data && ((32'(src_len_dw) > MPS_DW) ||
                                        (MPS_CMP_W'(src_len_dw) > mps_programmed_dw));
    early_d.cross_4k = ({1'b0, src_addr[11:2]} + src_len_dw) > PAGE_DW;
    if (src_beat.eop) begin
      early_d.length_mismatch = (src_total_dw != LEN_W'(src_beat.dw_count));
    end else begin
      early_d.length_mismatch = (src_total_dw <= LEN_W'(WORD_DW));
    end
    early_d.req_bus_outside = (src_dw1.requester_id[15:8] < route_i[PORT].sec_bus) ||
        (src_dw1.requester_id[15:8] > route_i[PORT].sub_bus);
    early_d.bridge_id_hit =
        (src_target_id == {route_i[0].pri_bus, route_i[0].dev_num, 3'b000}) ||
        ((src_target_id[15:8] == route_i[0].sec_bus) &&
         (32'(src_target_id[7:3]) < CFG.num_dsp) && (src_target_id[2:0] == 3'b000));
    // Words behind a configuration request wait, because its write may change the routing.
    early_d.cfg_fence = (PORT == 0) && src_beat.sop && !src_dw0.fmt[2] &&
        ((src_dw0.tlp_type == TYPE_CFG0) || (src_dw0.tlp_type == TYPE_CFG1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_early_q <= '0;
    end else if (s1_load) begin
      s1_early_q <= early_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_load) begin
      s1_beat_q <= src_beat;
    end
  end

  // STAGE 2 MALFORMED CHECKS
  /* verilator lint_off UNUSEDSIGNAL */ tls_hdr_dw0_t s1_dw0;  /* verilator lint_on UNUSEDSIGNAL */  // header view
  /* verilator lint_off UNUSEDSIGNAL */ tls_req_dw1_t s1_dw1;  /* verilator lint_on UNUSEDSIGNAL */  // header view
  logic s1_mem_request;
  logic s1_io_cfg;
  logic s1_length_one;
  logic s1_be_bad;
  logic s1_io_cfg_bad;
  decoded_t decoded_d;
  decoded_t s2_decoded_q;
  tls_beat_t s2_beat_q;

  assign s1_dw0 = s1_beat_q.data[31:0];
  assign s1_dw1 = s1_beat_q.data[63:32];
  assign s1_mem_request = (s1_dw0.tlp_type == TYPE_MEM) || (s1_dw0.tlp_type == TYPE_MEM_LOCKED);
  assign s1_io_cfg = (s1_dw0.tlp_type == TYPE_IO) || (s1_dw0.tlp_type == TYPE_CFG0) ||
      (s1_dw0.tlp_type == TYPE_CFG1);
  assign s1_length_one = (s1_dw0.length == 10'd1);
  assign s1_be_bad = s1_length_one ? (s1_dw1.last_be != '0) :
      ((s1_dw1.first_be == '0) || (s1_dw1.last_be == '0));
  assign s1_io_cfg_bad = !s1_length_one || (s1_dw0.tc != '0) || (s1_dw1.last_be != '0) ||
      s1_dw0.ido || s1_dw0.ro || s1_dw0.ns;

  always_comb begin
    decoded_d.nwords = s1_early_q.nwords;
    decoded_d.last_dwc = s1_early_q.last_dwc;
    decoded_d.dcred = s1_early_q.dcred;
    decoded_d.malformed = !fmt_type_ok(s1_dw0.fmt, s1_dw0.tlp_type) || s1_early_q.over_mps ||
        s1_early_q.length_mismatch || (s1_mem_request && (s1_early_q.cross_4k || s1_be_bad)) ||
        (s1_io_cfg && s1_io_cfg_bad);
    decoded_d.req_bus_outside = s1_early_q.req_bus_outside;
    decoded_d.bridge_id_hit = s1_early_q.bridge_id_hit;
    decoded_d.cfg_fence = s1_early_q.cfg_fence;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_decoded_q <= '0;
    end else if (s2_load) begin
      s2_decoded_q <= decoded_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      s2_beat_q <= s1_beat_q;
    end
  end

  assign fence = (s1_valid_q && s1_early_q.cfg_fence) || (s2_valid_q && s2_decoded_q.cfg_fence) ||
      cfg_wait_q;

  // WINDOW AND BUS COMPARES
  logic [NUM_PORTS-1:0] mem_hit;
  logic [NUM_PORTS-1:0] io_hit;
  logic [NUM_PORTS-1:0] bus_range_hit;
  logic [NUM_PORTS-1:0] bus_sec_hit;

  tls_ingress_match #(
      .CFG(CFG)
  ) u_match (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage1_load_i  (s1_load),
      .stage2_load_i  (s2_load),
      .addr_i         (src_addr),
      .bus_i          (src_dw2[31:24]),
      .route_i        (route_i),
      .mem_hit_o      (mem_hit),
      .io_hit_o       (io_hit),
      .bus_range_hit_o(bus_range_hit),
      .bus_sec_hit_o  (bus_sec_hit)
  );

  // OPEN PORTS AT THE TAKE
  // Routing reads port liveness as it was when word 0 was taken, not when the word reaches
  // stage 3. A word 0 can wait in the pipeline behind a TLP that has no room in the buffer for
  // as long as the buffer stays full, and a port that was reset meanwhile must still see it
  // as routed before its reset, so that its drain drops it.
  logic [NUM_PORTS-1:0] s1_live_q;
  logic [NUM_PORTS-1:0] s2_live_q;
  logic in_first;
  logic route_first;
  logic [NUM_PORTS-1:0][PIPE_CNT_W-1:0] unrouted_q;  // word 0s before stage 3, per open port
  logic [NUM_PORTS-1:0] unrouted_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_live_q <= '0;
      s2_live_q <= '0;
    end else begin
      if (s1_load) begin
        s1_live_q <= src_live;
      end
      if (s2_load) begin
        s2_live_q <= s1_live_q;
      end
    end
  end

  assign in_first = in_fire && in_beat_i.sop;
  assign route_first = s3_load && s2_beat_q.sop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unrouted_q <= '0;
    end else if (port_rst_i) begin
      unrouted_q <= '0;
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        if ((in_first && in_live_i[e]) && !(route_first && s2_live_q[e])) begin
          unrouted_q[e] <= unrouted_q[e] + 1'b1;
        end else if (!(in_first && in_live_i[e]) && (route_first && s2_live_q[e])) begin
          unrouted_q[e] <= unrouted_q[e] - 1'b1;
        end
      end
    end
  end

  // A reset of this port clears its own pipeline, so its own bit needs no count.
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_unrouted
    assign unrouted_any[e] = (e != PORT) && (unrouted_q[e] != '0);
  end

  // STAGE 3 ROUTING
  tls_hdr_dw0_t s2_dw0;
  tls_req_dw1_t s2_dw1;
  tls_cfg_dw2_t s2_dw2;
  tls_class_e rx_cls;
  tls_action_e action;
  tls_mask_t egress_mask;
  tls_err_e route_err;
  tls_cpl_status_e cpl_status;
  logic cfg_access;
  tls_port_t cfg_func;
  logic convert;

  assign s2_dw0 = s2_beat_q.data[31:0];
  assign s2_dw1 = s2_beat_q.data[63:32];
  assign s2_dw2 = s2_beat_q.data[95:64];

  tls_ingress_route #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_route (
      .dw0_i            (s2_dw0),
      .dw1_i            (s2_dw1),
      .dw2_i            (s2_dw2),
      .malformed_i      (s2_decoded_q.malformed),
      .req_bus_outside_i(s2_decoded_q.req_bus_outside),
      .bridge_id_hit_i  (s2_decoded_q.bridge_id_hit),
      .mem_hit_i        (mem_hit),
      .io_hit_i         (io_hit),
      .bus_range_hit_i  (bus_range_hit),
      .bus_sec_hit_i    (bus_sec_hit),
      .route_i          (route_i),
      .port_live_i      (s2_live_q),
      .rx_cls_o         (rx_cls),
      .action_o         (action),
      .egress_mask_o    (egress_mask),
      .err_o            (route_err),
      .cpl_status_o     (cpl_status),
      .cfg_access_o     (cfg_access),
      .cfg_func_o       (cfg_func),
      .convert_o        (convert)
  );

  // DESCRIPTOR
  tls_desc_t desc_d;
  logic s2_is_msg;

  assign s2_is_msg = (s2_dw0.tlp_type[4:3] == TYPE_MSG_HI[2:1]);

  always_comb begin
    desc_d = '0;
    desc_d.egress_mask = egress_mask;
    desc_d.rx_cls = rx_cls;
    desc_d.rx_dcred = s2_decoded_q.dcred;
    desc_d.err = route_err;
    desc_d.info.action = action;
    desc_d.info.ro = s2_dw0.ro;
    desc_d.info.ido = s2_dw0.ido;
    desc_d.info.ido_id = s2_dw1.requester_id;
    desc_d.info.cpl_status = cpl_status;
    desc_d.info.msg_code = s2_is_msg ? {s2_dw1.last_be, s2_dw1.first_be} : '0;
    desc_d.info.locked = (s2_dw0.tlp_type == TYPE_MEM_LOCKED) && (action == ACT_FORWARD);
    desc_d.info.unlock = s2_is_msg && (s2_dw0.tlp_type[2:0] == MSG_ROUTE_BCAST) &&
        ({s2_dw1.last_be, s2_dw1.first_be} == MSG_UNLOCK);
    desc_d.info.turn_off = s2_is_msg && (s2_dw0.tlp_type[2:0] == MSG_ROUTE_BCAST) &&
        ({s2_dw1.last_be, s2_dw1.first_be} == MSG_PME_TURN_OFF) &&
        ((action == ACT_FORWARD) || ((action == ACT_DROP) && (route_err == ERR_NONE)));
    desc_d.info.marker = 1'b0;
    unique case (action)
      ACT_CPL_GEN: begin
        desc_d.info.cls = CLS_CPL;
        desc_d.info.nwords = tls_widx_t'(1);
        if (cfg_access && !s2_dw0.fmt[1]) begin
          desc_d.info.last_dwc = CPL_HDR_DW + UP_DWC_W'(1);
          desc_d.info.dcred = TLP_DCRED_W'(1);
        end else begin
          desc_d.info.last_dwc = CPL_HDR_DW;
          desc_d.info.dcred = '0;
        end
      end
      ACT_CONSUME: begin
        desc_d.info.cls = CLS_P;
        desc_d.info.nwords = tls_widx_t'(1);
        desc_d.info.last_dwc = MSG_HDR_DW;
        desc_d.info.dcred = '0;
      end
      default: begin
        desc_d.info.cls = rx_cls;
        // Only a malformed TLP, which is dropped, has more credits than the field holds.
        if (s2_decoded_q.dcred > RX_DCRED_W'(DCRED_MAX)) begin
          desc_d.info.dcred = DCRED_MAX;
        end else begin
          desc_d.info.dcred = TLP_DCRED_W'(s2_decoded_q.dcred);
        end
        desc_d.info.last_dwc = s2_decoded_q.last_dwc;
        if (s2_decoded_q.nwords > NWORDS_W'({WIDX_W{1'b1}})) begin
          desc_d.info.nwords = '1;
        end else begin
          desc_d.info.nwords = tls_widx_t'(s2_decoded_q.nwords);
        end
      end
    endcase
  end

  // LENGTH CHECK AND ERROR LOG
  logic [NWORDS_W-1:0] tlp_count_q;  // words of the open TLP that reached stage 3
  logic [NWORDS_W-1:0] tlp_nwords_q;
  logic [UP_DWC_W-1:0] tlp_last_dwc_q;
  tls_err_e tlp_err_q;
  logic [LOG_W-1:0] hdr_log_q;
  logic [NWORDS_W-1:0] word_count;
  logic [NWORDS_W-1:0] expect_nwords;
  logic [UP_DWC_W-1:0] expect_last_dwc;
  tls_err_e word_err;
  logic length_mismatch;
  logic word_fail;
  logic word_rx_err;
  logic log_fire_d;
  tls_err_e log_code_d;

  always_comb begin
    if (s2_beat_q.sop) begin
      word_count = NWORDS_W'(1);
      expect_nwords = s2_decoded_q.nwords;
      expect_last_dwc = s2_decoded_q.last_dwc;
      word_err = route_err;
    end else begin
      word_count = (tlp_count_q == NWORDS_MAX) ? NWORDS_MAX : tlp_count_q + NWORDS_W'(1);
      expect_nwords = tlp_nwords_q;
      expect_last_dwc = tlp_last_dwc_q;
      word_err = tlp_err_q;
    end
    length_mismatch = (word_count != expect_nwords) || (s2_beat_q.dw_count != expect_last_dwc);
    word_rx_err = s2_beat_q.eop && s2_beat_q.err;
    word_fail = s2_beat_q.eop && (s2_beat_q.err || length_mismatch);
    log_fire_d = s2_beat_q.eop && !s2_beat_q.err && (length_mismatch || (word_err != ERR_NONE));
    log_code_d = length_mismatch ? ERR_MALFORMED : word_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlp_count_q <= '0;
      tlp_nwords_q <= '0;
      tlp_last_dwc_q <= '0;
      tlp_err_q <= ERR_NONE;
    end else if (s3_load) begin
      tlp_count_q <= word_count;
      tlp_nwords_q <= expect_nwords;
      tlp_last_dwc_q <= expect_last_dwc;
      tlp_err_q <= word_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_load && s2_beat_q.sop) begin
      hdr_log_q <= s2_beat_q.data[LOG_W-1:0];
    end
  end

  // STAGE 3 REGISTERS
  logic s3_sop_q;
  logic s3_eop_q;
  logic s3_fail_q;
  logic s3_rx_err_q;
  tls_word_t s3_data_q;
  tls_desc_t s3_desc_q;
  logic s3_log_fire_q;
  tls_err_e s3_log_code_q;
  logic cfg_read_q;
  logic cfg_req_valid_q;
  tls_cfg_req_t cfg_req_q;
  logic cfg_issue;
  tls_word_t s3_data_d;

  assign cfg_issue = s3_load && s2_beat_q.sop && cfg_access && !s2_beat_q.err;

  always_comb begin
    s3_data_d = s2_beat_q.data;
    if (s2_beat_q.sop && convert) begin
      s3_data_d[24] = 1'b0;  // Type bit 0 turns CfgRd1 and CfgWr1 into Type 0
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_sop_q <= 1'b0;
      s3_eop_q <= 1'b0;
      s3_fail_q <= 1'b0;
      s3_rx_err_q <= 1'b0;
      s3_desc_q <= '0;
      s3_log_fire_q <= 1'b0;
      s3_log_code_q <= ERR_NONE;
    end else if (s3_load) begin
      s3_sop_q <= s2_beat_q.sop;
      s3_eop_q <= s2_beat_q.eop;
      s3_fail_q <= word_fail;
      s3_rx_err_q <= word_rx_err;
      s3_desc_q <= desc_d;
      s3_log_fire_q <= log_fire_d;
      s3_log_code_q <= log_code_d;
    end
  end

  // The read data of a configuration access replaces dword 3 of the held word 0.
  always_ff @(posedge clk_i) begin
    if (s3_load) begin
      s3_data_q <= s3_data_d;
    end else if (cfg_rsp_valid_i && cfg_wait_q && cfg_read_q) begin
      s3_data_q[127:96] <= byte_swap(cfg_rsp_i.rdata);
    end
  end

  // CONFIGURATION ACCESS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_wait_q <= 1'b0;
      cfg_read_q <= 1'b0;
      cfg_req_valid_q <= 1'b0;
      cfg_req_q <= '0;
    end else if (port_rst_i) begin
      cfg_wait_q <= 1'b0;
      cfg_read_q <= 1'b0;
      cfg_req_valid_q <= 1'b0;
    end else begin
      cfg_req_valid_q <= cfg_issue;
      if (cfg_issue) begin
        cfg_wait_q <= 1'b1;
        cfg_read_q <= !s2_dw0.fmt[1];
        cfg_req_q.write <= s2_dw0.fmt[1];
        cfg_req_q.type0 <= (s2_dw0.tlp_type == TYPE_CFG0);
        cfg_req_q.func <= cfg_func;
        cfg_req_q.target_id <= s2_dw2[31:16];
        cfg_req_q.reg_num <= {s2_dw2.ext_reg, s2_dw2.reg_num};
        cfg_req_q.be <= s2_dw1.first_be;
        cfg_req_q.wdata <= byte_swap(s2_beat_q.data[127:96]);
      end else if (cfg_rsp_valid_i) begin
        cfg_wait_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign out_word_o.sop = s3_sop_q;
  assign out_word_o.eop = s3_eop_q;
  assign out_word_o.fail = s3_fail_q;
  assign out_word_o.rx_err = s3_rx_err_q;
  assign out_word_o.data = s3_data_q;
  assign out_desc_o = s3_desc_q;
  assign routed_o = ((s3_valid_q && s3_sop_q) ? s3_desc_q.egress_mask[NUM_PORTS-1:0] : '0) |
      unrouted_any;
  assign cfg_req_valid_o = cfg_req_valid_q;
  assign cfg_req_o = cfg_req_q;
  assign err_valid_o = out_fire && s3_eop_q && s3_log_fire_q;
  assign err_o.code = s3_log_code_q;
  assign err_o.hdr_log = hdr_log_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset on purpose
  logic in_open_q;
  logic out_open_q;
  logic in_wait_q;  // a beat offered and not taken
  logic in_gone_q;  // an offered beat was withdrawn since the last reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q  <= 1'b0;
      out_open_q <= 1'b0;
      in_wait_q  <= 1'b0;
      in_gone_q  <= 1'b0;
    end else if (port_rst_i) begin
      in_open_q  <= 1'b0;
      out_open_q <= 1'b0;
      in_wait_q  <= 1'b0;
      in_gone_q  <= 1'b0;
    end else begin
      if (in_fire) begin
        in_open_q <= !in_beat_i.eop;
      end
      if (out_fire) begin
        out_open_q <= !out_word_o.eop;
      end
      in_wait_q <= in_valid_i && !in_ready_o;
      if (in_wait_q && !in_valid_i) begin
        in_gone_q <= 1'b1;
      end
    end
  end

  // The port closes in the cycle its reset condition appears, before this unit is reset, and
  // takes an offered beat away. That is the only withdrawal, and the port stays closed until
  // the reset.
  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      in_valid_i && !in_ready_o |=> !in_valid_i || $stable(
      in_beat_i
  ))
  else $error("tls_ingress: input beat changed before it was taken");

  a_in_closed_after_withdrawal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i) in_gone_q |-> !in_valid_i)
  else $error("tls_ingress: input beat offered after a withdrawal without a reset");

  a_in_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      in_fire |-> in_beat_i.sop == !in_open_q)
  else $error("tls_ingress: input sop out of frame");

  a_in_dw_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      in_fire |-> (in_beat_i.eop ? (in_beat_i.dw_count != '0 &&
      32'(in_beat_i.dw_count) <= WORD_DW) : (32'(in_beat_i.dw_count) == WORD_DW)))
  else $error("tls_ingress: dword count %0d out of range", in_beat_i.dw_count);

  a_no_accept_in_reset :
  assert property (@(posedge clk_i) port_rst_i |-> !in_ready_o)
  else $error("tls_ingress: input ready during port reset");

  a_skid_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(skid_count) <= SKID_DEPTH);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_word_o
  ) && $stable(
      out_desc_o
  ))
  else $error("tls_ingress: output word changed before it was taken");

  a_out_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      out_valid_o |-> out_word_o.sop == !out_open_q)
  else $error("tls_ingress: output sop out of frame");

  a_fail_on_eop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && (out_word_o.fail || out_word_o.rx_err) |-> out_word_o.eop)
  else $error("tls_ingress: fail flag before the last word");

  a_rx_err_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_word_o.rx_err |-> out_word_o.fail);

  a_err_on_last_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o |-> out_fire && out_word_o.eop && !out_word_o.rx_err);

  a_mask_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_word_o.sop |-> (out_desc_o.egress_mask & ~PORT_MASK) == '0)
  else $error("tls_ingress: egress mask beyond the ports of the build");

  a_route_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_load && s2_beat_q.sop |->
      (desc_d.egress_mask[NUM_PORTS-1:0] & ~s2_live_q & ~SELF_OR_UP) == '0)
  else $error("tls_ingress: word 0 routed to a downstream port not open at its take");

  a_unrouted_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      route_first |-> (unrouted_any | ~s2_live_q | SELF_OR_UP) == '1)
  else $error("tls_ingress: word 0 routed with no count left for an open port");

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_unrouted_check
    a_unrouted_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(unrouted_q[e]) <= PIPE_DEPTH - 1)
    else $error("tls_ingress: more word 0s counted for port %0d than fit before stage 3", e);
  end

  a_consume_upstream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_word_o.sop && out_desc_o.info.action == ACT_CONSUME |->
      out_desc_o.egress_mask == tls_mask_t'(1))
  else $error("tls_ingress: consumed message not sent to the upstream egress");

  a_cfg_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_req_valid_o |=> !cfg_req_valid_o)
  else $error("tls_ingress: configuration request longer than one cycle");

  if (PORT != 0) begin : g_assert_downstream
    a_no_cfg_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !cfg_req_valid_o)
    else $error("tls_ingress: configuration request from a downstream port");
  end else begin : g_assert_upstream
    a_no_consume_upstream :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(out_valid_o && out_word_o.sop && out_desc_o.info.action == ACT_CONSUME))
    else $error("tls_ingress: message consumed at the upstream port");
  end

  a_cfg_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rsp_valid_i |-> cfg_wait_q)
  else $error("tls_ingress: configuration answer without a request");

  a_cfg_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_wait_q |-> !s1_valid_q && !s2_valid_q)
  else $error("tls_ingress: word decoded behind a pending configuration write");

  a_cfg_issue_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_issue |-> s2_decoded_q.cfg_fence)
  else $error("tls_ingress: configuration access for a word that raised no fence");

  a_complete_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(complete_count_q) <= PIPE_DEPTH)
  else $error("tls_ingress: more last words counted than the pipeline holds");

  a_complete_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_word_o.eop |-> complete_o)
  else $error("tls_ingress: last word offered with none counted");

  a_busy_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire |=> busy_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
