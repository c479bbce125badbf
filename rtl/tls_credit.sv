// Source buffer, credit accounting and partner credit tracking of one port.
module tls_credit
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned PORT = 0,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_i,
    input logic in_valid_i,
    output logic in_ready_o,
    input tls_ing_word_t in_word_i,
    input tls_desc_t in_desc_i,
    output logic link_valid_o,
    output tls_link_t link_o,
    input logic rd_valid_i,
    input tls_rd_req_t rd_req_i,
    output tls_word_t rd_data_o,  // one cycle after the read
    output logic [1:0] bank_busy_o,  // payload banks the writer takes now
    output logic wr_active_o,
    output tls_entry_t wr_entry_o,
    output tls_widx_t wr_words_o,  // words of wr_entry_o in RAM
    output tls_entry_map_t aborted_o,
    input logic [NUM_PORTS-1:0] rel_valid_i,  // one release per egress
    input tls_entry_t [NUM_PORTS-1:0] rel_entry_i,
    output logic fc_out_valid_o,
    input logic fc_out_ready_i,
    output tls_class_e fc_out_type_o,
    output logic [HCRED_W-1:0] fc_out_hdr_o,
    output logic [DCRED_W-1:0] fc_out_data_o,
    output logic fc_init_ready_o,
    input logic fc_in_valid_i,
    input logic fc_in_init_i,
    input tls_class_e fc_in_type_i,
    input logic [HCRED_W-1:0] fc_in_hdr_i,
    input logic [DCRED_W-1:0] fc_in_data_i,
    output tls_credit_avail_t [NUM_CLASSES-1:0] eg_avail_o,
    input logic eg_consume_valid_i,
    input tls_credit_use_t eg_consume_i,
    input logic eg_refund_valid_i,
    input tls_credit_use_t eg_refund_i,
    output logic err_valid_o,
    output tls_err_t err_o,
    output logic holds_o,
    output logic fc_pending_o
);

  localparam int unsigned ENTRIES = tls_hdr_entries(CFG, PORT);
  localparam int unsigned EIDX_W = $clog2(ENTRIES);
  localparam int unsigned SLOTS = tls_slots(CFG, PORT);
  localparam int unsigned SIDX_W = $clog2(SLOTS);
  localparam int unsigned SLOT_WORDS = tls_slot_words(CFG);
  localparam int unsigned ROWSEL_W = $clog2(SLOT_WORDS / 2);
  localparam int unsigned BANK_DEPTH = SLOTS * SLOT_WORDS / 2;
  localparam int unsigned ROW_W = SIDX_W + ROWSEL_W;
  localparam bit HOLD_EN = (PORT != 0);  // downstream writers yield to reads

  // PORT STATE
  logic open_q;
  logic open_rise;
  logic track_allocated;
  logic track_busy;
  logic rx_busy;
  logic hold_valid_q;

  // ALLOCATORS
  logic entry_avail;
  logic [EIDX_W-1:0] entry_next;
  logic [ENTRIES-1:0] entry_free;
  logic slot_avail;
  logic [SIDX_W-1:0] slot_next;
  logic [SLOTS-1:0] slot_free;
  logic entry_take;
  logic slot_take;

  // WORD ACCEPT
  logic unused_desc_err;  // logged by the ingress, not here
  logic word_fire;
  logic sop_fire;
  logic eop_fire;
  logic sop_drop;
  logic sop_ovf;
  logic sop_store;
  logic sop_has_slot;
  logic sop_room;
  logic chk_ok;

  assign unused_desc_err = ^in_desc_i.err;
  assign sop_room = entry_avail && (slot_avail || (in_desc_i.info.nwords <= tls_widx_t'(1)));
  assign in_ready_o = open_q && !port_rst_i && !hold_valid_q && (!in_word_i.sop || sop_room);

  assign word_fire = in_valid_i && in_ready_o;
  assign sop_fire = word_fire && in_word_i.sop;
  assign eop_fire = word_fire && in_word_i.eop;
  assign sop_drop = (in_desc_i.info.action == ACT_DROP);
  assign sop_ovf = !chk_ok;
  assign sop_store = !sop_drop && !sop_ovf;
  assign sop_has_slot = (in_desc_i.info.nwords > tls_widx_t'(1));

  assign entry_take = sop_fire && sop_store;
  assign slot_take = sop_fire && sop_store && sop_has_slot;

  // CURRENT TLP
  logic in_tlp_q;
  logic cur_store_q;
  logic cur_counted_q;
  logic cur_ovf_q;
  logic cur_drop_q;
  logic [EIDX_W-1:0] cur_entry_q;
  logic [SIDX_W-1:0] cur_slot_q;
  logic cur_has_slot_q;
  tls_mask_t cur_mask_q;
  tls_qinfo_t cur_info_q;
  tls_class_e cur_cls_q;
  logic [RX_DCRED_W-1:0] cur_dcred_q;
  logic [127:0] cur_hdr_log_q;
  tls_widx_t widx_q;  // index of the next word

  logic tlp_store;
  logic tlp_counted;
  logic tlp_ovf;
  logic tlp_drop;
  logic [EIDX_W-1:0] tlp_entry;
  tls_mask_t tlp_mask;
  tls_qinfo_t tlp_info;
  tls_class_e tlp_cls;
  logic [RX_DCRED_W-1:0] tlp_dcred;
  logic [127:0] tlp_hdr_log;
  tls_widx_t word_idx;

  always_comb begin
    if (in_word_i.sop) begin
      tlp_store   = sop_store;
      tlp_counted = !sop_ovf;
      tlp_ovf     = sop_ovf;
      tlp_drop    = sop_drop;
      tlp_entry   = entry_next;
      tlp_mask    = in_desc_i.egress_mask;
      tlp_info    = in_desc_i.info;
      tlp_cls     = in_desc_i.rx_cls;
      tlp_dcred   = in_desc_i.rx_dcred;
      tlp_hdr_log = in_word_i.data[127:0];
      word_idx    = '0;
    end else begin
      tlp_store   = cur_store_q;
      tlp_counted = cur_counted_q;
      tlp_ovf     = cur_ovf_q;
      tlp_drop    = cur_drop_q;
      tlp_entry   = cur_entry_q;
      tlp_mask    = cur_mask_q;
      tlp_info    = cur_info_q;
      tlp_cls     = cur_cls_q;
      tlp_dcred   = cur_dcred_q;
      tlp_hdr_log = cur_hdr_log_q;
      word_idx    = widx_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tlp_q <= 1'b0;
      widx_q   <= '0;
    end else if (port_rst_i) begin
      in_tlp_q <= 1'b0;
      widx_q   <= '0;
    end else if (word_fire) begin
      in_tlp_q <= !in_word_i.eop;
      // Saturate so that an overlong TLP never wraps back onto its own slot.
      if (word_idx != '1) begin
        widx_q <= word_idx + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_store_q    <= 1'b0;
      cur_counted_q  <= 1'b0;
      cur_ovf_q      <= 1'b0;
      cur_drop_q     <= 1'b0;
      cur_entry_q    <= '0;
      cur_slot_q     <= '0;
      cur_has_slot_q <= 1'b0;
      cur_mask_q     <= '0;
      cur_info_q     <= '0;
      cur_cls_q      <= CLS_P;
      cur_dcred_q    <= '0;
    end else if (port_rst_i) begin
      cur_store_q   <= 1'b0;
      cur_counted_q <= 1'b0;
      cur_ovf_q     <= 1'b0;
      cur_drop_q    <= 1'b0;
    end else if (sop_fire) begin
      cur_store_q    <= sop_store;
      cur_counted_q  <= !sop_ovf;
      cur_ovf_q      <= sop_ovf;
      cur_drop_q     <= sop_drop;
      cur_entry_q    <= entry_next;
      cur_slot_q     <= slot_next;
      cur_has_slot_q <= sop_has_slot;
      cur_mask_q     <= in_desc_i.egress_mask;
      cur_info_q     <= in_desc_i.info;
      cur_cls_q      <= in_desc_i.rx_cls;
      cur_dcred_q    <= in_desc_i.rx_dcred;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sop_fire && sop_ovf) begin
      cur_hdr_log_q <= in_word_i.data[127:0];
    end
  end

  // PAYLOAD WRITE
  // Word k of a TLP is payload word k-1, which sits in bank (k-1) mod 2.
  logic pay_valid;
  logic pay_bank;
  tls_widx_t pay_index;
  logic [ROW_W-1:0] pay_row;
  logic pay_conflict;
  logic direct_write;
  logic hold_load;

  assign pay_index = word_idx - 1'b1;
  assign pay_bank = pay_index[0];
  assign pay_row = {cur_slot_q, ROWSEL_W'(pay_index >> 1)};
  // Words past the header's length are dropped, so an overlong TLP never reaches a clean end.
  assign pay_valid = word_fire && !in_word_i.sop && cur_store_q && cur_has_slot_q &&
      (word_idx < cur_info_q.nwords) && (32'(word_idx) <= SLOT_WORDS);

  // READ REQUEST
  logic rd_header;
  logic rd_payload;
  tls_widx_t rd_index;
  logic rd_bank;
  logic [SIDX_W-1:0] rd_slot;
  logic [ROW_W-1:0] rd_row;

  assign rd_header = rd_valid_i && (rd_req_i.widx == '0);
  assign rd_payload = rd_valid_i && (rd_req_i.widx != '0);
  assign rd_index = rd_req_i.widx - 1'b1;
  assign rd_bank = rd_index[0];
  assign rd_row = {rd_slot, ROWSEL_W'(rd_index >> 1)};

  assign pay_conflict = HOLD_EN && rd_payload && (rd_bank == pay_bank);
  assign direct_write = pay_valid && !pay_conflict;
  assign hold_load = pay_valid && pay_conflict;

  // HOLDING REGISTER
  logic hold_bank_q;
  logic [ROW_W-1:0] hold_row_q;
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
        hold_widx_q <= word_idx;
        hold_last_q <= in_word_i.eop;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_data_q <= in_word_i.data;
    end
  end

  // The held word is written first in its cycle, so the bank it takes is known from flops.
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (HOLD_EN) begin
        bank_busy_o[b] = hold_valid_q && (hold_bank_q == 1'(b));
      end else begin
        bank_busy_o[b] = pay_valid && (pay_bank == 1'(b));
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
      .we_i   (entry_take),
      .waddr_i(entry_next),
      .wdata_i(in_word_i.data),
      .re_i   (rd_header),
      .raddr_i(rd_req_i.entry[EIDX_W-1:0]),
      .rdata_o(hdr_rdata)
  );

  // PAYLOAD BANKS
  logic [1:0] bank_write;
  logic [1:0] bank_read;
  tls_word_t [1:0] bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic [ROW_W-1:0] addr;
    tls_word_t wdata;

    assign bank_write[b] = (hold_valid_q && (hold_bank_q == 1'(b))) ||
        (direct_write && (pay_bank == 1'(b)));
    assign bank_read[b] = rd_payload && (rd_bank == 1'(b));
    assign wdata = hold_valid_q ? hold_data_q : in_word_i.data;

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
        .DEPTH(BANK_DEPTH)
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

  assign last_landed = (direct_write && in_word_i.eop) || (hold_valid_q && hold_last_q) ||
      (eop_fire && tlp_store && !pay_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_active_q <= 1'b0;
      wr_entry_q  <= '0;
      wr_words_q  <= '0;
    end else if (port_rst_i) begin
      wr_active_q <= 1'b0;
    end else if (entry_take) begin
      wr_active_q <= !in_word_i.eop;
      wr_entry_q  <= entry_next;
      wr_words_q  <= tls_widx_t'(1);
    end else begin
      if (direct_write) begin
        wr_words_q <= word_idx + 1'b1;
      end else if (hold_valid_q) begin
        wr_words_q <= hold_widx_q + 1'b1;
      end
      if (last_landed) begin
        wr_active_q <= 1'b0;
      end
    end
  end

  assign wr_active_o = wr_active_q;
  assign wr_entry_o  = tls_entry_t'(wr_entry_q);
  assign wr_words_o  = wr_words_q;

  // ENTRY TRACKING
  logic fin_valid;
  logic [EIDX_W-1:0] fin_entry;
  logic fin_aborted;
  logic fin_noret;
  logic fin_unlink;
  logic [NUM_PORTS-1:0][EIDX_W-1:0] rel_index;
  logic [ENTRIES-1:0] track_aborted;
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] ret_hdr;
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] ret_data;

  // A port reset ends the TLP being written as aborted. A completion or message that never got
  // its link is freed with no release.
  always_comb begin
    if (port_rst_i) begin
      fin_valid   = in_tlp_q && cur_store_q;
      fin_entry   = cur_entry_q;
      fin_aborted = 1'b1;
      fin_noret   = 1'b1;
      fin_unlink  = (cur_info_q.action != ACT_FORWARD);
    end else begin
      fin_valid   = eop_fire && tlp_store;
      fin_entry   = tlp_entry;
      fin_aborted = in_word_i.fail;
      fin_noret   = in_word_i.rx_err;
      fin_unlink  = in_word_i.rx_err && (tlp_info.action != ACT_FORWARD);
    end
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_rel_index
    assign rel_index[e] = rel_entry_i[e][EIDX_W-1:0];
  end

  tls_credit_track #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_track (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_rst_i      (port_rst_i),
      .alloc_valid_i   (entry_take),
      .alloc_entry_i   (entry_next),
      .alloc_slot_i    (slot_next),
      .alloc_has_slot_i(sop_has_slot),
      .alloc_mask_i    (in_desc_i.egress_mask[NUM_PORTS-1:0]),
      .alloc_cls_i     (in_desc_i.rx_cls),
      .alloc_dcred_i   (TLP_DCRED_W'(in_desc_i.rx_dcred)),
      .fin_valid_i     (fin_valid),
      .fin_entry_i     (fin_entry),
      .fin_aborted_i   (fin_aborted),
      .fin_noret_i     (fin_noret),
      .fin_unlink_i    (fin_unlink),
      .rel_valid_i     (rel_valid_i),
      .rel_entry_i     (rel_index),
      .lookup_entry_i  (rd_req_i.entry[EIDX_W-1:0]),
      .lookup_slot_o   (rd_slot),
      .entry_free_o    (entry_free),
      .slot_free_o     (slot_free),
      .ret_hdr_o       (ret_hdr),
      .ret_data_o      (ret_data),
      .aborted_o       (track_aborted),
      .allocated_o     (track_allocated),
      .busy_o          (track_busy)
  );

  // The flag stays hidden while the entry is still the one written, which matters when its
  // failed last word waits in the holding register.
  logic [ENTRIES-1:0] writing_map;
  logic [ENTRIES-1:0] shown_aborted;

  always_comb begin
    writing_map = '0;
    if (wr_active_q) begin
      writing_map[wr_entry_q] = 1'b1;
    end
  end

  assign shown_aborted = track_aborted & ~writing_map;
  assign aborted_o = tls_entry_map_t'(shown_aborted);

  tls_credit_alloc #(
      .COUNT(ENTRIES)
  ) u_entry_alloc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (entry_take),
      .free_i (entry_free),
      .avail_o(entry_avail),
      .index_o(entry_next)
  );

  tls_credit_alloc #(
      .COUNT(SLOTS)
  ) u_slot_alloc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (slot_take),
      .free_i (slot_free),
      .avail_o(slot_avail),
      .index_o(slot_next)
  );

  // LINK
  logic link_valid_q;
  tls_link_t link_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_q       <= '0;
    end else begin
      link_valid_q <= word_fire && tlp_store &&
          ((in_word_i.sop && (tlp_info.action == ACT_FORWARD)) ||
           (in_word_i.eop && (tlp_info.action != ACT_FORWARD) && !in_word_i.rx_err));
      if (word_fire) begin
        link_q.src         <= tls_port_t'(PORT);
        link_q.entry       <= tls_entry_t'(tlp_entry);
        link_q.egress_mask <= tlp_mask;
        link_q.info        <= tlp_info;
      end
    end
  end

  assign link_valid_o = link_valid_q;
  assign link_o = link_q;

  // RECEIVE CREDITS
  tls_credit_rx #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_rst_i      (port_rst_i),
      .open_i          (open_q),
      .open_rise_i     (open_rise),
      .chk_cls_i       (in_desc_i.rx_cls),
      .chk_dcred_i     (in_desc_i.rx_dcred),
      .chk_ok_o        (chk_ok),
      .count_valid_i   (sop_fire && !sop_ovf && !(in_word_i.eop && in_word_i.rx_err)),
      .count_cls_i     (in_desc_i.rx_cls),
      .count_dcred_i   (in_desc_i.rx_dcred),
      .takeback_valid_i(eop_fire && !in_word_i.sop && cur_counted_q && in_word_i.rx_err),
      .takeback_cls_i  (cur_cls_q),
      .takeback_dcred_i(cur_dcred_q),
      .drop_valid_i    (eop_fire && tlp_drop && tlp_counted && !in_word_i.rx_err),
      .drop_cls_i      (tlp_cls),
      .drop_dcred_i    (tlp_dcred),
      .ret_hdr_i       (ret_hdr),
      .ret_data_i      (ret_data),
      .fc_out_valid_o  (fc_out_valid_o),
      .fc_out_ready_i  (fc_out_ready_i),
      .fc_out_type_o   (fc_out_type_o),
      .fc_out_hdr_o    (fc_out_hdr_o),
      .fc_out_data_o   (fc_out_data_o),
      .fc_pending_o    (fc_pending_o),
      .busy_o          (rx_busy)
  );

  // PARTNER CREDITS
  tls_credit_partner u_partner (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .port_rst_i        (port_rst_i),
      .fc_in_valid_i     (fc_in_valid_i),
      .fc_in_init_i      (fc_in_init_i),
      .fc_in_type_i      (fc_in_type_i),
      .fc_in_hdr_i       (fc_in_hdr_i),
      .fc_in_data_i      (fc_in_data_i),
      .eg_avail_o        (eg_avail_o),
      .eg_consume_valid_i(eg_consume_valid_i),
      .eg_consume_i      (eg_consume_i),
      .eg_refund_valid_i (eg_refund_valid_i),
      .eg_refund_i       (eg_refund_i)
  );

  // OVERFLOW REPORT
  logic err_valid_q;
  tls_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= eop_fire && tlp_ovf && !in_word_i.rx_err;
      if (eop_fire && tlp_ovf) begin
        err_q.code    <= ERR_OVERFLOW;
        err_q.hdr_log <= tlp_hdr_log;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // OPEN AND CLOSE
  // After a port reset the port stays closed until every entry from before it is freed, so
  // the new InitFC values never meet old credits.
  assign open_rise = !open_q && !port_rst_i && !track_allocated && !hold_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (port_rst_i) begin
      open_q <= 1'b0;
    end else if (open_rise) begin
      open_q <= 1'b1;
    end
  end

  assign fc_init_ready_o = open_q;
  assign holds_o = in_tlp_q || hold_valid_q || track_busy || rx_busy || err_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_word_i
  ))
  else $error("tls_credit: input word changed before it was taken");

  a_sop_outside_tlp :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      in_valid_i |-> (in_word_i.sop == !in_tlp_q))
  else $error("tls_credit: word out of TLP framing");

  a_read_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_payload |-> !bank_busy_o[rd_bank])
  else $error("tls_credit: read of bank %0d while the writer holds it", rd_bank);

  a_read_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && wr_active_o && (rd_req_i.entry == wr_entry_o) |-> rd_req_i.widx < wr_words_o)
  else $error("tls_credit: read of word %0d not yet written", rd_req_i.widx);

  a_no_bank_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_write & bank_read) == '0);

  a_hold_blocks_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_valid_q |-> !in_ready_o);

  a_hold_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_valid_q |=> !hold_valid_q);

  if (!HOLD_EN) begin : g_upstream_check
    a_upstream_never_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_valid_q);
  end

  // A stored TLP is at most Max_Payload_Size, so its data credits fit the entry's field.
  a_stored_dcred_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_take |-> (32'(in_desc_i.rx_dcred) < (1 << TLP_DCRED_W)))
  else $error("tls_credit: stored TLP with %0d data credits", in_desc_i.rx_dcred);

  a_closed_takes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_q |-> !in_ready_o);
`endif

endmodule
