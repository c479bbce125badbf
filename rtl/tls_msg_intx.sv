// INTx virtual wires of every downstream port, swizzled and merged for the upstream port.
module tls_msg_intx
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1,
    localparam int unsigned NUM_WIRES = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         consume_valid_i,
    input  tls_consume_t                 consume_i,
    output logic         [NUM_WIRES-1:0] level_o
);

  // MESSAGE DECODE
  logic intx_msg;
  logic assert_msg;
  logic [1:0] msg_wire;

  assign intx_msg   = consume_i.code[7:3] == MSG_ASSERT_INTA[7:3];
  assign assert_msg = !consume_i.code[2];
  assign msg_wire   = consume_i.code[1:0];

  // PORT WIRES
  logic [CFG.num_dsp-1:0][NUM_WIRES-1:0] wire_q;

  for (genvar d = 0; d < CFG.num_dsp; d++) begin : g_port
    logic from_port;

    assign from_port = consume_valid_i && (consume_i.src == PORT_W'(d + 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wire_q[d] <= '0;
      end else if (from_port && consume_i.marker) begin
        wire_q[d] <= '0;
      end else if (from_port && intx_msg) begin
        wire_q[d][msg_wire] <= assert_msg;
      end
    end
  end

  // SWIZZLE AND MERGE
  // Port d+1 sits at device d on the internal bus, so its wire w reaches the upstream port as w+d.
  logic [NUM_WIRES-1:0] level_d;
  logic [NUM_WIRES-1:0] level_q;

  always_comb begin
    level_d = '0;
    for (int d = 0; d < CFG.num_dsp; d++) begin
      for (int w = 0; w < NUM_WIRES; w++) begin
        level_d[2'(w+d)] = level_d[2'(w+d)] | wire_q[d][w];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  assign level_o = level_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_source_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      consume_valid_i |-> 32'(consume_i.src) < NUM_PORTS)
  else $error("tls_msg_intx: consumed message from port %0d", consume_i.src);

  a_intx_from_downstream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      consume_valid_i && !consume_i.marker && intx_msg |-> consume_i.src != '0)
  else $error("tls_msg_intx: INTx message consumed from the upstream port");
`endif

endmodule
