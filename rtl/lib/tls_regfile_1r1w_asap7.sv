// Register file with one write and one read port tiled from the ASAP7 fakeregfile macros.
module tls_regfile_1r1w_asap7
  import tls_tile_pkg::*;
#(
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
    output logic [ WIDTH-1:0] rdata_o
);

  // MACRO TABLE
  localparam int unsigned KIND_128X64 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_32X46 = 2;
  localparam tile_table_t MACROS = {  // highest kind first
    tile_macro_t'{depth: 32, width: 46, area: 10214},
    tile_macro_t'{depth: 64, width: 64, area: 23408},
    tile_macro_t'{depth: 128, width: 64, area: 28090}
  };

  localparam tile_plan_t PLAN = tile_plan(MACROS, DEPTH, WIDTH);
  localparam int unsigned ROWS = PLAN.rows;
  localparam int unsigned ROW_W = PLAN.row_w;
  localparam int unsigned FULL_AW = PLAN.addr_w;

  // ROW DECODE
  logic [FULL_AW-1:0]            waddr_full;
  logic [FULL_AW-1:0]            raddr_full;
  logic [  ROW_W-1:0]            write_row;
  logic [  ROW_W-1:0]            read_row;
  logic [   ROWS-1:0][WIDTH-1:0] row_rdata;

  assign waddr_full = FULL_AW'(waddr_i);
  assign raddr_full = FULL_AW'(raddr_i);

  if (FULL_AW > PLAN.row_shift) begin : g_row_bits
    assign write_row = ROW_W'(waddr_full[FULL_AW-1:PLAN.row_shift]);
    assign read_row  = ROW_W'(raddr_full[FULL_AW-1:PLAN.row_shift]);
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row  = '0;
  end

  // MACROS
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam int unsigned KIND = (r == PLAN.full_rows) ? PLAN.tail_kind : PLAN.main_kind;
    localparam int unsigned COLS = tile_cols(MACROS[KIND].width, WIDTH);
    localparam int unsigned MACRO_W = MACROS[KIND].width;

    logic                    row_we;
    logic                    row_re;
    logic [COLS*MACRO_W-1:0] wdata_pad;
    logic [COLS*MACRO_W-1:0] rdata_pad;

    assign row_we = we_i && (write_row == ROW_W'(r));
    assign row_re = re_i && (read_row == ROW_W'(r));
    assign wdata_pad = (COLS * MACRO_W)'(wdata_i);
    assign row_rdata[r] = rdata_pad[WIDTH-1:0];

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == KIND_128X64) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_we),
            .waddr_in (waddr_full[6:0]),
            .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (raddr_full[6:0]),
            .rdata_out(rdata_pad[c*MACRO_W+:MACRO_W])
        );
      end else if (KIND == KIND_64X64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_we),
            .waddr_in (waddr_full[5:0]),
            .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (raddr_full[5:0]),
            .rdata_out(rdata_pad[c*MACRO_W+:MACRO_W])
        );
      end else if (KIND == KIND_32X46) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_we),
            .waddr_in (waddr_full[4:0]),
            .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (raddr_full[4:0]),
            .rdata_out(rdata_pad[c*MACRO_W+:MACRO_W])
        );
      end
    end

    if (COLS * MACRO_W > WIDTH) begin : g_pad
      logic unused_rdata_pad;
      assign unused_rdata_pad = ^rdata_pad[COLS*MACRO_W-1:WIDTH];
    end
  end

  // READ SELECT
  tls_tile_read #(
      .WIDTH(WIDTH),
      .ROWS (ROWS)
  ) u_read (
      .clk_i      (clk_i),
      .read_i     (re_i),
      .row_i      (read_row),
      .row_rdata_i(row_rdata),
      .rdata_o    (rdata_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_row_in_range :
  assert property (@(posedge clk_i) we_i |-> (32'(write_row) < ROWS))
  else $error("tls_regfile_1r1w_asap7: write address %0d has no macro row", waddr_i);
`endif

endmodule
