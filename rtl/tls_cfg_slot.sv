// Hot-plug slot of a downstream bridge and the MSI request of its link events.
module tls_cfg_slot
  import tls_pkg::*;
#(
    parameter int unsigned PORT = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bus_reset_i,  // Secondary Bus Reset above this bridge
    input logic link_up_i,
    input logic wr_valid_i,  // write to Slot Control and Slot Status
    input logic [31:0] wr_data_i,
    input logic [31:0] wr_mask_i,  // byte enables as a bit mask
    output logic [31:0] cap_word_o,
    output logic [31:0] ctl_word_o,
    input logic msi_en_i,
    input logic bus_master_i,
    input logic d0_i,
    input logic msi_en_next_i,  // the three terms as they will be in the next cycle
    input logic bus_master_next_i,
    input logic d0_next_i,
    output logic msi_req_o,
    output logic msi_cond_next_o  // the MSI AND as it will be in the next cycle
);

  // CONSTANTS
  localparam int unsigned HOT_PLUG_INT_EN = 5;
  localparam int unsigned DLL_CHANGED_EN = 12;
  localparam int unsigned PRESENCE = 22;
  localparam int unsigned DLL_CHANGED = 24;

  // CAPABILITIES
  always_comb begin
    cap_word_o = '0;
    cap_word_o[5] = 1'b1;  // hot-plug surprise
    cap_word_o[6] = 1'b1;  // hot-plug capable
    cap_word_o[18] = 1'b1;  // no command completed
    cap_word_o[31:19] = 13'(PORT);
  end

  // LINK STATE CHANGE
  // The previous link state is kept through a Secondary Bus Reset, so a change during it is
  // not seen again once the registers are released.
  logic link_active_q;
  logic link_changed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_active_q <= 1'b0;
    end else begin
      link_active_q <= link_up_i;
    end
  end

  assign link_changed = (link_up_i != link_active_q);

  // CONTROL AND STATUS
  logic hot_plug_int_en_q;
  logic hot_plug_int_en_d;
  logic dll_changed_en_q;
  logic dll_changed_en_d;
  logic dll_changed_q;
  logic dll_changed_d;
  logic [31:0] merged;
  logic [31:0] clear;

  assign merged = (ctl_word_o & ~wr_mask_i) | (wr_data_i & wr_mask_i);
  assign clear  = wr_data_i & wr_mask_i;

  // A status set wins over a clear in the same cycle.
  always_comb begin
    hot_plug_int_en_d = hot_plug_int_en_q;
    dll_changed_en_d  = dll_changed_en_q;
    dll_changed_d     = dll_changed_q;
    if (wr_valid_i) begin
      hot_plug_int_en_d = merged[HOT_PLUG_INT_EN];
      dll_changed_en_d  = merged[DLL_CHANGED_EN];
    end
    if (link_changed) begin
      dll_changed_d = 1'b1;
    end else if (wr_valid_i && clear[DLL_CHANGED]) begin
      dll_changed_d = 1'b0;
    end
    if (bus_reset_i) begin
      hot_plug_int_en_d = 1'b0;
      dll_changed_en_d  = 1'b0;
      dll_changed_d     = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hot_plug_int_en_q <= 1'b0;
      dll_changed_en_q <= 1'b0;
      dll_changed_q <= 1'b0;
    end else begin
      hot_plug_int_en_q <= hot_plug_int_en_d;
      dll_changed_en_q <= dll_changed_en_d;
      dll_changed_q <= dll_changed_d;
    end
  end

  always_comb begin
    ctl_word_o = '0;
    ctl_word_o[HOT_PLUG_INT_EN] = hot_plug_int_en_q;
    ctl_word_o[DLL_CHANGED_EN] = dll_changed_en_q;
    ctl_word_o[PRESENCE] = link_up_i;  // presence detected in band
    ctl_word_o[DLL_CHANGED] = dll_changed_q;
  end

  // MSI REQUEST
  // The AND is also formed from the next-state values, so tls_msg can withdraw a waiting MSI
  // with a registered flag in the first cycle in which the AND is 0.
  logic msi_cond;
  logic msi_cond_q;

  assign msi_cond_next_o = msi_en_next_i && bus_master_next_i && d0_next_i && hot_plug_int_en_d &&
      dll_changed_en_d && dll_changed_d;

  assign msi_cond = msi_en_i && bus_master_i && d0_i && hot_plug_int_en_q && dll_changed_en_q &&
      dll_changed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msi_cond_q <= 1'b0;
      msi_req_o  <= 1'b0;
    end else begin
      msi_cond_q <= msi_cond;
      msi_req_o  <= msi_cond && !msi_cond_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_msi_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msi_req_o |-> $past(
      msi_en_i && bus_master_i && d0_i
  ))
  else $error("tls_cfg_slot: MSI requested while MSI, Bus Master or D0 is off");

  a_change_logged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_changed && !bus_reset_i |=> dll_changed_q)
  else $error("tls_cfg_slot: link change not logged in Data Link Layer State Changed");

  a_bus_reset_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_reset_i |=> !hot_plug_int_en_q && !dll_changed_en_q && !dll_changed_q)
  else $error("tls_cfg_slot: slot state kept through Secondary Bus Reset");
`endif

endmodule
