// Completion header built from word 0 of a request the switch answers itself.
module tls_msg_cpl
  import tls_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // dwords 4 to 7 hold payload, never needed here
    input tls_word_t req_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [2:0] status_i,
    input tls_id_t completer_id_i,
    input tls_id_t cfg_completer_id_i,  // the addressed bridge, for its own configuration requests
    output tls_word_t cpl_word_o
);

  localparam int unsigned DW_W = 32;
  localparam int unsigned BYTE_COUNT_W = 12;

  // BYTE ENABLE OFFSETS
  // Disabled bytes below the first enabled one
  function automatic logic [1:0] low_offset(logic [3:0] be);
    casez (be)
      4'b???1: return 2'd0;
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // Disabled bytes above the last enabled one
  function automatic logic [1:0] high_offset(logic [3:0] be);
    casez (be)
      4'b1???: return 2'd0;
      4'b01??: return 2'd1;
      4'b001?: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // REQUEST FIELDS
  /* verilator lint_off UNUSEDSIGNAL */  // LN, TH, TD, EP and AT are not copied
  tls_hdr_dw0_t req_dw0;
  /* verilator lint_on UNUSEDSIGNAL */
  tls_req_dw1_t req_dw1;
  logic [DW_W-1:0] req_dw3;
  logic [6:2] addr_low;
  logic mem_read;
  logic cfg_access;
  logic cfg_read;
  logic with_data;

  assign req_dw0 = tls_hdr_dw0_t'(req_word_i[0*DW_W+:DW_W]);
  assign req_dw1 = tls_req_dw1_t'(req_word_i[1*DW_W+:DW_W]);
  assign req_dw3 = req_word_i[3*DW_W+:DW_W];

  assign mem_read = (req_dw0.fmt == FMT_3DW || req_dw0.fmt == FMT_4DW) &&
      (req_dw0.tlp_type == TYPE_MEM || req_dw0.tlp_type == TYPE_MEM_LOCKED);
  assign cfg_access = (req_dw0.tlp_type == TYPE_CFG0 || req_dw0.tlp_type == TYPE_CFG1);
  assign cfg_read = (req_dw0.fmt == FMT_3DW) && cfg_access;
  assign with_data = cfg_read && (status_i == CPL_SC);

  // The low address bits sit in dword 3 of a 64-bit request.
  assign addr_low = (req_dw0.fmt == FMT_4DW) ? req_dw3[6:2] : req_word_i[2*DW_W+2+:5];

  // BYTE COUNT AND LOWER ADDRESS
  logic [BYTE_COUNT_W-1:0] byte_count;
  logic [6:0] lower_addr;

  // Length 0 stands for 1024 dwords, which wraps to the byte count encoding of 4096.
  always_comb begin
    byte_count = BYTE_COUNT_W'(4);
    lower_addr = '0;
    if (mem_read) begin
      lower_addr = {addr_low, low_offset(req_dw1.first_be)};
      if (req_dw0.length == 10'd1) begin
        if (req_dw1.first_be == 4'b0000) begin
          byte_count = BYTE_COUNT_W'(1);
        end else begin
          byte_count = BYTE_COUNT_W'(4) - BYTE_COUNT_W'(low_offset(req_dw1.first_be)) -
              BYTE_COUNT_W'(high_offset(req_dw1.first_be));
        end
      end else begin
        byte_count = {req_dw0.length, 2'b00} - BYTE_COUNT_W'(low_offset(req_dw1.first_be)) -
            BYTE_COUNT_W'(high_offset(req_dw1.last_be));
      end
    end
  end

  // COMPLETION HEADER
  tls_hdr_dw0_t cpl_dw0;
  tls_cpl_dw1_t cpl_dw1;
  tls_cpl_dw2_t cpl_dw2;

  // A locked read is answered with CplLk, as only a locked completion may end the lock attempt.
  always_comb begin
    cpl_dw0 = '0;
    cpl_dw0.fmt = with_data ? FMT_3DW_DATA : FMT_3DW;
    cpl_dw0.tlp_type = (mem_read && req_dw0.tlp_type == TYPE_MEM_LOCKED) ? TYPE_CPL_LOCKED : TYPE_CPL;
    cpl_dw0.tag9 = req_dw0.tag9;
    cpl_dw0.tc = req_dw0.tc;
    cpl_dw0.tag8 = req_dw0.tag8;
    cpl_dw0.ido = req_dw0.ido;
    cpl_dw0.ro = req_dw0.ro;
    cpl_dw0.ns = req_dw0.ns;
    cpl_dw0.length = with_data ? 10'd1 : 10'd0;

    cpl_dw1.completer_id = (cfg_access && status_i == CPL_SC) ? cfg_completer_id_i : completer_id_i;
    cpl_dw1.status = status_i;
    cpl_dw1.bcm = 1'b0;
    cpl_dw1.byte_count = byte_count;

    cpl_dw2.requester_id = req_dw1.requester_id;
    cpl_dw2.tag = req_dw1.tag;
    cpl_dw2.reserved = 1'b0;
    cpl_dw2.lower_addr = lower_addr;
  end

  always_comb begin
    cpl_word_o = '0;
    cpl_word_o[0*DW_W+:DW_W] = cpl_dw0;
    cpl_word_o[1*DW_W+:DW_W] = cpl_dw1;
    cpl_word_o[2*DW_W+:DW_W] = cpl_dw2;
    cpl_word_o[3*DW_W+:DW_W] = with_data ? req_dw3 : '0;
  end

endmodule
