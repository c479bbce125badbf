// Per-entry state of a source buffer, egress releases and the frees they cause.
module tls_credit_track
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned PORT = 0,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1,
    localparam int unsigned ENTRIES = tls_hdr_entries(CFG, PORT),
    localparam int unsigned EIDX_W = $clog2(ENTRIES),
    localparam int unsigned SLOTS = tls_slots(CFG, PORT),
    localparam int unsigned SIDX_W = $clog2(SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_i,
    input logic alloc_valid_i,
    input logic [EIDX_W-1:0] alloc_entry_i,
    input logic [SIDX_W-1:0] alloc_slot_i,
    input logic alloc_has_slot_i,
    input logic [NUM_PORTS-1:0] alloc_mask_i,
    input tls_class_e alloc_cls_i,
    input logic [TLP_DCRED_W-1:0] alloc_dcred_i,
    input logic fin_valid_i,  // last word taken or port reset
    input logic [EIDX_W-1:0] fin_entry_i,
    input logic fin_aborted_i,
    input logic fin_noret_i,  // no credits come back
    input logic fin_unlink_i,  // never linked, no release comes
    input logic [NUM_PORTS-1:0] rel_valid_i,
    input logic [NUM_PORTS-1:0][EIDX_W-1:0] rel_entry_i,
    input logic [EIDX_W-1:0] lookup_entry_i,
    output logic [SIDX_W-1:0] lookup_slot_o,
    output logic [ENTRIES-1:0] entry_free_o,
    output logic [SLOTS-1:0] slot_free_o,
    output logic [NUM_CLASSES-1:0][HCRED_W-1:0] ret_hdr_o,
    output logic [NUM_CLASSES-1:0][DCRED_W-1:0] ret_data_o,
    output logic [ENTRIES-1:0] aborted_o,
    output logic allocated_o,
    output logic busy_o
);

  // Every release may free a different entry, and the writer may free one more.
  localparam int unsigned NUM_EVENTS = NUM_PORTS + 1;
  localparam int unsigned FIN_EVENT = NUM_PORTS;
  localparam int unsigned SUM_LEVELS = $clog2(NUM_EVENTS);
  localparam int unsigned SUM_LEAVES = 1 << SUM_LEVELS;

  // ENTRY STATE
  logic [ENTRIES-1:0] alloc_q;
  logic [ENTRIES-1:0][NUM_PORTS-1:0] pending_q;  // egresses yet to release
  logic [ENTRIES-1:0] written_q;
  logic [ENTRIES-1:0] aborted_q;
  logic [ENTRIES-1:0] noret_q;
  tls_class_e [ENTRIES-1:0] cls_q;
  logic [ENTRIES-1:0][TLP_DCRED_W-1:0] dcred_q;
  logic [ENTRIES-1:0][SIDX_W-1:0] slot_q;
  logic [ENTRIES-1:0] has_slot_q;

  // RELEASE DECODE
  logic [ENTRIES-1:0][NUM_PORTS-1:0] rel_clear;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] rel_same;  // egresses releasing the same entry

  always_comb begin
    rel_clear = '0;
    for (int unsigned e = 0; e < NUM_PORTS; e++) begin
      if (rel_valid_i[e]) begin
        rel_clear[rel_entry_i[e]][e] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_PORTS; e++) begin
      for (int unsigned f = 0; f < NUM_PORTS; f++) begin
        rel_same[e][f] = rel_valid_i[f] && (rel_entry_i[f] == rel_entry_i[e]);
      end
    end
  end

  // FREE EVENTS
  // An entry is freed by the event that leaves it with no pending egress and its last word
  // taken. When several egresses release it together, the lowest one owns the free.
  logic [NUM_EVENTS-1:0] ev_valid;
  logic [NUM_EVENTS-1:0][EIDX_W-1:0] ev_entry;
  logic [NUM_EVENTS-1:0] ev_ret;
  tls_class_e [NUM_EVENTS-1:0] ev_cls;
  logic [NUM_EVENTS-1:0][TLP_DCRED_W-1:0] ev_dcred;
  logic [NUM_EVENTS-1:0] ev_has_slot;
  logic [NUM_EVENTS-1:0][SIDX_W-1:0] ev_slot;

  always_comb begin
    for (int unsigned e = 0; e < NUM_PORTS; e++) begin
      logic [EIDX_W-1:0] entry;
      logic fin_here;
      logic lower_same;
      logic [NUM_PORTS-1:0] pend_after;
      entry = rel_entry_i[e];
      fin_here = fin_valid_i && (fin_entry_i == entry);
      lower_same = 1'b0;
      for (int unsigned f = 0; f < e; f++) begin
        lower_same = lower_same || rel_same[e][f];
      end
      pend_after = pending_q[entry] & ~rel_same[e];
      ev_valid[e] = rel_valid_i[e] && !lower_same && alloc_q[entry] && (pend_after == '0) &&
          (written_q[entry] || aborted_q[entry] || fin_here);
      ev_entry[e] = entry;
      ev_ret[e] = !noret_q[entry] && !(fin_here && fin_noret_i) && !port_rst_i;
      ev_cls[e] = cls_q[entry];
      ev_dcred[e] = dcred_q[entry];
      ev_has_slot[e] = has_slot_q[entry];
      ev_slot[e] = slot_q[entry];
    end
  end

  logic fin_new;  // a one-word TLP is allocated and finished in the same cycle
  logic fin_released;
  logic [NUM_PORTS-1:0] fin_pend_after;

  assign fin_new = alloc_valid_i && (alloc_entry_i == fin_entry_i);
  assign fin_released = (rel_clear[fin_entry_i] != '0);

  always_comb begin
    if (fin_unlink_i) begin
      fin_pend_after = '0;
    end else if (fin_new) begin
      fin_pend_after = alloc_mask_i;
    end else begin
      fin_pend_after = pending_q[fin_entry_i] & ~rel_clear[fin_entry_i];
    end
    ev_valid[FIN_EVENT] = fin_valid_i && !fin_released && (fin_pend_after == '0);
    ev_entry[FIN_EVENT] = fin_entry_i;
    if (fin_new) begin
      ev_ret[FIN_EVENT] = !fin_noret_i && !port_rst_i;
      ev_cls[FIN_EVENT] = alloc_cls_i;
      ev_dcred[FIN_EVENT] = alloc_dcred_i;
      ev_has_slot[FIN_EVENT] = alloc_has_slot_i;
      ev_slot[FIN_EVENT] = alloc_slot_i;
    end else begin
      ev_ret[FIN_EVENT] = !noret_q[fin_entry_i] && !fin_noret_i && !port_rst_i;
      ev_cls[FIN_EVENT] = cls_q[fin_entry_i];
      ev_dcred[FIN_EVENT] = dcred_q[fin_entry_i];
      ev_has_slot[FIN_EVENT] = has_slot_q[fin_entry_i];
      ev_slot[FIN_EVENT] = slot_q[fin_entry_i];
    end
  end

  // FREE STAGE
  logic [NUM_EVENTS-1:0] ev_valid_q;
  logic [NUM_EVENTS-1:0][EIDX_W-1:0] ev_entry_q;
  logic [NUM_EVENTS-1:0] ev_ret_q;
  tls_class_e [NUM_EVENTS-1:0] ev_cls_q;
  logic [NUM_EVENTS-1:0][TLP_DCRED_W-1:0] ev_dcred_q;
  logic [NUM_EVENTS-1:0] ev_has_slot_q;
  logic [NUM_EVENTS-1:0][SIDX_W-1:0] ev_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= '0;
    end else begin
      ev_valid_q <= ev_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    ev_entry_q    <= ev_entry;
    ev_ret_q      <= ev_ret;
    ev_cls_q      <= ev_cls;
    ev_dcred_q    <= ev_dcred;
    ev_has_slot_q <= ev_has_slot;
    ev_slot_q     <= ev_slot;
  end

  always_comb begin
    entry_free_o = '0;
    slot_free_o  = '0;
    for (int unsigned k = 0; k < NUM_EVENTS; k++) begin
      if (ev_valid_q[k]) begin
        entry_free_o[ev_entry_q[k]] = 1'b1;
        if (ev_has_slot_q[k]) begin
          slot_free_o[ev_slot_q[k]] = 1'b1;
        end
      end
    end
  end

  // CREDIT RETURN SUMS
  // Summed as a balanced tree per class, one register stage before the counters.
  logic [NUM_CLASSES-1:0][SUM_LEVELS:0][SUM_LEAVES-1:0][HCRED_W-1:0] hdr_node;
  logic [NUM_CLASSES-1:0][SUM_LEVELS:0][SUM_LEAVES-1:0][DCRED_W-1:0] data_node;
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] ret_hdr_q;
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] ret_data_q;

  always_comb begin
    hdr_node  = '0;
    data_node = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned k = 0; k < NUM_EVENTS; k++) begin
        if (ev_valid_q[k] && ev_ret_q[k] && (ev_cls_q[k] == tls_class_e'(c))) begin
          hdr_node[c][0][k]  = HCRED_W'(1);
          data_node[c][0][k] = DCRED_W'(ev_dcred_q[k]);
        end
      end
      for (int unsigned level = 0; level < SUM_LEVELS; level++) begin
        for (int unsigned i = 0; i < (SUM_LEAVES >> (level + 1)); i++) begin
          hdr_node[c][level+1][i]  = hdr_node[c][level][2*i] + hdr_node[c][level][2*i+1];
          data_node[c][level+1][i] = data_node[c][level][2*i] + data_node[c][level][2*i+1];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_hdr_q  <= '0;
      ret_data_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        ret_hdr_q[c]  <= port_rst_i ? '0 : hdr_node[c][SUM_LEVELS][0];
        ret_data_q[c] <= port_rst_i ? '0 : data_node[c][SUM_LEVELS][0];
      end
    end
  end

  assign ret_hdr_o  = ret_hdr_q;
  assign ret_data_o = ret_data_q;

  // ENTRY STATE UPDATE
  logic [ENTRIES-1:0] alloc_hit;
  logic [ENTRIES-1:0] fin_hit;

  always_comb begin
    alloc_hit = '0;
    fin_hit   = '0;
    if (alloc_valid_i) begin
      alloc_hit[alloc_entry_i] = 1'b1;
    end
    if (fin_valid_i) begin
      fin_hit[fin_entry_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q   <= '0;
      pending_q <= '0;
      written_q <= '0;
      aborted_q <= '0;
      noret_q   <= '0;
    end else begin
      for (int unsigned h = 0; h < ENTRIES; h++) begin
        if (alloc_hit[h]) begin
          alloc_q[h]   <= 1'b1;
          pending_q[h] <= (fin_hit[h] && fin_unlink_i) ? '0 : alloc_mask_i;
          written_q[h] <= fin_hit[h] && !fin_aborted_i;
          aborted_q[h] <= fin_hit[h] && fin_aborted_i;
          noret_q[h]   <= fin_hit[h] && fin_noret_i;
        end else if (entry_free_o[h]) begin
          alloc_q[h]   <= 1'b0;
          pending_q[h] <= '0;
          written_q[h] <= 1'b0;
          aborted_q[h] <= 1'b0;
          noret_q[h]   <= 1'b0;
        end else begin
          pending_q[h] <= (fin_hit[h] && fin_unlink_i) ? '0 : (pending_q[h] & ~rel_clear[h]);
          if (fin_hit[h]) begin
            written_q[h] <= written_q[h] || !fin_aborted_i;
            aborted_q[h] <= aborted_q[h] || fin_aborted_i;
          end
          // Entries held across a port reset drain normally but belong to the old credit count.
          noret_q[h] <= noret_q[h] || (fin_hit[h] && fin_noret_i) || port_rst_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      cls_q[alloc_entry_i]      <= alloc_cls_i;
      dcred_q[alloc_entry_i]    <= alloc_dcred_i;
      slot_q[alloc_entry_i]     <= alloc_slot_i;
      has_slot_q[alloc_entry_i] <= alloc_has_slot_i;
    end
  end

  // OUTPUTS
  assign lookup_slot_o = slot_q[lookup_entry_i];
  assign aborted_o = aborted_q;
  assign allocated_o = (alloc_q != '0);
  assign busy_o = allocated_o || (ev_valid_q != '0) || (ret_hdr_q != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_rel_check
    a_release_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rel_valid_i[e] |-> alloc_q[rel_entry_i[e]] && pending_q[rel_entry_i[e]][e])
    else
      $error("tls_credit_track: release of entry %0d by egress %0d not pending", rel_entry_i[e], e);
  end

  a_alloc_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !alloc_q[alloc_entry_i])
  else $error("tls_credit_track: entry %0d allocated twice", alloc_entry_i);

  a_fin_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fin_valid_i |-> alloc_q[fin_entry_i] || fin_new)
  else $error("tls_credit_track: finish of a free entry");

  a_fin_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fin_valid_i && !fin_new |-> !written_q[fin_entry_i] && !aborted_q[fin_entry_i]);

  a_unlinked_unreleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fin_valid_i && fin_unlink_i |-> !fin_released);

  a_free_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_free_o & ~alloc_q) == '0)
  else $error("tls_credit_track: free of an unallocated entry");

  a_free_no_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !entry_free_o[alloc_entry_i]);
`endif

endmodule
