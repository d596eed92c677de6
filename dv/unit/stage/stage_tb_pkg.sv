// Stage reference model

package stage_tb_pkg;
  import dtx_pkg::*;
  import dtx_lpm_pkg::*;

  typedef logic [NUM_HASHES-1:0][HASH_W-1:0] hashes_t;

  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned NUM_META_OPS = 5;
  localparam int unsigned SF_ENTRIES = 4096;

  // A route, its prefix left-aligned in 64 bits
  typedef struct {
    logic [63:0]  prefix;
    int           length;
    int           record;
    action_id_t   action_id;
    action_data_t action_data;
  } route_t;

  // Return whether the top length bits of an address equal those of a prefix
  function automatic bit prefix_match(logic [63:0] address, logic [63:0] prefix, int length);
    if (length == 0) return 1;
    return (address >> (64 - length)) == (prefix >> (64 - length));
  endfunction

  // Return the longest route matching an address, or -1
  function automatic int longest_match(route_t routes[$], logic [63:0] address, int max_length);
    int best;
    best = -1;
    foreach (routes[i]) begin
      if (routes[i].length <= max_length && prefix_match(
              address, routes[i].prefix, routes[i].length
          ) && (best < 0 || routes[i].length > routes[best].length)) begin
        best = i;
      end
    end
    return best;
  endfunction

  // Return the size class of a container: 0 is 8-bit, 1 is 16-bit, 2 is 32-bit
  function automatic int container_class(int c);
    if (c < 32) return 0;
    if (c < 80) return 1;
    return 2;
  endfunction

  function automatic int class_base(int cls);
    return (cls == 0) ? 0 : (cls == 1) ? 32 : 80;
  endfunction

  function automatic int class_count(int cls);
    return (cls == 1) ? 48 : 32;
  endfunction

  function automatic int width_bytes(int c);
    return (c < 32) ? 1 : (c < 80) ? 2 : 4;
  endfunction

  function automatic longint unsigned width_mask(int c);
    return (64'd1 << (8 * width_bytes(c))) - 1;
  endfunction

  function automatic longint unsigned get_container(phv_data_t d, int c);
    if (c < 32) return 64'(d.c8[c]);
    if (c < 80) return 64'(d.c16[c-32]);
    if (c < 112) return 64'(d.c32[c-80]);
    return 0;
  endfunction

  function automatic phv_data_t set_container(phv_data_t d, int c, longint unsigned v);
    phv_data_t r;
    r = d;
    if (c < 32) r.c8[c] = v[7:0];
    else if (c < 80) r.c16[c-32] = v[15:0];
    else r.c32[c-80] = v[31:0];
    return r;
  endfunction

  // Byte b of the crossbar view: PHV bytes, then metadata bytes, else zero
  function automatic logic [7:0] view_byte(phv_data_t d, meta_t m, int b);
    logic [255:0] flat;
    int offset;
    if (b < 32) return d.c8[b];
    if (b < 128) begin
      offset = b - 32;
      return d.c16[offset/2][15-8*(offset%2)-:8];
    end
    if (b < 256) begin
      offset = b - 128;
      return d.c32[offset/4][31-8*(offset%4)-:8];
    end
    if (b < 288) begin
      flat = m;
      return flat[255-8*(b-256)-:8];
    end
    return 8'h00;
  endfunction

  function automatic logic [7:0] data_byte(action_data_t data, int k);
    if (k > 7) return 8'h00;
    return data[63-8*k-:8];
  endfunction

  // CRC of the masked key, key bit 511 first, initial value zero
  function automatic logic [31:0] crc(key_t key, hash_cfg_t cfg);
    logic [31:0] r;
    key_t masked;
    masked = key;
    for (int b = 0; b < 64; b++) if (!cfg.byte_mask[b]) masked[511-8*b-:8] = 8'h00;
    r = 0;
    for (int i = 511; i >= 0; i--) begin
      logic top;
      top = r[31] ^ masked[i];
      r   = r << 1;
      if (top) r = r ^ cfg.polynomial;
    end
    return r;
  endfunction

  class stage_model;
    stage_t                            stage;
    bit                                kinds             [            4];
    xbar_sel_t                         xbar              [            2] [ 4] [ 64];
    table_cfg_t                        tcfg              [            2] [ 4];
    alu_instr_t                        alu               [            2] [32] [112];
    meta_instr_t                       meta_instr        [            2] [32];
    hash_cfg_t                         hcfg              [            2] [ 4];
    exact_entry_t                      entries           [            $];
    ternary_entry_t                    tcam              [TERNARY_DEPTH];
    route_t                            routes4           [            $];
    route_t                            routes6           [            $];
    lpm_record_t                       records[int];
    longint unsigned                   regs              [   SF_ENTRIES];
    longint unsigned                   packets           [   SF_ENTRIES];
    longint unsigned                   bytes             [   SF_ENTRIES];
    stateful_model_pkg::stateful_model meters;

    // Coverage of what applied packets executed
    int                                cov_alu           [  NUM_CLASSES] [16] [  8];
    int                                cov_meta          [ NUM_META_OPS] [ 2];
    int                                cov_disp          [            4];
    int                                cov_pred          [            4] [ 2];
    int                                cov_cmp           [            8] [ 2];
    int                                cov_xbar          [            3];
    int                                hits;
    int                                misses;
    int                                applied;
    int                                ternary_hits[int];
    int                                lpm_hits          [            4];
    int                                lpm_misses        [            4];
    int                                sf_ops            [           16];
    int                                sf_nonzero;
    int                                sf_back_to_back;
    int                                sf_last_index;

    function new(stage_t s, bit lpm, bit ternary);
      stage = s;
      kinds[0] = 1;
      kinds[1] = ternary;
      kinds[2] = lpm;
      kinds[3] = lpm;
      foreach (tcam[i]) tcam[i] = '0;
      for (int i = 0; i < SF_ENTRIES; i++) begin
        regs[i] = 0;
        packets[i] = 0;
        bytes[i] = 0;
      end
      sf_last_index = -1;
      meters = new();
      for (int b = 0; b < 2; b++) begin
        for (int k = 0; k < 4; k++) begin
          tcfg[b][k] = '0;
          hcfg[b][k] = '0;
          for (int i = 0; i < 64; i++) xbar[b][k][i] = '0;
        end
        for (int a = 0; a < 32; a++) begin
          meta_instr[b][a] = '0;
          for (int c = 0; c < 112; c++) alu[b][a][c] = '0;
        end
      end
    endfunction

    // Mirror a configuration write
    function void write(cfg_write_t w);
      int index;
      if (!w.valid || w.stage != stage) return;
      index = int'(w.index);
      case (w.target)
        CFG_XBAR:
        if (index < 8 && kinds[index/2]) begin
          for (int j = 0; j < 32; j++) xbar[w.bank][index/2][32*(index%2)+j] = w.data[9*j+:9];
        end
        CFG_TABLE: if (index < 4 && kinds[index]) tcfg[w.bank][index] = w.data[79:0];
        CFG_HASH:  if (index < 4) hcfg[w.bank][index] = w.data[$bits(hash_cfg_t)-1:0];
        CFG_ACTION:
        if (index < 256) begin
          if (index % 8 == 7) meta_instr[w.bank][index/8] = w.data[$bits(meta_instr_t)-1:0];
          else for (int j = 0; j < 16; j++) alu[w.bank][index/8][16*(index%8)+j] = w.data[30*j+:30];
        end
        default:   ;
      endcase
    endfunction

    function bit applies(slot_t s);
      int kind;
      kind = int'(s.meta.next_table[3:0]);
      if (s.kind != SLOT_PACKET || s.meta.flags.parse_fail) return 0;
      if (s.meta.next_table[7:4] != stage) return 0;
      if (kind > 3 || !kinds[kind]) return 0;
      return tcfg[s.meta.flags.epoch][kind].enable;
    endfunction

    function key_t make_key(slot_t s);
      key_t key;
      int   kind;
      int   e;
      kind = int'(s.meta.next_table[3:0]) % 4;
      e = int'(s.meta.flags.epoch);
      for (int i = 0; i < 64; i++) begin
        key[511-8*i-:8] = view_byte(s.phv.data, s.meta, int'(xbar[e][kind][i]));
      end
      return key;
    endfunction

    // Hash input of a table kind: the exact table hashes its 16 key bytes alone
    function key_t hash_input(key_t key, int kind);
      key_t masked;
      masked = key;
      if (kind == 0) masked[511-128:0] = '0;
      return masked;
    endfunction

    function hashes_t hashes(key_t key, int e);
      hashes_t h;
      for (int i = 0; i < 4; i++) h[i] = crc(key, hcfg[e][i]);
      return h;
    endfunction

    // Operand of container c
    function longint unsigned operand(alu_instr_t ins, int c, slot_t s, action_data_t data,
                                      hashes_t h, longint unsigned stateful);
      longint unsigned v;
      int cls;
      logic [255:0] flat;
      int k;
      v = 0;
      cls = container_class(c);
      flat = s.meta;
      case (ins.src)
        OPD_IMM: v = 64'(ins.imm) & width_mask(c);
        OPD_DATA:
        for (int b = 0; b < width_bytes(c); b++) begin
          v = (v << 8) | 64'(data_byte(data, int'(ins.select[2:0]) + b));
        end
        OPD_CONTAINER:
        if (int'(ins.select) < class_count(cls)) begin
          v = get_container(s.phv.data, class_base(cls) + int'(ins.select));
        end
        OPD_HASH: v = 64'(h[ins.select[1:0]]) & width_mask(c);
        OPD_META:
        for (int b = 0; b < width_bytes(c); b++) begin
          k = int'(ins.select[4:0]) + b;
          v = (v << 8) | ((k < 32) ? 64'(flat[255-8*k-:8]) : 64'd0);
        end
        OPD_STATEFUL: v = stateful & width_mask(c);
        default: v = 0;
      endcase
      return v;
    endfunction

    // Operand of the stateful operation
    function longint unsigned stateful_operand(sf_instr_t ins, slot_t s, action_data_t data,
                                               hashes_t h);
      longint unsigned v;
      logic [255:0] flat;
      int k;
      v = 0;
      flat = s.meta;
      case (ins.src)
        OPD_IMM: v = 64'(ins.select);
        OPD_DATA: v = data;
        OPD_CONTAINER:
        v = (int'(ins.select) < 112) ? get_container(s.phv.data, int'(ins.select)) : 0;
        OPD_HASH: v = 64'(h[ins.select[1:0]]);
        OPD_META:
        for (int b = 0; b < 8; b++) begin
          k = int'(ins.select[4:0]) + b;
          v = (v << 8) | ((k < 32) ? 64'(flat[255-8*k-:8]) : 64'd0);
        end
        default: v = 0;
      endcase
      return v;
    endfunction

    // Run one stateful operation serially and return its result, the value after the update
    function longint unsigned stateful_execute(sf_op_e op, int index, longint unsigned opd,
                                               logic [15:0] length, logic [31:0] now);
      sf_ops[op]++;
      case (op)
        SF_METER: return 64'(meters.meter(index % 1024, now, length, 1'b0, opd[1:0]));
        SF_METER_AWARE: return 64'(meters.meter(index % 1024, now, length, 1'b1, opd[1:0]));
        SF_REG_READ: return regs[index];
        SF_REG_WRITE: regs[index] = opd;
        SF_REG_ADD: regs[index] = regs[index] + opd;
        SF_REG_MIN: if (opd < regs[index]) regs[index] = opd;
        SF_REG_MAX: if (opd > regs[index]) regs[index] = opd;
        SF_REG_CWRITE: if (regs[index] == 0) regs[index] = opd;
        SF_COUNT: begin
          packets[index] = packets[index] + 1;
          bytes[index]   = bytes[index] + 64'(length);
          return packets[index];
        end
        default: return 0;
      endcase
      return regs[index];
    endfunction

    // Apply a token of this stage, serially with the packets around it
    function slot_t run_token(slot_t s);
      slot_t o;
      int index;
      o = s;
      index = int'(s.token.addr[11:0]);
      case (s.token.op)
        TOK_TERNARY_WRITE:
        if (kinds[1]) tcam[s.token.addr[8:0]] = s.token.data[TERNARY_ENTRY_W-1:0];
        TOK_TERNARY_READ: if (kinds[1]) o.token.data = TOKEN_DATA_W'(tcam[s.token.addr[8:0]]);
        TOK_LPM_WRITE:
        if (kinds[2] && s.token.addr[23:20] == 4'(LPM_MEM_RECORD)) begin
          records[index] = s.token.data[LPM_RECORD_W-1:0];
        end
        TOK_LPM_READ:
        if (kinds[2] && s.token.addr[23:20] == 4'(LPM_MEM_RECORD)) begin
          o.token.data = records.exists(index) ? TOKEN_DATA_W'(records[index]) : '0;
        end
        TOK_REG_WRITE: regs[index] = s.token.data[63:0];
        TOK_REG_READ: o.token.data = TOKEN_DATA_W'(regs[index]);
        TOK_COUNTER_WRITE: begin
          packets[index] = s.token.data[127:64];
          bytes[index]   = s.token.data[63:0];
        end
        TOK_COUNTER_READ: o.token.data = TOKEN_DATA_W'({packets[index], bytes[index]});
        TOK_METER_WRITE:
        meters.meters[index%1024] = stateful_model_pkg::meter_unpack(s.token.data[255:0]);
        TOK_METER_READ:
        o.token.data = TOKEN_DATA_W'(stateful_model_pkg::meter_pack(meters.meters[index%1024]));
        default: ;
      endcase
      return o;
    endfunction

    function logic [15:0] meta_operand(meta_op_t op, action_data_t data, bit wide);
      if (!op.from_data) return wide ? op.imm : {8'h00, op.imm[7:0]};
      if (!wide) return {8'h00, data_byte(data, int'(op.data_byte))};
      return {data_byte(data, int'(op.data_byte)), data_byte(data, int'(op.data_byte) + 1)};
    endfunction

    // Expected output slot
    function slot_t run(slot_t s, ref key_t key);
      slot_t o;
      int e;
      int kind;
      hashes_t h;
      action_id_t id;
      action_data_t data;
      bit hit;
      meta_instr_t mi;
      meta_op_t ops[NUM_META_OPS];
      longint unsigned value;
      bit result;
      longint unsigned sf_result;

      o = s;
      if (s.kind == SLOT_TOKEN && s.token.stage == stage) begin
        sf_last_index = -1;
        return run_token(s);
      end
      if (!applies(s)) begin
        sf_last_index = -1;
        return o;
      end
      applied++;
      e = int'(s.meta.flags.epoch);
      kind = int'(s.meta.next_table[3:0]);
      key = make_key(s);
      for (int i = 0; i < 64; i++) begin
        int sel;
        sel = int'(xbar[e][kind][i]);
        cov_xbar[(sel<256)?0 : (sel<288)?1 : 2]++;
      end
      h   = hashes(hash_input(key, kind), e);

      // Look up
      hit = 0;
      if (kind == 0) begin
        foreach (entries[i]) begin
          if (entries[i].key == key[511-:128] && entries[i].epoch_mask[e]) begin
            hit  = 1;
            id   = entries[i].action_id;
            data = entries[i].action_data;
          end
        end
      end else if (kind == 1) begin
        int first;
        first = -1;
        for (int i = TERNARY_DEPTH - 1; i >= 0; i--) begin
          if (tcam[i].valid && tcam[i].epoch_mask[e] &&
              ((key[511-:160] & tcam[i].care) == tcam[i].value)) begin
            first = i;
          end
        end
        ternary_hits[first]++;
        if (first >= 0) begin
          hit  = 1;
          id   = tcam[first].action_id;
          data = tcam[first].action_data;
        end
      end else begin
        int best;
        if (kind == 2) best = longest_match(routes4, {key[511-:32], 32'h0}, 32);
        else best = longest_match(routes6, key[511-:64], 64);
        if (best >= 0) begin
          route_t r;
          r = (kind == 2) ? routes4[best] : routes6[best];
          hit = 1;
          id = r.action_id;
          data = r.action_data;
          lpm_hits[kind]++;
        end else begin
          lpm_misses[kind]++;
        end
      end
      if (hit) hits++;
      else begin
        misses++;
        id   = tcfg[e][kind].default_action;
        data = tcfg[e][kind].default_data;
      end

      // Run the stateful operation
      mi = meta_instr[e][id];
      sf_result = 0;
      if (tcfg[e][kind].sf_index_src inside {SF_INDEX_DATA, SF_INDEX_HASH}) begin
        int index;
        longint unsigned opd;
        if (tcfg[e][kind].sf_index_src == SF_INDEX_DATA) begin
          index = int'((data >> tcfg[e][kind].sf_data_lsb) & 64'hFFF);
        end else begin
          index = int'(h[tcfg[e][kind].sf_hash] & 32'hFFF);
        end
        opd = stateful_operand(mi.stateful, s, data, h);
        sf_result = stateful_execute(mi.stateful.op, index, opd, s.meta.pkt_len, s.meta.timestamp);
        if (sf_result != 0) sf_nonzero++;
        if (index == sf_last_index && mi.stateful.op != SF_NOP) sf_back_to_back++;
        sf_last_index = (mi.stateful.op != SF_NOP) ? index : -1;
      end else begin
        sf_last_index = -1;
      end

      // Run every ALU on the entering PHV
      for (int c = 0; c < 112; c++) begin
        alu_instr_t ins;
        longint unsigned old;
        longint unsigned opd;
        longint unsigned m;
        ins = alu[e][id][c];
        old = get_container(s.phv.data, c);
        opd = operand(ins, c, s, data, h, sf_result);
        m   = width_mask(c);
        cov_alu[container_class(c)][ins.op][ins.src]++;
        case (ins.op)
          ALU_SET: begin
            o.phv.data = set_container(o.phv.data, c, opd);
            o.phv.valid[c] = 1;
          end
          ALU_ADD: o.phv.data = set_container(o.phv.data, c, (old + opd) & m);
          ALU_SUB: o.phv.data = set_container(o.phv.data, c, (old - opd) & m);
          ALU_AND: o.phv.data = set_container(o.phv.data, c, old & opd);
          ALU_OR: o.phv.data = set_container(o.phv.data, c, old | opd);
          ALU_XOR: o.phv.data = set_container(o.phv.data, c, old ^ opd);
          ALU_SHL: o.phv.data = set_container(o.phv.data, c, (old << opd[4:0]) & m);
          ALU_SHR: o.phv.data = set_container(o.phv.data, c, old >> opd[4:0]);
          ALU_SET_VALID: o.phv.valid[c] = 1;
          ALU_CLR_VALID: o.phv.valid[c] = 0;
          default: ;
        endcase
      end

      // Metadata operations
      ops[0] = mi.egress_port;
      ops[1] = mi.egress_queue;
      ops[2] = mi.mirror_session;
      ops[3] = mi.trunc_len;
      ops[4] = mi.scratch;
      for (int i = 0; i < NUM_META_OPS; i++) if (ops[i].enable) cov_meta[i][ops[i].from_data]++;
      if (ops[0].enable) o.meta.egress_port = meta_operand(ops[0], data, 0);
      if (ops[1].enable) o.meta.egress_queue = meta_operand(ops[1], data, 0);
      if (ops[2].enable) o.meta.mirror_session = meta_operand(ops[2], data, 0);
      if (ops[3].enable) o.meta.trunc_len = meta_operand(ops[3], data, 1);
      if (ops[4].enable) o.meta.scratch[15:0] = meta_operand(ops[4], data, 1);
      cov_disp[mi.disposition]++;
      if (mi.disposition == DISP_DROP) begin
        o.meta.flags.drop = 1;
        o.meta.reason = mi.reason;
      end else if (mi.disposition == DISP_PUNT) begin
        o.meta.flags.punt = 1;
        o.meta.reason = mi.reason;
      end

      // Next table on the updated PHV
      value = get_container(o.phv.data, int'(mi.next.container));
      case (mi.next.kind)
        PRED_ALWAYS: result = 1;
        PRED_CONTAINER_BIT: result = value[mi.next.bit_index];
        PRED_VALID_BIT: result = (mi.next.container < 112) ? o.phv.valid[mi.next.container] : 0;
        default:
        case (mi.next.compare)
          CMP_EQ:  result = (value == 64'(mi.next.imm));
          CMP_NE:  result = (value != 64'(mi.next.imm));
          CMP_LT:  result = (value < 64'(mi.next.imm));
          CMP_GE:  result = (value >= 64'(mi.next.imm));
          CMP_GT:  result = (value > 64'(mi.next.imm));
          CMP_LE:  result = (value <= 64'(mi.next.imm));
          default: result = 0;
        endcase
      endcase
      cov_pred[mi.next.kind][result]++;
      if (mi.next.kind == PRED_COMPARE) cov_cmp[mi.next.compare][result]++;
      o.meta.next_table = result ? mi.next.next_true : mi.next.next_false;
      return o;
    endfunction
  endclass

endpackage
