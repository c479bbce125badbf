// Plan of a memory tiled from full rows of one macro kind and at most one shallower tail row.
package tls_tile_pkg;

  localparam int unsigned NUM_MACRO_KINDS = 3;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;   // LEF footprint in units of 0.01 um2
  } tile_macro_t;

  typedef tile_macro_t [NUM_MACRO_KINDS-1:0] tile_table_t;

  typedef struct packed {
    int unsigned main_kind;  // kind of every full row
    int unsigned full_rows;
    int unsigned tail_kind;  // kind of the partial last row
    bit          has_tail;
    int unsigned rows;
    int unsigned row_w;      // width of the row index
    int unsigned row_shift;  // address bits of the main kind, below the row index
    int unsigned addr_w;     // address width, at least the main kind's
  } tile_plan_t;

  // Macros side by side to cover the width
  function automatic int unsigned tile_cols(int unsigned macro_width, int unsigned width);
    return (width + macro_width - 1) / macro_width;
  endfunction

  // Least macro area first. A plan with no full row takes the tail kind as its main kind,
  // to keep the row decode narrow. Every tail address then lies above the full rows and
  // below one main depth more, so the row is the address above the main kind's bits.
  function automatic tile_plan_t tile_plan(tile_table_t macros, int unsigned depth,
                                           int unsigned width);
    tile_plan_t best;
    longint unsigned best_area;
    longint unsigned area;
    longint unsigned tail_area;
    bit fits;
    int unsigned rows;
    int unsigned rest;
    best = '0;
    best_area = '1;
    for (int unsigned m = 0; m < NUM_MACRO_KINDS; m++) begin
      rows = depth / macros[m].depth;
      rest = depth % macros[m].depth;
      area = longint'(rows) * tile_cols(macros[m].width, width) * macros[m].area;
      if (rest == 0) begin
        if (area < best_area) begin
          best_area = area;
          best.main_kind = m;
          best.full_rows = rows;
          best.tail_kind = m;
          best.has_tail = 1'b0;
        end
      end else begin
        for (int unsigned t = 0; t < NUM_MACRO_KINDS; t++) begin
          fits = (rows > 0 || t == m) && macros[t].depth <= macros[m].depth
              && macros[t].depth >= rest;
          tail_area = longint'(tile_cols(macros[t].width, width)) * macros[t].area;
          if (fits && area + tail_area < best_area) begin
            best_area = area + tail_area;
            best.main_kind = m;
            best.full_rows = rows;
            best.tail_kind = t;
            best.has_tail = 1'b1;
          end
        end
      end
    end
    best.rows = best.full_rows + 32'(best.has_tail);
    best.row_w = (best.rows > 1) ? $clog2(best.rows) : 1;
    best.row_shift = $clog2(macros[best.main_kind].depth);
    best.addr_w = (depth > 1) ? $clog2(depth) : 1;
    if (best.addr_w < best.row_shift) begin
      best.addr_w = best.row_shift;
    end
    return best;
  endfunction

endpackage
