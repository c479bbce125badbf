// Header store, payload banks and chunk table of one source buffer.
module tls_credit_store
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned PORT = 0,
    localparam int unsigned ENTRIES = tls_hdr_entries(CFG, PORT),
    localparam int unsigned EIDX_W = $clog2(ENTRIES),
    localparam int unsigned CHUNKS = tls_chunks(CFG, PORT),
    localparam int unsigned COLUMNS = tls_chunk_columns(CFG),
    localparam int unsigned ROOM_W = $clog2(CHUNKS + 1),
    localparam int unsigned NEED_W = $clog2(COLUMNS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_i,
    input logic start_i,  // word 0 of a stored TLP taken
    input logic [EIDX_W-1:0] start_entry_i,
    input logic [NEED_W-1:0] start_need_i,  // chunks reserved for it
    input logic last_i,  // last word of a stored TLP taken
    input logic abort_i,  // stored TLP cut off by a port reset
    input logic pay_valid_i,  // payload word to write
    input tls_widx_t pay_widx_i,  // its word index inside the TLP
    input tls_word_t data_i,
    output logic [ROOM_W-1:0] room_o,  // chunks neither used nor reserved
    output logic chunk_ready_o,
    output logic hold_o,
    input logic rd_valid_i,
    input tls_rd_req_t rd_req_i,
    output tls_word_t rd_data_o,  // one cycle after the read
    output logic [1:0] bank_busy_o,
    output logic wr_active_o,
    output logic [EIDX_W-1:0] wr_entry_o,
    output tls_widx_t wr_words_o,
    input logic free_valid_i,
    input logic [EIDX_W-1:0] free_entry_i,
    output logic busy_o
);

  localparam int unsigned TLP_ENTRIES = ENTRIES - tls_marker_entries(PORT);
  localparam int unsigned CIDX_W = $clog2(CHUNKS);
  localparam int unsigned COL_W = (COLUMNS > 1) ? $clog2(COLUMNS) : 1;
  localparam int unsigned USED_W = $clog2(COLUMNS + 1);
  localparam bit HOLD_EN = (PORT != 0);  // downstream writers yield to reads

  typedef logic [CIDX_W-1:0] chunk_t;
  typedef chunk_t [COLUMNS-1:0] row_t;

  // CURRENT TLP
  logic [EIDX_W-1:0] cur_entry_q;
  logic [NEED_W-1:0] cur_need_q;
  logic [USED_W-1:0] cur_used_q;
  chunk_t cur_chunk_q;

  // CHUNK ALLOCATION
  // Word k of a TLP is payload word k-1, in bank (k-1) mod 2 of chunk column (k-1)/2. The
  // first word of a column takes a chunk, and the second one writes the same row.
  tls_widx_t pay_index;
  logic pay_bank;
  logic [COL_W-1:0] pay_column;
  logic chunk_take;
  chunk_t chunk_next;
  chunk_t pay_row;
  logic chunk_avail;
  logic [CHUNKS-1:0] chunk_free;

  assign pay_index = pay_widx_i - 1'b1;
  assign pay_bank = pay_index[0];
  assign pay_column = COL_W'(pay_index >> 1);
  assign chunk_take = pay_valid_i && !pay_bank;
  assign pay_row = chunk_take ? chunk_next : cur_chunk_q;

  tls_credit_alloc #(
      .COUNT(CHUNKS)
  ) u_chunk_alloc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (chunk_take),
      .free_i (chunk_free),
      .avail_o(chunk_avail),
      .index_o(chunk_next)
  );

  assign chunk_ready_o = chunk_avail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_entry_q <= '0;
      cur_need_q  <= '0;
      cur_used_q  <= '0;
      cur_chunk_q <= '0;
    end else if (start_i) begin
      cur_entry_q <= start_entry_i;
      cur_need_q  <= start_need_i;
      cur_used_q  <= '0;
    end else if (chunk_take) begin
      cur_used_q  <= cur_used_q + 1'b1;
      cur_chunk_q <= chunk_next;
    end
  end

  // CHUNK TABLE
  // One row per header entry, in flops, so every read finds its chunk in the cycle it is
  // issued. A column is written before its first word can count as written.
  row_t [ENTRIES-1:0] table_q;
  logic [ENTRIES-1:0][USED_W-1:0] used_q;

  always_ff @(posedge clk_i) begin
    if (chunk_take) begin
      table_q[cur_entry_q][pay_column] <= chunk_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      used_q[start_entry_i] <= '0;
    end else if (chunk_take) begin
      used_q[cur_entry_q] <= USED_W'(pay_column) + 1'b1;
    end
  end

  // CHUNK FREE
  // The row of a freed entry is read in its free cycle and returned to the free list in the
  // next, together with the room it held. The marker entry never holds chunks.
  logic free_stage_q;
  row_t free_row_q;
  logic [USED_W-1:0] free_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_stage_q <= 1'b0;
      free_used_q  <= '0;
    end else begin
      free_stage_q <= free_valid_i;
      if (free_valid_i) begin
        free_used_q <= (32'(free_entry_i) < TLP_ENTRIES) ? used_q[free_entry_i] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_valid_i) begin
      free_row_q <= table_q[free_entry_i];
    end
  end

  always_comb begin
    chunk_free = '0;
    for (int unsigned j = 0; j < COLUMNS; j++) begin
      if (free_stage_q && (USED_W'(j) < free_used_q)) begin
        chunk_free[free_row_q[j]] = 1'b1;
      end
    end
  end

  // ROOM
  // A TLP reserves the chunks its header asks for at word 0, so a word never waits for a
  // chunk. Whatever it did not use comes back when it ends.
  logic [ROOM_W-1:0] room_q;
  logic finish;
  logic [NEED_W-1:0] need_now;
  logic [USED_W-1:0] used_now;
  logic [ROOM_W-1:0] room_back;

  assign finish   = last_i || abort_i;
  assign need_now = start_i ? start_need_i : cur_need_q;
  assign used_now = (start_i ? '0 : cur_used_q) + USED_W'(chunk_take);

  always_comb begin
    room_back = '0;
    if (finish) begin
      room_back = ROOM_W'(need_now) - ROOM_W'(used_now);
    end
    if (free_stage_q) begin
      room_back = room_back + ROOM_W'(free_used_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= ROOM_W'(CHUNKS);
    end else begin
      room_q <= room_q - (start_i ? ROOM_W'(start_need_i) : '0) + room_back;
    end
  end

  assign room_o = room_q;

  // BANK ARBITRATION
  logic rd_header;
  logic rd_payload;
  tls_widx_t rd_index;
  logic rd_bank;
  chunk_t rd_row;
  logic pay_conflict;
  logic direct_write;
  logic hold_load;

  assign rd_header = rd_valid_i && (rd_req_i.widx == '0);
  assign rd_payload = rd_valid_i && (rd_req_i.widx != '0);
  assign rd_index = rd_req_i.widx - 1'b1;
  assign rd_bank = rd_index[0];
  assign rd_row = table_q[rd_req_i.entry[EIDX_W-1:0]][COL_W'(rd_index>>1)];

  assign pay_conflict = HOLD_EN && rd_payload && (rd_bank == pay_bank);
  assign direct_write = pay_valid_i && !pay_conflict;
  assign hold_load = pay_valid_i && pay_conflict;

  // HOLDING REGISTER
  logic hold_valid_q;
  logic hold_bank_q;
  chunk_t hold_row_q;
  tls_widx_t hold_widx_q;
  logic hold_last_q;
  tls_word_t hold_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_bank_q  <= 1'b0;
      hold_row_q   <= '0;
      hold_widx_q  <= '0;
      hold_last_q  <= 1'b0;
    end else begin
      hold_valid_q <= hold_load;
      if (hold_load) begin
        hold_bank_q <= pay_bank;
        hold_row_q  <= pay_row;
        hold_widx_q <= pay_widx_i;
        hold_last_q <= last_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_data_q <= data_i;
    end
  end

  assign hold_o = hold_valid_q;

  // The held word is written first in its cycle, so the bank it takes is known from flops.
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (HOLD_EN) begin
        bank_busy_o[b] = hold_valid_q && (hold_bank_q == 1'(b));
      end else begin
        bank_busy_o[b] = pay_valid_i && (pay_bank == 1'(b));
      end
    end
  end

  // HEADER STORE
  tls_word_t hdr_rdata;

  tls_regfile_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(ENTRIES)
  ) u_hdr_store (
      .clk_i  (clk_i),
      .we_i   (start_i),
      .waddr_i(start_entry_i),
      .wdata_i(data_i),
      .re_i   (rd_header),
      .raddr_i(rd_req_i.entry[EIDX_W-1:0]),
      .rdata_o(hdr_rdata)
  );

  // PAYLOAD BANKS
  logic [1:0] bank_write;
  logic [1:0] bank_read;
  tls_word_t [1:0] bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    chunk_t addr;
    tls_word_t wdata;

    assign bank_write[b] = (hold_valid_q && (hold_bank_q == 1'(b))) ||
        (direct_write && (pay_bank == 1'(b)));
    assign bank_read[b] = rd_payload && (rd_bank == 1'(b));
    assign wdata = hold_valid_q ? hold_data_q : data_i;

    always_comb begin
      if (!bank_write[b]) begin
        addr = rd_row;
      end else if (hold_valid_q) begin
        addr = hold_row_q;
      end else begin
        addr = pay_row;
      end
    end

    tls_ram_1p #(
        .WIDTH(WORD_W),
        .DEPTH(CHUNKS)
    ) u_bank (
        .clk_i  (clk_i),
        .ce_i   (bank_write[b] || bank_read[b]),
        .we_i   (bank_write[b]),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  // READ DATA
  logic rd_from_header_q;
  logic rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_from_header_q <= 1'b0;
      rd_bank_q        <= 1'b0;
    end else if (rd_valid_i) begin
      rd_from_header_q <= rd_header;
      rd_bank_q        <= rd_bank;
    end
  end

  assign rd_data_o = rd_from_header_q ? hdr_rdata : bank_rdata[rd_bank_q];

  // WRITE PROGRESS
  logic last_landed;
  logic wr_active_q;
  logic [EIDX_W-1:0] wr_entry_q;
  tls_widx_t wr_words_q;

  assign last_landed = (direct_write && last_i) || (hold_valid_q && hold_last_q) ||
      (last_i && !pay_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_active_q <= 1'b0;
      wr_entry_q  <= '0;
      wr_words_q  <= '0;
    end else if (port_rst_i) begin
      wr_active_q <= 1'b0;
    end else if (start_i) begin
      wr_active_q <= !last_i;
      wr_entry_q  <= start_entry_i;
      wr_words_q  <= tls_widx_t'(1);
    end else begin
      if (direct_write) begin
        wr_words_q <= pay_widx_i + 1'b1;
      end else if (hold_valid_q) begin
        wr_words_q <= hold_widx_q + 1'b1;
      end
      if (last_landed) begin
        wr_active_q <= 1'b0;
      end
    end
  end

  assign wr_active_o = wr_active_q;
  assign wr_entry_o = wr_entry_q;
  assign wr_words_o = wr_words_q;
  assign busy_o = hold_valid_q || free_stage_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reserved_chunk_there :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chunk_take |-> chunk_avail)
  else $error("tls_credit_store: no free chunk for a reserved column");

  a_chunk_within_need :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chunk_take |-> cur_used_q < USED_W'(cur_need_q))
  else $error("tls_credit_store: chunk %0d taken beyond the %0d reserved", cur_used_q, cur_need_q);

  a_column_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pay_valid_i |-> 32'(pay_index >> 1) < COLUMNS)
  else $error("tls_credit_store: payload word %0d beyond the chunk row", pay_widx_i);

  a_start_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> room_q >= ROOM_W'(start_need_i))
  else $error("tls_credit_store: %0d chunks reserved with %0d free", start_need_i, room_q);

  a_room_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(room_q) <= CHUNKS)
  else $error("tls_credit_store: room %0d above the chunk count", room_q);

  a_payload_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && pay_valid_i));

  a_read_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_payload |-> !bank_busy_o[rd_bank])
  else $error("tls_credit_store: read of bank %0d while the writer holds it", rd_bank);

  a_read_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && wr_active_q && (rd_req_i.entry[EIDX_W-1:0] == wr_entry_q) |->
      rd_req_i.widx < wr_words_q)
  else $error("tls_credit_store: read of word %0d not yet written", rd_req_i.widx);

  a_read_in_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> 32'(rd_req_i.entry) < ENTRIES);

  a_no_bank_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_write & bank_read) == '0);

  a_hold_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_valid_q |=> !hold_valid_q);

  if (!HOLD_EN) begin : g_upstream_check
    a_upstream_never_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_valid_q);
  end
`endif

endmodule
