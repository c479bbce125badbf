// Register file with one write and one registered read port.
module tls_regfile_1r1w #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // BEHAVIOURAL MODEL
  // A read of the address written in the same cycle returns the old contents.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem[raddr_i];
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
