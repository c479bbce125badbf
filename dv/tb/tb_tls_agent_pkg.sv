// Root and endpoint agents of the switch testbench and the environment that ties them to the model.
package tb_tls_agent_pkg;
  import tb_tls_tlp_pkg::*;
  import tb_tls_model_pkg::*;

  localparam int unsigned RCB_BYTES = 64;

  // Content of memory that nobody has written
  function automatic bit [7:0] default_byte(bit [63:0] addr);
    bit [63:0] mixed = addr ^ (addr >> 7) ^ (addr >> 19);
    return mixed[7:0] ^ 8'h5a;
  endfunction

  // MEMORY
  class tb_memory;
    bit [7:0] bytes[bit [63:0]];

    function bit [7:0] read_byte(bit [63:0] addr);
      return bytes.exists(addr) ? bytes[addr] : default_byte(addr);
    endfunction

    function bit [31:0] read_dw(bit [63:0] addr);
      bit [63:0] base = {addr[63:2], 2'b00};
      return pack_bytes(
          read_byte(base), read_byte(base + 1), read_byte(base + 2), read_byte(base + 3)
      );
    endfunction

    // Write the enabled bytes of a write request's payload
    function void write_tlp(tb_tlp t);
      bit [63:0] base = t.address();
      int unsigned len = t.length();
      for (int unsigned k = 0; k < len; k++) begin
        bit [3:0] be = (k == 0) ? t.first_be() : ((k == len - 1) ? t.last_be() : 4'hf);
        for (int b = 0; b < 4; b++) if (be[b]) bytes[base+4*k+b] = dw_byte(t.data(k), b);
      end
    endfunction
  endclass

  // Byte count of a read request, as the completion rules count it
  function automatic int unsigned read_byte_count(tb_tlp req);
    int unsigned len = req.length();
    if (len == 1)
      return (req.first_be() == 0) ? 1 : 4 - be_lead(req.first_be()) - be_trail(req.first_be());
    return len * 4 - be_lead(req.first_be()) - be_trail(req.last_be());
  endfunction

  // Completions of a memory read, split at random read completion boundaries and sent in order
  function automatic void split_read(tb_tlp req, bit [15:0] cid, tb_memory mem,
                                     int unsigned max_payload, int unsigned split_pct,
                                     ref tb_tlp out[$]);
    bit [63:0] addr = req.address();
    int unsigned left_dw = req.length();
    int unsigned left_bytes = read_byte_count(req);
    bit [63:0] cur = addr;
    bit first = 1;
    while (left_dw > 0) begin
      int unsigned to_boundary = (RCB_BYTES - cur[5:0]) / 4;
      int unsigned cap = max_payload / 4;
      int unsigned chunk;
      int unsigned bytes_here;
      bit [6:0] lower;
      bit [31:0] payload[$];
      tb_tlp c;
      if (chance(split_pct)) begin
        chunk = to_boundary + 16 * rand_range(0, (cap - to_boundary) / 16);
      end else begin
        chunk = to_boundary + 16 * ((cap - to_boundary) / 16);
      end
      if (chunk > left_dw) chunk = left_dw;
      for (int unsigned k = 0; k < chunk; k++) payload.push_back(mem.read_dw(cur + 4 * k));
      lower = first ? {addr[6:2], 2'(be_lead(req.first_be()))} : cur[6:0];
      c = make_cpl(STATUS_SC, cid, req.requester_id(), req.tag(), left_bytes, lower, payload);
      c.set_tc(req.tc());
      c.set_attr(req.dw[0][13], req.dw[0][12], req.dw[0][18]);
      out.push_back(c);
      bytes_here = chunk * 4;
      if (first && req.length() > 1) bytes_here -= be_lead(req.first_be());
      if (chunk == left_dw && req.length() > 1) bytes_here -= be_trail(req.last_be());
      if (req.length() == 1) bytes_here = left_bytes;
      left_bytes -= bytes_here;
      left_dw -= chunk;
      cur += 4 * chunk;
      first = 0;
    end
  endfunction

  // Memory read in flight, checked completion by completion
  class tb_read;
    tb_tlp req;
    int unsigned bytes_left;
    bit [63:0] next_addr;
    bit [7:0] expected[$];
    bit unknown[$];  // a later write may pass the read, so these bytes are either value
    bit [7:0] got[$];
    bit check_data;
    bit done;
    bit [2:0] status;
    int unsigned cpl_count;
  endclass

  // REQUESTER STATE
  // Tags and completions of one requester, root or endpoint.
  class tb_requester;
    bit [15:0] id;
    string name;
    bit tag_busy[1024];
    int unsigned next_tag;
    int unsigned tag_limit;
    tb_tlp cpls[int][$];
    tb_read reads[int];
    longint unsigned reads_done;
    longint unsigned reads_failed;
    bit foreign_ok;  // completions for tags not in use are counted, not fatal
    int unsigned foreign;

    function new();
      id = 0;
      name = "requester";
      next_tag = 0;
      tag_limit = 256;
      reads_done = 0;
      reads_failed = 0;
      foreign_ok = 0;
      foreign = 0;
      foreach (tag_busy[i]) tag_busy[i] = 0;
    endfunction

    // A free tag, or -1 when every tag is in use
    function int alloc_tag();
      for (int i = 0; i < tag_limit; i++) begin
        int unsigned t = (next_tag + i) % tag_limit;
        if (!tag_busy[t]) begin
          tag_busy[t] = 1;
          next_tag = (t + 1) % tag_limit;
          cpls.delete(t);
          return t;
        end
      end
      return -1;
    endfunction

    function void free_tag(int unsigned tag);
      tag_busy[tag] = 0;
      cpls.delete(tag);
    endfunction

    function void take_cpl(tb_tlp t);
      if (!tag_busy[t.tag()] && foreign_ok) begin
        foreign++;
        return;
      end
      if (!tag_busy[t.tag()])
        $fatal(1, "[%0d] %s: completion for a tag not in use: %s", cycle, name, t.describe());
      if (reads.exists(t.tag())) take_read_cpl(reads[t.tag()], t);
      else cpls[t.tag()].push_back(t);
    endfunction

    function void track_read(tb_tlp t, tb_memory expect_mem, bit check_data);
      tb_read rd = new();
      int unsigned lead = (t.length() == 1 && t.first_be() == 0) ? 0 : be_lead(t.first_be());
      rd.req = t;
      rd.bytes_left = read_byte_count(t);
      rd.next_addr = t.address() + lead;
      rd.check_data = check_data;
      rd.done = 0;
      rd.status = STATUS_SC;
      rd.cpl_count = 0;
      for (int unsigned i = 0; i < rd.bytes_left; i++) begin
        rd.expected.push_back(expect_mem.read_byte(rd.next_addr + i));
        rd.unknown.push_back(0);
      end
      reads[t.tag()] = rd;
    endfunction

    // One completion of a tracked read: count, address, order and data
    function void take_read_cpl(tb_read rd, tb_tlp t);
      int unsigned offset;
      int unsigned avail;
      int unsigned take;
      if (rd.done)
        $fatal(1, "[%0d] %s: completion after the last one: %s", cycle, name, t.describe());
      rd.cpl_count++;
      if (t.status() != STATUS_SC) begin
        if (rd.cpl_count != 1)
          $fatal(1, "[%0d] %s: error completion after data: %s", cycle, name, t.describe());
        rd.status = t.status();
        rd.done   = 1;
        reads_failed++;
        reads.delete(t.tag());
        free_tag(t.tag());
        return;
      end
      if (t.byte_count() != (rd.bytes_left & 12'hfff))
        $fatal(
            1,
            "[%0d] %s: byte count %0d, %0d bytes were left: %s",
            cycle,
            name,
            t.byte_count(),
            rd.bytes_left,
            t.describe()
        );
      if (t.lower_addr() != rd.next_addr[6:0])
        $fatal(
            1,
            "[%0d] %s: lower address %0h, expected %0h: %s",
            cycle,
            name,
            t.lower_addr(),
            rd.next_addr[6:0],
            t.describe()
        );
      offset = rd.next_addr[1:0];
      avail  = t.length() * 4 - offset;
      take   = (avail < rd.bytes_left) ? avail : rd.bytes_left;
      for (int unsigned i = 0; i < take; i++)
      rd.got.push_back(dw_byte(t.data((offset + i) / 4), (offset + i) % 4));
      rd.bytes_left -= take;
      rd.next_addr += take;
      if (rd.bytes_left == 0) begin
        rd.done = 1;
        reads_done++;
        if (rd.check_data) begin
          foreach (rd.expected[i])
          if (!rd.unknown[i] && rd.got[i] != rd.expected[i])
            $fatal(
                1,
                "[%0d] %s: read of %0h returned %02h at byte %0d, expected %02h",
                cycle,
                name,
                rd.req.address(),
                rd.got[i],
                i,
                rd.expected[i]
            );
        end
        reads.delete(t.tag());
        free_tag(t.tag());
      end
    endfunction

    // A write issued now may pass reads still in flight
    function void overlap_write(bit [63:0] addr, int unsigned nbytes);
      foreach (reads[tag]) begin
        tb_read rd = reads[tag];
        bit [63:0] first = rd.req.address() +
            ((rd.req.length() == 1 && rd.req.first_be() == 0) ? 0 : be_lead(
            rd.req.first_be()
        ));
        foreach (rd.unknown[i])
        if (first + i >= addr && first + i < addr + nbytes) rd.unknown[i] = 1;
      end
    endfunction

    function int unsigned outstanding();
      int unsigned n = 0;
      foreach (tag_busy[i]) if (tag_busy[i]) n++;
      return n;
    endfunction

    function void free_all();
      foreach (tag_busy[i]) tag_busy[i] = 0;
      cpls.delete();
      reads.delete();
    endfunction
  endclass

  // ROOT
  class tb_root;
    tb_port_ctl ctl;
    tb_requester req;
    tb_memory mem;
    tb_memory io;
    int unsigned split_pct;
    int unsigned max_payload;
    int unsigned msgs[bit [7:0]];  // messages received, by code
    int unsigned msgs_from[bit [23:0]];  // messages received, by requester ID and code
    bit [23:0] msg_order[$];  // requester ID and code of every message, in arrival order

    function new(tb_port_ctl port_ctl);
      ctl = port_ctl;
      req = new();
      req.name = "root";
      mem = new();
      io = new();
      split_pct = 50;
      max_payload = MPS_BYTES;
    endfunction

    function void handle(tb_tlp t);
      case (t.kind())
        K_CPL, K_CPLD, K_CPLLK, K_CPLDLK: req.take_cpl(t);
        K_MWR: mem.write_tlp(t);
        K_MRD: begin
          tb_tlp out[$];
          split_read(t, 16'h0000, mem, max_payload, split_pct, out);
          foreach (out[i]) ctl.send(out[i]);
        end
        // I/O space of the host, every address backed
        K_IOWR, K_IORD: begin
          bit [31:0] payload[$];
          if (t.kind() == K_IOWR) io.write_tlp(t);
          else payload.push_back(io.read_dw(t.address()));
          ctl.send(make_cpl(STATUS_SC, 16'h0000, t.requester_id(), t.tag(), 4, 0, payload));
        end
        K_MSG, K_MSGD: begin
          bit [23:0] key = {t.requester_id(), t.msg_code()};
          msgs[t.msg_code()] = msgs.exists(t.msg_code()) ? msgs[t.msg_code()] + 1 : 1;
          msgs_from[key] = msgs_from.exists(key) ? msgs_from[key] + 1 : 1;
          msg_order.push_back(key);
        end
        default: $fatal(1, "[%0d] root: no handler for %s", cycle, t.describe());
      endcase
    endfunction
  endclass

  // ENDPOINT
  // Type 0 function with one 32-bit and one 64-bit prefetchable memory BAR of 1 MB each.
  class tb_endpoint;
    int unsigned port;
    tb_port_ctl ctl;
    tb_requester req;
    tb_memory mem;
    tb_memory io;
    bit [31:0] cfg[16];
    bit [7:0] bus;
    bit [4:0] dev;
    int unsigned split_pct;
    int unsigned max_payload;
    bit ack_turn_off;
    int unsigned turn_offs;  // PME_Turn_Off copies received, kept across resets

    function new(int unsigned p, tb_port_ctl port_ctl);
      port = p;
      ctl = port_ctl;
      req = new();
      req.name = $sformatf("endpoint %0d", p);
      mem = new();
      io = new();
      split_pct = 50;
      max_payload = MPS_BYTES;
      ack_turn_off = 1;
      turn_offs = 0;
      reset();
    endfunction

    function void reset();
      foreach (cfg[i]) cfg[i] = 0;
      cfg[0] = {16'h5000 + 16'(port), 16'h1ab4};
      cfg[2] = 32'h0108_0200;
      cfg[4] = 32'h0000_0000;
      cfg[6] = 32'h0000_000c;
      bus = 0;
      dev = 0;
      req.free_all();
      req.id = 0;
    endfunction

    function bit [31:0] cfg_write_mask(int r);
      case (r)
        1: return 32'h0000_0547;
        4, 6: return 32'hfff0_0000;
        7: return 32'hffff_ffff;
        15: return 32'h0000_00ff;
        default: return 32'h0;
      endcase
    endfunction

    function bit [63:0] bar0();
      return {32'h0, cfg[4][31:20], 20'h0};
    endfunction

    function bit [63:0] bar2();
      return {cfg[7], cfg[6][31:20], 20'h0};
    endfunction

    function void handle(tb_tlp t);
      tb_kind_e k = t.kind();
      case (k)
        K_CFGRD0, K_CFGWR0: begin
          int r = t.cfg_reg();
          bit [31:0] payload[$];
          tb_tlp c;
          if (k == K_CFGWR0) begin
            bit [31:0] m = cfg_write_mask(r);
            bit [31:0] be_mask;
            bus = t.cfg_target() >> 8;
            dev = t.cfg_target() >> 3;
            req.id = {bus, dev, 3'b000};
            for (int i = 0; i < 4; i++) be_mask[8*i+:8] = t.first_be() [i] ? 8'hff : 8'h00;
            if (r < 16) cfg[r] = (cfg[r] & ~(m & be_mask)) | (byte_swap(t.data(0)) & m & be_mask);
          end else begin
            payload.push_back(byte_swap((r < 16) ? cfg[r] : 32'h0));
          end
          c = make_cpl(STATUS_SC, t.cfg_target(), t.requester_id(), t.tag(), 4, 0, payload);
          ctl.send(c);
        end
        K_MWR: mem.write_tlp(t);
        K_MRD, K_MRDLK: begin
          tb_tlp out[$];
          split_read(t, req.id, mem, max_payload, split_pct, out);
          foreach (out[i]) begin
            if (k == K_MRDLK) out[i].dw[0][24] = 1'b1;
            ctl.send(out[i]);
          end
        end
        K_CFGRD1, K_CFGWR1: begin
          ctl.send(make_cpl(STATUS_UR, req.id, t.requester_id(), t.tag(), 4, 0));
        end
        K_IOWR, K_IORD: begin
          bit [31:0] payload[$];
          tb_tlp c;
          if (k == K_IOWR) io.write_tlp(t);
          else payload.push_back(io.read_dw(t.address()));
          c = make_cpl(STATUS_SC, req.id, t.requester_id(), t.tag(), 4, 0, payload);
          ctl.send(c);
        end
        K_CPL, K_CPLD, K_CPLLK, K_CPLDLK: req.take_cpl(t);
        // AtomicOp answered with the old value, memory left as it is
        K_ATOMIC: begin
          int unsigned operand = (t.ttype() == 5'b01110) ? t.length() / 2 : t.length();
          bit [31:0] payload[$];
          for (int unsigned i = 0; i < operand; i++)
          payload.push_back(mem.read_dw(t.address() + 4 * i));
          ctl.send(make_cpl(STATUS_SC, req.id, t.requester_id(), t.tag(), 4 * operand, 0, payload));
        end
        K_MSG, K_MSGD: begin
          if (t.msg_code() == CODE_PME_TURN_OFF) turn_offs++;
          if (t.msg_code() == CODE_PME_TURN_OFF && ack_turn_off)
            ctl.send(make_msg(ROUTE_GATHER, CODE_PME_TO_ACK, req.id));
        end
        default: $fatal(1, "[%0d] endpoint %0d: no handler for %s", cycle, port, t.describe());
      endcase
    endfunction
  endclass

  // ENVIRONMENT
  class tb_observed;
    int unsigned port;
    tb_tlp tlp;
    longint unsigned first_cycle;
    bit uncontended;
  endclass

  class tb_env;
    tb_model model;
    tb_root root;
    tb_endpoint ep[MAX_PORTS];
    tb_tlp arrived[$];
    tb_observed departed[$];
    bit keep_log;  // keep every TLP taken whole at an ingress and seen at an egress, in order
    tb_tlp in_log[$];
    tb_observed out_log[$];

    function new();
      keep_log = 0;
      model = new();
      root  = new(model.port[0]);
      for (int p = 1; p < MAX_PORTS; p++) ep[p] = new(p, model.port[p]);
    endfunction

    function void ingress_done(tb_tlp t);
      arrived.push_back(t);
      if (keep_log) in_log.push_back(t);
    endfunction

    function void egress_done(int unsigned p, tb_tlp t, longint unsigned first_cycle,
                              bit uncontended);
      tb_observed o = new();
      o.port = p;
      o.tlp = t;
      o.first_cycle = first_cycle;
      o.uncontended = uncontended;
      departed.push_back(o);
      if (keep_log) out_log.push_back(o);
    endfunction

    // Predictions first, so a TLP that leaves in the cycle it arrived is known
    function void step();
      foreach (arrived[i]) if (arrived[i].src == 0) model.predict_checked(arrived[i]);
      foreach (arrived[i]) if (arrived[i].src != 0) model.predict_checked(arrived[i]);
      arrived.delete();
      foreach (departed[i]) begin
        tb_observed o = departed[i];
        o.tlp.src = o.port;
`ifdef TB_COVER
        if (tb_tls_cover_pkg::cov != null) tb_tls_cover_pkg::cov.egress(model, o.port, o.tlp);
`endif
        model.observe(o.port, o.tlp, o.first_cycle, o.uncontended);
        if (o.port == 0) root.handle(o.tlp);
        else ep[o.port].handle(o.tlp);
      end
      departed.delete();
    endfunction
  endclass

  tb_env env;

endpackage
