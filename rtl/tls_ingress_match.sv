// Address window and bus number compares of one ingress against every bridge, in two stages.
module tls_ingress_match
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stage1_load_i,
    input logic stage2_load_i,
    /* verilator lint_off UNUSEDSIGNAL */ input logic [63:0] addr_i,  /* verilator lint_on UNUSEDSIGNAL */  // bits below 4 KB never decide a window
    input logic [7:0] bus_i,
    /* verilator lint_off UNUSEDSIGNAL */ input tls_route_t [NUM_PORTS-1:0] route_i,  /* verilator lint_on UNUSEDSIGNAL */  // windows and bus numbers only
    output logic [NUM_PORTS-1:0] mem_hit_o,  // 32-bit or prefetchable window
    output logic [NUM_PORTS-1:0] io_hit_o,
    output logic [NUM_PORTS-1:0] bus_range_hit_o,  // secondary to subordinate
    output logic [NUM_PORTS-1:0] bus_sec_hit_o  // secondary bus itself
);

  // Memory windows are 1 MB granular and I/O windows 4 KB, so their low bits are never compared.
  localparam int unsigned MEM_LSB = 20;
  localparam int unsigned IO_LSB = 12;
  localparam int unsigned PREF_SPLIT = 42;  // balances the halves of the 44 compared bits

  typedef struct packed {
    logic mem_ge_base;
    logic mem_le_limit;
    logic mem_open;
    logic pref_high_gt_base;
    logic pref_high_eq_base;
    logic pref_low_ge_base;
    logic pref_high_lt_limit;
    logic pref_high_eq_limit;
    logic pref_low_le_limit;
    logic pref_base_high_lt;
    logic pref_base_high_eq;
    logic pref_base_low_le;
    logic io_ge_base;
    logic io_le_limit;
    logic io_open;
    logic bus_range;
    logic bus_sec;
  } partial_t;

  partial_t [NUM_PORTS-1:0] partial_d;
  partial_t [NUM_PORTS-1:0] partial_q;
  logic addr_low_d;  // address below 4 GB
  logic addr_low_q;
  logic [NUM_PORTS-1:0] mem_hit_d;
  logic [NUM_PORTS-1:0] io_hit_d;
  logic [NUM_PORTS-1:0] bus_range_hit_d;
  logic [NUM_PORTS-1:0] bus_sec_hit_d;

  // STAGE 1 PARTIAL COMPARES
  always_comb begin
    addr_low_d = (addr_i[63:32] == '0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      partial_d[p].mem_ge_base = addr_i[31:MEM_LSB] >= route_i[p].mem_base[31:MEM_LSB];
      partial_d[p].mem_le_limit = addr_i[31:MEM_LSB] <= route_i[p].mem_limit[31:MEM_LSB];
      partial_d[p].mem_open = route_i[p].mem_base[31:MEM_LSB] <= route_i[p].mem_limit[31:MEM_LSB];

      partial_d[p].pref_high_gt_base = addr_i[63:PREF_SPLIT] > route_i[p].pref_base[63:PREF_SPLIT];
      partial_d[p].pref_high_eq_base = addr_i[63:PREF_SPLIT] == route_i[p].pref_base[63:PREF_SPLIT];
      partial_d[p].pref_low_ge_base =
          addr_i[PREF_SPLIT-1:MEM_LSB] >= route_i[p].pref_base[PREF_SPLIT-1:MEM_LSB];
      partial_d[p].pref_high_lt_limit = addr_i[63:PREF_SPLIT] < route_i[p].pref_limit[63:PREF_SPLIT];
      partial_d[p].pref_high_eq_limit =
          addr_i[63:PREF_SPLIT] == route_i[p].pref_limit[63:PREF_SPLIT];
      partial_d[p].pref_low_le_limit =
          addr_i[PREF_SPLIT-1:MEM_LSB] <= route_i[p].pref_limit[PREF_SPLIT-1:MEM_LSB];
      partial_d[p].pref_base_high_lt =
          route_i[p].pref_base[63:PREF_SPLIT] < route_i[p].pref_limit[63:PREF_SPLIT];
      partial_d[p].pref_base_high_eq =
          route_i[p].pref_base[63:PREF_SPLIT] == route_i[p].pref_limit[63:PREF_SPLIT];
      partial_d[p].pref_base_low_le =
          route_i[p].pref_base[PREF_SPLIT-1:MEM_LSB] <= route_i[p].pref_limit[PREF_SPLIT-1:MEM_LSB];

      partial_d[p].io_ge_base = addr_i[31:IO_LSB] >= route_i[p].io_base[31:IO_LSB];
      partial_d[p].io_le_limit = addr_i[31:IO_LSB] <= route_i[p].io_limit[31:IO_LSB];
      partial_d[p].io_open = route_i[p].io_base[31:IO_LSB] <= route_i[p].io_limit[31:IO_LSB];

      // A secondary bus of zero marks a bridge that is not enumerated yet, so it claims no bus.
      partial_d[p].bus_range = (bus_i >= route_i[p].sec_bus) && (bus_i <= route_i[p].sub_bus) &&
          (route_i[p].sec_bus != '0) && (route_i[p].sec_bus <= route_i[p].sub_bus);
      partial_d[p].bus_sec = (bus_i == route_i[p].sec_bus) &&
          ((p == 0) || ((route_i[p].sec_bus != '0) && (route_i[p].sec_bus <= route_i[p].sub_bus)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q  <= '0;
      addr_low_q <= 1'b0;
    end else if (stage1_load_i) begin
      partial_q  <= partial_d;
      addr_low_q <= addr_low_d;
    end
  end

  // STAGE 2 WINDOW HITS
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic pref_ge_base;
      logic pref_le_limit;
      logic pref_open;
      pref_ge_base = partial_q[p].pref_high_gt_base ||
          (partial_q[p].pref_high_eq_base && partial_q[p].pref_low_ge_base);
      pref_le_limit = partial_q[p].pref_high_lt_limit ||
          (partial_q[p].pref_high_eq_limit && partial_q[p].pref_low_le_limit);
      pref_open = partial_q[p].pref_base_high_lt ||
          (partial_q[p].pref_base_high_eq && partial_q[p].pref_base_low_le);
      mem_hit_d[p] = (addr_low_q && partial_q[p].mem_ge_base && partial_q[p].mem_le_limit &&
                      partial_q[p].mem_open) || (pref_ge_base && pref_le_limit && pref_open);
      io_hit_d[p] = addr_low_q && partial_q[p].io_ge_base && partial_q[p].io_le_limit &&
          partial_q[p].io_open;
      bus_range_hit_d[p] = partial_q[p].bus_range;
      bus_sec_hit_d[p] = partial_q[p].bus_sec;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_hit_o       <= '0;
      io_hit_o        <= '0;
      bus_range_hit_o <= '0;
      bus_sec_hit_o   <= '0;
    end else if (stage2_load_i) begin
      mem_hit_o       <= mem_hit_d;
      io_hit_o        <= io_hit_d;
      bus_range_hit_o <= bus_range_hit_d;
      bus_sec_hit_o   <= bus_sec_hit_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset on purpose
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_assert
    a_sec_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bus_sec_hit_o[p] |-> bus_range_hit_o[p])
    else $error("tls_ingress_match: secondary bus hit outside the bus range of bridge %0d", p);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
