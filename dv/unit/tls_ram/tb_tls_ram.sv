// Unit testbench of the RAM and register-file wrappers over a spread of shapes.
module tb_tls_ram;

  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned SEED = 32'h5eed_0a11;
  localparam int unsigned NUM_SHAPES = 10;

  logic clk;
  logic [NUM_SHAPES-1:0] done;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // SHAPES
  // Source buffer banks and header stores of every build, a narrow and a deep
  // array, and arrays small enough to stay in flops.
  tb_tls_ram_bench #(
      .WIDTH(256),
      .DEPTH(320)
  ) u_320x256 (
      .clk_i (clk),
      .done_o(done[0])
  );

  tb_tls_ram_bench #(
      .WIDTH(256),
      .DEPTH(168)
  ) u_168x256 (
      .clk_i (clk),
      .done_o(done[1])
  );

  tb_tls_ram_bench #(
      .WIDTH(256),
      .DEPTH(250)
  ) u_250x256 (
      .clk_i (clk),
      .done_o(done[2])
  );

  tb_tls_ram_bench #(
      .WIDTH(256),
      .DEPTH(125)
  ) u_125x256 (
      .clk_i (clk),
      .done_o(done[3])
  );

  tb_tls_ram_bench #(
      .WIDTH(256),
      .DEPTH(36)
  ) u_36x256 (
      .clk_i (clk),
      .done_o(done[4])
  );

  tb_tls_ram_bench #(
      .WIDTH(256),
      .DEPTH(512)
  ) u_512x256 (
      .clk_i (clk),
      .done_o(done[5])
  );

  tb_tls_ram_bench #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_300x100 (
      .clk_i (clk),
      .done_o(done[6])
  );

  tb_tls_ram_bench #(
      .WIDTH(46),
      .DEPTH(100)
  ) u_100x46 (
      .clk_i (clk),
      .done_o(done[7])
  );

  tb_tls_ram_bench #(
      .WIDTH(46),
      .DEPTH(40)
  ) u_40x46 (
      .clk_i (clk),
      .done_o(done[8])
  );

  tb_tls_ram_bench #(
      .WIDTH(17),
      .DEPTH(76)
  ) u_76x17 (
      .clk_i (clk),
      .done_o(done[9])
  );

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    while (done != '1) begin
      @(posedge clk);
      cycle++;
      if (cycle > longint'(MAX_CYCLES)) begin
        $fatal(1, "watchdog: no finish after %0d cycles (done %b)", MAX_CYCLES, done);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

module tb_tls_ram_bench #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 256
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned OPS = 20 * DEPTH + 2000;
  localparam int unsigned MIN_CHECKS = DEPTH;  // reads of written words each port must see

  // DUTS
  logic              ram_ce;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;
  logic [ WIDTH-1:0] ram_rdata;

  logic              rf_we;
  logic [ADDR_W-1:0] rf_waddr;
  logic [ WIDTH-1:0] rf_wdata;
  logic              rf_re;
  logic [ADDR_W-1:0] rf_raddr;
  logic [ WIDTH-1:0] rf_rdata;

  tls_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  tls_regfile_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_regfile (
      .clk_i  (clk_i),
      .we_i   (rf_we),
      .waddr_i(rf_waddr),
      .wdata_i(rf_wdata),
      .re_i   (rf_re),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata)
  );

  // REFERENCE
  logic [WIDTH-1:0] ram_model[DEPTH];
  logic [WIDTH-1:0] rf_model[DEPTH];
  bit ram_written[DEPTH];
  bit rf_written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int unsigned i = 0; i < (WIDTH + 31) / 32; i++) begin
      word[32*i+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  // Addresses lean to the edges of the macro rows.
  function automatic logic [ADDR_W-1:0] random_addr();
    int unsigned addr;
    case ($urandom_range(3))
      0: addr = $urandom_range(DEPTH - 1, (DEPTH > 8) ? DEPTH - 8 : 0);
      1: addr = 64 * $urandom_range((DEPTH - 1) / 64) + $urandom_range(1) * 63;
      default: addr = $urandom_range(DEPTH - 1);
    endcase
    if (addr >= DEPTH) begin
      addr = DEPTH - 1;
    end
    return ADDR_W'(addr);
  endfunction

  // STIMULUS AND CHECKS
  int unsigned ram_checks;
  int unsigned rf_checks;
  int unsigned errors;
  bit ram_expect_q;
  bit rf_expect_q;
  logic [WIDTH-1:0] ram_expected_q;
  logic [WIDTH-1:0] rf_expected_q;

  initial begin
    done_o = 1'b0;
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    rf_we = 1'b0;
    rf_waddr = '0;
    rf_wdata = '0;
    rf_re = 1'b0;
    rf_raddr = '0;
    ram_checks = 0;
    rf_checks = 0;
    errors = 0;
    ram_expect_q = 1'b0;
    rf_expect_q = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      ram_written[i] = 1'b0;
      rf_written[i] = 1'b0;
    end

    repeat (OPS) begin
      @(negedge clk_i);
      ram_ce = ($urandom_range(3) != 0);
      ram_we = $urandom_range(1);
      ram_addr = random_addr();
      ram_wdata = random_word();
      rf_we = $urandom_range(1);
      rf_waddr = random_addr();
      rf_wdata = random_word();
      rf_re = $urandom_range(1);
      rf_raddr = ($urandom_range(3) == 0) ? rf_waddr : random_addr();
      @(posedge clk_i);
    end
    @(negedge clk_i);
    ram_ce = 1'b0;
    rf_we  = 1'b0;
    rf_re  = 1'b0;
    repeat (2) @(posedge clk_i);

    if (ram_checks < MIN_CHECKS || rf_checks < MIN_CHECKS) begin
      $error("%0dx%0d: only %0d RAM and %0d register-file reads checked", DEPTH, WIDTH,
             ram_checks, rf_checks);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0dx%0d: %0d errors", DEPTH, WIDTH, errors);
    end
    $display("%0dx%0d: %0d RAM and %0d register-file reads checked", DEPTH, WIDTH, ram_checks,
             rf_checks);
    done_o = 1'b1;
  end

  // Data is compared in the cycle after each read, and the model is updated at the edge.
  always @(posedge clk_i) begin
    if (ram_expect_q) begin
      ram_checks++;
      if (ram_rdata !== ram_expected_q) begin
        $error("%0dx%0d RAM: read %h, expected %h", DEPTH, WIDTH, ram_rdata, ram_expected_q);
        errors++;
      end
    end
    if (rf_expect_q) begin
      rf_checks++;
      if (rf_rdata !== rf_expected_q) begin
        $error("%0dx%0d register file: read %h, expected %h", DEPTH, WIDTH, rf_rdata,
               rf_expected_q);
        errors++;
      end
    end

    ram_expect_q <= ram_ce && !ram_we && ram_written[ram_addr];
    ram_expected_q <= ram_model[ram_addr];
    if (ram_ce && ram_we) begin
      ram_model[ram_addr] <= ram_wdata;
      ram_written[ram_addr] <= 1'b1;
    end

    rf_expect_q <= rf_re && rf_written[rf_raddr];
    rf_expected_q <= rf_model[rf_raddr];
    if (rf_we) begin
      rf_model[rf_waddr] <= rf_wdata;
      rf_written[rf_waddr] <= 1'b1;
    end
  end

endmodule
