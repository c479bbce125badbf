// Shared configuration, TLP fields and inter-unit types of the switch.
package tls_pkg;

  // LIMITS OF EVERY BUILD
  localparam int unsigned MAX_PORTS = 9;  // upstream plus up to eight downstream
  localparam int unsigned PORT_W = 4;
  localparam int unsigned ENTRY_W = 8;
  localparam int unsigned MAX_ENTRIES = 1 << ENTRY_W;
  localparam int unsigned CHUNK_W = 10;  // payload chunk index
  localparam int unsigned MAX_CHUNKS = 1 << CHUNK_W;
  localparam int unsigned CHUNK_BYTES = 64;  // one word in each payload bank
  localparam int unsigned WORD_W = 256;
  localparam int unsigned WORD_DW = 8;
  localparam int unsigned WIDX_W = 5;  // word index inside one TLP, word 0 holds the header
  localparam int unsigned HCRED_W = 8;
  localparam int unsigned DCRED_W = 12;
  localparam int unsigned TLP_DCRED_W = 6;  // data credits of a forwarded TLP, at most 512 bytes
  localparam int unsigned RX_DCRED_W = 9;   // data credits of any received TLP, up to 4 KB
  localparam int unsigned UP_DATA_W = 256;
  localparam int unsigned DN_DATA_W = 128;
  localparam int unsigned UP_DWC_W = 4;
  localparam int unsigned DN_DWC_W = 3;
  localparam int unsigned CFG_REG_W = 10;  // dword index into 4 KB of configuration space

  typedef logic [WORD_W-1:0] tls_word_t;
  typedef logic [PORT_W-1:0] tls_port_t;
  typedef logic [MAX_PORTS-1:0] tls_mask_t;
  typedef logic [ENTRY_W-1:0] tls_entry_t;
  typedef logic [WIDX_W-1:0] tls_widx_t;
  typedef logic [MAX_ENTRIES-1:0] tls_entry_map_t;
  typedef logic [15:0] tls_id_t;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_dsp;         // downstream ports, 2 to 8
    int unsigned mps_bytes;       // largest Max_Payload_Size supported
    int unsigned up_chunks;       // payload chunks of 64 bytes
    int unsigned dn_chunks;
    int unsigned up_hdr_entries;  // header store entries, the reset marker's included
    int unsigned dn_hdr_entries;
    int unsigned up_ph;           // advertised credits, fixed per type
    int unsigned up_pd;
    int unsigned up_nph;
    int unsigned up_npd;
    int unsigned up_cplh;
    int unsigned up_cpld;
    int unsigned dn_ph;
    int unsigned dn_pd;
    int unsigned dn_nph;
    int unsigned dn_npd;
    int unsigned dn_cplh;
    int unsigned dn_cpld;
    int unsigned ido_ids;         // requester IDs tracked per source and egress
    int unsigned out_fifo_words;  // egress output FIFO depth
    int unsigned l0s_entry;       // reset values of the power policy registers
    int unsigned l1_entry;
    int unsigned up_l1_entry;
    int unsigned pm_hysteresis;
    int unsigned arb_weight;      // reset weight of every source at every egress
    int unsigned vendor_id;
    int unsigned device_id;
    int unsigned revision_id;
  } tls_cfg_t;

  // Posted and completion credits each cover a 1 us round trip at the port's rate, in every
  // build. Non-posted data credits serve I/O and configuration writes and AtomicOps.
  localparam int unsigned UP_HDR_CREDITS = 112;
  localparam int unsigned DN_HDR_CREDITS = 56;
  localparam int unsigned UP_DATA_CREDITS = 1024;
  localparam int unsigned DN_DATA_CREDITS = 512;
  localparam int unsigned UP_NP_HDR_CREDITS = 16;
  localparam int unsigned DN_NP_HDR_CREDITS = 8;
  localparam int unsigned NP_DATA_CREDITS = 4;
  localparam int unsigned SPARE_ENTRIES = 4;  // discarded copies waiting for release
  localparam int unsigned MARKER_ENTRIES = 1;  // kept free for the reset marker, downstream

  // A TLP with k data credits takes at most ceil(k/4) chunks: a four-dword header with a
  // digest leaves three data dwords in word 0. Completions have three-dword headers, which
  // saves one more dword, so they take at most ceil((k-1)/4).
  function automatic int unsigned tls_min(int unsigned a, int unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic int unsigned tls_posted_chunks(int unsigned hdr, int unsigned data,
                                                    int unsigned mps_bytes);
    return tls_min((data + 3 * hdr) / 4, hdr * (mps_bytes / CHUNK_BYTES));
  endfunction

  function automatic int unsigned tls_cpl_chunks(int unsigned hdr, int unsigned data,
                                                 int unsigned mps_bytes);
    return tls_min((data + 2 * hdr) / 4, hdr * (mps_bytes / CHUNK_BYTES));
  endfunction

  // Every mix of TLPs within the advertised credits fits the payload memory, and the spares
  // hold copies that failed after cut-through began while their replays arrive.
  function automatic tls_cfg_t tls_cfg_build(int unsigned num_dsp, int unsigned mps_bytes);
    tls_cfg_t cfg;
    int unsigned columns;
    cfg.num_dsp = num_dsp;
    cfg.mps_bytes = mps_bytes;
    columns = mps_bytes / CHUNK_BYTES;
    cfg.up_ph = UP_HDR_CREDITS;
    cfg.up_pd = UP_DATA_CREDITS;
    cfg.up_nph = UP_NP_HDR_CREDITS;
    cfg.up_npd = NP_DATA_CREDITS;
    cfg.up_cplh = UP_HDR_CREDITS;
    cfg.up_cpld = UP_DATA_CREDITS;
    cfg.dn_ph = DN_HDR_CREDITS;
    cfg.dn_pd = DN_DATA_CREDITS;
    cfg.dn_nph = DN_NP_HDR_CREDITS;
    cfg.dn_npd = NP_DATA_CREDITS;
    cfg.dn_cplh = DN_HDR_CREDITS;
    cfg.dn_cpld = DN_DATA_CREDITS;
    cfg.up_hdr_entries = cfg.up_ph + cfg.up_nph + cfg.up_cplh + SPARE_ENTRIES;
    cfg.dn_hdr_entries = cfg.dn_ph + cfg.dn_nph + cfg.dn_cplh + SPARE_ENTRIES + MARKER_ENTRIES;
    cfg.up_chunks = tls_posted_chunks(cfg.up_ph, cfg.up_pd, mps_bytes) +
        tls_cpl_chunks(cfg.up_cplh, cfg.up_cpld, mps_bytes) +
        tls_min(cfg.up_npd, cfg.up_nph * columns) + SPARE_ENTRIES * columns;
    cfg.dn_chunks = tls_posted_chunks(cfg.dn_ph, cfg.dn_pd, mps_bytes) +
        tls_cpl_chunks(cfg.dn_cplh, cfg.dn_cpld, mps_bytes) +
        tls_min(cfg.dn_npd, cfg.dn_nph * columns) + SPARE_ENTRIES * columns;
    cfg.ido_ids = 4;
    cfg.out_fifo_words = 4;
    cfg.l0s_entry = 16;
    cfg.l1_entry = 8;
    cfg.up_l1_entry = 12;
    cfg.pm_hysteresis = 16;
    cfg.arb_weight = 1;
    cfg.vendor_id = 32'h1d0f;
    cfg.device_id = 32'h7e50;
    cfg.revision_id = 32'h01;
    return cfg;
  endfunction

`ifndef TLS_NUM_DSP
`define TLS_NUM_DSP 4
`endif
`ifndef TLS_MPS
`define TLS_MPS 256
`endif

  // The build is chosen with TLS_NUM_DSP and TLS_MPS, four ports and 256 bytes unless defined.
  localparam tls_cfg_t CFG_DEFAULT = tls_cfg_build(`TLS_NUM_DSP, `TLS_MPS);

  // TLP HEADER FIELDS
  // A dword holds its bytes in transmission order, first byte in bits 31:24.
  // Dword i of a 256-bit word sits in bits 32*i+31:32*i.
  typedef enum logic [2:0] {
    FMT_3DW = 3'b000,
    FMT_4DW = 3'b001,
    FMT_3DW_DATA = 3'b010,
    FMT_4DW_DATA = 3'b011,
    FMT_PREFIX = 3'b100
  } tls_fmt_e;

  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LOCKED = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LOCKED = 5'b01011;
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;
  localparam logic [2:0] TYPE_MSG_HI = 3'b100;  // Type[4:3] 10 with routing in Type[2:0]

  typedef enum logic [2:0] {
    MSG_ROUTE_RC = 3'b000,
    MSG_ROUTE_ADDR = 3'b001,
    MSG_ROUTE_ID = 3'b010,
    MSG_ROUTE_BCAST = 3'b011,
    MSG_ROUTE_LOCAL = 3'b100,
    MSG_ROUTE_GATHER = 3'b101
  } tls_msg_route_e;

  localparam logic [7:0] MSG_UNLOCK = 8'h00;
  localparam logic [7:0] MSG_PM_PME = 8'h18;
  localparam logic [7:0] MSG_PME_TURN_OFF = 8'h19;
  localparam logic [7:0] MSG_PME_TO_ACK = 8'h1b;
  localparam logic [7:0] MSG_ASSERT_INTA = 8'h20;
  localparam logic [7:0] MSG_DEASSERT_INTA = 8'h24;
  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;

  typedef enum logic [2:0] {
    CPL_SC = 3'b000,
    CPL_UR = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA = 3'b100
  } tls_cpl_status_e;

  // Dword 0 of every TLP
  typedef struct packed {
    tls_fmt_e fmt;
    logic [4:0] tlp_type;
    logic tag9;
    logic [2:0] tc;
    logic tag8;
    logic ido;
    logic ln;
    logic th;
    logic td;
    logic ep;
    logic ro;
    logic ns;
    logic [1:0] at;
    logic [9:0] length;
  } tls_hdr_dw0_t;

  // Dword 1 of requests and messages
  typedef struct packed {
    tls_id_t requester_id;
    logic [7:0] tag;
    logic [3:0] last_be;  // message code in bits 7:0 of a message
    logic [3:0] first_be;
  } tls_req_dw1_t;

  // Dwords 1 and 2 of completions
  typedef struct packed {
    tls_id_t completer_id;
    logic [2:0] status;
    logic bcm;
    logic [11:0] byte_count;
  } tls_cpl_dw1_t;

  typedef struct packed {
    tls_id_t requester_id;
    logic [7:0] tag;
    logic reserved;
    logic [6:0] lower_addr;
  } tls_cpl_dw2_t;

  // Dword 2 of configuration requests
  typedef struct packed {
    logic [7:0] bus;
    logic [4:0] device;
    logic [2:0] function_num;
    logic [3:0] reserved;
    logic [3:0] ext_reg;
    logic [5:0] reg_num;
    logic [1:0] reserved_low;
  } tls_cfg_dw2_t;

  // PORT STREAMS
  typedef enum logic [1:0] {
    CLS_P = 2'd0,
    CLS_NP = 2'd1,
    CLS_CPL = 2'd2
  } tls_class_e;

  localparam int unsigned NUM_CLASSES = 3;

  typedef enum logic [2:0] {
    LINK_DOWN = 3'd0,
    LINK_L0 = 3'd1,
    LINK_L0S = 3'd2,
    LINK_L1 = 3'd3,
    LINK_RECOVERY = 3'd4,
    LINK_HOT_RESET = 3'd5
  } tls_link_e;

  typedef enum logic [1:0] {
    PM_REQ_NONE = 2'd0,
    PM_REQ_L0S = 2'd1,
    PM_REQ_L1 = 2'd2
  } tls_pm_req_e;

  // DLL and LTSSM to switch, upstream port
  typedef struct packed {
    logic rx_valid;
    logic rx_sop;
    logic rx_eop;
    logic [UP_DWC_W-1:0] rx_dw_count;  // valid dwords in this beat, 1 to 8
    logic rx_err;
    logic [UP_DATA_W-1:0] rx_data;
    logic tx_ready;
    logic fc_in_valid;
    logic fc_in_init;
    tls_class_e fc_in_type;
    logic [HCRED_W-1:0] fc_in_hdr;
    logic [DCRED_W-1:0] fc_in_data;
    logic fc_out_ready;
    logic link_up;
    tls_link_e link_state;
    logic pm_accept;
    logic pm_refuse;
    logic hot_reset;
  } tls_up_req_t;

  // Switch to DLL and LTSSM, upstream port
  typedef struct packed {
    logic rx_ready;
    logic tx_valid;
    logic tx_sop;
    logic tx_eop;
    logic [UP_DWC_W-1:0] tx_dw_count;
    logic tx_poison;
    logic [UP_DATA_W-1:0] tx_data;
    logic fc_out_valid;
    tls_class_e fc_out_type;
    logic [HCRED_W-1:0] fc_out_hdr;
    logic [DCRED_W-1:0] fc_out_data;
    logic fc_init_ready;
    tls_pm_req_e pm_req;
    logic pm_exit;
    logic hot_reset_out;
  } tls_up_rsp_t;

  typedef struct packed {
    logic rx_valid;
    logic rx_sop;
    logic rx_eop;
    logic [DN_DWC_W-1:0] rx_dw_count;  // valid dwords in this beat, 1 to 4
    logic rx_err;
    logic [DN_DATA_W-1:0] rx_data;
    logic tx_ready;
    logic fc_in_valid;
    logic fc_in_init;
    tls_class_e fc_in_type;
    logic [HCRED_W-1:0] fc_in_hdr;
    logic [DCRED_W-1:0] fc_in_data;
    logic fc_out_ready;
    logic link_up;
    tls_link_e link_state;
    logic pm_accept;
    logic pm_refuse;
    logic hot_reset;
  } tls_dn_req_t;

  typedef struct packed {
    logic rx_ready;
    logic tx_valid;
    logic tx_sop;
    logic tx_eop;
    logic [DN_DWC_W-1:0] tx_dw_count;
    logic tx_poison;
    logic [DN_DATA_W-1:0] tx_data;
    logic fc_out_valid;
    tls_class_e fc_out_type;
    logic [HCRED_W-1:0] fc_out_hdr;
    logic [DCRED_W-1:0] fc_out_data;
    logic fc_init_ready;
    tls_pm_req_e pm_req;
    logic pm_exit;
    logic hot_reset_out;
  } tls_dn_rsp_t;

  // INTERNAL STREAMS
  // One 256-bit word of a TLP entering ingress decode
  typedef struct packed {
    logic sop;
    logic eop;
    logic [UP_DWC_W-1:0] dw_count;  // valid dwords, 1 to 8
    logic err;
    tls_word_t data;
  } tls_beat_t;

  typedef enum logic [1:0] {
    ACT_FORWARD = 2'd0,   // streamed from the source buffer to every egress in the mask
    ACT_CPL_GEN = 2'd1,   // answered by the switch with a completion built from word 0
    ACT_CONSUME = 2'd2,   // message taken by the upstream egress and never transmitted
    ACT_DROP = 2'd3       // ended at ingress, credits returned at its last word
  } tls_action_e;

  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_MALFORMED = 4'd1,
    ERR_UNSUPPORTED = 4'd2,
    ERR_ACS = 4'd3,
    ERR_OVERFLOW = 4'd4,
    ERR_UNEXPECTED_CPL = 4'd5,
    ERR_POISONED = 4'd6,
    ERR_COMPLETER_ABORT = 4'd7
  } tls_err_e;

  // What an egress needs of a queued TLP, carried by its link
  typedef struct packed {
    tls_action_e action;
    tls_class_e cls;                 // class at the egress
    logic [TLP_DCRED_W-1:0] dcred;   // data credits at the egress
    tls_widx_t nwords;               // words to stream, word 0 included
    logic [UP_DWC_W-1:0] last_dwc;   // valid dwords in the last word, 1 to 8
    logic ro;
    logic ido;
    tls_id_t ido_id;                 // requester ID, or completer ID of a completion
    logic [2:0] cpl_status;          // status of a completion built by the switch
    logic [7:0] msg_code;            // code of a consumed message
    logic locked;                    // MRdLk, locks the egress to its source
    logic unlock;                    // Unlock message, releases that lock
    logic turn_off;                  // PME_Turn_Off broadcast from port 0, forwarded or dropped
    logic marker;                    // reset marker of a downstream port
    logic relinked;                  // NP dropped by a port reset, now its own UR completion
    tls_port_t owner;                // egress whose release a relinked entry still holds
  } tls_qinfo_t;

  // Decode result, presented with word 0 of a TLP
  typedef struct packed {
    tls_qinfo_t info;
    tls_mask_t egress_mask;
    tls_class_e rx_cls;              // class as received, for the ingress credit count
    logic [RX_DCRED_W-1:0] rx_dcred;
    tls_err_e err;                   // error logged when the TLP ends without the RX error flag
  } tls_desc_t;

  typedef struct packed {
    logic sop;
    logic eop;
    logic fail;                      // on eop: RX error flag or length mismatch
    logic rx_err;                    // on eop: the DLL flagged it and will replay
    tls_word_t data;
  } tls_ing_word_t;

  // Queue link, from a source buffer to every egress in the mask
  typedef struct packed {
    tls_port_t src;
    tls_entry_t entry;
    tls_mask_t egress_mask;
    tls_qinfo_t info;
  } tls_link_t;

  // Read of a source buffer by one egress
  typedef struct packed {
    tls_entry_t entry;
    tls_widx_t widx;
  } tls_rd_req_t;

  typedef struct packed {
    tls_port_t src;
    tls_entry_t entry;
  } tls_release_t;

  typedef struct packed {
    logic [HCRED_W-1:0] hdr;
    logic [DCRED_W-1:0] data;
    logic hdr_inf;
    logic data_inf;
  } tls_credit_avail_t;

  typedef struct packed {
    tls_class_e cls;
    logic [TLP_DCRED_W-1:0] dcred;  // one header credit is implied
  } tls_credit_use_t;

  // Configuration access by the upstream ingress to the switch's own functions
  typedef struct packed {
    logic write;
    logic type0;                     // Type 0 to the upstream bridge, captures the bus and device
    tls_port_t func;                 // bridge: 0 upstream, 1 to N downstream
    tls_id_t target_id;
    logic [CFG_REG_W-1:0] reg_num;
    logic [3:0] be;
    logic [31:0] wdata;
  } tls_cfg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
  } tls_cfg_rsp_t;

  // Bridge registers that routing needs, one set per port
  typedef struct packed {
    logic [7:0] pri_bus;
    logic [7:0] sec_bus;
    logic [7:0] sub_bus;
    logic [4:0] dev_num;             // captured device number of the upstream bridge
    logic [31:0] mem_base;           // byte address, 1 MB aligned
    logic [31:0] mem_limit;          // last byte address
    logic [63:0] pref_base;
    logic [63:0] pref_limit;
    logic [31:0] io_base;            // 4 KB aligned
    logic [31:0] io_limit;
    logic mem_en;
    logic io_en;
    logic bus_master;
    logic serr_en;
    logic sec_bus_reset;
    logic [2:0] mps_code;            // Device Control Max_Payload_Size
    logic acs_src_valid;
    logic acs_req_redirect;
    logic acs_cpl_redirect;
    logic d3hot;
  } tls_route_t;

  typedef struct packed {
    tls_err_e code;
    logic [127:0] hdr_log;           // header dwords 0 to 3
  } tls_err_t;

  // Message taken by the upstream egress
  typedef struct packed {
    tls_port_t src;
    logic [7:0] code;
    logic marker;                    // reset marker of a downstream port
  } tls_consume_t;

  // Vendor-specific power policy of one port
  typedef struct packed {
    logic [7:0] l0s_entry;
    logic [7:0] l1_entry;
    logic [7:0] hysteresis;
    logic clock_gate_en;
  } tls_pm_policy_t;

  // HELPERS
  function automatic int unsigned tls_hdr_entries(tls_cfg_t cfg, int unsigned port);
    return (port == 0) ? cfg.up_hdr_entries : cfg.dn_hdr_entries;
  endfunction

  function automatic int unsigned tls_chunks(tls_cfg_t cfg, int unsigned port);
    return (port == 0) ? cfg.up_chunks : cfg.dn_chunks;
  endfunction

  function automatic int unsigned tls_chunk_columns(tls_cfg_t cfg);
    return cfg.mps_bytes / CHUNK_BYTES;
  endfunction

  function automatic int unsigned tls_marker_entries(int unsigned port);
    return (port == 0) ? 0 : MARKER_ENTRIES;
  endfunction

endpackage
