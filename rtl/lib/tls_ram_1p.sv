// One-port synchronous RAM with a registered read, behind which the PDK macros are placed.
module tls_ram_1p #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o   // valid in the cycle after a read
);

  // Arrays above the flow's memory limit go to macros in an ASAP7 build.
  localparam int unsigned FLOP_MAX_BITS = 4096;
`ifdef TLS_ASAP7
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  if (MACROS && WIDTH * DEPTH > FLOP_MAX_BITS) begin : g_macro
    tls_ram_1p_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (ce_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk_i) ce_i |-> (32'(addr_i) < DEPTH))
  else $error("tls_ram_1p: address %0d beyond depth %0d", addr_i, DEPTH);
`endif

endmodule
