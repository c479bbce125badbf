// One-port RAM tiled from the ASAP7 fakeram macros by depth and width.
module tls_ram_1p_asap7
  import tls_tile_pkg::*;
#(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // MACRO TABLE
  localparam int unsigned KIND_256X256 = 0;
  localparam int unsigned KIND_64X256 = 1;
  localparam int unsigned KIND_256X128 = 2;
  localparam tile_table_t MACROS = {  // highest kind first
    tile_macro_t'{depth: 256, width: 128, area: 140448},
    tile_macro_t'{depth: 64, width: 256, area: 155610},
    tile_macro_t'{depth: 256, width: 256, area: 279300}
  };

  localparam tile_plan_t PLAN = tile_plan(MACROS, DEPTH, WIDTH);
  localparam int unsigned ROWS = PLAN.rows;
  localparam int unsigned ROW_W = PLAN.row_w;
  localparam int unsigned FULL_AW = PLAN.addr_w;

  // ROW DECODE
  logic [FULL_AW-1:0]            addr_full;
  logic [  ROW_W-1:0]            row;
  logic [   ROWS-1:0][WIDTH-1:0] row_rdata;

  assign addr_full = FULL_AW'(addr_i);

  if (FULL_AW > PLAN.row_shift) begin : g_row_bits
    assign row = ROW_W'(addr_full[FULL_AW-1:PLAN.row_shift]);
  end else begin : g_one_row
    assign row = '0;
  end

  // MACROS
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam int unsigned KIND = (r == PLAN.full_rows) ? PLAN.tail_kind : PLAN.main_kind;
    localparam int unsigned COLS = tile_cols(MACROS[KIND].width, WIDTH);
    localparam int unsigned MACRO_W = MACROS[KIND].width;

    logic                    row_ce;
    logic [COLS*MACRO_W-1:0] wdata_pad;
    logic [COLS*MACRO_W-1:0] rdata_pad;

    assign row_ce = ce_i && (row == ROW_W'(r));
    assign wdata_pad = (COLS * MACRO_W)'(wdata_i);
    assign row_rdata[r] = rdata_pad[WIDTH-1:0];

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == KIND_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_full[7:0]),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (rdata_pad[c*MACRO_W+:MACRO_W])
        );
      end else if (KIND == KIND_64X256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_full[5:0]),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (rdata_pad[c*MACRO_W+:MACRO_W])
        );
      end else if (KIND == KIND_256X128) begin : g_256x128
        fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_full[7:0]),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (rdata_pad[c*MACRO_W+:MACRO_W])
        );
      end
    end

    if (COLS * MACRO_W > WIDTH) begin : g_pad
      logic unused_rdata_pad;
      assign unused_rdata_pad = ^rdata_pad[COLS*MACRO_W-1:WIDTH];
    end
  end

  // READ SELECT
  logic read;

  assign read = ce_i && !we_i;

  tls_tile_read #(
      .WIDTH(WIDTH),
      .ROWS (ROWS)
  ) u_read (
      .clk_i      (clk_i),
      .read_i     (read),
      .row_i      (row),
      .row_rdata_i(row_rdata),
      .rdata_o    (rdata_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_row_in_range :
  assert property (@(posedge clk_i) ce_i |-> (32'(row) < ROWS))
  else $error("tls_ram_1p_asap7: address %0d has no macro row", addr_i);
`endif

endmodule
