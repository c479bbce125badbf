// TLP object of the switch testbench with header field access and builders.
package tb_tls_tlp_pkg;

  // CLASSES AND KINDS
  typedef enum int {
    TB_P   = 0,
    TB_NP  = 1,
    TB_CPL = 2
  } tb_cls_e;

  typedef enum int {
    K_MRD,
    K_MRDLK,
    K_MWR,
    K_IORD,
    K_IOWR,
    K_CFGRD0,
    K_CFGWR0,
    K_CFGRD1,
    K_CFGWR1,
    K_CPL,
    K_CPLD,
    K_CPLLK,
    K_CPLDLK,
    K_MSG,
    K_MSGD,
    K_ATOMIC,
    K_RESERVED
  } tb_kind_e;

  localparam bit [2:0] ROUTE_RC = 3'b000;
  localparam bit [2:0] ROUTE_ADDR = 3'b001;
  localparam bit [2:0] ROUTE_ID = 3'b010;
  localparam bit [2:0] ROUTE_BCAST = 3'b011;
  localparam bit [2:0] ROUTE_LOCAL = 3'b100;
  localparam bit [2:0] ROUTE_GATHER = 3'b101;

  localparam bit [7:0] CODE_PM_PME = 8'h18;
  localparam bit [7:0] CODE_PME_TURN_OFF = 8'h19;
  localparam bit [7:0] CODE_PME_TO_ACK = 8'h1b;
  localparam bit [7:0] CODE_ASSERT_INTA = 8'h20;
  localparam bit [7:0] CODE_DEASSERT_INTA = 8'h24;
  localparam bit [7:0] CODE_ERR_COR = 8'h30;
  localparam bit [7:0] CODE_ERR_NONFATAL = 8'h31;
  localparam bit [7:0] CODE_ERR_FATAL = 8'h33;
  localparam bit [7:0] CODE_VENDOR0 = 8'h7e;

  localparam bit [2:0] STATUS_SC = 3'b000;
  localparam bit [2:0] STATUS_UR = 3'b001;
  localparam bit [2:0] STATUS_CA = 3'b100;

  // Leading disabled bytes of a byte enable
  function automatic int unsigned be_lead(bit [3:0] be);
    for (int i = 0; i < 4; i++) if (be[i]) return i;
    return 0;
  endfunction

  // Trailing disabled bytes of a byte enable
  function automatic int unsigned be_trail(bit [3:0] be);
    for (int i = 3; i >= 0; i--) if (be[i]) return 3 - i;
    return 0;
  endfunction

  // TLP
  class tb_tlp;
    bit [31:0] dw[$];  // header, payload and digest, first byte in bits 31:24
    int unsigned src;  // ingress port
    longint unsigned sop_cycle;  // first beat taken at ingress
    longint unsigned head_cycle;  // first 256 bits taken at ingress
    bit inject_err;  // end the first transmission with rx_err
    bit [31:0] bad_dw[$];  // what that first transmission carries, when it differs

    function new();
      src = 0;
      sop_cycle = 0;
      head_cycle = 0;
      inject_err = 0;
    endfunction

    function tb_tlp copy();
      tb_tlp t = new();
      t.dw = dw;
      t.src = src;
      t.sop_cycle = sop_cycle;
      t.inject_err = inject_err;
      return t;
    endfunction

    // DWORD 0 FIELDS
    function bit [2:0] fmt();
      return dw[0][31:29];
    endfunction

    function bit [4:0] ttype();
      return dw[0][28:24];
    endfunction

    function bit [2:0] tc();
      return dw[0][22:20];
    endfunction

    function bit ido();
      return dw[0][18];
    endfunction

    function bit td();
      return dw[0][15];
    endfunction

    function bit ep();
      return dw[0][14];
    endfunction

    function bit ro();
      return dw[0][13];
    endfunction

    function bit [2:0] attr();
      return {dw[0][18], dw[0][13:12]};
    endfunction

    function int unsigned length_field();
      return dw[0][9:0];
    endfunction

    function int unsigned length();
      return (dw[0][9:0] == 0) ? 1024 : dw[0][9:0];
    endfunction

    function bit has_data();
      return dw[0][30];
    endfunction

    function bit is_4dw();
      return dw[0][29];
    endfunction

    function int unsigned hdr_dws();
      return is_4dw() ? 4 : 3;
    endfunction

    function int unsigned payload_dws();
      return has_data() ? length() : 0;
    endfunction

    // Dwords the header promises, digest included
    function int unsigned wire_dws();
      return hdr_dws() + payload_dws() + (td() ? 1 : 0);
    endfunction

    function tb_kind_e kind();
      bit [2:0] f = fmt();
      bit [4:0] t = ttype();
      if (f[2]) return K_RESERVED;
      if (t[4:3] == 2'b10) return f[0] ? (f[1] ? K_MSGD : K_MSG) : K_RESERVED;
      case (t)
        5'b00000: return f[1] ? K_MWR : K_MRD;
        5'b00001: return f[1] ? K_RESERVED : K_MRDLK;
        5'b00010: return f[0] ? K_RESERVED : (f[1] ? K_IOWR : K_IORD);
        5'b00100: return f[0] ? K_RESERVED : (f[1] ? K_CFGWR0 : K_CFGRD0);
        5'b00101: return f[0] ? K_RESERVED : (f[1] ? K_CFGWR1 : K_CFGRD1);
        5'b01010: return f[0] ? K_RESERVED : (f[1] ? K_CPLD : K_CPL);
        5'b01011: return f[0] ? K_RESERVED : (f[1] ? K_CPLDLK : K_CPLLK);
        5'b01100, 5'b01101, 5'b01110: return f[1] ? K_ATOMIC : K_RESERVED;
        default: return K_RESERVED;
      endcase
    endfunction

    function tb_cls_e cls();
      case (kind())
        K_MWR, K_MSG, K_MSGD: return TB_P;
        K_CPL, K_CPLD, K_CPLLK, K_CPLDLK: return TB_CPL;
        default: return TB_NP;
      endcase
    endfunction

    function bit is_mem();
      tb_kind_e k = kind();
      return k inside {K_MRD, K_MRDLK, K_MWR, K_ATOMIC};
    endfunction

    function bit is_io();
      tb_kind_e k = kind();
      return k inside {K_IORD, K_IOWR};
    endfunction

    function bit is_cfg();
      tb_kind_e k = kind();
      return k inside {K_CFGRD0, K_CFGWR0, K_CFGRD1, K_CFGWR1};
    endfunction

    function bit is_cpl();
      return cls() == TB_CPL;
    endfunction

    function bit is_msg();
      tb_kind_e k = kind();
      return k inside {K_MSG, K_MSGD};
    endfunction

    // REQUEST FIELDS
    function bit [15:0] requester_id();
      return is_cpl() ? dw[2][31:16] : dw[1][31:16];
    endfunction

    function bit [9:0] tag();
      return {dw[0][23], dw[0][19], is_cpl() ? dw[2][15:8] : dw[1][15:8]};
    endfunction

    function bit [3:0] first_be();
      return dw[1][3:0];
    endfunction

    function bit [3:0] last_be();
      return dw[1][7:4];
    endfunction

    function bit [7:0] msg_code();
      return dw[1][7:0];
    endfunction

    function bit [2:0] msg_route();
      return dw[0][26:24];
    endfunction

    function bit [63:0] address();
      if (is_4dw()) return {dw[2], dw[3][31:2], 2'b00};
      return {32'h0, dw[2][31:2], 2'b00};
    endfunction

    // Configuration target
    function bit [15:0] cfg_target();
      return dw[2][31:16];
    endfunction

    function int unsigned cfg_reg();
      return {dw[2][11:8], dw[2][7:2]};
    endfunction

    // COMPLETION FIELDS
    function bit [15:0] completer_id();
      return dw[1][31:16];
    endfunction

    function bit [2:0] status();
      return dw[1][15:13];
    endfunction

    function int unsigned byte_count();
      return dw[1][11:0];
    endfunction

    function bit [6:0] lower_addr();
      return dw[2][6:0];
    endfunction

    // Payload dword k
    function bit [31:0] data(int unsigned k);
      return dw[hdr_dws()+k];
    endfunction


    // Data credits at a receiver
    function int unsigned data_credits();
      return has_data() ? (length() + 3) / 4 : 0;
    endfunction

    function void set_tc(bit [2:0] value);
      dw[0][22:20] = value;
    endfunction

    function void set_attr(bit ro_bit, bit ns_bit, bit ido_bit);
      dw[0][13] = ro_bit;
      dw[0][12] = ns_bit;
      dw[0][18] = ido_bit;
    endfunction

    function void set_ep(bit value);
      dw[0][14] = value;
    endfunction

    // Append a digest dword, never checked by the switch
    function void add_digest(bit [31:0] value);
      dw[0][15] = 1'b1;
      dw.push_back(value);
    endfunction

    function string describe();
      string s;
      s = $sformatf("%s len=%0d", kind().name(), length_field());
      if (is_mem() || is_io()) s = {s, $sformatf(" addr=%0h", address())};
      if (is_cfg()) s = {s, $sformatf(" target=%04h reg=%0d", cfg_target(), cfg_reg())};
      if (is_cpl())
        s = {
          s,
          $sformatf(
              " cid=%04h st=%0d bc=%0d la=%0h", completer_id(), status(), byte_count(), lower_addr()
          )
        };
      if (is_msg()) s = {s, $sformatf(" route=%0d code=%02h", msg_route(), msg_code())};
      s = {s, $sformatf(" rid=%04h tag=%0h src=%0d", requester_id(), tag(), src)};
      return s;
    endfunction

    function string dump();
      string s = "";
      foreach (dw[i]) s = {s, $sformatf(" %08h", dw[i])};
      return s;
    endfunction
  endclass

  // BUILDERS
  function automatic bit [31:0] make_dw0(bit [2:0] fmt_bits, bit [4:0] type_bits,
                                         bit [9:0] tag_bits, int unsigned len);
    bit [31:0] value = '0;
    value[31:29] = fmt_bits;
    value[28:24] = type_bits;
    value[23] = tag_bits[9];
    value[19] = tag_bits[8];
    value[9:0] = len[9:0];
    return value;
  endfunction

  // Memory read or write, three-dword header below 4 GB
  function automatic tb_tlp make_mem(bit write, bit [63:0] addr, int unsigned len, bit [3:0] fbe,
                                     bit [3:0] lbe, bit [15:0] rid, bit [9:0] tag_bits,
                                     bit [31:0] payload[$] = {});
    tb_tlp t = new();
    bit wide = (addr[63:32] != 0);
    t.dw.push_back(make_dw0({1'b0, write, wide}, 5'b00000, tag_bits, len));
    t.dw.push_back({rid, tag_bits[7:0], lbe, fbe});
    if (wide) begin
      t.dw.push_back(addr[63:32]);
      t.dw.push_back({addr[31:2], 2'b00});
    end else begin
      t.dw.push_back({addr[31:2], 2'b00});
    end
    if (write) foreach (payload[i]) t.dw.push_back(payload[i]);
    return t;
  endfunction

  function automatic tb_tlp make_io(bit write, bit [31:0] addr, bit [3:0] fbe, bit [15:0] rid,
                                    bit [9:0] tag_bits, bit [31:0] value = 0);
    tb_tlp t = new();
    t.dw.push_back(make_dw0({1'b0, write, 1'b0}, 5'b00010, tag_bits, 1));
    t.dw.push_back({rid, tag_bits[7:0], 4'h0, fbe});
    t.dw.push_back({addr[31:2], 2'b00});
    if (write) t.dw.push_back(value);
    return t;
  endfunction

  function automatic tb_tlp make_cfg(bit write, bit type1, bit [15:0] target, int unsigned reg_num,
                                     bit [3:0] fbe, bit [15:0] rid, bit [9:0] tag_bits,
                                     bit [31:0] value = 0);
    tb_tlp t = new();
    bit [31:0] dw2;
    t.dw.push_back(make_dw0({1'b0, write, 1'b0}, {4'b0010, type1}, tag_bits, 1));
    t.dw.push_back({rid, tag_bits[7:0], 4'h0, fbe});
    dw2 = '0;
    dw2[31:16] = target;
    dw2[11:8] = reg_num[9:6];
    dw2[7:2] = reg_num[5:0];
    t.dw.push_back(dw2);
    if (write) t.dw.push_back(value);
    return t;
  endfunction

  function automatic tb_tlp make_cpl(bit [2:0] status_bits, bit [15:0] cid, bit [15:0] rid,
                                     bit [9:0] tag_bits, int unsigned byte_cnt, bit [6:0] lower,
                                     bit [31:0] payload[$] = {}, bit locked = 0);
    tb_tlp t = new();
    bit data_bit = (payload.size() != 0);
    t.dw.push_back(make_dw0({1'b0, data_bit, 1'b0}, {4'b0101, locked}, tag_bits, payload.size()));
    t.dw.push_back({cid, status_bits, 1'b0, byte_cnt[11:0]});
    t.dw.push_back({rid, tag_bits[7:0], 1'b0, lower});
    foreach (payload[i]) t.dw.push_back(payload[i]);
    return t;
  endfunction

  function automatic tb_tlp make_msg(bit [2:0] route, bit [7:0] code, bit [15:0] rid,
                                     bit [31:0] dw2 = 0, bit [31:0] dw3 = 0,
                                     bit [31:0] payload[$] = {});
    tb_tlp t = new();
    bit data_bit = (payload.size() != 0);
    t.dw.push_back(make_dw0({1'b0, data_bit, 1'b1}, {2'b10, route}, 10'h0, payload.size()));
    t.dw.push_back({rid, 8'h00, code});
    t.dw.push_back(dw2);
    t.dw.push_back(dw3);
    foreach (payload[i]) t.dw.push_back(payload[i]);
    return t;
  endfunction

  // Dword of four bytes in transmission order
  function automatic bit [31:0] pack_bytes(bit [7:0] b0, bit [7:0] b1, bit [7:0] b2, bit [7:0] b3);
    return {b0, b1, b2, b3};
  endfunction

  // Register value to and from a payload dword, whose first byte is register bits 7:0
  function automatic bit [31:0] byte_swap(bit [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  function automatic bit [7:0] dw_byte(bit [31:0] value, int unsigned index);
    return value[31-8*index-:8];
  endfunction

endpackage
