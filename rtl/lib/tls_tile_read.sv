// Read data of a tiled memory, steered by the macro row of the last read.
module tls_tile_read #(
    parameter  int unsigned WIDTH = 256,
    parameter  int unsigned ROWS  = 2,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                        clk_i,
    input  logic                        read_i,
    input  logic [ROW_W-1:0]            row_i,
    input  logic [ ROWS-1:0][WIDTH-1:0] row_rdata_i,
    output logic [WIDTH-1:0]            rdata_o
);

  // The row register is loaded by every read and only steers the data of that
  // read, so it needs no reset, like the macro outputs it selects.
  if (ROWS > 1) begin : g_read_row
    logic [ROW_W-1:0] read_row_q;

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_row_q <= row_i;
      end
    end

    assign rdata_o = row_rdata_i[read_row_q];
  end else begin : g_single_row
    assign rdata_o = row_rdata_i[0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_row_in_range :
  assert property (@(posedge clk_i) read_i |-> (32'(row_i) < ROWS))
  else $error("tls_tile_read: read of row %0d beyond %0d rows", row_i, ROWS);
`endif

endmodule
