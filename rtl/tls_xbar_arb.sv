// Weighted round-robin arbitration and credit grant of one egress.
module tls_xbar_arb
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // port reset while draining
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_valid_i,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_eligible_i,
    input tls_entry_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_entry_i,
    input tls_qinfo_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_info_i,
    input tls_credit_avail_t [NUM_CLASSES-1:0] avail_i,
    input logic [NUM_PORTS-1:0][3:0] weight_i,
    input logic hold_i,
    input logic drain_i,
    input logic pause_i,  // a release owed to this egress waits for its release port
    input logic msg_valid_i,
    input tls_qinfo_t msg_info_i,
    output logic msg_ready_o,
    output logic msg_chosen_o,  // the message was chosen last cycle and must stay offered
    input logic cur_valid_i,  // stream slots of the egress
    input logic next_valid_i,
    input logic msg_pending_i,
    output logic pop_valid_o,
    output tls_port_t pop_src_o,
    output tls_class_e pop_cls_o,
    output logic consume_valid_o,
    output tls_credit_use_t consume_o,
    output logic choice_valid_o,
    output logic start_valid_o,
    output logic start_msg_o,
    output logic start_drop_o,
    output tls_port_t start_src_o,
    output tls_entry_t start_entry_o,
    output tls_qinfo_t start_info_o,
    output logic wake_o,
    output logic busy_o
);

  localparam int unsigned NUM_CAND = NUM_PORTS + 1;  // every source plus generated messages
  localparam int unsigned MSG_CAND = NUM_PORTS;
  localparam int unsigned CAND_W = $clog2(NUM_CAND);
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned NEED_W = TLP_DCRED_W + 1;

  // CHOICE REGISTER
  logic                                          arb_valid_q;
  logic                                          sel_msg_q;
  logic                                          sel_drop_q;
  logic                                          sel_charge_q;  // credits consumed at grant
  tls_port_t                                     sel_src_q;
  tls_class_e                                    sel_cls_q;
  tls_entry_t                                    sel_entry_q;
  tls_qinfo_t                                    sel_info_q;

  // ROUND-ROBIN STATE
  logic       [     CAND_W-1:0]                  ptr_q;
  logic       [   WEIGHT_W-1:0]                  run_q;  // grants of ptr_q in the current turn
  tls_class_e                                    last_cls_q;
  logic                                          lock_q;

  // CREDIT CHECK
  // The choice registered last cycle consumes its credits in this cycle, which eg_avail_i
  // shows only in the next one, so that amount is held back from this cycle's check.
  logic       [NUM_CLASSES-1:0]                  reserve_hit;
  logic       [NUM_CLASSES-1:0]                  hdr_ok;
  logic       [  NUM_PORTS-1:0][NUM_CLASSES-1:0] ready;
  logic       [   NUM_CAND-1:0]                  cand_any;
  logic       [   NUM_CAND-1:0][   WEIGHT_W-1:0] cand_weight;
  logic                                          msg_cand;
  logic       [     NEED_W-1:0]                  msg_data_need;
  logic                                          msg_data_ok;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reserve_hit[c] = arb_valid_q && sel_charge_q && (sel_info_q.cls == tls_class_e'(c));
      hdr_ok[c] = avail_i[c].hdr_inf || (avail_i[c].hdr > HCRED_W'(reserve_hit[c]));
    end
  end

  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_src
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      logic [NEED_W-1:0] data_need;
      logic data_ok;
      logic credit_ok;
      logic lock_ok;
      logic excluded;

      assign data_need = NEED_W'(head_info_i[s][c].dcred)
          + (reserve_hit[c] ? NEED_W'(sel_info_q.dcred) : NEED_W'(0));
      assign data_ok = avail_i[c].data_inf || (avail_i[c].data >= DCRED_W'(data_need));
      assign credit_ok = (head_info_i[s][c].action == ACT_CONSUME) || (hdr_ok[c] && data_ok);
      assign lock_ok = !lock_q || (s == 0);

      // The list granted in this cycle still shows its old head.
      assign excluded = arb_valid_q && !sel_msg_q && (sel_src_q == tls_port_t'(s))
          && (sel_cls_q == tls_class_e'(c));

      assign ready[s][c] = head_valid_i[s][c] && head_eligible_i[s][c] && !excluded
          && (drain_i || (credit_ok && lock_ok));
    end

    assign cand_any[s] = |ready[s];
    assign cand_weight[s] = (weight_i[s] == '0) ? WEIGHT_W'(1) : weight_i[s];
  end

  assign msg_data_need = NEED_W'(msg_info_i.dcred)
      + (reserve_hit[CLS_P] ? NEED_W'(sel_info_q.dcred) : NEED_W'(0));
  assign msg_data_ok = avail_i[CLS_P].data_inf || (avail_i[CLS_P].data >= DCRED_W'(msg_data_need));
  assign msg_cand = msg_valid_i && !drain_i && !msg_pending_i && !(arb_valid_q && sel_msg_q)
      && !lock_q && hdr_ok[CLS_P] && msg_data_ok;
  assign cand_any[MSG_CAND] = msg_cand;
  assign cand_weight[MSG_CAND] = WEIGHT_W'(1);

  // SOURCE PICK
  logic                slot_ok;
  logic                go;
  logic                stay;
  logic                turn_wait;  // the turn waits for the new head of its list
  logic [  CAND_W-1:0] rr_idx;
  logic [  CAND_W-1:0] pick_idx;
  logic                rr_valid;
  logic [NUM_CAND-1:0] rr_grant;
  logic                unused_rr;  // the index alone selects, and go checks the candidates

  // At most two TLPs wait in the egress slots, counting the one granted now.
  assign slot_ok = !(cur_valid_i && next_valid_i) && !((cur_valid_i || next_valid_i) && arb_valid_q);
  assign go = slot_ok && (drain_i || !hold_i) && !pause_i && (|cand_any) && !turn_wait;

  // The source of the last grant keeps its turn until its weight is used up. The list chosen
  // last cycle still shows its old head and is excluded, so a source with no other candidate
  // then keeps the turn all the same, and the arbiter waits a cycle for the new head.
  always_comb begin
    stay = 1'b0;
    turn_wait = 1'b0;
    for (int i = 0; i < NUM_CAND; i++) begin
      if (ptr_q == CAND_W'(i)) begin
        stay = (cand_any[i] || (arb_valid_q && !sel_msg_q)) && (run_q < cand_weight[i]);
        turn_wait = stay && !cand_any[i];
      end
    end
  end

  tls_xbar_rr #(
      .NUM(NUM_CAND)
  ) u_pick (
      .request_i(cand_any),
      .last_i   (ptr_q),
      .valid_o  (rr_valid),
      .grant_o  (rr_grant),
      .pick_o   (rr_idx)
  );

  assign unused_rr = rr_valid ^ (^rr_grant);

  assign pick_idx  = stay ? ptr_q : rr_idx;

  // CLASS PICK
  // Rotation order is P, Cpl, NP, starting after the class picked last.
  function automatic tls_class_e rotate_class(tls_class_e last, logic [NUM_CLASSES-1:0] avail);
    tls_class_e order[NUM_CLASSES];
    tls_class_e pick;
    case (last)
      CLS_P:   order = '{CLS_CPL, CLS_NP, CLS_P};
      CLS_CPL: order = '{CLS_NP, CLS_P, CLS_CPL};
      default: order = '{CLS_P, CLS_CPL, CLS_NP};
    endcase
    pick = order[NUM_CLASSES-1];
    for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
      if (avail[order[k]]) begin
        pick = order[k];
      end
    end
    return pick;
  endfunction

  logic       [NUM_CLASSES-1:0] pick_ready;
  tls_class_e                   pick_cls;
  tls_entry_t                   pick_entry;
  tls_qinfo_t                   pick_info;

  always_comb begin
    pick_ready = '0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (pick_idx == CAND_W'(s)) begin
        pick_ready = ready[s];
      end
    end
    pick_cls   = rotate_class(last_cls_q, pick_ready);
    pick_entry = '0;
    pick_info  = msg_info_i;
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if ((pick_idx == CAND_W'(s)) && (pick_cls == tls_class_e'(c))) begin
          pick_entry = head_entry_i[s][c];
          pick_info  = head_info_i[s][c];
        end
      end
    end
  end

  // ARBITRATION STAGE
  // Fairness state advances when the choice is made. A choice cancelled at the grant stage
  // still counts as a grant of its source.
  logic pick_msg;

  assign pick_msg = (pick_idx == CAND_W'(MSG_CAND));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_valid_q  <= 1'b0;
      sel_msg_q    <= 1'b0;
      sel_drop_q   <= 1'b0;
      sel_charge_q <= 1'b0;
      sel_src_q    <= '0;
      sel_cls_q    <= CLS_P;
      sel_entry_q  <= '0;
      sel_info_q   <= '0;
      ptr_q        <= '0;
      run_q        <= '0;
      last_cls_q   <= CLS_NP;
    end else begin
      arb_valid_q <= go;
      if (go) begin
        sel_msg_q <= pick_msg;
        sel_drop_q <= drain_i;
        sel_charge_q <= !drain_i && (pick_msg || (pick_info.action != ACT_CONSUME));
        sel_src_q <= pick_msg ? tls_port_t'(0) : tls_port_t'(pick_idx);
        sel_cls_q <= pick_msg ? CLS_P : pick_cls;
        sel_entry_q <= pick_entry;
        sel_info_q <= pick_info;
        if (stay) begin
          run_q <= run_q + 1'b1;
        end else begin
          ptr_q <= pick_idx;
          run_q <= WEIGHT_W'(1);
        end
        if (!pick_msg) begin
          last_cls_q <= pick_cls;
        end
      end
    end
  end

  // GRANT STAGE
  // A failed TLP unlinked after its choice leaves its list empty, and the grant is cancelled.
  logic lock_block;
  logic sel_head_valid;
  logic fire;

  assign lock_block = lock_q && (sel_msg_q || (sel_src_q != '0));
  always_comb begin
    sel_head_valid = sel_msg_q;
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if ((sel_src_q == tls_port_t'(s)) && (sel_cls_q == tls_class_e'(c))) begin
          sel_head_valid = sel_head_valid || head_valid_i[s][c];
        end
      end
    end
  end

  assign fire = arb_valid_q && sel_head_valid &&
      (sel_drop_q ? drain_i : (!drain_i && !hold_i && !lock_block));

  assign pop_valid_o = fire && !sel_msg_q;
  assign pop_src_o = sel_src_q;
  assign pop_cls_o = sel_cls_q;
  assign consume_valid_o = fire && sel_charge_q;
  assign consume_o = '{cls: sel_info_q.cls, dcred: sel_info_q.dcred};
  assign msg_ready_o = fire && sel_msg_q;
  assign msg_chosen_o = arb_valid_q && sel_msg_q;
  assign choice_valid_o = arb_valid_q;
  assign start_valid_o = fire;
  assign start_msg_o = sel_msg_q;
  assign start_drop_o = sel_drop_q;
  assign start_src_o = sel_src_q;
  assign start_entry_o = sel_entry_q;
  assign start_info_o = sel_info_q;

  // LOCKED SEQUENCES
  logic from_root;

  assign from_root = fire && !sel_msg_q && (sel_src_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
    end else if (clear_i) begin
      lock_q <= 1'b0;
    end else if (from_root && sel_info_q.unlock) begin
      lock_q <= 1'b0;
    end else if (from_root && sel_info_q.locked && !sel_drop_q) begin
      lock_q <= 1'b1;
    end
  end

  // STATUS
  assign wake_o = hold_i && !drain_i && ((|(head_valid_i & head_eligible_i)) || msg_valid_i);
  assign busy_o = (|head_valid_i) || arb_valid_q || msg_valid_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_head_check
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls_check
      a_head_class :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          head_valid_i[s][c] |-> head_info_i[s][c].cls == tls_class_e'(c))
      else
        $error("tls_xbar_arb: head of class list %0d carries class %0d", c, head_info_i[s][c].cls);

      a_head_not_dropped :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          head_valid_i[s][c] |-> head_info_i[s][c].action != ACT_DROP);
    end
  end

  logic chosen_same;

  always_comb begin
    chosen_same = 1'b0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if ((sel_src_q == tls_port_t'(s)) && (sel_cls_q == tls_class_e'(c))) begin
          chosen_same = head_entry_i[s][c] == sel_entry_q;
        end
      end
    end
  end

  a_choice_head_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_valid_q && !sel_msg_q && sel_head_valid |-> chosen_same)
  else $error("tls_xbar_arb: chosen head changed before its grant");

  a_vanished_choice_cancelled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_valid_q && !sel_msg_q && !sel_head_valid |-> !start_valid_o && !consume_valid_o)
  else $error("tls_xbar_arb: grant of a head that was unlinked");

  a_msg_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arb_valid_q && sel_msg_q |-> msg_valid_i);

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_o |-> !(cur_valid_i && next_valid_i));

  a_no_start_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_o && hold_i |-> start_drop_o);

  a_turn_wait_after_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_wait |-> arb_valid_q && !sel_msg_q && (ptr_q == CAND_W'(sel_src_q)))
  else $error("tls_xbar_arb: turn held for source %0d with no choice of it pending", ptr_q);

  a_ptr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ptr_q) < NUM_CAND);
`endif

endmodule
