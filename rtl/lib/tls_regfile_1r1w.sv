// Register file with one write and one registered read port.
module tls_regfile_1r1w #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o   // valid in the cycle after a read
);

  // Arrays above the flow's memory limit go to macros in an ASAP7 build.
  localparam int unsigned FLOP_MAX_BITS = 4096;
`ifdef TLS_ASAP7
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  // A read of the address written in the same cycle returns the old contents.
  if (MACROS && WIDTH * DEPTH > FLOP_MAX_BITS) begin : g_macro
    tls_regfile_1r1w_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_regfile (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_in_range :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < DEPTH))
  else $error("tls_regfile_1r1w: write address %0d beyond depth %0d", waddr_i, DEPTH);

  a_raddr_in_range :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < DEPTH))
  else $error("tls_regfile_1r1w: read address %0d beyond depth %0d", raddr_i, DEPTH);
`endif

endmodule
