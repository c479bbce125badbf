// Advanced error reporting registers and error logging of one bridge.
module tls_cfg_aer
  import tls_pkg::*;
#(
    localparam int unsigned NUM_ERR   = 2,
    localparam int unsigned AER_WORDS = 10,  // 0x104 to 0x128
    localparam int unsigned AER_IDX_W = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic por_rst_ni,
    input logic sticky_hold_i,  // whole-switch reset under way, keep aer_q
    input logic [NUM_ERR-1:0] err_valid_i,  // ingress, buffer
    input tls_err_t [NUM_ERR-1:0] err_i,
    input logic wr_valid_i,
    input logic [AER_IDX_W-1:0] wr_idx_i,  // dword from 0x104
    input logic [31:0] wr_data_i,
    input logic [31:0] wr_mask_i,  // byte enables as a bit mask
    output logic [AER_WORDS-1:0][31:0] word_o,
    input logic cor_report_en_i,
    input logic nonfatal_report_en_i,
    input logic fatal_report_en_i,
    input logic ur_report_en_i,
    input logic serr_en_i,
    output logic cor_detected_o,  // Device Status sets, this cycle
    output logic nonfatal_detected_o,
    output logic fatal_detected_o,
    output logic ur_detected_o,
    output logic poisoned_o,
    output logic target_abort_o,  // request completed with CA
    output logic nonfatal_request_o,  // ERR_NONFATAL requested this cycle
    output logic fatal_request_o,
    output logic [2:0] err_report_o  // fatal, nonfatal, correctable
);

  // CONSTANTS
  localparam logic [AER_IDX_W-1:0] IDX_UNC_STATUS = 4'd0;
  localparam logic [AER_IDX_W-1:0] IDX_UNC_MASK = 4'd1;
  localparam logic [AER_IDX_W-1:0] IDX_UNC_SEVERITY = 4'd2;
  localparam logic [AER_IDX_W-1:0] IDX_COR_STATUS = 4'd3;
  localparam logic [AER_IDX_W-1:0] IDX_COR_MASK = 4'd4;
  localparam logic [AER_IDX_W-1:0] IDX_CTL = 4'd5;
  localparam logic [AER_IDX_W-1:0] IDX_HDR_LOG = 4'd6;  // four dwords

  localparam int unsigned UNC_POISONED = 12;
  localparam int unsigned UNC_CA = 15;
  localparam int unsigned UNC_UNEXP_CPL = 16;
  localparam int unsigned UNC_OVERFLOW = 17;
  localparam int unsigned UNC_MALFORMED = 18;
  localparam int unsigned UNC_UR = 20;
  localparam int unsigned UNC_ACS = 21;
  localparam int unsigned COR_ADVISORY = 13;
  localparam logic [31:0] UNC_IMPL = (32'd1 << UNC_POISONED) | (32'd1 << UNC_CA) |
      (32'd1 << UNC_UNEXP_CPL) | (32'd1 << UNC_OVERFLOW) | (32'd1 << UNC_MALFORMED) |
      (32'd1 << UNC_UR) | (32'd1 << UNC_ACS);
  localparam logic [31:0] UNC_SEVERITY_RESET = (32'd1 << UNC_OVERFLOW) | (32'd1 << UNC_MALFORMED);

  // STICKY STATE
  typedef struct packed {
    logic [31:0] unc_status;
    logic [31:0] unc_mask;
    logic [31:0] unc_severity;
    logic advisory_status;
    logic advisory_mask;
    logic [4:0] first_error;
    logic [3:0][31:0] header_log;
  } aer_t;

  function automatic aer_t aer_reset();
    aer_t aer;
    aer = '0;
    aer.unc_severity = UNC_SEVERITY_RESET;
    aer.advisory_mask = 1'b1;
    return aer;
  endfunction

  localparam aer_t AER_RESET = aer_reset();

  function automatic logic [4:0] unc_position(tls_err_e code);
    unique case (code)
      ERR_POISONED: return 5'(UNC_POISONED);
      ERR_COMPLETER_ABORT: return 5'(UNC_CA);
      ERR_UNEXPECTED_CPL: return 5'(UNC_UNEXP_CPL);
      ERR_OVERFLOW: return 5'(UNC_OVERFLOW);
      ERR_MALFORMED: return 5'(UNC_MALFORMED);
      ERR_UNSUPPORTED: return 5'(UNC_UR);
      ERR_ACS: return 5'(UNC_ACS);
      default: return 5'd0;
    endcase
  endfunction

  aer_t aer_q;
  aer_t aer_d;

  // REGISTER WORDS
  always_comb begin
    word_o = '0;
    word_o[IDX_UNC_STATUS] = aer_q.unc_status;
    word_o[IDX_UNC_MASK] = aer_q.unc_mask;
    word_o[IDX_UNC_SEVERITY] = aer_q.unc_severity;
    word_o[IDX_COR_STATUS][COR_ADVISORY] = aer_q.advisory_status;
    word_o[IDX_COR_MASK][COR_ADVISORY] = aer_q.advisory_mask;
    word_o[IDX_CTL][4:0] = aer_q.first_error;
    for (int i = 0; i < 4; i++) begin
      word_o[IDX_HDR_LOG+AER_IDX_W'(i)] = aer_q.header_log[i];
    end
  end

  // ERROR DECODE
  logic [NUM_ERR-1:0] err_valid_q;
  tls_err_t [NUM_ERR-1:0] err_q;
  logic [NUM_ERR-1:0][4:0] err_pos;
  logic [NUM_ERR-1:0][31:0] err_bit;
  logic [NUM_ERR-1:0] err_event;
  logic [NUM_ERR-1:0] err_fatal;
  logic [NUM_ERR-1:0] err_masked;
  logic [NUM_ERR-1:0] err_advisory;
  logic [NUM_ERR-1:0] err_ur;
  logic [NUM_ERR-1:0] err_reported;
  logic [NUM_ERR-1:0] err_posted;
  logic log_free;
  logic cor_request;
  logic nonfatal_request;
  logic fatal_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      err_valid_q <= err_valid_i;
    end
  end

  for (genvar i = 0; i < NUM_ERR; i++) begin : g_err
    logic with_data;
    logic [4:0] tlp_type;

    always_ff @(posedge clk_i) begin
      if (err_valid_i[i]) begin
        err_q[i] <= err_i[i];
      end
    end

    // Fmt and Type sit in byte 0 of header dword 0, bits 31:24.
    assign with_data = err_q[i].hdr_log[30];
    assign tlp_type = err_q[i].hdr_log[28:24];
    assign err_pos[i] = unc_position(err_q[i].code);
    assign err_bit[i] = (err_pos[i] == '0) ? '0 : (32'd1 << err_pos[i]);
    assign err_event[i] = err_valid_q[i] && (err_pos[i] != '0);
    assign err_fatal[i] = |(err_bit[i] & aer_q.unc_severity);
    assign err_masked[i] = |(err_bit[i] & aer_q.unc_mask);
    assign err_ur[i] = (err_q[i].code == ERR_UNSUPPORTED);
    assign err_posted[i] = ((tlp_type == TYPE_MEM) && with_data) ||
        (tlp_type[4:3] == TYPE_MSG_HI[2:1]);

    // UR and CA of a non-posted request reach the requester as a completion.
    assign err_advisory[i] = err_event[i] && !err_fatal[i] &&
        ((err_q[i].code == ERR_UNEXPECTED_CPL) || (err_q[i].code == ERR_POISONED) ||
         (((err_q[i].code == ERR_UNSUPPORTED) || (err_q[i].code == ERR_COMPLETER_ABORT)) &&
          !err_posted[i]));

    assign err_reported[i] = err_event[i] && !err_advisory[i] && !err_masked[i] &&
        (!err_ur[i] || ur_report_en_i);
  end

  assign log_free = !aer_q.unc_status[aer_q.first_error];

  assign cor_request = |err_advisory && !aer_q.advisory_mask && cor_report_en_i;
  assign nonfatal_request = |(err_reported & ~err_fatal) && (nonfatal_report_en_i || serr_en_i);
  assign fatal_request = |(err_reported & err_fatal) && (fatal_report_en_i || serr_en_i);

  // DEVICE AND STATUS SETS
  always_comb begin
    cor_detected_o = 1'b0;
    nonfatal_detected_o = 1'b0;
    fatal_detected_o = 1'b0;
    ur_detected_o = 1'b0;
    poisoned_o = 1'b0;
    target_abort_o = 1'b0;
    for (int i = 0; i < NUM_ERR; i++) begin
      if (err_event[i]) begin
        if (err_advisory[i]) begin
          cor_detected_o = 1'b1;
        end else if (err_fatal[i]) begin
          fatal_detected_o = 1'b1;
        end else begin
          nonfatal_detected_o = 1'b1;
        end
        if (err_ur[i]) begin
          ur_detected_o = 1'b1;
        end
        if (err_q[i].code == ERR_POISONED) begin
          poisoned_o = 1'b1;
        end
        if ((err_q[i].code == ERR_COMPLETER_ABORT) ||
            ((err_q[i].code == ERR_ACS) && !err_posted[i])) begin
          target_abort_o = 1'b1;
        end
      end
    end
  end

  assign nonfatal_request_o = nonfatal_request;
  assign fatal_request_o = fatal_request;

  // REGISTER UPDATE
  logic [31:0] clear;
  logic [31:0] merged;

  assign clear  = wr_data_i & wr_mask_i;
  assign merged = (word_o[wr_idx_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);

  always_comb begin
    aer_d = aer_q;

    if (wr_valid_i) begin
      unique case (wr_idx_i)
        IDX_UNC_STATUS: aer_d.unc_status = aer_q.unc_status & ~clear;
        IDX_UNC_MASK: aer_d.unc_mask = merged & UNC_IMPL;
        IDX_UNC_SEVERITY: aer_d.unc_severity = merged & UNC_IMPL;
        IDX_COR_STATUS: aer_d.advisory_status = aer_q.advisory_status && !clear[COR_ADVISORY];
        IDX_COR_MASK: aer_d.advisory_mask = merged[COR_ADVISORY];
        default: ;
      endcase
    end

    // Error logging, after the writes so that a set wins over a clear
    for (int i = 0; i < NUM_ERR; i++) begin
      if (err_event[i]) begin
        aer_d.unc_status = aer_d.unc_status | err_bit[i];
        if (err_advisory[i]) begin
          aer_d.advisory_status = 1'b1;
        end
      end
    end

    // First error and header, the ingress error first
    if (log_free && err_event[0] && !err_masked[0]) begin
      aer_d.first_error = err_pos[0];
      aer_d.header_log  = err_q[0].hdr_log;
    end else if (log_free && err_event[1] && !err_masked[1]) begin
      aer_d.first_error = err_pos[1];
      aer_d.header_log  = err_q[1].hdr_log;
    end
  end

  // The core reset clears err_valid_q and the write request asynchronously, part way through
  // a cycle, so aer_d is not used in that cycle. Holding the registers keeps the status bit,
  // First Error Pointer and header log of one error together.
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      aer_q <= AER_RESET;
    end else if (!sticky_hold_i) begin
      aer_q <= aer_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_report_o <= '0;
    end else begin
      err_report_o <= {fatal_request, nonfatal_request, cor_request};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_err_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_i[0] || err_valid_i[1] |-> !$isunknown(
      {err_i[0].code, err_i[1].code}
  ))
  else $error("tls_cfg_aer: unknown error code");

  a_report_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (err_report_o != '0) |-> $past(
      err_event != '0
  ))
  else $error("tls_cfg_aer: error message without an error");

  a_report_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_report_o[0] |-> $past(
      cor_report_en_i
  ))
  else $error("tls_cfg_aer: correctable message while reporting is off");

  a_aer_implemented :
  assert property (@(posedge clk_i) disable iff (!por_rst_ni)
      ((aer_q.unc_status | aer_q.unc_mask | aer_q.unc_severity) & ~UNC_IMPL) == '0)
  else $error("tls_cfg_aer: unimplemented AER bit set");

  a_first_error_implemented :
  assert property (@(posedge clk_i) disable iff (!por_rst_ni)
      (aer_q.first_error == '0) || UNC_IMPL[aer_q.first_error])
  else $error("tls_cfg_aer: First Error Pointer names an unimplemented error");

  a_sticky_held :
  assert property (@(posedge clk_i) disable iff (!por_rst_ni) sticky_hold_i |=> $stable(aer_q))
  else $error("tls_cfg_aer: sticky registers changed during a whole-switch reset");

  a_status_logged :
  assert property (@(posedge clk_i) disable iff (!por_rst_ni || !rst_ni)
      err_event[0] |=> aer_q.unc_status[$past(
      err_pos[0]
  )])
  else $error("tls_cfg_aer: ingress error not logged in Uncorrectable Error Status");
`endif

endmodule
