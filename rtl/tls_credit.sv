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
    input logic rst_begin_i,  // reset condition appeared, drain starts
    output logic marker_owed_o,
    input logic [NUM_PORTS-1:0] port_live_i,
    input logic in_valid_i,
    output logic in_ready_o,
    input tls_ing_word_t in_word_i,
    input tls_desc_t in_desc_i,
    output logic link_valid_o,
    output tls_link_t link_o,
    output logic unlink_valid_o,  // failed TLP to take out of the queues
    output tls_link_t unlink_o,
    input logic [NUM_PORTS-1:0] unlink_done_i,  // egresses that took it out, a cycle later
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
    output logic old_o,  // every entry held was received before the last port reset
    input logic cut_owed_i,  // requests dropped from this port's queue still unanswered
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
  localparam int unsigned TLP_ENTRIES = ENTRIES - tls_marker_entries(PORT);
  localparam int unsigned CHUNKS = tls_chunks(CFG, PORT);
  localparam int unsigned COLUMNS = tls_chunk_columns(CFG);
  localparam int unsigned ROOM_W = $clog2(CHUNKS + 1);
  localparam int unsigned NEED_W = $clog2(COLUMNS + 1);
  localparam bit MARKER_EN = (PORT != 0);
  localparam logic [EIDX_W-1:0] MARKER_ENTRY = EIDX_W'(ENTRIES - 1);

  // PORT STATE
  logic open_q;
  logic open_rise;
  logic track_allocated;
  logic track_busy;
  logic rx_busy;
  logic store_busy;
  logic store_hold;
  logic marker_owed_q;

  // ALLOCATORS
  logic entry_avail;
  logic [EIDX_W-1:0] entry_next;
  logic [ENTRIES-1:0] entry_free;
  logic entry_take;
  logic [ROOM_W-1:0] chunk_room;
  logic chunk_ready;

  // WORD ACCEPT
  logic unused_desc_err;  // logged by the ingress, not here
  logic word_fire;
  logic sop_fire;
  logic eop_fire;
  logic sop_drop;
  logic sop_ovf;
  logic sop_store;
  logic sop_room;
  logic [NEED_W-1:0] sop_need;
  tls_qinfo_t sop_info;
  tls_mask_t sop_mask;
  logic chunk_wait;
  logic chk_ok;

  // CURRENT TLP
  logic in_tlp_q;
  logic cur_store_q;
  logic cur_counted_q;
  logic cur_ovf_q;
  logic cur_drop_q;
  logic [EIDX_W-1:0] cur_entry_q;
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
  logic pay_in_row;
  logic pay_valid;

  // A TLP is taken only with a header entry and every chunk its header asks for, whatever
  // its outcome, so the check never waits on the credit count.
  assign unused_desc_err = ^in_desc_i.err;
  assign sop_need = (32'(in_desc_i.info.nwords >> 1) > COLUMNS) ? NEED_W'(COLUMNS) :
      NEED_W'(in_desc_i.info.nwords >> 1);
  assign sop_room = entry_avail && (chunk_room >= ROOM_W'(sop_need));

  // A PME_Turn_Off longer than word 0 is broadcast as a plain message and opens no collection,
  // because it is linked before its last word can fail and no unlink takes back an owed answer.
  always_comb begin
    sop_info = in_desc_i.info;
    sop_info.turn_off = in_desc_i.info.turn_off && in_word_i.eop;
  end

  // A PME_Turn_Off copy is queued only for ports still live when it is taken. Routing may have
  // seen a port live many cycles earlier, and a copy queued after its reset would reach the new
  // device with no answer owed for it.
  always_comb begin
    sop_mask = in_desc_i.egress_mask;
    if (sop_info.turn_off) begin
      sop_mask[NUM_PORTS-1:0] = in_desc_i.egress_mask[NUM_PORTS-1:0] & port_live_i;
    end
  end

  // Words past the header's length are dropped, so an overlong TLP never reaches a clean end.
  assign pay_in_row = (word_idx < cur_info_q.nwords) && (32'(word_idx) <= 2 * COLUMNS);
  assign chunk_wait = !in_word_i.sop && cur_store_q && pay_in_row && word_idx[0] && !chunk_ready;
  assign in_ready_o = open_q && !port_rst_i && !store_hold && !chunk_wait &&
      (!in_word_i.sop || sop_room);

  assign word_fire = in_valid_i && in_ready_o;
  assign sop_fire = word_fire && in_word_i.sop;
  assign eop_fire = word_fire && in_word_i.eop;
  // A PME_Turn_Off or Unlock whose header gives one word but which arrives longer has the wrong
  // length. It is dropped at word 0, because an egress acts on its link or grant in a way no
  // unlink takes back. One whose Length gives data is broadcast whole.
  assign sop_drop = (in_desc_i.info.action == ACT_DROP) ||
      ((in_desc_i.info.turn_off || in_desc_i.info.unlock) && !in_word_i.eop &&
       (in_desc_i.info.nwords == tls_widx_t'(1)));
  assign sop_ovf = !chk_ok;
  assign sop_store = !sop_drop && !sop_ovf;
  assign entry_take = sop_fire && sop_store;
  assign pay_valid = word_fire && !in_word_i.sop && cur_store_q && pay_in_row;

  always_comb begin
    if (in_word_i.sop) begin
      tlp_store   = sop_store;
      tlp_counted = !sop_ovf;
      tlp_ovf     = sop_ovf;
      tlp_drop    = sop_drop;
      tlp_entry   = entry_next;
      tlp_mask    = sop_mask;
      tlp_info    = sop_info;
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
      // Saturate so that an overlong TLP never wraps back into its own row.
      if (word_idx != '1) begin
        widx_q <= word_idx + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_store_q   <= 1'b0;
      cur_counted_q <= 1'b0;
      cur_ovf_q     <= 1'b0;
      cur_drop_q    <= 1'b0;
      cur_entry_q   <= '0;
      cur_mask_q    <= '0;
      cur_info_q    <= '0;
      cur_cls_q     <= CLS_P;
      cur_dcred_q   <= '0;
    end else if (port_rst_i) begin
      cur_store_q   <= 1'b0;
      cur_counted_q <= 1'b0;
      cur_ovf_q     <= 1'b0;
      cur_drop_q    <= 1'b0;
    end else if (sop_fire) begin
      cur_store_q   <= sop_store;
      cur_counted_q <= !sop_ovf;
      cur_ovf_q     <= sop_ovf;
      cur_drop_q    <= sop_drop;
      cur_entry_q   <= entry_next;
      cur_mask_q    <= sop_mask;
      cur_info_q    <= sop_info;
      cur_cls_q     <= in_desc_i.rx_cls;
      cur_dcred_q   <= in_desc_i.rx_dcred;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sop_fire && sop_ovf) begin
      cur_hdr_log_q <= in_word_i.data[127:0];
    end
  end

  // STORE
  logic abort_store;
  logic wr_active;
  logic [EIDX_W-1:0] wr_entry;
  logic free_valid;
  logic [EIDX_W-1:0] free_entry;

  assign abort_store = port_rst_i && in_tlp_q && cur_store_q;

  tls_credit_store #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .port_rst_i   (port_rst_i),
      .start_i      (entry_take),
      .start_entry_i(entry_next),
      .start_need_i (sop_need),
      .last_i       (eop_fire && tlp_store),
      .abort_i      (abort_store),
      .pay_valid_i  (pay_valid),
      .pay_widx_i   (word_idx),
      .data_i       (in_word_i.data),
      .room_o       (chunk_room),
      .chunk_ready_o(chunk_ready),
      .hold_o       (store_hold),
      .rd_valid_i   (rd_valid_i),
      .rd_req_i     (rd_req_i),
      .rd_data_o    (rd_data_o),
      .bank_busy_o  (bank_busy_o),
      .wr_active_o  (wr_active),
      .wr_entry_o   (wr_entry),
      .wr_words_o   (wr_words_o),
      .free_valid_i (free_valid),
      .free_entry_i (free_entry),
      .busy_o       (store_busy)
  );

  assign wr_active_o = wr_active;
  assign wr_entry_o  = tls_entry_t'(wr_entry);

  // RESET MARKER
  // A reset links a marker behind everything the port linked before. One whose condition
  // appears while the previous marker is still owed adds none, because that marker will stand
  // behind everything too. Every later reset owes its own, also while the previous marker still
  // waits for port 0, and that marker waits for the entry to be freed.
  logic port_rst_q;
  logic reset_rise;
  logic marker_due_q;  // the reset now draining will owe a marker
  logic marker_busy_q;  // entry not yet freed
  logic marker_link;
  logic input_fin;

  assign reset_rise  = MARKER_EN && port_rst_i && !port_rst_q;
  assign input_fin   = (port_rst_i && in_tlp_q && cur_store_q) || (eop_fire && tlp_store);
  assign marker_link = marker_owed_q && !marker_busy_q && !input_fin && !entry_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_rst_q    <= 1'b1;
      marker_due_q  <= 1'b0;
      marker_owed_q <= 1'b0;
      marker_busy_q <= 1'b0;
    end else begin
      port_rst_q <= port_rst_i;
      if (MARKER_EN && rst_begin_i) begin
        marker_due_q <= !marker_owed_q;
      end else if (reset_rise) begin
        marker_due_q <= 1'b0;
      end
      if (reset_rise && marker_due_q) begin
        marker_owed_q <= 1'b1;
      end else if (marker_link) begin
        marker_owed_q <= 1'b0;
      end
      if (marker_link) begin
        marker_busy_q <= 1'b1;
      end else if (entry_free[MARKER_ENTRY]) begin
        marker_busy_q <= 1'b0;
      end
    end
  end

  assign marker_owed_o = marker_owed_q;

  tls_qinfo_t marker_info;
  tls_mask_t  marker_mask;

  always_comb begin
    marker_info = '0;
    marker_info.action = ACT_CONSUME;
    marker_info.cls = CLS_P;
    marker_info.nwords = tls_widx_t'(1);
    marker_info.last_dwc = UP_DWC_W'(4);
    marker_info.marker = 1'b1;
    marker_mask = '0;
    marker_mask[0] = 1'b1;
  end

  // ENTRY TRACKING
  // A port reset ends the TLP being written as aborted. A completion or message that never got
  // its link is freed with no release, and so is a failed one or a failed one-word TLP, which
  // are never linked.
  logic alloc_valid;
  logic [EIDX_W-1:0] alloc_entry;
  logic [NUM_PORTS-1:0] alloc_mask;
  tls_class_e alloc_cls;
  logic [TLP_DCRED_W-1:0] alloc_dcred;
  logic fin_valid;
  logic [EIDX_W-1:0] fin_entry;
  logic fin_aborted;
  logic fin_noret;
  logic fin_unlink;
  tls_mask_t fin_mask;
  tls_qinfo_t fin_info;
  logic [NUM_PORTS-1:0][EIDX_W-1:0] rel_index;
  logic unlink_valid_q;
  tls_link_t unlink_q;
  logic unlink_done_valid_q;
  logic [EIDX_W-1:0] unlink_done_entry_q;
  logic [ENTRIES-1:0] track_aborted;
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] ret_hdr;
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] ret_data;
  logic sop_unlinked;

  assign sop_unlinked = in_word_i.sop && in_word_i.eop && in_word_i.fail;

  always_comb begin
    alloc_valid = entry_take || marker_link;
    alloc_entry = entry_next;
    alloc_mask  = sop_mask[NUM_PORTS-1:0];
    alloc_cls   = in_desc_i.rx_cls;
    alloc_dcred = TLP_DCRED_W'(in_desc_i.rx_dcred);
    if (marker_link) begin
      alloc_entry = MARKER_ENTRY;
      alloc_mask  = marker_mask[NUM_PORTS-1:0];
      alloc_cls   = CLS_P;
      alloc_dcred = '0;
    end
    fin_mask = tlp_mask;
    fin_info = tlp_info;
    if (marker_link) begin
      fin_valid   = 1'b1;
      fin_entry   = MARKER_ENTRY;
      fin_aborted = 1'b0;
      fin_noret   = 1'b1;
      fin_unlink  = 1'b0;
    end else if (port_rst_i) begin
      fin_valid   = in_tlp_q && cur_store_q;
      fin_entry   = cur_entry_q;
      fin_aborted = 1'b1;
      fin_noret   = 1'b1;
      fin_unlink  = (cur_info_q.action != ACT_FORWARD);
      fin_mask    = cur_mask_q;
      fin_info    = cur_info_q;
    end else begin
      fin_valid   = eop_fire && tlp_store;
      fin_entry   = tlp_entry;
      fin_aborted = in_word_i.fail;
      fin_noret   = in_word_i.rx_err;
      fin_unlink  = (tlp_info.action == ACT_FORWARD) ? sop_unlinked : in_word_i.fail;
    end
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_rel_index
    assign rel_index[e] = rel_entry_i[e][EIDX_W-1:0];
  end

  tls_credit_track #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .port_rst_i   (port_rst_i),
      .alloc_valid_i(alloc_valid),
      .alloc_entry_i(alloc_entry),
      .alloc_mask_i (alloc_mask),
      .alloc_cls_i  (alloc_cls),
      .alloc_dcred_i(alloc_dcred),
      .fin_valid_i  (fin_valid),
      .fin_entry_i  (fin_entry),
      .fin_aborted_i(fin_aborted),
      .fin_noret_i  (fin_noret),
      .fin_unlink_i (fin_unlink),
      .unlink_valid_i(unlink_done_valid_q),
      .unlink_entry_i(unlink_done_entry_q),
      .unlink_done_i(unlink_done_i),
      .rel_valid_i  (rel_valid_i),
      .rel_entry_i  (rel_index),
      .free_valid_o (free_valid),
      .free_entry_o (free_entry),
      .entry_free_o (entry_free),
      .ret_hdr_o    (ret_hdr),
      .ret_data_o   (ret_data),
      .aborted_o    (track_aborted),
      .allocated_o  (track_allocated),
      .busy_o       (track_busy)
  );

  // The flag stays hidden while the entry is still the one written, which matters when its
  // failed last word waits in the holding register.
  logic [ENTRIES-1:0] writing_map;
  logic [ENTRIES-1:0] shown_aborted;

  always_comb begin
    writing_map = '0;
    if (wr_active) begin
      writing_map[wr_entry] = 1'b1;
    end
  end

  assign shown_aborted = track_aborted & ~writing_map;
  assign aborted_o = tls_entry_map_t'(shown_aborted);

  // The marker entry stays outside the free list.
  tls_credit_alloc #(
      .COUNT(TLP_ENTRIES)
  ) u_entry_alloc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (entry_take),
      .free_i (entry_free[TLP_ENTRIES-1:0]),
      .avail_o(entry_avail),
      .index_o(entry_next)
  );

  // LINK
  logic link_valid_q;
  tls_link_t link_q;
  logic link_input;
  logic turn_off_drop;

  // A PME_Turn_Off dropped for want of a live port holds no entry but is still linked, with an
  // empty mask, at its clean last word. The power unit answers it with its own PME_TO_Ack.
  assign turn_off_drop = tlp_drop && !tlp_ovf && tlp_info.turn_off && in_word_i.eop &&
      !in_word_i.fail;
  assign link_input = word_fire && ((tlp_store &&
      ((in_word_i.sop && (tlp_info.action == ACT_FORWARD) && !sop_unlinked) ||
       (in_word_i.eop && (tlp_info.action != ACT_FORWARD) && !in_word_i.fail))) ||
      turn_off_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_q       <= '0;
    end else begin
      link_valid_q <= link_input || marker_link;
      if (marker_link) begin
        link_q.src         <= tls_port_t'(PORT);
        link_q.entry       <= tls_entry_t'(MARKER_ENTRY);
        link_q.egress_mask <= marker_mask;
        link_q.info        <= marker_info;
      end else if (word_fire) begin
        link_q.src         <= tls_port_t'(PORT);
        link_q.entry       <= tls_entry_t'(tlp_entry);
        link_q.egress_mask <= turn_off_drop ? '0 : tlp_mask;
        link_q.info        <= tlp_info;
      end
    end
  end

  assign link_valid_o = link_valid_q;
  assign link_o = link_q;

  // UNLINK
  // A linked TLP that ends failed leaves from the same stage as a link, so the next word 0 of
  // this port is linked after it. The orders answer one cycle later with the egresses where it
  // was still queued, and those count as released.
  logic unlink_start;

  assign unlink_start = fin_valid && fin_aborted && !fin_unlink && (fin_info.action == ACT_FORWARD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlink_valid_q <= 1'b0;
      unlink_q <= '0;
      unlink_done_valid_q <= 1'b0;
      unlink_done_entry_q <= '0;
    end else begin
      unlink_valid_q <= unlink_start;
      if (unlink_start) begin
        unlink_q.src <= tls_port_t'(PORT);
        unlink_q.entry <= tls_entry_t'(fin_entry);
        unlink_q.egress_mask <= fin_mask;
        unlink_q.info <= fin_info;
      end
      unlink_done_valid_q <= unlink_valid_q;
      if (unlink_valid_q) begin
        unlink_done_entry_q <= EIDX_W'(unlink_q.entry);
      end
    end
  end

  assign unlink_valid_o = unlink_valid_q;
  assign unlink_o = unlink_q;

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
  assign open_rise = !open_q && !port_rst_i && !track_allocated && !store_hold && !marker_owed_q
      && !cut_owed_i;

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

  // The port takes nothing new until every entry from before its reset is freed, so while it
  // is closed every entry it holds is old.
  assign old_o = MARKER_EN && (port_rst_i || !open_q);
  assign holds_o = in_tlp_q || store_busy || track_busy || rx_busy || err_valid_q || marker_owed_q;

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

  a_hold_blocks_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_hold |-> !in_ready_o);

  a_turn_off_one_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      word_fire && tlp_info.turn_off |-> in_word_i.sop && in_word_i.eop)
  else $error("tls_credit: PME_Turn_Off flag on a TLP longer than one word");

  a_marker_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_link |-> !link_input && !input_fin);

  a_unlink_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unlink_valid_q |-> !link_valid_q)
  else $error("tls_credit: link and unlink in one cycle");

  a_marker_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_owed_q |-> !open_q);

  a_begin_outside_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_begin_i |-> !port_rst_i)
  else $error("tls_credit: reset condition reported while the port is in reset");

  if (!MARKER_EN) begin : g_no_marker
    a_upstream_no_marker :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !marker_owed_q && !marker_busy_q && !marker_due_q);
  end

  a_sizes_fit :
  assert property (@(posedge clk_i) (ENTRIES <= MAX_ENTRIES) && (CHUNKS <= MAX_CHUNKS));

  // A stored TLP is at most Max_Payload_Size, so its data credits fit the entry's field.
  a_stored_dcred_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_take |-> (32'(in_desc_i.rx_dcred) < (1 << TLP_DCRED_W)))
  else $error("tls_credit: stored TLP with %0d data credits", in_desc_i.rx_dcred);

  // Mask of every allocated entry, kept for the release check only
  logic [ENTRIES-1:0][NUM_PORTS-1:0] check_mask_q;

  always_ff @(posedge clk_i) begin
    if (alloc_valid) begin
      check_mask_q[alloc_entry] <= alloc_mask;
    end
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_release_mask_check
    a_release_in_mask :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rel_valid_i[e] |-> check_mask_q[rel_index[e]][e])
    else $error("tls_credit: entry %0d released by egress %0d outside its mask", rel_index[e], e);
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_unlink_mask_check
    a_unlink_in_mask :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unlink_done_i[e] |-> check_mask_q[unlink_done_entry_q][e])
    else $error("tls_credit: entry %0d unlinked by egress %0d outside its mask",
                unlink_done_entry_q, e);
  end

  a_closed_takes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_q |-> !in_ready_o);

  // PME_TURN_OFF WINDOWS
  // The take masked the copies with the ports live in that cycle, so a port of the link's mask
  // that is not live now saw its reset condition appear in the link cycle.
  if (PORT == 0) begin : g_turn_off_cover
    c_turn_off_reset_before_link :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        link_valid_q && link_q.info.turn_off
        && ((link_q.egress_mask[NUM_PORTS-1:1] & ~port_live_i[NUM_PORTS-1:1]) != '0));
  end
`endif

endmodule
