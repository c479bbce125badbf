// Proof harness of the ordering queues of one egress with two sources.
module tls_fv_order
  import tls_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned IDS = 1,
    localparam int unsigned NUM_SRC = 2,
    localparam int unsigned PORT = 1,
    localparam int unsigned IDX_W = $clog2(ENTRIES),
    localparam int unsigned AHEAD_W = $clog2(ENTRIES + 1),
    localparam int unsigned SEQ_W = $clog2(ENTRIES + 1) + 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [NUM_SRC-1:0]            link_try_i,
    input logic [NUM_SRC-1:0][IDX_W-1:0] link_entry_i,
    input logic [NUM_SRC-1:0][      1:0] link_cls_i,
    input logic [NUM_SRC-1:0]            link_here_i,     // mask bit of this egress
    input logic [NUM_SRC-1:0]            link_other_i,    // mask bit of the other egress
    input logic [NUM_SRC-1:0]            link_ro_i,
    input logic [NUM_SRC-1:0]            link_ido_i,
    input logic [NUM_SRC-1:0]            link_id_i,       // requester or completer ID
    input logic [NUM_SRC-1:0]            unlink_try_i,
    input logic                          relink_try_i,
    input logic [  IDX_W-1:0]            relink_entry_i,
    input logic                          pop_try_i,
    input logic                          pop_src_i,
    input logic [        1:0]            pop_cls_i,
    input logic                          track_src_i,     // held constant
    input logic [  IDX_W-1:0]            track_entry_i    // held constant
);

  // PROOF CONFIGURATION
  function automatic tls_cfg_t proof_cfg();
    tls_cfg_t cfg;
    cfg = tls_cfg_build(2, 128);
    cfg.num_dsp = NUM_SRC - 1;
    cfg.up_hdr_entries = ENTRIES;
    cfg.dn_hdr_entries = ENTRIES;
    cfg.ido_ids = IDS;
    return cfg;
  endfunction

  localparam tls_cfg_t CFG = proof_cfg();

  // LINK OF A FORWARDED TLP
  function automatic tls_link_t forward_link(int unsigned src, logic [IDX_W-1:0] entry, logic here,
                                             logic other, logic [1:0] cls, logic ro, logic ido,
                                             logic id);
    tls_link_t link_word;
    link_word = '0;
    link_word.src = tls_port_t'(src);
    link_word.entry = tls_entry_t'(entry);
    link_word.egress_mask[PORT] = here;
    link_word.egress_mask[1-PORT] = other;
    link_word.info.action = ACT_FORWARD;
    link_word.info.cls = tls_class_e'(cls);
    link_word.info.ro = ro;
    link_word.info.ido = ido;
    link_word.info.ido_id = tls_id_t'(id);
    return link_word;
  endfunction

  // SHADOW OF EVERY ENTRY
  logic [NUM_SRC-1:0][ENTRIES-1:0] queued_q;
  logic [NUM_SRC-1:0][ENTRIES-1:0][1:0] cls_q;
  logic [NUM_SRC-1:0][ENTRIES-1:0] id_q;
  logic [NUM_SRC-1:0][ENTRIES-1:0] ro_q;
  logic [NUM_SRC-1:0][ENTRIES-1:0] ido_q;
  logic [NUM_SRC-1:0][ENTRIES-1:0] relinked_q;
  logic [NUM_SRC-1:0][ENTRIES-1:0][IDX_W-1:0] pos_q;  // place in its list, zero at the head

  // STIMULUS
  // Raw inputs are masked by the handshake rules: a buffer entry is linked here at most once
  // until it is popped, a relink holds until taken, and only an eligible head is popped.
  // A failed TLP is unlinked at most once, only while it is the last TLP its source linked, and
  // never in the cycle of a link of its source.
  logic [NUM_SRC-1:0] link_valid;
  tls_link_t [NUM_SRC-1:0] link;
  logic [NUM_SRC-1:0] unlink_valid;
  logic [NUM_SRC-1:0] open_q;  // last link still open to an unlink
  logic [NUM_SRC-1:0][IDX_W-1:0] open_entry_q;
  logic [NUM_SRC-1:0][1:0] open_cls_q;
  logic [NUM_SRC-1:0] open_here_q;
  logic [NUM_SRC-1:0] open_other_q;
  logic [NUM_SRC-1:0] open_ro_q;
  logic [NUM_SRC-1:0] open_ido_q;
  logic [NUM_SRC-1:0] open_id_q;
  tls_link_t [NUM_SRC-1:0] open_link;
  logic relink_pending_q;
  logic [IDX_W-1:0] relink_entry_q;
  logic relink_ready;
  logic relink_take;
  tls_qinfo_t relink_info;

  // A relink joins the list of source PORT, so an unlink of that source waits for it.
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_unlink
    assign unlink_valid[s] = rst_ni && unlink_try_i[s] && open_q[s] &&
        !((s == PORT) && relink_pending_q);
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_link
    logic busy;
    assign busy = queued_q[s][link_entry_i[s]] ||
        ((s == PORT) && relink_pending_q && (relink_entry_q == link_entry_i[s]));
    assign link_valid[s] = rst_ni && link_try_i[s] && (link_cls_i[s] != 2'd3) &&
        (32'(link_entry_i[s]) < ENTRIES) && !unlink_valid[s] &&
        !(link_here_i[s] && busy);

    assign link[s] = forward_link(s, link_entry_i[s], link_here_i[s], link_other_i[s],
                                  link_cls_i[s], link_ro_i[s], link_ido_i[s], link_id_i[s]);
  end

  always_comb begin
    relink_info = '0;
    relink_info.action = ACT_CPL_GEN;
    relink_info.cls = CLS_CPL;
    relink_info.nwords = tls_widx_t'(1);
    relink_info.cpl_status = CPL_UR;
    relink_info.relinked = 1'b1;
    relink_info.owner = tls_port_t'(1 - PORT);
  end

  assign relink_take = relink_pending_q && relink_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relink_pending_q <= 1'b0;
      relink_entry_q   <= '0;
    end else if (!relink_pending_q || relink_ready) begin
      relink_pending_q <= relink_try_i && (32'(relink_entry_i) < ENTRIES) &&
          !queued_q[PORT][relink_entry_i] &&
          !(link_valid[PORT] && (link_entry_i[PORT] == relink_entry_i)) &&
          !(relink_take && (relink_entry_q == relink_entry_i));
      relink_entry_q <= relink_entry_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      open_entry_q <= '0;
      open_cls_q <= '0;
      open_here_q <= '0;
      open_other_q <= '0;
      open_ro_q <= '0;
      open_ido_q <= '0;
      open_id_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (link_valid[s]) begin
          open_q[s] <= 1'b1;
          open_entry_q[s] <= link_entry_i[s];
          open_cls_q[s] <= link_cls_i[s];
          open_here_q[s] <= link_here_i[s];
          open_other_q[s] <= link_other_i[s];
          open_ro_q[s] <= link_ro_i[s];
          open_ido_q[s] <= link_ido_i[s];
          open_id_q[s] <= link_id_i[s];
        end else if (unlink_valid[s] || ((s == PORT) && relink_take)) begin
          open_q[s] <= 1'b0;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_open
    assign open_link[s] = forward_link(s, open_entry_q[s], open_here_q[s], open_other_q[s],
                                       open_cls_q[s], open_ro_q[s], open_ido_q[s], open_id_q[s]);
  end

  // DUT
  logic       [NUM_SRC-1:0][NUM_CLASSES-1:0] head_valid;
  logic       [NUM_SRC-1:0][NUM_CLASSES-1:0] head_eligible;
  tls_entry_t [NUM_SRC-1:0][NUM_CLASSES-1:0] head_entry;
  tls_qinfo_t [NUM_SRC-1:0][NUM_CLASSES-1:0] head_info;
  logic                                      pop_valid;
  logic                                      queued;
  logic                                      occupied;
  logic       [NUM_SRC-1:0]                  unlink_done;

  assign pop_valid = rst_ni && pop_try_i && (pop_cls_i != 2'd3) &&
      head_valid[pop_src_i][pop_cls_i] && head_eligible[pop_src_i][pop_cls_i];

  tls_order #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_valid_i   (link_valid),
      .link_i         (link),
      .unlink_valid_i (unlink_valid),
      .unlink_i       (open_link),
      .unlink_done_o  (unlink_done),
      .relink_valid_i (relink_pending_q),
      .relink_entry_i (tls_entry_t'(relink_entry_q)),
      .relink_info_i  (relink_info),
      .relink_ready_o (relink_ready),
      .head_valid_o   (head_valid),
      .head_eligible_o(head_eligible),
      .head_entry_o   (head_entry),
      .head_info_o    (head_info),
      .pop_valid_i    (pop_valid),
      .pop_src_i      (tls_port_t'(pop_src_i)),
      .pop_cls_i      (tls_class_e'(pop_cls_i)),
      .queued_o       (queued),
      .occupied_o     (occupied)
  );

  // SHADOW UPDATE
  logic [IDX_W-1:0] pop_entry;
  logic [NUM_SRC-1:0][IDX_W-1:0] unlink_entry;
  logic [NUM_SRC-1:0] unlink_held;  // still queued here and not popped now
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0][ENTRIES-1:0] mates;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0][AHEAD_W-1:0] mate_count;
  logic [NUM_SRC-1:0] list_take;
  logic [NUM_SRC-1:0][1:0] take_cls;
  logic [NUM_SRC-1:0][IDX_W-1:0] take_entry;
  logic [NUM_SRC-1:0][IDX_W-1:0] take_pos;

  assign pop_entry = IDX_W'(head_entry[pop_src_i][pop_cls_i]);

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int e = 0; e < ENTRIES; e++) begin
          mates[s][c][e] = queued_q[s][e] && (cls_q[s][e] == 2'(c));
        end
        mate_count[s][c] = AHEAD_W'($countones(mates[s][c]));
      end
      unlink_entry[s] = open_entry_q[s];
      unlink_held[s] = unlink_valid[s] && open_here_q[s] &&
          queued_q[s][unlink_entry[s]] &&
          !(pop_valid && (pop_src_i == 1'(s)) && (pop_entry == unlink_entry[s]));
      list_take[s] = (link_valid[s] && link_here_i[s]) || ((s == PORT) && relink_take);
      take_cls[s] = ((s == PORT) && relink_take) ? CLS_CPL : link_cls_i[s];
      take_entry[s] = ((s == PORT) && relink_take) ? relink_entry_q : link_entry_i[s];
      take_pos[s] = IDX_W'(mate_count[s][take_cls[s]] -
          AHEAD_W'(pop_valid && (pop_src_i == 1'(s)) && (pop_cls_i == take_cls[s])));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      cls_q <= '0;
      id_q <= '0;
      ro_q <= '0;
      ido_q <= '0;
      relinked_q <= '0;
      pos_q <= '0;
    end else begin
      if (pop_valid) begin
        queued_q[pop_src_i][pop_entry] <= 1'b0;
        for (int e = 0; e < ENTRIES; e++) begin
          if (mates[pop_src_i][pop_cls_i][e] && (pos_q[pop_src_i][e] != '0)) begin
            pos_q[pop_src_i][e] <= pos_q[pop_src_i][e] - 1'b1;
          end
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (unlink_held[s]) begin
          queued_q[s][unlink_entry[s]] <= 1'b0;
        end
        if (list_take[s]) begin
          queued_q[s][take_entry[s]] <= 1'b1;
          cls_q[s][take_entry[s]] <= take_cls[s];
          pos_q[s][take_entry[s]] <= take_pos[s];
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (link_valid[s] && link_here_i[s]) begin
          id_q[s][link_entry_i[s]] <= link_id_i[s];
          ro_q[s][link_entry_i[s]] <= link_ro_i[s];
          ido_q[s][link_entry_i[s]] <= link_ido_i[s];
          relinked_q[s][link_entry_i[s]] <= 1'b0;
        end
      end
      if (relink_take) begin
        id_q[PORT][relink_entry_q] <= 1'b0;
        ro_q[PORT][relink_entry_q] <= 1'b0;
        ido_q[PORT][relink_entry_q] <= 1'b0;
        relinked_q[PORT][relink_entry_q] <= 1'b1;
      end
    end
  end

  // Queue information an entry was linked with
  function automatic tls_qinfo_t shadow_info(logic [1:0] cls, logic ro, logic ido, logic id,
                                             logic relinked);
    tls_qinfo_t info;
    if (relinked) begin
      info = relink_info;
    end else begin
      info = '0;
      info.action = ACT_FORWARD;
      info.cls = tls_class_e'(cls);
      info.ro = ro;
      info.ido = ido;
      info.ido_id = tls_id_t'(id);
    end
    return info;
  endfunction

  // UNLINK ANSWER
  logic [NUM_SRC-1:0] unlinked_q;  // an unlink took an entry in the last cycle
  logic [NUM_SRC-1:0][1:0] unlinked_cls_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlinked_q <= '0;
      unlinked_cls_q <= '0;
    end else begin
      unlinked_q <= unlink_held;
      for (int s = 0; s < NUM_SRC; s++) begin
        unlinked_cls_q[s] <= open_cls_q[s];
      end
    end
  end

  // TRACKED ENTRY
  // One entry of one source, chosen freely and held, is followed through every visit to this
  // egress with the entries of its list ahead of it and the posted requests linked before it.
  logic track_src_q;
  logic [IDX_W-1:0] track_entry_q;
  logic track_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_started_q <= 1'b0;
      track_src_q <= 1'b0;
      track_entry_q <= '0;
    end else begin
      track_started_q <= 1'b1;
      track_src_q <= track_src_i;
      track_entry_q <= track_entry_i;
    end
  end

  logic track_link;
  logic track_relink;
  logic track_pop;
  logic track_unlink;
  logic [1:0] link_cls_tracked;
  logic [ENTRIES-1:0] list_mates;
  logic [ENTRIES-1:0] posted_before;
  logic [ENTRIES-1:0] popped_now;
  logic list_pop_now;

  assign track_link = link_valid[track_src_i] && link_here_i[track_src_i] &&
      (link_entry_i[track_src_i] == track_entry_i);
  assign track_relink = relink_take && (track_src_i == 1'(PORT)) &&
      (relink_entry_q == track_entry_i);
  assign track_pop = pop_valid && (pop_src_i == track_src_i) && (pop_entry == track_entry_i);
  assign track_unlink = unlink_held[track_src_i] && (unlink_entry[track_src_i] == track_entry_i);
  assign link_cls_tracked = track_relink ? CLS_CPL : link_cls_i[track_src_i];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      popped_now[e] = pop_valid && (pop_src_i == track_src_i) && (pop_entry == IDX_W'(e));
      list_mates[e] = queued_q[track_src_i][e] && (cls_q[track_src_i][e] == link_cls_tracked);
      posted_before[e] = queued_q[track_src_i][e] && (cls_q[track_src_i][e] == CLS_P) &&
          !popped_now[e];
    end
  end

  assign list_pop_now = pop_valid && (pop_src_i == track_src_i) && (pop_cls_i == link_cls_tracked);

  logic t_queued_q;
  logic [1:0] t_cls_q;
  tls_qinfo_t t_info_q;
  logic [AHEAD_W-1:0] t_ahead_q;
  logic [ENTRIES-1:0] t_posted_q;  // P of its source linked before it and still queued
  logic t_list_pop;
  logic t_unlinked_q;  // taken out by an unlink and not linked since

  assign t_list_pop = pop_valid && (pop_src_i == track_src_q) && (pop_cls_i == t_cls_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_queued_q <= 1'b0;
      t_cls_q <= '0;
      t_info_q <= '0;
      t_ahead_q <= '0;
      t_posted_q <= '0;
      t_unlinked_q <= 1'b0;
    end else if (track_link || track_relink) begin
      t_queued_q <= 1'b1;
      t_unlinked_q <= 1'b0;
      t_cls_q <= link_cls_tracked;
      t_info_q <= track_relink ? relink_info : link[track_src_i].info;
      t_ahead_q <= AHEAD_W'($countones(list_mates)) - AHEAD_W'(list_pop_now);
      t_posted_q <= posted_before;
    end else begin
      if (track_pop) begin
        t_queued_q <= 1'b0;
      end
      if (track_unlink) begin
        t_queued_q   <= 1'b0;
        t_unlinked_q <= 1'b1;
      end
      if (t_list_pop && !track_pop && (t_ahead_q != '0)) begin
        t_ahead_q <= t_ahead_q - 1'b1;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (popped_now[e] ||
            (unlink_held[track_src_q] && (unlink_entry[track_src_q] == IDX_W'(e)))) begin
          t_posted_q[e] <= 1'b0;
        end
      end
    end
  end

  // LISTS AS THE SHADOW SEES THEM
  // Oldest, second and youngest entry of each list, and the same registers in the unit.
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0][ENTRIES-1:0][IDX_W-1:0] shadow_at;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0][IDX_W-1:0] shadow_youngest;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0] list_matches;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int p = 0; p < ENTRIES; p++) begin
          shadow_at[s][c][p] = '0;
          for (int e = 0; e < ENTRIES; e++) begin
            if (mates[s][c][e] && (pos_q[s][e] == IDX_W'(p))) begin
              shadow_at[s][c][p] = IDX_W'(e);
            end
          end
        end
        shadow_youngest[s][c] = shadow_at[s][c][IDX_W'(mate_count[s][c]-1'b1)];
      end
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_unit_source
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_unit_list
      logic [AHEAD_W-1:0] count;
      logic [  IDX_W-1:0] head;
      logic [  IDX_W-1:0] tail;

      assign count = AHEAD_W'(u_order.g_source[s].u_source.g_list[c].u_list.count_q);
      assign head = IDX_W'(u_order.g_source[s].u_source.g_list[c].u_list.head_q.entry);
      assign tail = IDX_W'(u_order.g_source[s].u_source.g_list[c].u_list.tail_q);
      assign list_matches[s][c] = (count == mate_count[s][c]) &&
          ((count == '0) || ((head == shadow_at[s][c][0]) && (tail == shadow_youngest[s][c])));
    end
  end

  // PROPERTY TERMS
  logic stable_track;
  logic t_at_head;
  logic t_head_seen;
  logic t_head_any;
  logic t_eligible;
  logic t_posted_left;
  logic t_same_id_left;
  logic t_may_pass;
  logic [ENTRIES-1:0] same_id;
  logic [NUM_SRC-1:0] unlinked_list_ok;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      same_id[e] = (id_q[track_src_q][e] == t_info_q.ido_id[0]);
    end
    t_head_any = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (head_valid[track_src_q][c] && (IDX_W'(head_entry[track_src_q][c]) == track_entry_q)) begin
        t_head_any = 1'b1;
      end
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      unlinked_list_ok[s] = !unlinked_q[s] || list_matches[s][unlinked_cls_q[s]];
    end
  end

  assign stable_track = (track_src_i == track_src_q) && (track_entry_i == track_entry_q);
  assign t_at_head = t_queued_q && (t_ahead_q == '0);
  assign t_head_seen = head_valid[track_src_q][t_cls_q] &&
      (IDX_W'(head_entry[track_src_q][t_cls_q]) == track_entry_q) &&
      (head_info[track_src_q][t_cls_q] == t_info_q);
  assign t_eligible = head_eligible[track_src_q][t_cls_q];
  assign t_posted_left = (t_posted_q == '0);
  assign t_same_id_left = ((t_posted_q & same_id) == '0);
  assign t_may_pass = t_posted_left || (t_cls_q == CLS_P) ||
      ((t_cls_q == CLS_CPL) && (t_info_q.ro || t_info_q.relinked)) ||
      (t_info_q.ido && t_same_id_left);

  logic check;
  assign check = rst_ni && track_started_q;

  // INVARIANTS
  // The stamp proofs take the i_ invariants as assumptions, since the list proofs prove them
  // with the same stimulus.
  localparam int unsigned INFO_W = $bits(tls_qinfo_t);
  localparam int unsigned NODE_W = IDX_W + INFO_W + 1 + SEQ_W;

  // Strengthening invariants for the unbounded proofs. They tie every list register, the
  // next-pointer store and the P counters of the unit to the shadow. The random run checks
  // every one of them as a concurrent twin of the same name.
`ifndef FORMAL
`define FV_INVARIANTS
`define FV_STAMP_INVARIANTS
`endif

`ifdef FV_INVARIANTS
  logic [NUM_SRC-1:0][SEQ_W-1:0] posted_popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_popped_q <= '0;
    end else if (pop_valid && (pop_cls_i == CLS_P)) begin
      posted_popped_q[pop_src_i] <= posted_popped_q[pop_src_i] + 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      i_relink_free : assert (!relink_pending_q || !queued_q[PORT][relink_entry_q]);
      i_started :
      assert (track_started_q || ((queued_q == '0) && (open_q == '0) && !relink_pending_q &&
          !t_queued_q && !t_unlinked_q && (t_posted_q == '0)));
      if (check) begin
        i_track_queued : assert (t_queued_q == queued_q[track_src_q][track_entry_q]);
        i_track_unlinked : assert (!t_unlinked_q || !t_queued_q);
        if (t_queued_q) begin
          i_track_class : assert (t_cls_q == cls_q[track_src_q][track_entry_q]);
          i_track_ahead : assert (t_ahead_q == AHEAD_W'(pos_q[track_src_q][track_entry_q]));
          i_track_info :
          assert (t_info_q == shadow_info(
              cls_q[track_src_q][track_entry_q],
              ro_q[track_src_q][track_entry_q],
              ido_q[track_src_q][track_entry_q],
              id_q[track_src_q][track_entry_q],
              relinked_q[track_src_q][track_entry_q]
          ));
          i_track_posted : assert ((t_posted_q & ~mates[track_src_q][CLS_P]) == '0);
        end
      end
    end
  end
`else
  i_relink_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !relink_pending_q || !queued_q[PORT][relink_entry_q]);

  i_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      track_started_q || ((queued_q == '0) && (open_q == '0) && !relink_pending_q &&
      !t_queued_q && !t_unlinked_q && (t_posted_q == '0)));

  i_track_queued :
  assert property (@(posedge clk_i) disable iff (!check)
      t_queued_q == queued_q[track_src_q][track_entry_q]);

  i_track_unlinked :
  assert property (@(posedge clk_i) disable iff (!check) t_unlinked_q |-> !t_queued_q);

  i_track_class :
  assert property (@(posedge clk_i) disable iff (!check)
      t_queued_q |-> t_cls_q == cls_q[track_src_q][track_entry_q]);

  i_track_ahead :
  assert property (@(posedge clk_i) disable iff (!check)
      t_queued_q |-> t_ahead_q == AHEAD_W'(pos_q[track_src_q][track_entry_q]));

  i_track_info :
  assert property (@(posedge clk_i) disable iff (!check)
      t_queued_q |-> t_info_q == shadow_info(
      cls_q[track_src_q][track_entry_q],
      ro_q[track_src_q][track_entry_q],
      ido_q[track_src_q][track_entry_q],
      id_q[track_src_q][track_entry_q],
      relinked_q[track_src_q][track_entry_q]
  ));

  i_track_posted :
  assert property (@(posedge clk_i) disable iff (!check)
      t_queued_q |-> (t_posted_q & ~mates[track_src_q][CLS_P]) == '0);
`endif

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_source_invariant
    logic [SEQ_W-1:0] linked;
    logic [SEQ_W-1:0] popped;
    logic fetch_valid;
    logic [1:0] fetch_cls;

    assign linked = u_order.g_source[s].u_source.linked_q;
    assign popped = u_order.g_source[s].u_source.popped_q;
    assign fetch_valid = u_order.g_source[s].u_source.fetch_valid_q;
    assign fetch_cls = u_order.g_source[s].u_source.fetch_cls_q;

`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        i_posted_popped : assert (popped == posted_popped_q[s]);
        i_posted_linked : assert (linked == popped + SEQ_W'(mate_count[s][CLS_P]));
        i_fetch_class : assert (!fetch_valid || (fetch_cls != 2'd3));
        i_open_link :
        assert (!(open_q[s] && open_here_q[s] && queued_q[s][open_entry_q[s]]) ||
            ((cls_q[s][open_entry_q[s]] == open_cls_q[s]) &&
             (pos_q[s][open_entry_q[s]] == IDX_W'(mate_count[s][open_cls_q[s]] - 1'b1)) &&
             (ro_q[s][open_entry_q[s]] == open_ro_q[s]) &&
             (ido_q[s][open_entry_q[s]] == open_ido_q[s]) &&
             (id_q[s][open_entry_q[s]] == open_id_q[s]) && !relinked_q[s][open_entry_q[s]]));
      end
    end
`else
    i_posted_popped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) popped == posted_popped_q[s]);

    i_posted_linked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        linked == popped + SEQ_W'(mate_count[s][CLS_P]));

    i_fetch_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid |-> fetch_cls != 2'd3);

    i_open_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q[s] && open_here_q[s] && queued_q[s][open_entry_q[s]] |->
        (cls_q[s][open_entry_q[s]] == open_cls_q[s]) &&
        (pos_q[s][open_entry_q[s]] == IDX_W'(mate_count[s][open_cls_q[s]] - 1'b1)) &&
        (ro_q[s][open_entry_q[s]] == open_ro_q[s]) &&
        (ido_q[s][open_entry_q[s]] == open_ido_q[s]) &&
        (id_q[s][open_entry_q[s]] == open_id_q[s]) && !relinked_q[s][open_entry_q[s]]);
`endif

    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_invariant
`ifdef FORMAL
      always_comb begin
        if (rst_ni && queued_q[s][e]) begin
          i_shadow_class : assert (cls_q[s][e] != 2'd3);
          i_shadow_place : assert (AHEAD_W'(pos_q[s][e]) < mate_count[s][cls_q[s][e]]);
          i_shadow_relinked :
          assert (!relinked_q[s][e] || ((s == PORT) && (cls_q[s][e] == CLS_CPL) &&
              !ro_q[s][e] && !ido_q[s][e] && !id_q[s][e]));
        end
      end
`else
      i_shadow_class :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          queued_q[s][e] |-> cls_q[s][e] != 2'd3);

      i_shadow_place :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          queued_q[s][e] |-> AHEAD_W'(pos_q[s][e]) < mate_count[s][cls_q[s][e]]);

      i_shadow_relinked :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          queued_q[s][e] && relinked_q[s][e] |-> (s == PORT) && (cls_q[s][e] == CLS_CPL) &&
          !ro_q[s][e] && !ido_q[s][e] && !id_q[s][e]);
`endif

      for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
`ifdef FORMAL
        always_comb begin
          if (rst_ni && queued_q[s][e] && queued_q[s][f] && (cls_q[s][e] == cls_q[s][f])) begin
            i_shadow_distinct : assert (pos_q[s][e] != pos_q[s][f]);
          end
        end
`else
        i_shadow_distinct :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            queued_q[s][e] && queued_q[s][f] && (cls_q[s][e] == cls_q[s][f]) |->
            pos_q[s][e] != pos_q[s][f]);
`endif
      end
    end

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_list_invariant
      logic [AHEAD_W-1:0] count;
      logic head_valid_reg;
      logic [IDX_W-1:0] head;
      tls_qinfo_t head_node_info;
      logic second_valid_reg;
      logic [IDX_W-1:0] second;
      tls_qinfo_t second_info;
      logic [IDX_W-1:0] tail;
      logic [IDX_W-1:0] before_tail;
      logic before_known;
      logic [ENTRIES-1:0][IDX_W-1:0] at;
      logic [AHEAD_W-1:0] length;

      assign count = u_order.g_source[s].u_source.g_list[c].u_list.count_q;
      assign head_valid_reg = u_order.g_source[s].u_source.g_list[c].u_list.head_valid_q;
      assign head = IDX_W'(u_order.g_source[s].u_source.g_list[c].u_list.head_q.entry);
      assign head_node_info = u_order.g_source[s].u_source.g_list[c].u_list.head_q.info;
      assign second_valid_reg = u_order.g_source[s].u_source.g_list[c].u_list.second_valid_q;
      assign second = IDX_W'(u_order.g_source[s].u_source.g_list[c].u_list.second.entry);
      assign second_info = u_order.g_source[s].u_source.g_list[c].u_list.second.info;
      assign tail = IDX_W'(u_order.g_source[s].u_source.g_list[c].u_list.tail_q);
      assign before_tail = IDX_W'(u_order.g_source[s].u_source.g_list[c].u_list.before_tail_q);
      assign before_known = u_order.g_source[s].u_source.g_list[c].u_list.before_known_q;
      assign at = shadow_at[s][c];
      assign length = mate_count[s][c];

`ifdef FORMAL
      always_comb begin
        if (rst_ni) begin
          i_count : assert (count == length);
          i_head_valid : assert (head_valid_reg == (length != '0));
          i_second_source :
          assert ((second_valid_reg || (fetch_valid && (fetch_cls == 2'(c)))) ==
              (length > AHEAD_W'(1)));
          i_second_single : assert (!(second_valid_reg && fetch_valid && (fetch_cls == 2'(c))));
          if (length != '0) begin
            i_head : assert (head == at[0]);
            i_head_info :
            assert (head_node_info == shadow_info(
                cls_q[s][at[0]],
                ro_q[s][at[0]],
                ido_q[s][at[0]],
                id_q[s][at[0]],
                relinked_q[s][at[0]]
            ));
            i_tail : assert (tail == at[IDX_W'(length-1'b1)]);
          end
          if (length > AHEAD_W'(1)) begin
            i_second : assert (second == at[1]);
            i_second_info :
            assert (second_info == shadow_info(
                cls_q[s][at[1]],
                ro_q[s][at[1]],
                ido_q[s][at[1]],
                id_q[s][at[1]],
                relinked_q[s][at[1]]
            ));
            i_before_tail : assert (!before_known || (before_tail == at[IDX_W'(length-2'd2)]));
            i_open_before :
            assert (!(open_q[s] && open_here_q[s] && queued_q[s][open_entry_q[s]] &&
                (open_cls_q[s] == 2'(c))) || before_known);
          end
        end
      end
`else
      i_count : assert property (@(posedge clk_i) disable iff (!rst_ni) count == length);

      i_head_valid :
      assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_reg == (length != '0));

      i_second_source :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (second_valid_reg || (fetch_valid && (fetch_cls == 2'(c)))) == (length > AHEAD_W'(1)));

      i_second_single :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(second_valid_reg && fetch_valid && (fetch_cls == 2'(c))));

      i_head :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (length != '0) |-> head == at[0]);

      i_head_info :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (length != '0) |-> head_node_info == shadow_info(
          cls_q[s][at[0]], ro_q[s][at[0]], ido_q[s][at[0]], id_q[s][at[0]], relinked_q[s][at[0]]
      ));

      i_tail :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (length != '0) |-> tail == at[IDX_W'(length-1'b1)]);

      i_second :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (length > AHEAD_W'(1)) |-> second == at[1]);

      i_second_info :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (length > AHEAD_W'(1)) |-> second_info == shadow_info(
          cls_q[s][at[1]], ro_q[s][at[1]], ido_q[s][at[1]], id_q[s][at[1]], relinked_q[s][at[1]]
      ));

      i_before_tail :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (length > AHEAD_W'(1)) && before_known |-> before_tail == at[IDX_W'(length-2'd2)]);

      i_open_before :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (length > AHEAD_W'(1)) && open_q[s] && open_here_q[s] && queued_q[s][open_entry_q[s]] &&
          (open_cls_q[s] == 2'(c)) |-> before_known);
`endif

      // Next pointer of every entry but the tail
      for (genvar p = 0; p + 1 < ENTRIES; p++) begin : g_next_invariant
        logic [NODE_W-1:0] word;
        assign word = u_order.g_source[s].u_source.u_next.g_flop.mem[at[p]];

`ifdef FORMAL
        always_comb begin
          if (rst_ni && (length > AHEAD_W'(p + 1))) begin
            i_next : assert (IDX_W'(word[NODE_W-1-:IDX_W]) == at[p+1]);
            i_next_info :
            assert (tls_qinfo_t'(word[NODE_W-1-IDX_W-:INFO_W]) == shadow_info(
                cls_q[s][at[p+1]],
                ro_q[s][at[p+1]],
                ido_q[s][at[p+1]],
                id_q[s][at[p+1]],
                relinked_q[s][at[p+1]]
            ));
          end
        end
`else
        i_next :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (length > AHEAD_W'(p + 1)) |-> IDX_W'(word[NODE_W-1-:IDX_W]) == at[p+1]);

        i_next_info :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (length > AHEAD_W'(p + 1)) |-> tls_qinfo_t'(word[NODE_W-1-IDX_W-:INFO_W]) ==
            shadow_info(
            cls_q[s][at[p+1]],
            ro_q[s][at[p+1]],
            ido_q[s][at[p+1]],
            id_q[s][at[p+1]],
            relinked_q[s][at[p+1]]
        ));
`endif
      end

      if (c != CLS_P) begin : g_aging_invariant
        logic [AHEAD_W-1:0] aging;
        logic [AHEAD_W-1:0] aged;
        logic ready;

        assign aging = u_order.g_source[s].u_source.g_list[c].u_list.g_ordered.aging_q;
        assign aged  = u_order.g_source[s].u_source.g_list[c].u_list.g_ordered.aged_q;
        assign ready = u_order.g_source[s].u_source.g_list[c].u_list.g_ordered.head_ready_q;

`ifdef FORMAL
        always_comb begin
          if (rst_ni) begin
            i_aging : assert ((aged <= aging) && (aging <= count));
            i_ready_head : assert (!ready || head_valid_reg);
          end
        end
`else
        i_aging :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (aged <= aging) && (aging <= count));

        i_ready_head :
        assert property (@(posedge clk_i) disable iff (!rst_ni) ready |-> head_valid_reg);
`endif
      end
    end
  end
`endif

  // STAMP INVARIANTS
  // Each entry keeps the stamp it was linked with and the posted requests queued ahead of it.
  // With them the stamps, the aging counts and the IDO table are tied to the shadow.
`ifdef FV_STAMP_INVARIANTS
  logic [NUM_SRC-1:0][ENTRIES-1:0] fenced_q;
  logic [NUM_SRC-1:0][ENTRIES-1:0][SEQ_W-1:0] stamp_q;
  logic [NUM_SRC-1:0][ENTRIES-1:0][ENTRIES-1:0] before_q;  // posted requests linked before it
  logic [NUM_SRC-1:0][ENTRIES-1:0] leaving;
  logic [NUM_SRC-1:0] take_fenced;
  logic [NUM_SRC-1:0][SEQ_W-1:0] take_stamp;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        leaving[s][e] = (pop_valid && (pop_src_i == 1'(s)) && (pop_entry == IDX_W'(e))) ||
            (unlink_held[s] && (unlink_entry[s] == IDX_W'(e)));
      end
    end
  end

  assign take_fenced[0] = u_order.g_source[0].u_source.take_node.fenced;
  assign take_fenced[1] = u_order.g_source[1].u_source.take_node.fenced;
  assign take_stamp[0]  = u_order.g_source[0].u_source.take_node.stamp;
  assign take_stamp[1]  = u_order.g_source[1].u_source.take_node.stamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q <= '0;
      stamp_q  <= '0;
      before_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        for (int e = 0; e < ENTRIES; e++) begin
          before_q[s][e] <= before_q[s][e] & ~leaving[s];
        end
        if (list_take[s]) begin
          fenced_q[s][take_entry[s]] <= take_fenced[s];
          stamp_q[s][take_entry[s]]  <= take_stamp[s];
          before_q[s][take_entry[s]] <= mates[s][CLS_P] & ~leaving[s];
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (check && t_queued_q) begin
      s_track_before : assert (t_posted_q == before_q[track_src_q][track_entry_q]);
    end
  end
`else
  s_track_before :
  assert property (@(posedge clk_i) disable iff (!check)
      t_queued_q |-> t_posted_q == before_q[track_src_q][track_entry_q]);
`endif

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_stamp_source
    logic [SEQ_W-1:0] popped;
    logic [2:0] low;
    logic [AHEAD_W-1:0] posted;
    logic [NUM_CLASSES-1:0][AHEAD_W-1:0] aging;
    logic [NUM_CLASSES-1:0][AHEAD_W-1:0] aged;

    assign popped = u_order.g_source[s].u_source.popped_q;
    assign low = popped[2:0];
    assign posted = mate_count[s][CLS_P];
    assign aging[CLS_P] = '0;
    assign aged[CLS_P] = '0;
    assign aging[CLS_NP] = u_order.g_source[s].u_source.g_list[CLS_NP].u_list.g_ordered.aging_q;
    assign aged[CLS_NP] = u_order.g_source[s].u_source.g_list[CLS_NP].u_list.g_ordered.aged_q;
    assign aging[CLS_CPL] = u_order.g_source[s].u_source.g_list[CLS_CPL].u_list.g_ordered.aging_q;
    assign aged[CLS_CPL] = u_order.g_source[s].u_source.g_list[CLS_CPL].u_list.g_ordered.aged_q;

    // IDO table of the source, one row
    logic row_valid;
    logic row_live;
    tls_id_t row_id;
    logic [SEQ_W-1:0] row_stamp;
    logic evicted_live;
    logic [SEQ_W-1:0] evicted_stamp;
    logic undo_known;
    logic undo_valid;
    logic undo_live;
    tls_id_t undo_id;
    logic [SEQ_W-1:0] undo_stamp;
    logic undo_evict;
    logic undo_evicted_live;
    logic [SEQ_W-1:0] undo_evicted_stamp;
    logic unlink_posted_open;

    assign row_valid = u_order.g_source[s].u_source.u_ido.valid_q[0];
    assign row_live = u_order.g_source[s].u_source.u_ido.live_q[0];
    assign row_id = u_order.g_source[s].u_source.u_ido.id_q[0];
    assign row_stamp = u_order.g_source[s].u_source.u_ido.stamp_q[0];
    assign evicted_live = u_order.g_source[s].u_source.u_ido.evicted_live_q;
    assign evicted_stamp = u_order.g_source[s].u_source.u_ido.evicted_stamp_q;
    assign undo_known = u_order.g_source[s].u_source.u_ido.undo_known_q;
    assign undo_valid = u_order.g_source[s].u_source.u_ido.undo_valid_q;
    assign undo_live = u_order.g_source[s].u_source.u_ido.undo_live_q;
    assign undo_id = u_order.g_source[s].u_source.u_ido.undo_id_q;
    assign undo_stamp = u_order.g_source[s].u_source.u_ido.undo_stamp_q;
    assign undo_evict = u_order.g_source[s].u_source.u_ido.undo_evict_q;
    assign undo_evicted_live = u_order.g_source[s].u_source.u_ido.undo_evicted_live_q;
    assign undo_evicted_stamp = u_order.g_source[s].u_source.u_ido.undo_evicted_stamp_q;
    assign unlink_posted_open = open_q[s] && open_here_q[s] && (open_cls_q[s] == CLS_P) &&
        queued_q[s][open_entry_q[s]];

    // A table state is sound for a set of queued posted requests when a live stamp names the
    // youngest of its ID and the evicted stamp covers every other ID.
    function automatic logic table_sound(
        logic valid, logic live, tls_id_t id, logic [SEQ_W-1:0] stamp, logic ev_live,
        logic [SEQ_W-1:0] ev_stamp, logic [ENTRIES-1:0] set, logic [AHEAD_W-1:0] size);
      logic ok;
      logic [SEQ_W-1:0] ahead;
      logic [SEQ_W-1:0] ev_ahead;
      logic named;
      logic ev_named;
      ok = (!valid || (id[15:1] == '0)) && (valid || (size == '0));
      ahead = stamp - popped;
      ev_ahead = ev_stamp - popped;
      named = 1'b0;
      ev_named = 1'b0;
      if (valid && live) begin
        ok = ok && (ahead != '0) && (ahead <= SEQ_W'(size));
      end
      if (ev_live) begin
        ok = ok && (ev_ahead != '0) && (ev_ahead <= SEQ_W'(size));
      end
      for (int f = 0; f < ENTRIES; f++) begin
        if (set[f]) begin
          if (valid && (id_q[s][f] == id[0])) begin
            ok = ok && live && (SEQ_W'(pos_q[s][f]) < ahead);
            if (SEQ_W'(pos_q[s][f]) + 1'b1 == ahead) named = 1'b1;
          end else begin
            ok = ok && ev_live && (SEQ_W'(pos_q[s][f]) < ev_ahead);
          end
          if (SEQ_W'(pos_q[s][f]) + 1'b1 == ev_ahead) ev_named = 1'b1;
        end
      end
      ok = ok && (!(valid && live) || named) && (!ev_live || ev_named);
      return ok;
    endfunction

    logic [ENTRIES-1:0] posted_set;
    logic [ENTRIES-1:0] posted_kept;  // without the posted request an unlink can take
    logic [AHEAD_W-1:0] open_seq;

    assign posted_set = mates[s][CLS_P];
    always_comb begin
      posted_kept = posted_set;
      posted_kept[open_entry_q[s]] = 1'b0;
    end

`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        s_ido_table :
        assert (table_sound(
            row_valid, row_live, row_id, row_stamp, evicted_live, evicted_stamp, posted_set, posted
        ));
        s_ido_rank : assert (u_order.g_source[s].u_source.u_ido.rank_q[0] == '0);
        if (unlink_posted_open) begin
          s_undo_known : assert (undo_known);
          s_undo_target : assert (u_order.g_source[s].u_source.u_ido.undo_target_q == 1'b1);
          s_undo_rank : assert (u_order.g_source[s].u_source.u_ido.undo_rank_q == '0);
          s_undo_row :
          assert (row_valid && row_live && (row_id == tls_id_t'(open_id_q[s])) &&
              (row_stamp == popped + SEQ_W'(posted)));
          s_undo_sound :
          assert (table_sound(
              undo_valid,
              undo_live,
              undo_id,
              undo_stamp,
              undo_evict ? undo_evicted_live : evicted_live,
              undo_evict ? undo_evicted_stamp : evicted_stamp,
              posted_kept,
              posted - 1'b1
          ));
          s_undo_evicted :
          assert (!undo_evict || ((evicted_live == undo_live) && (evicted_stamp == undo_stamp)));
        end
      end
    end
`else
    s_ido_table :
    assert property (@(posedge clk_i) disable iff (!rst_ni) table_sound(
        row_valid, row_live, row_id, row_stamp, evicted_live, evicted_stamp, posted_set, posted
    ));

    s_ido_rank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_order.g_source[s].u_source.u_ido.rank_q[0] == '0);

    s_undo_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unlink_posted_open |-> undo_known);

    s_undo_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unlink_posted_open |-> u_order.g_source[s].u_source.u_ido.undo_target_q == 1'b1);

    s_undo_rank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unlink_posted_open |-> u_order.g_source[s].u_source.u_ido.undo_rank_q == '0);

    s_undo_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unlink_posted_open |-> row_valid && row_live && (row_id == tls_id_t'(open_id_q[s])) &&
        (row_stamp == popped + SEQ_W'(posted)));

    s_undo_sound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unlink_posted_open |-> table_sound(
        undo_valid,
        undo_live,
        undo_id,
        undo_stamp,
        undo_evict ? undo_evicted_live : evicted_live,
        undo_evict ? undo_evicted_stamp : evicted_stamp,
        posted_kept,
        posted - 1'b1
    ));

    s_undo_evicted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unlink_posted_open && undo_evict |->
        (evicted_live == undo_live) && (evicted_stamp == undo_stamp));
`endif

    for (genvar e = 0; e < ENTRIES; e++) begin : g_stamp_entry
      logic ordered;
      logic exempt;
      logic [AHEAD_W-1:0] ahead;  // posted requests queued before it
      logic [SEQ_W-1:0] wait_left;
      logic [SEQ_W-1:0] waited;
      logic [1:0] epochs;
      logic fence_open;

      assign ordered = queued_q[s][e] && (cls_q[s][e] != CLS_P);
      assign exempt = relinked_q[s][e] || ((cls_q[s][e] == CLS_CPL) && ro_q[s][e]);
      assign ahead = AHEAD_W'($countones(before_q[s][e]));
      assign wait_left = stamp_q[s][e] - popped;
      assign waited = popped - stamp_q[s][e];
      assign epochs = (AHEAD_W'(pos_q[s][e]) < aged[cls_q[s][e]]) ? 2'd2 :
          (AHEAD_W'(pos_q[s][e]) < aging[cls_q[s][e]]) ? 2'd1 : 2'd0;
      assign fence_open = (wait_left != '0) && (wait_left <= SEQ_W'(ahead));

`ifdef FORMAL
      always_comb begin
        if (rst_ni && queued_q[s][e]) begin
          s_before_posted : assert ((before_q[s][e] & ~mates[s][CLS_P]) == '0);
          s_before_open :
          assert (!(open_q[s] && open_here_q[s]) || !before_q[s][e][open_entry_q[s]]);
        end
        if (rst_ni && ordered) begin
          s_aged_clear : assert ((epochs != 2'd2) || (ahead == '0));
          s_aging_bound :
          assert ((epochs != 2'd1) || (ahead == '0) || (32'(ahead) + 32'(low) <= ENTRIES - 1));
          s_fence :
          assert (!fenced_q[s][e] || (epochs == 2'd2) || fence_open ||
              (waited <= SEQ_W'({epochs[0], low})));
          s_unfenced : assert (fenced_q[s][e] || exempt || ido_q[s][e]);
        end
      end
`else
      s_before_posted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          queued_q[s][e] |-> (before_q[s][e] & ~mates[s][CLS_P]) == '0);

      s_before_open :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          queued_q[s][e] && open_q[s] && open_here_q[s] |-> !before_q[s][e][open_entry_q[s]]);

      s_aged_clear :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ordered && (epochs == 2'd2) |-> ahead == '0);

      s_aging_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ordered && (epochs == 2'd1) && (ahead != '0) |-> 32'(ahead) + 32'(low) <= ENTRIES - 1);

      s_fence :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ordered && fenced_q[s][e] |->
          (epochs == 2'd2) || fence_open || (waited <= SEQ_W'({epochs[0], low})));

      s_unfenced :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ordered |-> fenced_q[s][e] || exempt || ido_q[s][e]);
`endif

      for (genvar f = 0; f < ENTRIES; f++) begin : g_cover
`ifdef FORMAL
        always_comb begin
          if (rst_ni && ordered && queued_q[s][f] && (cls_q[s][f] == CLS_P)) begin
            s_before_prefix : assert (before_q[s][e][f] == (AHEAD_W'(pos_q[s][f]) < ahead));
          end
          if (rst_ni && ordered && !exempt && before_q[s][e][f] &&
              (!ido_q[s][e] || (id_q[s][f] == id_q[s][e]))) begin
            s_fence_cover :
            assert (fenced_q[s][e] && fence_open && (SEQ_W'(pos_q[s][f]) < wait_left));
          end
        end
`else
        s_before_prefix :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ordered && queued_q[s][f] && (cls_q[s][f] == CLS_P) |->
            before_q[s][e][f] == (AHEAD_W'(pos_q[s][f]) < ahead));

        s_fence_cover :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ordered && !exempt && before_q[s][e][f] && (!ido_q[s][e] || (id_q[s][f] == id_q[s][e]))
            |-> fenced_q[s][e] && fence_open && (SEQ_W'(pos_q[s][f]) < wait_left));
`endif
      end
    end

    for (genvar c = 1; c < NUM_CLASSES; c++) begin : g_stamp_list
      logic [IDX_W-1:0] head;
      logic head_fenced;
      logic [SEQ_W-1:0] head_stamp;
      logic [IDX_W-1:0] second;
      logic second_fenced;
      logic [SEQ_W-1:0] second_stamp;
      logic ready;
      logic [AHEAD_W-1:0] head_ahead;
      logic [SEQ_W-1:0] head_wait_left;

      assign head = IDX_W'(u_order.g_source[s].u_source.g_list[c].u_list.head_q.entry);
      assign head_fenced = u_order.g_source[s].u_source.g_list[c].u_list.head_q.fenced;
      assign head_stamp = u_order.g_source[s].u_source.g_list[c].u_list.head_q.stamp;
      assign second = IDX_W'(u_order.g_source[s].u_source.g_list[c].u_list.second.entry);
      assign second_fenced = u_order.g_source[s].u_source.g_list[c].u_list.second.fenced;
      assign second_stamp = u_order.g_source[s].u_source.g_list[c].u_list.second.stamp;
      assign ready = u_order.g_source[s].u_source.g_list[c].u_list.g_ordered.head_ready_q;
      assign head_ahead = AHEAD_W'($countones(before_q[s][head]));
      assign head_wait_left = stamp_q[s][head] - popped;

`ifdef FORMAL
      always_comb begin
        if (rst_ni && (mate_count[s][c] != '0)) begin
          s_head_stamp :
          assert ((head_fenced == fenced_q[s][head]) && (head_stamp == stamp_q[s][head]));
          s_head_ready :
          assert (ready == (!fenced_q[s][head] || (head_wait_left == '0) ||
              (head_wait_left > SEQ_W'(head_ahead))));
        end
        if (rst_ni && (mate_count[s][c] > AHEAD_W'(1))) begin
          s_second_stamp :
          assert ((second_fenced == fenced_q[s][second]) && (second_stamp == stamp_q[s][second]));
        end
      end
`else
      s_head_stamp :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (mate_count[s][c] != '0) |->
          (head_fenced == fenced_q[s][head]) && (head_stamp == stamp_q[s][head]));

      s_head_ready :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (mate_count[s][c] != '0) |-> ready == (!fenced_q[s][head] || (head_wait_left == '0) ||
          (head_wait_left > SEQ_W'(head_ahead))));

      s_second_stamp :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (mate_count[s][c] > AHEAD_W'(1)) |->
          (second_fenced == fenced_q[s][second]) && (second_stamp == stamp_q[s][second]));
`endif

      for (genvar p = 0; p + 1 < ENTRIES; p++) begin : g_next_stamp
        logic [ IDX_W-1:0] from;
        logic [ IDX_W-1:0] to;
        logic [NODE_W-1:0] word;
        assign from = shadow_at[s][c][p];
        assign to   = shadow_at[s][c][p+1];
        assign word = u_order.g_source[s].u_source.u_next.g_flop.mem[from];

`ifdef FORMAL
        always_comb begin
          if (rst_ni && (mate_count[s][c] > AHEAD_W'(p + 1))) begin
            s_next_stamp :
            assert ((word[SEQ_W] == fenced_q[s][to]) && (word[SEQ_W-1:0] == stamp_q[s][to]));
          end
        end
`else
        s_next_stamp :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (mate_count[s][c] > AHEAD_W'(p + 1)) |->
            (word[SEQ_W] == fenced_q[s][to]) && (word[SEQ_W-1:0] == stamp_q[s][to]));
`endif
      end
    end
  end
`endif

  // PROPERTIES
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (track_started_q) assume (stable_track);
  end

  // Nothing lost or duplicated, and each list leaves in link order
`ifdef FV_FIFO
  always_comb begin
    if (check) begin
      a_fifo_order : assert (!t_list_pop || !t_queued_q || (track_pop == (t_ahead_q == '0)));
      a_no_duplicate : assert (!track_pop || (t_queued_q && (pop_cls_i == t_cls_q)));
      a_not_lost : assert (!t_at_head || t_head_seen);
    end
  end

`endif

  // Posted requests and completions are never held by a non-posted head
`ifdef FV_HOLD
  always_comb begin
    if (check) begin
      a_posted_free : assert (!(t_at_head && (t_cls_q == CLS_P)) || t_eligible);
      a_completion_free :
      assert (!(t_at_head && (t_cls_q == CLS_CPL) && t_posted_left) || t_eligible);
      a_progress : assert (!(t_at_head && t_posted_left) || t_eligible);
    end
  end

`endif

  // Relaxed and ID-based ordering pass only where the rules allow
`ifdef FV_PASS
  always_comb begin
    if (check) begin
      a_pass_rules : assert (!(t_at_head && t_eligible) || t_may_pass);
    end
  end

`endif

  // A failed TLP leaves every list that still held it, and only those
`ifdef FV_UNLINK
  always_comb begin
    if (check) begin
      a_unlink_not_seen : assert (!(t_unlinked_q && t_head_any));
      a_unlink_answer : assert (unlink_done == unlinked_q);
      a_unlink_list : assert (&unlinked_list_ok);
    end
  end

`endif
  // Only a head is popped, so this one also holds alone for its deliberate test bug
`ifdef FV_UNLINK_POP
  always_comb begin
    if (check) begin
      a_unlink_not_popped : assert (!(t_unlinked_q && track_pop));
    end
  end

`endif
`else
  a_fifo_order :
  assert property (@(posedge clk_i) disable iff (!check)
      t_list_pop && t_queued_q |-> track_pop == (t_ahead_q == '0));

  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!check)
      track_pop |-> t_queued_q && (pop_cls_i == t_cls_q));

  a_not_lost :
  assert property (@(posedge clk_i) disable iff (!check) t_at_head |-> t_head_seen);

  a_posted_free :
  assert property (@(posedge clk_i) disable iff (!check)
      t_at_head && (t_cls_q == CLS_P) |-> t_eligible);

  a_completion_free :
  assert property (@(posedge clk_i) disable iff (!check)
      t_at_head && (t_cls_q == CLS_CPL) && t_posted_left |-> t_eligible);

  a_progress :
  assert property (@(posedge clk_i) disable iff (!check) t_at_head && t_posted_left |-> t_eligible);

  a_pass_rules :
  assert property (@(posedge clk_i) disable iff (!check) t_at_head && t_eligible |-> t_may_pass);

  a_unlink_not_popped :
  assert property (@(posedge clk_i) disable iff (!check) t_unlinked_q |-> !track_pop);

  a_unlink_not_seen :
  assert property (@(posedge clk_i) disable iff (!check) t_unlinked_q |-> !t_head_any);

  a_unlink_answer :
  assert property (@(posedge clk_i) disable iff (!check) unlink_done == unlinked_q);

  a_unlink_list :
  assert property (@(posedge clk_i) disable iff (!check) &unlinked_list_ok);

  a_track_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !track_started_q) stable_track);
`endif

endmodule
