// Routing decision for word 0 of a TLP from its header and the registered compares.
module tls_ingress_route
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned PORT = 0,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    /* verilator lint_off UNUSEDSIGNAL */ input tls_hdr_dw0_t dw0_i,  /* verilator lint_on UNUSEDSIGNAL */  // tag, TH and length are not routed on
    /* verilator lint_off UNUSEDSIGNAL */ input tls_req_dw1_t dw1_i,  /* verilator lint_on UNUSEDSIGNAL */  // message code only
    /* verilator lint_off UNUSEDSIGNAL */ input tls_cfg_dw2_t dw2_i,  /* verilator lint_on UNUSEDSIGNAL */  // device and function only
    input logic malformed_i,
    input logic req_bus_outside_i,  // requester bus outside the own bridge
    input logic bridge_id_hit_i,  // target ID is a bridge of the switch
    input logic [NUM_PORTS-1:0] mem_hit_i,
    input logic [NUM_PORTS-1:0] io_hit_i,
    input logic [NUM_PORTS-1:0] bus_range_hit_i,
    input logic [NUM_PORTS-1:0] bus_sec_hit_i,
    /* verilator lint_off UNUSEDSIGNAL */ input tls_route_t [NUM_PORTS-1:0] route_i,  /* verilator lint_on UNUSEDSIGNAL */  // enables only, windows are compared earlier
    input logic [NUM_PORTS-1:0] port_live_i,
    output tls_class_e rx_cls_o,
    output tls_action_e action_o,
    output tls_mask_t egress_mask_o,
    output tls_err_e err_o,
    output tls_cpl_status_e cpl_status_o,
    output logic cfg_access_o,  // configuration request to the switch
    output tls_port_t cfg_func_o,
    output logic convert_o  // Type 1 to Type 0 in word 0
);

  localparam logic [NUM_PORTS-1:0] SELF = NUM_PORTS'(1) << PORT;
  localparam logic [NUM_PORTS-1:0] UP = NUM_PORTS'(1);
  localparam logic [NUM_PORTS-1:0] DOWN = ~UP;

  function automatic logic [NUM_PORTS-1:0] lowest(logic [NUM_PORTS-1:0] ports);
    return ports & (~ports + NUM_PORTS'(1));
  endfunction

  // TYPE DECODE
  logic has_data;
  logic is_mem;
  logic is_mem_locked;
  logic is_io;
  logic is_cfg0;
  logic is_cfg1;
  logic is_cpl;
  logic is_atomic;
  logic is_msg;
  logic is_err_msg;
  tls_msg_route_e msg_route;
  logic [7:0] msg_code;

  assign has_data = dw0_i.fmt[1];
  assign is_mem = (dw0_i.tlp_type == TYPE_MEM);
  assign is_mem_locked = (dw0_i.tlp_type == TYPE_MEM_LOCKED);
  assign is_io = (dw0_i.tlp_type == TYPE_IO);
  assign is_cfg0 = (dw0_i.tlp_type == TYPE_CFG0);
  assign is_cfg1 = (dw0_i.tlp_type == TYPE_CFG1);
  assign is_cpl = (dw0_i.tlp_type == TYPE_CPL) || (dw0_i.tlp_type == TYPE_CPL_LOCKED);
  assign is_atomic = (dw0_i.tlp_type == TYPE_FETCH_ADD) || (dw0_i.tlp_type == TYPE_SWAP) ||
      (dw0_i.tlp_type == TYPE_CAS);
  assign is_msg = (dw0_i.tlp_type[4:3] == TYPE_MSG_HI[2:1]);
  assign msg_route = tls_msg_route_e'(dw0_i.tlp_type[2:0]);
  assign msg_code = {dw1_i.last_be, dw1_i.first_be};
  assign is_err_msg = (msg_code == MSG_ERR_COR) || (msg_code == MSG_ERR_NONFATAL) ||
      (msg_code == MSG_ERR_FATAL);

  // Completions and messages have fixed classes, other types with data are taken as posted.
  always_comb begin
    if (is_cpl) begin
      rx_cls_o = CLS_CPL;
    end else if (is_msg || (has_data && !is_io && !is_cfg0 && !is_cfg1 && !is_atomic)) begin
      rx_cls_o = CLS_P;
    end else begin
      rx_cls_o = CLS_NP;
    end
  end

  // ADDRESS ROUTING
  logic addr_routed;
  logic addr_request;  // memory, I/O and AtomicOp requests, not messages
  logic [NUM_PORTS-1:0] addr_hit;
  logic [NUM_PORTS-1:0] addr_en;
  logic [NUM_PORTS-1:0] addr_claim;
  logic [NUM_PORTS-1:0] addr_peer;
  logic [NUM_PORTS-1:0] addr_target;
  logic addr_unsupported;
  logic [NUM_PORTS-1:0] d3hot;

  assign addr_request = is_mem || is_mem_locked || is_io || is_atomic;
  assign addr_routed = addr_request || (is_msg && (msg_route == MSG_ROUTE_ADDR));
  assign addr_hit = is_io ? io_hit_i : mem_hit_i;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      addr_en[p] = is_io ? route_i[p].io_en : route_i[p].mem_en;
      d3hot[p]   = route_i[p].d3hot;
    end
  end

  assign addr_claim = addr_hit & addr_en & DOWN;
  assign addr_peer  = addr_hit & DOWN & ~SELF;

  always_comb begin
    addr_target = '0;
    addr_unsupported = 1'b0;
    if (PORT == 0) begin
      addr_target = lowest(addr_claim);
      addr_unsupported = !addr_en[0] || (addr_claim == '0);
    end else if (!route_i[PORT].bus_master || is_mem_locked) begin
      addr_unsupported = 1'b1;
    end else if (addr_peer != '0) begin
      addr_target = route_i[PORT].acs_req_redirect ? UP : lowest(addr_claim & ~SELF);
      addr_unsupported = route_i[PORT].acs_req_redirect ? !route_i[0].bus_master :
          ((addr_claim & ~SELF) == '0);
    end else if (addr_hit[PORT] || addr_hit[0] || !route_i[0].bus_master) begin
      addr_unsupported = 1'b1;
    end else begin
      addr_target = UP;
    end

    // Requests into or through a bridge in D3hot are not forwarded.
    if (addr_request && (d3hot[PORT] || ((addr_target & d3hot) != '0))) begin
      addr_unsupported = 1'b1;
    end
  end

  // ID ROUTING
  logic id_routed;
  logic [NUM_PORTS-1:0] id_claim;
  logic [NUM_PORTS-1:0] id_target;
  logic id_drop;
  tls_err_e id_drop_err;

  assign id_routed = is_cpl || (is_msg && (msg_route == MSG_ROUTE_ID));
  assign id_claim  = bus_range_hit_i & DOWN;

  always_comb begin
    id_target = '0;
    id_drop = 1'b0;
    id_drop_err = ERR_UNEXPECTED_CPL;
    if (PORT == 0) begin
      id_target = lowest(id_claim);
      id_drop = (id_claim == '0);
      id_drop_err = is_cpl ? ERR_UNEXPECTED_CPL : ERR_UNSUPPORTED;
    end else if ((id_claim & ~SELF) != '0) begin
      id_target = (route_i[PORT].acs_cpl_redirect && !dw0_i.ro) ? UP : lowest(id_claim & ~SELF);
    end else if (bridge_id_hit_i) begin
      id_drop = 1'b1;
    end else if (id_claim[PORT]) begin
      id_drop = 1'b1;
    end else begin
      id_target = UP;
    end
  end

  // CONFIGURATION ROUTING
  logic cfg_routed;
  logic [NUM_PORTS-1:0] cfg_target;
  logic cfg_unsupported;
  logic cfg_switch;
  logic cfg_convert;
  tls_port_t cfg_func;

  assign cfg_routed = is_cfg0 || is_cfg1;

  // Only a configuration request carries a configuration address in dword 2, so other types
  // skip this decode whatever their address or ID compares.
  always_comb begin
    cfg_target = '0;
    cfg_unsupported = 1'b0;
    cfg_switch = 1'b0;
    cfg_convert = 1'b0;
    cfg_func = '0;
    if (cfg_routed) begin
      if (PORT != 0) begin
        cfg_unsupported = 1'b1;
      end else if (is_cfg0) begin
        cfg_switch = (dw2_i.function_num == '0);
        cfg_unsupported = !cfg_switch;
      end else if (bus_sec_hit_i[0]) begin
        cfg_switch = (32'(dw2_i.device) < CFG.num_dsp) && (dw2_i.function_num == '0);
        cfg_unsupported = !cfg_switch;
        cfg_func = tls_port_t'(dw2_i.device) + tls_port_t'(1);
      end else if ((bus_sec_hit_i & DOWN) != '0) begin
        cfg_target = lowest(bus_sec_hit_i & DOWN);
        cfg_convert = 1'b1;
        cfg_unsupported = (dw2_i.device != '0);
      end else if (id_claim != '0) begin
        cfg_target = lowest(id_claim);
      end else begin
        cfg_unsupported = 1'b1;
      end
    end
  end

  // MESSAGE ROUTING
  logic msg_drop;
  tls_err_e msg_drop_err;
  logic msg_consume;
  logic [NUM_PORTS-1:0] msg_target;

  always_comb begin
    msg_drop = 1'b0;
    msg_drop_err = ERR_NONE;
    msg_consume = 1'b0;
    msg_target = '0;
    unique case (msg_route)
      MSG_ROUTE_RC: begin
        if (PORT == 0) begin
          msg_drop = 1'b1;
          msg_drop_err = ERR_UNSUPPORTED;
        end else if (is_err_msg && !route_i[PORT].serr_en) begin
          msg_drop = 1'b1;
        end else begin
          msg_target = UP;
        end
      end
      MSG_ROUTE_BCAST: begin
        if (PORT == 0) begin
          msg_target = port_live_i & DOWN;
          msg_drop   = ((port_live_i & DOWN) == '0);
        end else begin
          msg_drop = 1'b1;
          msg_drop_err = ERR_UNSUPPORTED;
        end
      end
      MSG_ROUTE_LOCAL: begin
        msg_consume = (PORT != 0) && (msg_code[7:3] == MSG_ASSERT_INTA[7:3]);
        msg_drop = !msg_consume;
      end
      MSG_ROUTE_GATHER: begin
        msg_consume = (PORT != 0) && (msg_code == MSG_PME_TO_ACK);
        msg_drop = !msg_consume;
        msg_drop_err = msg_consume ? ERR_NONE : ERR_UNSUPPORTED;
      end
      default: begin
        msg_drop = 1'b1;
        msg_drop_err = ERR_MALFORMED;
      end
    endcase
  end

  // OUTCOME
  logic nonposted;
  logic acs_violation;
  logic unsupported;
  logic drop;
  tls_err_e drop_err;
  logic [NUM_PORTS-1:0] target;

  assign nonposted = (rx_cls_o == CLS_NP);
  assign acs_violation = (PORT != 0) && route_i[PORT].acs_src_valid && req_bus_outside_i &&
      (rx_cls_o != CLS_CPL);

  always_comb begin
    unsupported = 1'b0;
    drop = 1'b0;
    drop_err = ERR_NONE;
    target = '0;
    if (addr_routed) begin
      unsupported = addr_unsupported;
      target = addr_target;
    end else if (id_routed) begin
      drop = id_drop;
      drop_err = id_drop_err;
      target = id_target;
    end else if (cfg_routed) begin
      unsupported = cfg_unsupported;
      target = cfg_target;
    end else if (is_msg) begin
      drop = msg_drop;
      drop_err = msg_drop_err;
      target = msg_target;
    end else begin
      drop = 1'b1;
      drop_err = ERR_MALFORMED;
    end
  end

  always_comb begin
    action_o = ACT_FORWARD;
    egress_mask_o = '0;
    err_o = ERR_NONE;
    cpl_status_o = CPL_SC;
    cfg_access_o = 1'b0;
    cfg_func_o = cfg_func;
    convert_o = 1'b0;
    if (malformed_i) begin
      action_o = ACT_DROP;
      err_o = ERR_MALFORMED;
    end else if (acs_violation) begin
      action_o = nonposted ? ACT_CPL_GEN : ACT_DROP;
      egress_mask_o = nonposted ? tls_mask_t'(SELF) : '0;
      err_o = ERR_ACS;
      cpl_status_o = CPL_CA;
    end else if (cfg_switch) begin
      // A poisoned write must not reach the registers, so it is answered with UR.
      action_o = ACT_CPL_GEN;
      egress_mask_o = tls_mask_t'(SELF);
      if (dw0_i.ep && has_data) begin
        err_o = ERR_POISONED;
        cpl_status_o = CPL_UR;
      end else begin
        cfg_access_o = 1'b1;
      end
    end else if (unsupported || ((target & ~port_live_i & DOWN) != '0)) begin
      if (nonposted) begin
        action_o = ACT_CPL_GEN;
        egress_mask_o = tls_mask_t'(SELF);
        err_o = ERR_UNSUPPORTED;
        cpl_status_o = CPL_UR;
      end else begin
        action_o = ACT_DROP;
        err_o = (is_cpl && !unsupported) ? ERR_NONE : ERR_UNSUPPORTED;
      end
    end else if (drop) begin
      action_o = ACT_DROP;
      err_o = drop_err;
    end else if (msg_consume) begin
      action_o = ACT_CONSUME;
      egress_mask_o = tls_mask_t'(UP);
    end else begin
      egress_mask_o = tls_mask_t'(target);
      err_o = dw0_i.ep ? ERR_POISONED : ERR_NONE;
      convert_o = cfg_convert;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (action_o == ACT_FORWARD) begin
      a_forward_mask :
      assert final (egress_mask_o != '0 && !egress_mask_o[PORT] &&
                    (egress_mask_o & ~tls_mask_t'({NUM_PORTS{1'b1}})) == '0)
      else $error("tls_ingress_route: forward mask %b from port %0d", egress_mask_o, PORT);
    end
    if (action_o == ACT_CPL_GEN) begin
      a_cpl_gen_self :
      assert final (egress_mask_o == tls_mask_t'(SELF))
      else $error("tls_ingress_route: generated completion not sent back to port %0d", PORT);
    end
    if (action_o == ACT_DROP) begin
      a_drop_no_mask :
      assert final (egress_mask_o == '0)
      else $error("tls_ingress_route: dropped TLP with an egress mask");
    end
    if (cfg_access_o || (cfg_func_o != '0)) begin
      a_cfg_type :
      assert final (cfg_routed)
      else $error("tls_ingress_route: configuration decode of Type %b", dw0_i.tlp_type);
    end
    if (convert_o) begin
      a_convert_type1 :
      assert final (is_cfg1)
      else $error("tls_ingress_route: conversion of Type %b", dw0_i.tlp_type);
    end
    if (cfg_access_o) begin
      a_cfg_upstream :
      assert final (PORT == 0 && action_o == ACT_CPL_GEN && cpl_status_o == CPL_SC)
      else $error("tls_ingress_route: configuration access outside port 0");
    end
  end
`endif

endmodule
