// Integrated clock gate, the PDK's gate cell in an ASAP7 build and a latch model otherwise.
module tls_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic gclk_o
);

`ifdef TLS_ASAP7
  localparam bit PDK_CELL = 1'b1;
`else
  localparam bit PDK_CELL = 1'b0;
`endif

  if (PDK_CELL) begin : g_cell
    ICGx1_ASAP7_75t_R u_icg (
        .CLK (clk_i),
        .ENA (en_i),
        .SE  (test_en_i),
        .GCLK(gclk_o)
    );
  end else begin : g_latch
    logic en_latched;

    // The enable is captured while the clock is low, so the gated clock never glitches.
    always_latch begin
      if (!clk_i) begin
        en_latched = en_i | test_en_i;
      end
    end

    assign gclk_o = clk_i & en_latched;
  end

endmodule
