// Stage reference model

package stage_tb_pkg;
  import dtx_pkg::*;

  typedef logic [NUM_HASHES-1:0][HASH_W-1:0] hashes_t;

  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned NUM_META_OPS = 5;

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
    stage_t       stage;
    bit           kinds     [           4];
    xbar_sel_t    xbar      [           2] [ 4] [ 64];
    table_cfg_t   tcfg      [           2] [ 4];
    alu_instr_t   alu       [           2] [32] [112];
    meta_instr_t  meta_instr[           2] [32];
    hash_cfg_t    hcfg      [           2] [ 4];
    exact_entry_t entries   [           $];

    // Coverage of what applied packets executed
    int           cov_alu   [ NUM_CLASSES] [16] [  8];
    int           cov_meta  [NUM_META_OPS] [ 2];
    int           cov_disp  [           4];
    int           cov_pred  [           4] [ 2];
    int           cov_cmp   [           8] [ 2];
    int           cov_xbar  [           3];
    int           hits;
    int           misses;
    int           applied;

    function new(stage_t s, bit lpm, bit ternary);
      stage = s;
      kinds[0] = 1;
      kinds[1] = ternary;
      kinds[2] = lpm;
      kinds[3] = lpm;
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

    function hashes_t hashes(key_t key, int e);
      hashes_t h;
      for (int i = 0; i < 4; i++) h[i] = crc(key, hcfg[e][i]);
      return h;
    endfunction

    // Operand of container c
    function longint unsigned operand(alu_instr_t ins, int c, slot_t s, action_data_t data,
                                      hashes_t h);
      longint unsigned v;
      int cls;
      logic [255:0] flat;
      int k;
      v = 0;
      cls = container_class(c);
      flat = s.meta;
      case (ins.src)
        OPD_IMM:  v = 64'(ins.imm) & width_mask(c);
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
        default:  v = 0;  // stateful results read zero
      endcase
      return v;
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

      o = s;
      if (!applies(s)) return o;
      applied++;
      e = int'(s.meta.flags.epoch);
      kind = int'(s.meta.next_table[3:0]);
      key = make_key(s);
      for (int i = 0; i < 64; i++) begin
        int sel;
        sel = int'(xbar[e][kind][i]);
        cov_xbar[(sel<256)?0 : (sel<288)?1 : 2]++;
      end
      h   = hashes(key, e);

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
      end
      if (hit) hits++;
      else begin
        misses++;
        id   = tcfg[e][kind].default_action;
        data = tcfg[e][kind].default_data;
      end

      // Run every ALU on the entering PHV
      for (int c = 0; c < 112; c++) begin
        alu_instr_t ins;
        longint unsigned old;
        longint unsigned opd;
        longint unsigned m;
        ins = alu[e][id][c];
        old = get_container(s.phv.data, c);
        opd = operand(ins, c, s, data, h);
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
      mi = meta_instr[e][id];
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
