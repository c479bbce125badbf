// One-port synchronous RAM with a registered read, behind which the PDK macro is placed.
module tls_ram_1p #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // BEHAVIOURAL MODEL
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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk_i) ce_i |-> (32'(addr_i) < DEPTH))
  else $error("tls_ram_1p: address %0d beyond depth %0d", addr_i, DEPTH);
`endif

endmodule
