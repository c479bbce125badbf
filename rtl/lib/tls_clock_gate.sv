// Latch-based integrated clock gate, replaced by the PDK's gate cell in synthesis.
module tls_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic gclk_o
);

  logic en_latched;

  // The enable is captured while the clock is low, so the gated clock never glitches.
  always_latch begin
    if (!clk_i) begin
      en_latched = en_i | test_en_i;
    end
  end

  assign gclk_o = clk_i & en_latched;

endmodule
