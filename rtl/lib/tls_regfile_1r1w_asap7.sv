// Register file with one write and one read port tiled from the ASAP7 fakeregfile macros.
module tls_regfile_1r1w_asap7 #(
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
  // Areas are the LEF footprints in units of 0.01 um2.
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned KIND_128X64 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_32X46 = 2;
  localparam int unsigned KIND_DEPTH[NUM_KINDS] = '{128, 64, 32};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{64, 64, 46};
  localparam int unsigned KIND_AREA[NUM_KINDS] = '{28090, 23408, 10214};
  localparam int unsigned KIND_COLS[NUM_KINDS] = '{
      (WIDTH + 63) / 64,
      (WIDTH + 63) / 64,
      (WIDTH + 45) / 46
  };

  typedef struct packed {
    int unsigned main_kind;  // kind of every full row
    int unsigned full_rows;
    int unsigned tail_kind;  // kind of the partial last row
    bit          has_tail;
  } plan_t;

  // Full rows of one kind and at most one shallower tail row, least macro area first.
  // A plan with no full row takes the tail kind as its main kind, to keep the row decode narrow.
  function automatic plan_t plan_tiles();
    plan_t best;
    longint unsigned best_area;
    longint unsigned area;
    longint unsigned tail_area;
    bit fits;
    int unsigned rows;
    int unsigned rest;
    best = '0;
    best_area = '1;
    for (int unsigned m = 0; m < NUM_KINDS; m++) begin
      rows = DEPTH / KIND_DEPTH[m];
      rest = DEPTH % KIND_DEPTH[m];
      area = longint'(rows) * KIND_COLS[m] * KIND_AREA[m];
      if (rest == 0) begin
        if (area < best_area) begin
          best_area = area;
          best = '{main_kind: m, full_rows: rows, tail_kind: m, has_tail: 1'b0};
        end
      end else begin
        for (int unsigned t = 0; t < NUM_KINDS; t++) begin
          fits = (rows > 0 || t == m) && KIND_DEPTH[t] <= KIND_DEPTH[m] && KIND_DEPTH[t] >= rest;
          tail_area = longint'(KIND_COLS[t]) * KIND_AREA[t];
          if (fits && area + tail_area < best_area) begin
            best_area = area + tail_area;
            best = '{main_kind: m, full_rows: rows, tail_kind: t, has_tail: 1'b1};
          end
        end
      end
    end
    return best;
  endfunction

  localparam plan_t PLAN = plan_tiles();
  localparam int unsigned ROWS = PLAN.full_rows + 32'(PLAN.has_tail);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SHIFT = $clog2(KIND_DEPTH[PLAN.main_kind]);
  localparam int unsigned FULL_AW = (ADDR_W > ROW_SHIFT) ? ADDR_W : ROW_SHIFT;

  // ROW DECODE
  logic [FULL_AW-1:0] waddr_full;
  logic [FULL_AW-1:0] raddr_full;
  logic [  ROW_W-1:0] write_row;
  logic [  ROW_W-1:0] read_row;
  logic [  WIDTH-1:0] row_rdata  [ROWS];

  assign waddr_full = FULL_AW'(waddr_i);
  assign raddr_full = FULL_AW'(raddr_i);

  if (FULL_AW > ROW_SHIFT) begin : g_row_bits
    assign write_row = ROW_W'(waddr_full[FULL_AW-1:ROW_SHIFT]);
    assign read_row  = ROW_W'(raddr_full[FULL_AW-1:ROW_SHIFT]);
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row  = '0;
  end

  // MACROS
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam int unsigned KIND = (r == PLAN.full_rows) ? PLAN.tail_kind : PLAN.main_kind;
    localparam int unsigned COLS = KIND_COLS[KIND];
    localparam int unsigned MACRO_W = KIND_WIDTH[KIND];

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
  // The row register is loaded by every read and only steers the data of that
  // read, so it needs no reset, like the macro outputs it selects.
  if (ROWS > 1) begin : g_read_row
    logic [ROW_W-1:0] read_row_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = row_rdata[read_row_q];
  end else begin : g_single_row
    assign rdata_o = row_rdata[0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_row_in_range :
  assert property (@(posedge clk_i) we_i |-> (32'(write_row) < ROWS))
  else $error("tls_regfile_1r1w_asap7: write address %0d has no macro row", waddr_i);

  a_read_row_in_range :
  assert property (@(posedge clk_i) re_i |-> (32'(read_row) < ROWS))
  else $error("tls_regfile_1r1w_asap7: read address %0d has no macro row", raddr_i);
`endif

endmodule
