// Pipeline reference model

package dtx_pipe_model_pkg;

  import dtx_pkg::*;
  import dtx_model_pkg::*;

  // Ternary, LPM and stateful memory model

  localparam longint unsigned TABLE_NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // Ternary entry as it sits in the token data
  localparam int unsigned TCAM_ENTRIES = 512;
  localparam int unsigned TCAM_KEY_BITS = 160;

  typedef struct packed {
    logic                     valid;
    logic [1:0]               epoch_mask;
    action_id_t               action_id;
    action_data_t             action_data;
    logic [TCAM_KEY_BITS-1:0] value;
    logic [TCAM_KEY_BITS-1:0] care;
  } tcam_entry_t;

  // LPM memories
  localparam int unsigned SEGMENT_ROW_BITS = 128;
  localparam int unsigned POOL_ROW_BITS = 384;
  localparam int unsigned RECORD_BITS = 69;
  localparam int unsigned TRIE_BITS = 17;
  localparam int unsigned TRIE_LEVEL_SIZE = 8192;
  localparam int unsigned MEM_SEGMENT = 0;
  localparam int unsigned MEM_POOL = 1;
  localparam int unsigned MEM_RECORD = 2;
  localparam int unsigned MEM_TRIE0 = 8;

  // Stateful memories
  localparam int unsigned SF_ENTRIES = 4096;
  localparam int unsigned SF_METERS = 1024;
  localparam int unsigned METER_BITS = 208;

  typedef struct packed {
    logic [31:0] last;
    logic [39:0] tp;
    logic [39:0] tc;
    logic [23:0] pbs;
    logic [23:0] cbs;
    logic [23:0] pir;
    logic [23:0] cir;
  } meter_word_t;

  typedef enum int {
    SF_MEM_REGISTER,
    SF_MEM_COUNTER,
    SF_MEM_METER
  } sf_memory_e;

  // One stateful operation of a packet, applied once the packet is matched
  typedef struct {
    int                    stage;
    sf_memory_e            memory;
    int                    index;
    logic [METER_BITS-1:0] after;
    bit                    changes;
    bit                    needs_time;
    int                    color;
  } sf_update_t;

  // One ternary or LPM write token on its way through the pipe
  class dtx_table_write;
    token_t token;
    longint unsigned issue_cycle;
    longint unsigned done_cycle;
  endclass

  // One register or counter read token, checked after the traffic has been matched
  typedef struct {
    int          stage;
    sf_memory_e  memory;
    int          index;
    logic [127:0] value;
  } sf_read_t;

  class dtx_table_model;

    bit egress_build;

    // Table contents with every folded write applied
    tcam_entry_t ternary[int];
    logic [SEGMENT_ROW_BITS-1:0] segment[int];
    logic [POOL_ROW_BITS-1:0] pool[int];
    logic [RECORD_BITS-1:0] records[int];
    logic [TRIE_BITS-1:0] trie[int];
    int folded[MAX_STAGES];

    // Writes not yet seen by every packet
    dtx_table_write writes[$];

    // Stateful memories and the values each entry has taken
    logic [63:0] registers[int];
    logic [127:0] counters[int];
    logic [METER_BITS-1:0] meters[int];
    logic [METER_BITS-1:0] history[string][$];
    sf_read_t reads[$];
    longint unsigned colors[3];

    function new(bit egress = 1'b0);
      egress_build = egress;
      reset();
    endfunction

    function void reset();
      ternary.delete();
      segment.delete();
      pool.delete();
      records.delete();
      trie.delete();
      writes.delete();
      registers.delete();
      counters.delete();
      meters.delete();
      history.delete();
      reads.delete();
      foreach (folded[i]) folded[i] = 0;
      foreach (colors[i]) colors[i] = 0;
    endfunction

    local function stage_features_t features(int stage);
      if (stage < 0) return '0;
      if (egress_build) return (stage < int'(EGRESS_STAGES)) ? EGRESS_FEATURES[stage] : '0;
      return (stage < int'(INGRESS_STAGES)) ? INGRESS_FEATURES[stage] : '0;
    endfunction

    local function string entry_name(int stage, sf_memory_e memory, int index);
      return $sformatf("%0d_%s_%0d", stage, memory.name(), index);
    endfunction

    // Table writes

    // Take a write token as it is queued; stateful writes are applied at once
    function void token_written(token_t token, longint unsigned cycle);
      dtx_table_write write;
      int stage;
      int index;
      stage = int'(token.stage);
      case (token.op)
        TOK_TERNARY_WRITE, TOK_LPM_WRITE: begin
          write = new();
          write.token = token;
          write.issue_cycle = cycle;
          write.done_cycle = TABLE_NEVER;
          writes.push_back(write);
        end
        TOK_REG_WRITE: begin
          index = int'(token.addr[11:0]);
          registers[stage*SF_ENTRIES+index] = token.data[63:0];
          history[entry_name(stage, SF_MEM_REGISTER, index)].push_back(METER_BITS'(token.data[63:0]));
        end
        TOK_COUNTER_WRITE: begin
          index = int'(token.addr[11:0]);
          counters[stage*SF_ENTRIES+index] = token.data[127:0];
          history[entry_name(stage, SF_MEM_COUNTER, index)].push_back(METER_BITS'(token.data[127:0]));
        end
        TOK_METER_WRITE: begin
          index = int'(token.addr[9:0]);
          meters[stage*SF_METERS+index] = token.data[METER_BITS-1:0];
        end
        default: ;
      endcase
    endfunction

    // A read token of a stage queued at issue_cycle has returned, so every earlier write to
    // the stage is in place; tokens keep their order only within a stage
    function void fence(int stage, longint unsigned issue_cycle, longint unsigned done_cycle);
      foreach (writes[i]) begin
        if (int'(writes[i].token.stage) == stage && writes[i].issue_cycle <= issue_cycle &&
            writes[i].done_cycle == TABLE_NEVER)
          writes[i].done_cycle = done_cycle;
      end
    endfunction

    // List the pending writes of a stage with their issue and fence cycles
    function void show_writes(int stage);
      foreach (writes[i]) begin
        if (int'(writes[i].token.stage) != stage) continue;
        $display("  pending %s to stage %0d address %h: issued %0d, in place by %0d",
                 writes[i].token.op.name(), stage, writes[i].token.addr, writes[i].issue_cycle,
                 writes[i].done_cycle);
      end
    endfunction

    // Stages with writes that are not yet known to be in place
    function void unfenced(ref int stages[$]);
      stages.delete();
      foreach (writes[i]) begin
        if (writes[i].done_cycle == TABLE_NEVER && !(int'(writes[i].token.stage) inside {stages}))
          stages.push_back(int'(writes[i].token.stage));
      end
    endfunction

    // Fold the writes that every packet still in flight has seen
    function void compact(longint unsigned oldest_in_cycle);
      for (int i = 0; i < writes.size();) begin
        if (writes[i].done_cycle < oldest_in_cycle) begin
          apply_write(writes[i].token);
          folded[writes[i].token.stage]++;
          writes.delete(i);
        end else begin
          i++;
        end
      end
    endfunction

    local function void apply_write(token_t token);
      int stage;
      int memory;
      int index;
      stage  = int'(token.stage);
      memory = int'(token.addr[23:20]);
      index  = int'(token.addr[12:0]);
      if (token.op == TOK_TERNARY_WRITE) begin
        if (features(stage).ternary)
          ternary[stage*TCAM_ENTRIES+int'(token.addr[8:0])] = token.data[$bits(tcam_entry_t)-1:0];
        return;
      end
      if (!features(stage).lpm) return;
      if (memory == MEM_SEGMENT) segment[index] = token.data[SEGMENT_ROW_BITS-1:0];
      else if (memory == MEM_POOL) pool[index] = token.data[POOL_ROW_BITS-1:0];
      else if (memory == MEM_RECORD) records[int'(token.addr[11:0])] = token.data[RECORD_BITS-1:0];
      else if (memory == MEM_TRIE0) trie[int'(token.addr[7:0])] = token.data[TRIE_BITS-1:0];
      else if (memory > MEM_TRIE0)
        trie[(memory-MEM_TRIE0)*TRIE_LEVEL_SIZE+index] = token.data[TRIE_BITS-1:0];
    endfunction

    // Count a stage's pending writes up to the last one whose cycle passes the test
    local function int writes_through(int stage, longint unsigned cycle, bit by_done,
                                      bit inclusive);
      int count;
      int position;
      count = 0;
      position = 0;
      foreach (writes[i]) begin
        longint unsigned when;
        if (int'(writes[i].token.stage) != stage) continue;
        position++;
        when = by_done ? writes[i].done_cycle : writes[i].issue_cycle;
        if (when < cycle || (inclusive && when == cycle)) count = position;
      end
      return count;
    endfunction

    // Pending writes of a stage that a packet admitted at in_cycle surely sees
    function int definite(int stage, longint unsigned in_cycle);
      return writes_through(stage, in_cycle, 1'b1, 1'b0);
    endfunction

    // Pending writes of a stage queued before a cycle
    function int queued_before(int stage, longint unsigned cycle);
      return writes_through(stage, cycle, 1'b0, 1'b0);
    endfunction

    // Pending writes of a stage that a packet leaving at out_cycle may have seen
    function int possible(int stage, longint unsigned out_cycle);
      return writes_through(stage, out_cycle, 1'b0, 1'b1);
    endfunction

    // Lookups on the tables after the first seen pending writes

    local function bit pending_entry(int seen, token_op_e op, int stage, int memory, int index,
                                     output logic [TOKEN_DATA_W-1:0] data);
      bit found;
      int position;
      found = 1'b0;
      data  = '0;
      position = 0;
      foreach (writes[i]) begin
        token_t token;
        int written;
        token = writes[i].token;
        if (int'(token.stage) != stage) continue;
        position++;
        if (position > seen) break;
        if (token.op != op) continue;
        if (op == TOK_TERNARY_WRITE) begin
          written = int'(token.addr[8:0]);
        end else begin
          if (int'(token.addr[23:20]) != memory) continue;
          written = (memory == MEM_RECORD) ? int'(token.addr[11:0]) :
              (memory == MEM_TRIE0) ? int'(token.addr[7:0]) : int'(token.addr[12:0]);
        end
        if (written != index) continue;
        found = 1'b1;
        data  = token.data;
      end
      return found;
    endfunction

    function tcam_entry_t ternary_entry(int stage, int index, int seen);
      logic [TOKEN_DATA_W-1:0] data;
      if (pending_entry(seen, TOK_TERNARY_WRITE, stage, 0, index, data))
        return data[$bits(tcam_entry_t)-1:0];
      if (ternary.exists(stage * TCAM_ENTRIES + index)) return ternary[stage*TCAM_ENTRIES+index];
      return '0;
    endfunction

    function logic [TOKEN_DATA_W-1:0] lpm_entry(int stage, int memory, int index, int seen);
      logic [TOKEN_DATA_W-1:0] data;
      if (!features(stage).lpm) return '0;
      if (pending_entry(seen, TOK_LPM_WRITE, stage, memory, index, data)) return data;
      data = '0;
      if (memory == MEM_SEGMENT && segment.exists(index)) data = TOKEN_DATA_W'(segment[index]);
      else if (memory == MEM_POOL && pool.exists(index)) data = TOKEN_DATA_W'(pool[index]);
      else if (memory == MEM_RECORD && records.exists(index)) data = TOKEN_DATA_W'(records[index]);
      else if (memory == MEM_TRIE0 && trie.exists(index)) data = TOKEN_DATA_W'(trie[index]);
      else if (memory > MEM_TRIE0 && trie.exists((memory - MEM_TRIE0) * TRIE_LEVEL_SIZE + index))
        data = TOKEN_DATA_W'(trie[(memory-MEM_TRIE0)*TRIE_LEVEL_SIZE+index]);
      return data;
    endfunction

    // Lowest valid entry live in the epoch whose cared bits equal the key
    function bit ternary_lookup(int stage, logic [TCAM_KEY_BITS-1:0] key, bit epoch, int seen,
                                output action_id_t action_id, output action_data_t data);
      int best;
      tcam_entry_t entry;
      best = TCAM_ENTRIES;
      action_id = '0;
      data = '0;
      foreach (ternary[slot]) begin
        if (slot / TCAM_ENTRIES != stage) continue;
        entry = ternary_entry(stage, slot % TCAM_ENTRIES, seen);
        if (ternary_hit(entry, key, epoch)) begin
          best = slot % TCAM_ENTRIES;
          break;
        end
      end
      for (int i = 0, position = 0; i < writes.size(); i++) begin
        int index;
        if (int'(writes[i].token.stage) != stage) continue;
        position++;
        if (position > seen) break;
        if (writes[i].token.op != TOK_TERNARY_WRITE) continue;
        index = int'(writes[i].token.addr[8:0]);
        if (index >= best) continue;
        entry = ternary_entry(stage, index, seen);
        if (ternary_hit(entry, key, epoch)) best = index;
      end
      if (best == TCAM_ENTRIES) return 1'b0;
      entry = ternary_entry(stage, best, seen);
      action_id = entry.action_id;
      data = entry.action_data;
      return 1'b1;
    endfunction

    local function bit ternary_hit(tcam_entry_t entry, logic [TCAM_KEY_BITS-1:0] key, bit epoch);
      return entry.valid && entry.epoch_mask[epoch] && ((key & entry.care) == (entry.value & entry.care));
    endfunction

    // IPv4: segment entry, then the pool entry of a pointer; returns the next hop
    function int lpm4_next_hop(int stage, logic [31:0] address, int seen);
      logic [SEGMENT_ROW_BITS-1:0] row;
      logic [POOL_ROW_BITS-1:0] pool_row;
      logic [15:0] entry;
      int k;
      int index;
      row = lpm_entry(stage, MEM_SEGMENT, int'(address[31:19]), seen) [SEGMENT_ROW_BITS-1:0];
      entry = row[16*address[18:16]+:16];
      if (!entry[15]) return int'(entry[11:0]);

      // Replace the low k bits of the block base with the next k address bits
      k = int'(entry[14:11]) + 1;
      index = (int'(entry[10:0]) * 128) & ~((1 << k) - 1);
      index = index | int'((address[15:0] >> (16 - k)) & ((17'h1 << k) - 1));
      pool_row = lpm_entry(stage, MEM_POOL, index / 32, seen) [POOL_ROW_BITS-1:0];
      return int'(pool_row[12*(index%32)+:12]);
    endfunction

    // IPv6: walk the trie, keeping the next hop of the deepest entry read
    function int lpm6_next_hop(int stage, logic [63:0] address, int seen);
      logic [TRIE_BITS-1:0] entry;
      int next_hop;
      int child;
      entry = lpm_entry(stage, MEM_TRIE0, int'(address[63:56]), seen) [TRIE_BITS-1:0];
      next_hop = int'(entry[11:0]);
      child = int'(entry[16:12]);
      for (int level = 1; level < 8 && child != 0; level++) begin
        entry = lpm_entry(stage, MEM_TRIE0 + level, child * 256 + int'(address[63-8*level-:8]), seen)
            [TRIE_BITS-1:0];
        next_hop = int'(entry[11:0]);
        child = int'(entry[16:12]);
      end
      return next_hop;
    endfunction

    function logic [RECORD_BITS-1:0] lpm_record(int stage, int next_hop, int seen);
      return lpm_entry(stage, MEM_RECORD, next_hop, seen) [RECORD_BITS-1:0];
    endfunction

    // Data a ternary or LPM read token returns, given the writes queued before it
    function logic [TOKEN_DATA_W-1:0] table_read(token_t token, int seen);
      int memory;
      memory = int'(token.addr[23:20]);
      if (token.op == TOK_TERNARY_READ) begin
        if (!features(int'(token.stage)).ternary) return 'x;
        return TOKEN_DATA_W'(ternary_entry(int'(token.stage), int'(token.addr[8:0]), seen));
      end
      if (!features(int'(token.stage)).lpm) return 'x;
      case (memory)
        MEM_SEGMENT:
        return TOKEN_DATA_W'(lpm_entry(int'(token.stage), memory, int'(token.addr[12:0]), seen)
                             [SEGMENT_ROW_BITS-1:0]);
        MEM_POOL:
        return TOKEN_DATA_W'(lpm_entry(int'(token.stage), memory, int'(token.addr[12:0]), seen)
                             [POOL_ROW_BITS-1:0]);
        MEM_RECORD:
        return TOKEN_DATA_W'(lpm_entry(int'(token.stage), memory, int'(token.addr[11:0]), seen)
                             [RECORD_BITS-1:0]);
        MEM_TRIE0:
        return TOKEN_DATA_W'(lpm_entry(int'(token.stage), memory, int'(token.addr[7:0]), seen)
                             [TRIE_BITS-1:0]);
        default: begin
          if (memory > MEM_TRIE0)
            return TOKEN_DATA_W'(lpm_entry(int'(token.stage), memory, int'(token.addr[12:0]), seen)
                                 [TRIE_BITS-1:0]);
          return 'x;
        end
      endcase
    endfunction

    // Stateful memory

    // Run one operation on the state as it stands; nothing is stored until apply
    function logic [63:0] execute(int stage, sf_op_e op, int index, logic [63:0] operand,
                                  logic [15:0] length, logic [31:0] timestamp,
                                  output sf_update_t update);
      logic [63:0] value;
      logic [127:0] counter;
      update.stage = stage;
      update.index = index;
      update.changes = 1'b0;
      update.needs_time = 1'b0;
      update.memory = SF_MEM_REGISTER;
      update.after = '0;
      update.color = -1;
      case (op)
        SF_REG_READ, SF_REG_WRITE, SF_REG_ADD, SF_REG_MIN, SF_REG_MAX, SF_REG_CWRITE: begin
          index = index % SF_ENTRIES;
          update.index = index;
          value = registers.exists(stage * SF_ENTRIES + index) ? registers[stage*SF_ENTRIES+index] : '0;
          case (op)
            SF_REG_WRITE: value = operand;
            SF_REG_ADD: value = value + operand;
            SF_REG_MIN: value = (operand < value) ? operand : value;
            SF_REG_MAX: value = (operand > value) ? operand : value;
            SF_REG_CWRITE: if (value == 0) value = operand;
            default: ;
          endcase
          update.changes = (op != SF_REG_READ);
          update.after = METER_BITS'(value);
          return value;
        end
        SF_COUNT: begin
          index = index % SF_ENTRIES;
          update.index = index;
          update.memory = SF_MEM_COUNTER;
          counter = counters.exists(stage * SF_ENTRIES + index) ? counters[stage*SF_ENTRIES+index] : '0;
          counter[127:64] = counter[127:64] + 1;
          counter[63:0] = counter[63:0] + 64'(length);
          update.changes = 1'b1;
          update.after = METER_BITS'(counter);
          return counter[127:64];
        end
        SF_METER, SF_METER_AWARE: begin
          index = index % SF_METERS;
          update.index = index;
          update.memory = SF_MEM_METER;
          update.changes = 1'b1;
          update.needs_time = 1'b1;
          update.color = int'(meter(stage, index, op == SF_METER_AWARE, operand[1:0], length,
                                    timestamp, update.after));
          return 64'(update.color);
        end
        default: return '0;
      endcase
    endfunction

    // Two-rate three-color marker with refill from the time since the last execution
    local function logic [1:0] meter(int stage, int index, bit aware, logic [1:0] input_color,
                                     logic [15:0] length, logic [31:0] timestamp,
                                     output logic [METER_BITS-1:0] after);
      meter_word_t word;
      logic [31:0] elapsed;
      longint unsigned committed;
      longint unsigned peak;
      longint unsigned size;
      logic [1:0] color;
      word = meters.exists(stage * SF_METERS + index) ? meters[stage*SF_METERS+index] : '0;
      elapsed = timestamp - word.last;

      // Refill both buckets, capped at their bursts
      committed = longint'(word.tc) + longint'(word.cir) * longint'(elapsed);
      peak = longint'(word.tp) + longint'(word.pir) * longint'(elapsed);
      if (committed > (longint'(word.cbs) << 16)) committed = longint'(word.cbs) << 16;
      if (peak > (longint'(word.pbs) << 16)) peak = longint'(word.pbs) << 16;

      // Mark the packet and take its bytes
      size = longint'(length) << 16;
      if ((aware && input_color[1]) || peak < size) begin
        color = 2'd2;
      end else if ((aware && input_color == 2'd1) || committed < size) begin
        color = 2'd1;
        peak -= size;
      end else begin
        color = 2'd0;
        committed -= size;
        peak -= size;
      end
      word.tc = committed[39:0];
      word.tp = peak[39:0];
      word.last = timestamp;
      after = word;
      return color;
    endfunction

    function void apply(sf_update_t update);
      if (update.color >= 0) colors[update.color]++;
      if (!update.changes) return;
      case (update.memory)
        SF_MEM_REGISTER: registers[update.stage*SF_ENTRIES+update.index] = update.after[63:0];
        SF_MEM_COUNTER: counters[update.stage*SF_ENTRIES+update.index] = update.after[127:0];
        default: meters[update.stage*SF_METERS+update.index] = update.after;
      endcase
      if (update.memory != SF_MEM_METER) begin
        string name;
        name = entry_name(update.stage, update.memory, update.index);
        if (!history.exists(name)) history[name].push_back('0);
        history[name].push_back(update.after);
      end
    endfunction

    // Record a register or counter read made while packets may still update the entry
    function void read_returned(token_t token, logic [127:0] value);
      sf_read_t read;
      read.stage = int'(token.stage);
      read.index = int'(token.addr[11:0]);
      read.memory = (token.op == TOK_REG_READ) ? SF_MEM_REGISTER : SF_MEM_COUNTER;
      read.value = (token.op == TOK_REG_READ) ? {64'h0, value[63:0]} : value;
      reads.push_back(read);
    endfunction

    // Each read must equal a value that its entry took in serial execution
    function int check_reads(ref string failures[$]);
      int checked;
      checked = 0;
      foreach (reads[i]) begin
        string name;
        bit seen;
        name = entry_name(reads[i].stage, reads[i].memory, reads[i].index);
        seen = !history.exists(name) && reads[i].value == '0;
        if (history.exists(name)) begin
          foreach (history[name][j]) if (history[name][j][127:0] == reads[i].value) seen = 1'b1;
        end
        if (!seen)
          failures.push_back($sformatf("%s read %h, never a value of the entry", name,
                                       reads[i].value));
        checked++;
      end
      reads.delete();
      return checked;
    endfunction

    function logic [63:0] register_value(int stage, int index);
      return registers.exists(stage * SF_ENTRIES + index) ? registers[stage*SF_ENTRIES+index] : '0;
    endfunction

    function logic [127:0] counter_value(int stage, int index);
      return counters.exists(stage * SF_ENTRIES + index) ? counters[stage*SF_ENTRIES+index] : '0;
    endfunction

    function logic [METER_BITS-1:0] meter_value(int stage, int index);
      return meters.exists(stage * SF_METERS + index) ? meters[stage*SF_METERS+index] : '0;
    endfunction

  endclass

  typedef byte unsigned byte_queue_t[$];

  localparam int unsigned STREAM_PUNT = 2;
  localparam int unsigned STREAM_NONE = 3;
  localparam longint unsigned NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // Return a 16-bit one's complement sum
  function automatic logic [15:0] ones_add(logic [15:0] a, logic [15:0] b);
    logic [16:0] sum;
    sum = 17'(a) + 17'(b);
    return sum[15:0] + 16'(sum[16]);
  endfunction

  // Return the CRC of a key, most significant bit first, with zero initial value
  function automatic logic [31:0] crc32(logic [31:0] polynomial, logic [KEY_BYTES-1:0] byte_mask,
                                        key_t key);
    logic [31:0] state;
    state = '0;
    for (int i = 0; i < int'(KEY_BYTES); i++) begin
      logic [7:0] value;
      value = byte_mask[i] ? key[KEY_W-1-8*i-:8] : 8'h00;
      for (int b = 7; b >= 0; b--) begin
        logic feedback;
        feedback = state[31] ^ value[b];
        state = state << 1;
        if (feedback) state = state ^ polynomial;
      end
    end
    return state;
  endfunction

  // Input packet as seen at the stream ports
  class dtx_packet;
    int src;
    byte_queue_t data;
    bit error;
    bit out_channel;
    int seq;
    string name;
    longint unsigned in_cycle;
    longint unsigned last_cycle;
    int index;

    // Pipe-entry timestamp, known once the packet has left on a traffic-manager stream
    longint unsigned timestamp;
    bit timed;
    // Traffic-manager sideband of an egress channel frame
    logic [7:0] egress_port;
    logic [7:0] egress_queue;
    logic [7:0] mirror_session;

    function new(int source, byte_queue_t frame, bit error_flag = 1'b0, bit channel = 1'b0,
                 string label = "");
      src = source;
      data = frame;
      error = error_flag;
      out_channel = channel;
      name = label;
      this.seq = -1;
      this.in_cycle = 0;
      this.last_cycle = 0;
      this.index = 0;
      this.timestamp = 0;
      this.timed = 1'b0;
      this.egress_port = '0;
      this.egress_queue = '0;
      this.mirror_session = '0;
    endfunction
  endclass

  // Predicted output of one packet
  class dtx_expect;
    int stream;
    byte_queue_t data;
    int src;
    int seq;
    bit epoch;
    bit drop;
    bit punt;
    reason_t reason;
    logic [7:0] egress_port;
    logic [7:0] egress_queue;
    logic [7:0] mirror_session;
    bit error;
    bit parse_fail;
    bit unmodeled;
    int choices;

    // Stateful updates to apply once the packet is matched
    sf_update_t sf_updates[$];
    bit sf_untimed;

    function string describe();
      return $sformatf(
          "stream %0d src %0d seq %0d epoch %0d len %0d drop %0d punt %0d reason %s port %0d queue %0d session %0d error %0d",
          stream,
          src,
          seq,
          epoch,
          data.size(),
          drop,
          punt,
          reason_name(
              reason
          ),
          egress_port,
          egress_queue,
          mirror_session,
          error
      );
    endfunction
  endclass

  // One exact entry as it sits in the table
  typedef struct {
    logic [1:0]   mask;
    action_id_t   action_id;
    action_data_t data;
  } exact_slot_t;

  typedef exact_slot_t exact_slots_t[$];

  // One insert, delete or modify command
  class dtx_exact_command;
    token_op_e op;
    exact_entry_t entry;
    int tag;
    longint unsigned issue_cycle;
    longint unsigned done_cycle;
    status_e status;
    bit applied;
  endclass

  // Commit window: the flip falls between the request and its response
  typedef struct {
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    bit              epoch;
  } commit_window_t;

  class dtx_pipe_model;

    dtx_parse_model parser;
    dtx_table_model tables;
    bit egress_build;
    int num_stages;

    // Banked configuration
    table_id_t first_table[2];
    hdr_offset_t hdr_growth[2];
    xbar_slice_t xbar[2][MAX_STAGES][NUM_TABLE_KINDS*2];
    hash_cfg_t hash[2][MAX_STAGES][NUM_HASHES];
    table_cfg_t table_cfg[2][MAX_STAGES][NUM_TABLE_KINDS];
    logic [CFG_DATA_W-1:0] imem[2][MAX_STAGES][NUM_ACTIONS*ACTION_SLICES];
    emit_slice_t emit[2][2];
    csum_cfg_t csum[2][NUM_CSUM_UNITS];

    // Registers
    logic [63:0] punt_mask;
    int frame_limit[NUM_SOURCES];
    bit active_epoch;
    bit committed;
    commit_window_t commits[$];

    // Exact command log per stage and key
    dtx_exact_command exact_log[string][$];
    int exact_count[MAX_STAGES];

    // Sequence numbers and counters
    int next_seq[NUM_SOURCES];
    longint drop_count[NUM_REASONS];
    longint punt_count[NUM_REASONS];
    longint error_count[NUM_REASONS];
    longint packets_in[NUM_SOURCES];
    longint packets_out[NUM_SOURCES];

    // Exact lookups of the last prediction: key name and number of commands seen
    string lookup_keys[$];
    int lookup_versions[$];

    // Per-prediction scratch
    local int choice_digits;
    local int choice_value;
    local int choice_count;
    local bit unmodeled;
    local int table_seen[MAX_STAGES];
    local logic [63:0] stage_result;

    function new(bit egress = 1'b0);
      egress_build = egress;
      num_stages = egress_build ? int'(EGRESS_STAGES) : int'(INGRESS_STAGES);
      parser = new();
      tables = new(egress_build);
      reset();
    endfunction

    // Return to the state after reset
    function void reset();
      parser = new();
      tables.reset();
      for (int b = 0; b < 2; b++) begin
        first_table[b] = '0;
        hdr_growth[b] = '0;
        emit[b][0] = '0;
        emit[b][1] = '0;
        for (int s = 0; s < int'(MAX_STAGES); s++) begin
          for (int i = 0; i < int'(NUM_TABLE_KINDS); i++) table_cfg[b][s][i] = '0;
          for (int i = 0; i < int'(NUM_TABLE_KINDS * 2); i++) xbar[b][s][i] = '0;
          for (int i = 0; i < int'(NUM_HASHES); i++) hash[b][s][i] = '0;
          for (int i = 0; i < int'(NUM_ACTIONS * ACTION_SLICES); i++) imem[b][s][i] = '0;
        end
        for (int u = 0; u < int'(NUM_CSUM_UNITS); u++) csum[b][u] = '0;
      end
      punt_mask = '0;
      foreach (frame_limit[i]) frame_limit[i] = MAX_FRAME_BYTES;
      active_epoch = 1'b0;
      committed = 1'b0;
      commits.delete();
      exact_log.delete();
      foreach (exact_count[i]) exact_count[i] = 0;
      foreach (next_seq[i]) next_seq[i] = 0;
      foreach (drop_count[i]) begin
        drop_count[i]  = 0;
        punt_count[i]  = 0;
        error_count[i] = 0;
      end
      foreach (packets_in[i]) begin
        packets_in[i]  = 0;
        packets_out[i] = 0;
      end
    endfunction

    // Configuration writes

    // Return whether a target and index exist
    function bit cfg_address_valid(int target, int stage, int index);
      bit stage_ok;
      stage_ok = stage >= 0 && stage < num_stages;
      case (cfg_target_e'(target))
        CFG_GLOBAL: return index >= 0 && index <= int'(GLOBAL_HDR_GROWTH);
        CFG_PARSE_TCAM, CFG_PARSE_ACTION: return index >= 0 && index < int'(PARSE_TABLE_DEPTH);
        CFG_XBAR: return stage_ok && index >= 0 && index < int'(NUM_TABLE_KINDS * 2);
        CFG_HASH: return stage_ok && index >= 0 && index < int'(NUM_HASHES);
        CFG_TABLE: return stage_ok && index >= 0 && index < int'(NUM_TABLE_KINDS);
        CFG_ACTION: return stage_ok && index >= 0 && index < int'(NUM_ACTIONS * ACTION_SLICES);
        CFG_EMIT: return index >= 0 && index < 2;
        CFG_CSUM: return index >= 0 && index < int'(NUM_CSUM_UNITS);
        default: return 1'b0;
      endcase
    endfunction

    // Return whether a stage has an exact entry live in an epoch
    function bit exact_live(int stage, bit epoch);
      string prefix;
      prefix = $sformatf("%0d_", stage);
      foreach (exact_log[name]) begin
        exact_slot_t slots[$];
        if (name.substr(0, prefix.len() - 1) != prefix) continue;
        slots = replay(name, null);
        foreach (slots[i]) if (slots[i].mask[epoch]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Predict the response of a configuration write: 1 means OKAY
    function bit cfg_write_allowed(bit bank, int target, int stage, int index, bit shadow_draining);
      if (bank == active_epoch) return 1'b0;
      if (shadow_draining) return 1'b0;
      if (!cfg_address_valid(target, stage, index)) return 1'b0;
      if ((target == int'(CFG_HASH) || (target == int'(CFG_XBAR) && index < 2)) && exact_live(
              stage, bank
          ))
        return 1'b0;
      return 1'b1;
    endfunction

    function void cfg_write(bit bank, int target, int stage, int index,
                            logic [CFG_DATA_W-1:0] data);
      case (cfg_target_e'(target))
        CFG_GLOBAL: begin
          if (index == int'(GLOBAL_PARSE_START))
            parser.set_start(bank, data[$bits(parse_start_t)-1:0]);
          else if (index == int'(GLOBAL_FIRST_TABLE)) first_table[bank] = data[7:0];
          else if (index == int'(GLOBAL_HDR_GROWTH)) hdr_growth[bank] = data[HDR_OFFSET_W-1:0];
        end
        CFG_PARSE_TCAM: parser.write_tcam(bank, index, data[$bits(parse_tcam_entry_t)-1:0]);
        CFG_PARSE_ACTION: parser.write_action(bank, index, data[$bits(parse_action_t)-1:0]);
        CFG_XBAR: xbar[bank][stage][index] = data[$bits(xbar_slice_t)-1:0];
        CFG_HASH: hash[bank][stage][index] = data[$bits(hash_cfg_t)-1:0];
        CFG_TABLE: table_cfg[bank][stage][index] = data[$bits(table_cfg_t)-1:0];
        CFG_ACTION: imem[bank][stage][index] = data;
        CFG_EMIT: emit[bank][index] = data[$bits(emit_slice_t)-1:0];
        CFG_CSUM: csum[bank][index] = data[$bits(csum_cfg_t)-1:0];
        default: ;
      endcase
    endfunction

    // Record a commit that took effect between two cycles
    function void commit(longint unsigned start_cycle, longint unsigned end_cycle);
      commit_window_t window;
      active_epoch = !active_epoch;
      committed = 1'b1;
      window.start_cycle = start_cycle;
      window.end_cycle = end_cycle;
      window.epoch = active_epoch;
      commits.push_back(window);
    endfunction

    // Return the epochs a packet admitted in a cycle may carry, bit e set for epoch e
    function logic [1:0] epoch_candidates(longint unsigned cycle);
      logic [1:0] result;
      bit epoch;
      epoch  = 1'b0;
      result = '0;
      foreach (commits[i]) begin
        if (cycle > commits[i].end_cycle) begin
          epoch = commits[i].epoch;
        end else if (cycle >= commits[i].start_cycle) begin
          result[!commits[i].epoch] = 1'b1;
          result[commits[i].epoch]  = 1'b1;
          return result;
        end
      end
      result[epoch] = 1'b1;
      return result;
    endfunction

    // Request cycle of the commit that brought in the epoch of a packet admitted at in_cycle.
    // The commit takes effect only after every token queued before it has issued and every
    // earlier exact command has completed, so the packet sees all of those changes.
    function longint unsigned barrier_cycle(bit epoch, longint unsigned in_cycle);
      longint unsigned barrier;
      barrier = 0;
      foreach (commits[i]) begin
        if (commits[i].start_cycle > in_cycle) break;
        if (commits[i].epoch == epoch) barrier = commits[i].start_cycle;
      end
      return barrier;
    endfunction

    // Exact-match commands

    local function string key_name(int stage, logic [EXACT_KEY_W-1:0] key);
      return $sformatf("%0d_%032h", stage, key);
    endfunction

    // Return the expected status of a command against the entries of its key
    local function status_e predict_status(int stage, token_op_e op, exact_entry_t entry,
                                           exact_slot_t slots[$]);
      bit found;
      found = 1'b0;
      foreach (slots[i]) if ((slots[i].mask & entry.epoch_mask) != 0) found = 1'b1;
      case (op)
        TOK_EXACT_INSERT: begin
          if (entry.epoch_mask == 2'b00) return STATUS_BAD_COMMAND;
          if (found) return STATUS_EXISTS;
          if (entry.epoch_mask == 2'b11 && hash_banks_differ(stage)) return STATUS_HASH_MISMATCH;
          return STATUS_OK;
        end
        TOK_EXACT_DELETE, TOK_EXACT_MODIFY: return found ? STATUS_OK : STATUS_NOT_FOUND;
        default: return STATUS_BAD_COMMAND;
      endcase
    endfunction

    function bit hash_banks_differ(int stage);
      for (int i = 0; i < int'(NUM_HASHES); i++) begin
        if (hash[0][stage][i] != hash[1][stage][i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Log a command when its token is issued and return it
    function dtx_exact_command exact_issue(int stage, token_op_e op, int tag, exact_entry_t entry,
                                           longint unsigned cycle);
      dtx_exact_command command;
      command = new();
      command.op = op;
      command.entry = entry;
      command.tag = tag;
      command.issue_cycle = cycle;
      command.done_cycle = NEVER;
      command.status = STATUS_OK;
      command.applied = 1'b0;
      exact_log[key_name(stage, entry.key)].push_back(command);
      return command;
    endfunction

    // Close a command with its response; returns 1 when the status is one the model allows
    function bit exact_complete(int stage, dtx_exact_command command, status_e status,
                                longint unsigned cycle, output string expected);
      exact_slot_t slots[$];
      status_e predicted;
      string name;
      bit allowed;
      name = key_name(stage, command.entry.key);
      slots = replay(name, command);
      predicted = predict_status(stage, command.op, command.entry, slots);
      expected = predicted.name();
      allowed = (status == predicted);
      if (command.op == TOK_EXACT_INSERT && predicted == STATUS_OK) begin
        expected = "STATUS_OK or STATUS_STASHED";
        allowed  = status inside {STATUS_OK, STATUS_STASHED};
        // Placement is not modelled, so a full table is accepted only near capacity
        if (status == STATUS_FULL &&
            exact_count[stage] >= int'(EXACT_WAYS * EXACT_WAY_DEPTH * 85 / 100))
          allowed = 1'b1;
      end
      command.status = allowed ? status : predicted;
      command.done_cycle = cycle;
      command.applied = 1'b1;
      if (command.op == TOK_EXACT_INSERT && command.status inside {STATUS_OK, STATUS_STASHED})
        exact_count[stage]++;
      if (command.op == TOK_EXACT_DELETE && command.status == STATUS_OK) exact_count[stage]--;
      return allowed;
    endfunction

    // Replay a key's commands that come before one command
    function exact_slots_t replay(string name, dtx_exact_command stop);
      exact_slot_t slots[$];
      foreach (exact_log[name][i]) begin
        if (exact_log[name][i] == stop) break;
        apply_command(slots, exact_log[name][i]);
      end
      return slots;
    endfunction

    local function void apply_command(ref exact_slot_t slots[$], input dtx_exact_command command);
      exact_slot_t slot;
      int hit;
      hit = -1;
      foreach (slots[i]) begin
        if (hit < 0 && (slots[i].mask & command.entry.epoch_mask) != 0) hit = i;
      end
      case (command.op)
        TOK_EXACT_INSERT: begin
          if (command.status inside {STATUS_OK, STATUS_STASHED}) begin
            slot.mask = command.entry.epoch_mask;
            slot.action_id = command.entry.action_id;
            slot.data = command.entry.action_data;
            slots.push_back(slot);
          end
        end
        TOK_EXACT_DELETE: if (hit >= 0 && command.status == STATUS_OK) slots.delete(hit);
        TOK_EXACT_MODIFY: begin
          if (hit >= 0 && command.status == STATUS_OK) begin
            slots[hit].mask = command.entry.epoch_mask;
            slots[hit].action_id = command.entry.action_id;
            slots[hit].data = command.entry.action_data;
          end
        end
        default: ;
      endcase
    endfunction

    // Look up one key for a packet that entered at in_cycle and left at out_cycle
    local function bit exact_lookup(int stage, logic [EXACT_KEY_W-1:0] key, bit epoch,
                                    longint unsigned in_cycle, longint unsigned out_cycle,
                                    output action_id_t action_id, output action_data_t data);
      string name;
      exact_slot_t slots[$];
      int definite;
      int possible;
      int taken;
      longint unsigned barrier;
      name = key_name(stage, key);
      action_id = '0;
      data = '0;
      if (!exact_log.exists(name)) return 1'b0;

      // Count commands surely applied and those that may be
      definite = 0;
      possible = 0;
      foreach (exact_log[name][i]) begin
        dtx_exact_command command;
        command = exact_log[name][i];
        if (command.applied && command.done_cycle < in_cycle) definite = i + 1;
        else if (command.issue_cycle <= out_cycle) possible = i + 1;
      end
      barrier = barrier_cycle(epoch, in_cycle);
      foreach (exact_log[name][i]) begin
        if (exact_log[name][i].issue_cycle < barrier && i + 1 > definite) definite = i + 1;
      end
      if (possible < definite) possible = definite;

      // Pick one prefix length for this lookup
      taken = definite;
      if (possible > definite) begin
        int radix;
        radix = possible - definite + 1;
        taken = definite + (choice_value % radix);
        choice_value = choice_value / radix;
        choice_count = choice_count * radix;
        choice_digits++;
      end
      lookup_keys.push_back(name);
      lookup_versions.push_back(taken);
      for (int i = 0; i < taken; i++) apply_command(slots, exact_log[name][i]);
      foreach (slots[i]) begin
        if (slots[i].mask[epoch]) begin
          action_id = slots[i].action_id;
          data = slots[i].data;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Packet processing

    // Register the admission of a packet and give it its sequence number
    function void admit(dtx_packet packet);
      packet.seq = next_seq[packet.src];
      next_seq[packet.src] = (next_seq[packet.src] + 1) % (1 << SEQ_W);
      packets_in[packet.src]++;
    endfunction

    // Return the sum of the covered valid containers
    function logic [15:0] checksum_sum(phv_t phv, csum_cfg_t config_word);
      logic [15:0] sum;
      sum = '0;
      for (int c = 0; c < int'(NUM_CONTAINERS); c++) begin
        logic [31:0] value;
        int width;
        if (!(config_word.covered[c] && phv.valid[c])) continue;
        value = container_value(phv.data, c);
        width = container_width(c);
        if (width == 1) begin
          sum = ones_add(sum, config_word.odd[c] ? {8'h00, value[7:0]} : {value[7:0], 8'h00});
        end else if (width == 2) begin
          sum = ones_add(sum, config_word.odd[c] ? {value[7:0], value[15:8]} : value[15:0]);
        end else begin
          sum = ones_add(sum, config_word.odd[c] ? {value[23:16], value[31:24]} : value[31:16]);
          sum = ones_add(sum, config_word.odd[c] ? {value[7:0], value[15:8]} : value[15:0]);
        end
      end
      return sum;
    endfunction

    // Build the 512-bit key of a table
    local function key_t build_key(bit epoch, int stage, int kind, phv_t phv, meta_t meta);
      key_t key;
      logic [PHV_BYTES-1:0][7:0] phv_view;
      logic [META_BYTES-1:0][7:0] meta_view;
      phv_view = phv_bytes(phv.data);
      meta_view = meta_bytes(meta);
      key = '0;
      for (int i = 0; i < int'(KEY_BYTES); i++) begin
        xbar_slice_t slice;
        int select;
        logic [7:0] value;
        slice  = xbar[epoch][stage][kind*2+i/int'(XBAR_SLICE_SELECTS)];
        select = int'(slice[i%int'(XBAR_SLICE_SELECTS)]);
        if (select < int'(PHV_BYTES)) value = phv_view[select];
        else if (select < int'(XBAR_SOURCES)) value = meta_view[select-int'(PHV_BYTES)];
        else value = 8'h00;
        key[KEY_W-1-8*i-:8] = value;
      end
      return key;
    endfunction

    // Return action data bytes from a start byte, zero past byte 7
    local function logic [31:0] data_bytes(action_data_t data, int first, int width);
      logic [31:0] value;
      value = '0;
      for (int b = 0; b < width; b++) begin
        int index;
        index = first + b;
        value = (value << 8) | ((index < 8) ? 32'(data[63-8*index-:8]) : 32'h0);
      end
      return value;
    endfunction

    // Return metadata bytes from a start byte, zero past byte 31
    local function logic [31:0] meta_value(meta_t meta, int first, int width);
      logic [META_BYTES-1:0][7:0] view;
      logic [31:0] value;
      view  = meta_bytes(meta);
      value = '0;
      for (int b = 0; b < width; b++) begin
        int index;
        index = first + b;
        value = (value << 8) | ((index < int'(META_BYTES)) ? 32'(view[index]) : 32'h0);
      end
      return value;
    endfunction

    local function logic [31:0] width_mask(int width);
      return (width == 4) ? 32'hFFFF_FFFF : ((32'h1 << (8 * width)) - 1);
    endfunction

    // Read an ALU operand from the stage inputs
    local function logic [31:0] operand(alu_instr_t instr, int container, phv_t phv, meta_t meta,
                                        action_data_t data, logic [NUM_HASHES-1:0][31:0] hashes);
      int width;
      int base;
      int count;
      width = container_width(container);
      case (instr.src)
        OPD_IMM:  return 32'(instr.imm) & width_mask(width);
        OPD_DATA: return data_bytes(data, int'(instr.select[2:0]), width);
        OPD_CONTAINER: begin
          base  = (width == 1) ? 0 : (width == 2) ? int'(C16_BASE) : int'(C32_BASE);
          count = (width == 1) ? int'(NUM_C8) : (width == 2) ? int'(NUM_C16) : int'(NUM_C32);
          if (int'(instr.select) >= count) return '0;
          return container_value(phv.data, base + int'(instr.select));
        end
        OPD_HASH: return hashes[instr.select[1:0]] & width_mask(width);
        OPD_META: return meta_value(meta, int'(instr.select[4:0]), width);
        OPD_STATEFUL: return stage_result[31:0] & width_mask(width);
        default:  return '0;
      endcase
    endfunction

    // Apply a metadata op and return the new field value
    local function logic [15:0] meta_field(meta_op_t op, logic [15:0] current, int width,
                                           action_data_t data);
      if (!op.enable) return current;
      if (op.from_data) return 16'(data_bytes(data, int'(op.data_byte), width));
      return (width == 1) ? {8'h00, op.imm[7:0]} : op.imm;
    endfunction

    // Run one action on the PHV and metadata
    local function void run_action(bit epoch, int stage, action_id_t action_id, action_data_t data,
                                   logic [NUM_HASHES-1:0][31:0] hashes, ref phv_t phv,
                                   ref meta_t meta);
      phv_t entry_phv;
      meta_t entry_meta;
      meta_instr_t meta_word;
      logic [31:0] value;
      logic [31:0] compare;
      bit taken;

      entry_phv  = phv;
      entry_meta = meta;

      // Run one ALU per container on the stage inputs
      for (int c = 0; c < int'(NUM_CONTAINERS); c++) begin
        alu_slice_t slice;
        alu_instr_t instr;
        logic [31:0] old_value;
        logic [31:0] opd;
        int width;
        slice = imem[epoch][stage][int'(action_id)*int'(ACTION_SLICES)+c/int'(ALUS_PER_SLICE)]
            [$bits(alu_slice_t)-1:0];
        instr = slice[c%int'(ALUS_PER_SLICE)];
        if (instr.op == ALU_NOP) continue;
        width = container_width(c);
        old_value = container_value(entry_phv.data, c);
        opd = operand(instr, c, entry_phv, entry_meta, data, hashes);
        case (instr.op)
          ALU_SET: begin
            value = opd;
            phv.valid[c] = 1'b1;
          end
          ALU_ADD: value = old_value + opd;
          ALU_SUB: value = old_value - opd;
          ALU_AND: value = old_value & opd;
          ALU_OR:  value = old_value | opd;
          ALU_XOR: value = old_value ^ opd;
          ALU_SHL: value = old_value << opd[4:0];
          ALU_SHR: value = (old_value & width_mask(width)) >> opd[4:0];
          ALU_SET_VALID: begin
            value = old_value;
            phv.valid[c] = 1'b1;
          end
          ALU_CLR_VALID: begin
            value = old_value;
            phv.valid[c] = 1'b0;
          end
          default: value = old_value;
        endcase
        phv.data = with_container(phv.data, c, value & width_mask(width));
      end

      // Apply the metadata ops
      meta_word = imem[epoch][stage][int'(action_id)*int'(ACTION_SLICES)+int'(ACTION_META_SLICE)]
          [$bits(meta_instr_t)-1:0];
      meta.egress_port = meta_field(meta_word.egress_port, 16'(meta.egress_port), 1, data) [7:0];
      meta.egress_queue = meta_field(meta_word.egress_queue, 16'(meta.egress_queue), 1, data) [7:0];
      meta.mirror_session =
          meta_field(meta_word.mirror_session, 16'(meta.mirror_session), 1, data) [7:0];
      meta.trunc_len = meta_field(meta_word.trunc_len, meta.trunc_len, 2, data);
      meta.scratch[15:0] = meta_field(meta_word.scratch, meta.scratch[15:0], 2, data);
      if (meta_word.disposition == DISP_DROP) begin
        meta.flags.drop = 1'b1;
        meta.reason = meta_word.reason;
      end else if (meta_word.disposition == DISP_PUNT) begin
        meta.flags.punt = 1'b1;
        meta.reason = meta_word.reason;
      end

      // Choose the next table on the new PHV
      value   = container_value(phv.data, int'(meta_word.next.container));
      compare = meta_word.next.imm;
      case (meta_word.next.kind)
        PRED_ALWAYS: taken = 1'b1;
        PRED_CONTAINER_BIT: taken = value[meta_word.next.bit_index];
        PRED_VALID_BIT:
        taken = (int'(meta_word.next.container) < int'(NUM_CONTAINERS)) &&
            phv.valid[meta_word.next.container];
        default: begin
          case (meta_word.next.compare)
            CMP_EQ:  taken = value == compare;
            CMP_NE:  taken = value != compare;
            CMP_LT:  taken = value < compare;
            CMP_GE:  taken = value >= compare;
            CMP_GT:  taken = value > compare;
            CMP_LE:  taken = value <= compare;
            default: taken = 1'b0;
          endcase
        end
      endcase
      meta.next_table = taken ? meta_word.next.next_true : meta_word.next.next_false;
    endfunction

    // Ingress tables: ternary, LPM and stateful memory

    // Pick once per prediction and stage how many pending table writes the packet has seen
    local function int table_writes_seen(int stage, dtx_packet packet, longint unsigned out_cycle,
                                         bit epoch);
      int definite;
      int possible;
      int queued;
      if (table_seen[stage] >= 0) return table_seen[stage];
      definite = tables.definite(stage, packet.in_cycle);
      queued = tables.queued_before(stage, barrier_cycle(epoch, packet.in_cycle));
      if (queued > definite) definite = queued;
      possible = tables.possible(stage, out_cycle);
      if (possible < definite) possible = definite;
      table_seen[stage] = definite;
      if (possible > definite) begin
        int radix;
        radix = possible - definite + 1;
        table_seen[stage] = definite + (choice_value % radix);
        choice_value = choice_value / radix;
        choice_count = choice_count * radix;
        choice_digits++;
      end
      lookup_keys.push_back($sformatf("tables_%0d", stage));
      lookup_versions.push_back(tables.folded[stage] + table_seen[stage]);
      return table_seen[stage];
    endfunction

    // Look up a ternary or LPM table; a miss returns 0
    local function bit table_lookup(int stage, int kind, key_t key, bit epoch, dtx_packet packet,
                                    longint unsigned out_cycle, output action_id_t action_id,
                                    output action_data_t data);
      int seen;
      int next_hop;
      logic [RECORD_BITS-1:0] record;
      action_id = '0;
      data = '0;
      seen = table_writes_seen(stage, packet, out_cycle, epoch);
      if (kind == int'(TABLE_TERNARY))
        return tables.ternary_lookup(stage, key[KEY_W-1-:TCAM_KEY_BITS], epoch, seen, action_id,
                                     data);
      if (kind == int'(TABLE_LPM4)) next_hop = tables.lpm4_next_hop(stage, key[KEY_W-1-:32], seen);
      else next_hop = tables.lpm6_next_hop(stage, key[KEY_W-1-:64], seen);
      if (next_hop == 0) return 1'b0;
      record = tables.lpm_record(stage, next_hop, seen);
      action_id = record[68:64];
      data = record[63:0];
      return 1'b1;
    endfunction

    // Return 64 metadata bits from a start byte, big-endian, zero past byte 31
    local function logic [63:0] meta_word64(meta_t meta, int first);
      logic [META_BYTES-1:0][7:0] view;
      logic [63:0] value;
      view  = meta_bytes(meta);
      value = '0;
      for (int b = 0; b < 8; b++) begin
        value = (value << 8) | ((first + b < int'(META_BYTES)) ? 64'(view[first+b]) : 64'h0);
      end
      return value;
    endfunction

    // Run the stateful operation of an action on the stage inputs
    local function logic [63:0] stateful_step(bit epoch, int stage, table_cfg_t config_word,
                                              action_id_t action_id, action_data_t data,
                                              logic [NUM_HASHES-1:0][31:0] hashes, phv_t phv,
                                              meta_t meta, dtx_packet packet,
                                              dtx_expect expect_out);
      meta_instr_t meta_word;
      sf_instr_t instr;
      logic [63:0] operand;
      logic [63:0] result;
      int index;
      sf_update_t update;
      meta_word = imem[epoch][stage][int'(action_id)*int'(ACTION_SLICES)+int'(ACTION_META_SLICE)]
          [$bits(meta_instr_t)-1:0];
      instr = meta_word.stateful;
      if (!(instr.op inside {[SF_REG_READ : SF_METER_AWARE]})) return '0;

      // Index from action data or a hash
      case (config_word.sf_index_src)
        SF_INDEX_DATA: index = int'((data >> config_word.sf_data_lsb) & 64'hFFF);
        SF_INDEX_HASH: index = int'(hashes[config_word.sf_hash] & 32'hFFF);
        default: return '0;
      endcase
      if (instr.op inside {SF_METER, SF_METER_AWARE}) index = index % SF_METERS;

      // Operand
      case (instr.src)
        OPD_IMM: operand = 64'(instr.select);
        OPD_DATA: operand = data;
        OPD_CONTAINER:
        operand = (int'(instr.select) < int'(NUM_CONTAINERS)) ?
            64'(container_value(phv.data, int'(instr.select))) : 64'h0;
        OPD_HASH: operand = 64'(hashes[instr.select[1:0]]);
        OPD_META: operand = meta_word64(meta, int'(instr.select[4:0]));
        default: operand = '0;
      endcase

      result = tables.execute(stage, instr.op, index, operand, meta.pkt_len, meta.timestamp,
                              update);
      if (update.needs_time && !packet.timed) expect_out.sf_untimed = 1'b1;
      expect_out.sf_updates.push_back(update);
      return result;
    endfunction

    // Apply the stateful updates of a matched packet, in pipe order
    function void commit_stateful(dtx_expect matched);
      foreach (matched.sf_updates[i]) tables.apply(matched.sf_updates[i]);
    endfunction

    // Return whether a stage holds a table kind
    function bit stage_has(int stage, int kind);
      stage_features_t features;
      features = egress_build ? EGRESS_FEATURES[stage] : INGRESS_FEATURES[stage];
      case (table_kind_e'(kind))
        TABLE_EXACT: return features.exact;
        TABLE_TERNARY: return features.ternary;
        TABLE_LPM4, TABLE_LPM6: return features.lpm;
        default: return 1'b0;
      endcase
    endfunction

    // Predict the output of a packet under one epoch and one choice of pending commands
    function dtx_expect predict(dtx_packet packet, bit epoch, int choice,
                                longint unsigned out_cycle);
      dtx_expect expect_out;
      byte_queue_t frame;
      byte_queue_t header;
      parse_result_t result;
      phv_t phv;
      meta_t meta;
      logic [15:0] presum[NUM_CSUM_UNITS];
      int length;
      bit oversize;
      bit rx_error;
      int reserved;

      expect_out = new();
      choice_digits = 0;
      choice_value = choice;
      choice_count = 1;
      unmodeled = 1'b0;
      foreach (table_seen[i]) table_seen[i] = -1;
      expect_out.sf_untimed = 1'b0;
      lookup_keys.delete();
      lookup_versions.delete();

      // Cut at the frame limit
      frame = packet.data;
      oversize = 1'b0;
      if (frame.size() > frame_limit[packet.src]) begin
        frame = frame[0:frame_limit[packet.src]-1];
        oversize = 1'b1;
      end
      length   = frame.size();
      rx_error = packet.error || oversize;

      // Parse, with runt frames failing
      result   = parser.parse(epoch, frame);
      if (length < int'(RUNT_BYTES)) begin
        result.fail = 1'b1;
        result.reason = RSN_RUNT;
        result.parse_end = '0;
        result.phv = '0;
      end

      // Fill the metadata at pipe entry
      meta = '0;
      phv = result.phv;
      meta.flags.src = 2'(packet.src);
      meta.flags.epoch = epoch;
      meta.flags.parse_fail = result.fail;
      meta.flags.rx_error = rx_error;
      meta.flags.oversize = oversize;
      meta.out_channel = (packet.src == int'(SRC_CPU)) ? packet.out_channel : packet.src[0];
      meta.transitions = result.transitions;
      meta.parse_end = 16'(result.parse_end);
      meta.pkt_len = 16'(length);
      meta.seq = seq_t'(packet.seq);
      meta.next_table = first_table[epoch];
      meta.timestamp = 32'(packet.timestamp);
      if (egress_build && packet.src != int'(SRC_CPU)) begin
        meta.egress_port = packet.egress_port;
        meta.egress_queue = packet.egress_queue;
        meta.mirror_session = packet.mirror_session;
      end
      if (result.fail) begin
        meta.reason = result.reason;
        if (punt_mask[result.reason]) meta.flags.punt = 1'b1;
        else meta.flags.drop = 1'b1;
      end
      for (int u = 0; u < int'(NUM_CSUM_UNITS); u++) begin
        presum[u] = checksum_sum(phv, csum[epoch][u]);
        meta.csum_presum[u] = presum[u];
      end

      // Run the stages
      for (int stage = 0; stage < num_stages; stage++) begin
        int kind;
        table_cfg_t config_word;
        key_t key;
        logic [NUM_HASHES-1:0][31:0] hashes;
        action_id_t action_id;
        action_data_t action_data;
        if (meta.flags.parse_fail) break;
        if (int'(meta.next_table[7:4]) != stage) continue;
        kind = int'(meta.next_table[3:0]);
        if (!stage_has(stage, kind)) continue;
        config_word = table_cfg[epoch][stage][kind];
        if (!config_word.enable) continue;
        key = build_key(epoch, stage, kind, phv, meta);
        for (int h = 0; h < int'(NUM_HASHES); h++) begin
          key_t hashed;
          hashed = key;
          if (kind == int'(TABLE_EXACT)) hashed[KEY_W-EXACT_KEY_W-1:0] = '0;
          hashes[h] = crc32(hash[epoch][stage][h].polynomial, hash[epoch][stage][h].byte_mask,
                            hashed);
        end
        action_id   = config_word.default_action;
        action_data = config_word.default_data;
        if (kind == int'(TABLE_EXACT)) begin
          action_id_t   hit_id;
          action_data_t hit_data;
          if (exact_lookup(
                  stage,
                  key[KEY_W-1-:EXACT_KEY_W],
                  epoch,
                  packet.in_cycle,
                  out_cycle,
                  hit_id,
                  hit_data
              )) begin
            action_id   = hit_id;
            action_data = hit_data;
          end
        end else begin
          action_id_t   hit_id;
          action_data_t hit_data;
          if (table_lookup(stage, kind, key, epoch, packet, out_cycle, hit_id, hit_data)) begin
            action_id   = hit_id;
            action_data = hit_data;
          end
        end
        stage_result = stateful_step(epoch, stage, config_word, action_id, action_data, hashes,
                                     phv, meta, packet, expect_out);
        run_action(epoch, stage, action_id, action_data, hashes, phv, meta);
      end

      // Update the checksums on the outgoing PHV
      if (!meta.flags.parse_fail) begin
        phv_t outgoing;
        outgoing = phv;
        for (int u = 0; u < int'(NUM_CSUM_UNITS); u++) begin
          csum_cfg_t config_word;
          logic [15:0] field;
          logic [15:0] fresh;
          logic [15:0] sum;
          config_word = csum[epoch][u];
          if (config_word.mode == CSUM_OFF || !outgoing.valid[config_word.field]) continue;
          field = container_value(outgoing.data, int'(config_word.field)) [15:0];
          fresh = checksum_sum(outgoing, config_word);
          sum   = ones_add(ones_add(~field, ~presum[u]), fresh);
          case (config_word.mode)
            CSUM_INCREMENTAL: field = ~sum;
            CSUM_RECOMPUTE:   field = ~fresh;
            default: begin
              if (field != 16'h0000) begin
                field = ~sum;
                if (field == 16'h0000) field = 16'hFFFF;
              end
            end
          endcase
          phv.data = with_container(phv.data, int'(config_word.field), 32'(field));
        end
      end

      // Emit the header
      header.delete();
      if (!meta.flags.parse_fail) begin
        for (int slot = 0; slot < int'(EMIT_SLOTS); slot++) begin
          emit_ref_t reference;
          int width;
          logic [31:0] value;
          reference = emit[epoch][slot/int'(EMIT_SLICE_SLOTS)][slot%int'(EMIT_SLICE_SLOTS)];
          if (!reference.valid || int'(reference.container) >= int'(NUM_CONTAINERS)) continue;
          if (!phv.valid[reference.container]) continue;
          width = container_width(int'(reference.container));
          value = container_value(phv.data, int'(reference.container));
          for (int b = width - 1; b >= 0; b--) header.push_back(value[8*b+:8]);
        end
        reserved = (int'(meta.parse_end) + int'(hdr_growth[epoch]) + int'(BEAT_BYTES) - 1) /
            int'(BEAT_BYTES);
        if (reserved > int'(HDR_ROWS)) reserved = int'(HDR_ROWS);
        if (header.size() > int'(HDR_MAX_BYTES) || header.size() > reserved * int'(BEAT_BYTES))
        begin
          meta.flags.drop = 1'b1;
          meta.flags.punt = 1'b0;
          meta.reason = RSN_EMIT_OVERFLOW;
          meta.parse_end = '0;
          header.delete();
        end
      end

      // Join the header with the rest of the frame
      expect_out.data = header;
      for (int i = int'(meta.parse_end); i < length; i++) expect_out.data.push_back(frame[i]);
      if (egress_build && meta.trunc_len != 0 && expect_out.data.size() > int'(meta.trunc_len))
        expect_out.data = expect_out.data[0:int'(meta.trunc_len)-1];

      // Route the packet
      expect_out.src = packet.src;
      expect_out.seq = packet.seq;
      expect_out.epoch = epoch;
      expect_out.drop = meta.flags.drop;
      expect_out.punt = meta.flags.punt;
      expect_out.reason = meta.reason;
      expect_out.egress_port = meta.egress_port;
      expect_out.egress_queue = meta.egress_queue;
      expect_out.mirror_session = meta.mirror_session;
      expect_out.error = rx_error;
      expect_out.parse_fail = meta.flags.parse_fail;
      expect_out.unmodeled = unmodeled;
      expect_out.choices = choice_count;
      if (meta.flags.punt) expect_out.stream = STREAM_PUNT;
      else if (meta.flags.drop && egress_build) expect_out.stream = STREAM_NONE;
      else expect_out.stream = int'(meta.out_channel);
      return expect_out;
    endfunction

    // Count a packet that left as predicted
    function void count(dtx_packet packet, dtx_expect expect_out);
      packets_out[packet.src]++;
      if (expect_out.parse_fail) error_count[expect_out.reason]++;
      if (expect_out.error && packet.data.size() > frame_limit[packet.src])
        error_count[RSN_OVERSIZE]++;
      else if (packet.error) error_count[RSN_RX_ERROR]++;
      if (expect_out.punt) punt_count[expect_out.reason]++;
      else if (expect_out.drop) drop_count[expect_out.reason]++;
    endfunction

  endclass

endpackage
