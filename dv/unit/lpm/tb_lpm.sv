// LPM unit testbench

module tb_lpm;
  import dtx_pkg::*;
  import dtx_lpm_pkg::*;

  localparam stage_t STAGE = 4'd1;
  localparam int unsigned LATENCY = LPM_RESULT_DELAY;
  localparam int unsigned TIMEOUT_CYCLES = LPM_INIT_CYCLES + 1000;
  localparam int unsigned POOL_BLOCKS = 2 ** POOL_BLOCK_W;
  localparam int unsigned MID_SEGMENTS = 3;
  localparam int unsigned V6_BASES = 3;
  localparam int unsigned SMALL_ARRAY_BLOCKS = 16;

  typedef bit [71:0] route_key_t;

  // A route of the reference: prefix left-aligned in 64 bits, IPv4 in the upper 32
  typedef struct {
    bit [63:0]    prefix;
    int           len;
    action_id_t   action_id;
    action_data_t action_data;
  } route_t;

  typedef struct {
    bit           hit;
    action_id_t   action_id;
    action_data_t action_data;
  } result_t;

  // The route that the change in progress touches, as it was before and is after
  typedef struct {
    bit         active;
    bit         v6;
    route_key_t key;
    bit         old_present;
    route_t     old_route;
    int         publishes_total;
    int         publishes_sent;
  } change_t;

  typedef struct {
    bit                    lookup;
    bit                    either;
    result_t               new_result;
    result_t               old_result;
    bit                    read;
    bit [TOKEN_DATA_W-1:0] read_data;
    bit                    in_window;
  } expect_t;

  typedef struct {
    token_t token;
    bit     publish;
  } queued_token_t;

  // A route as the builder sees it, with its record index
  typedef struct {
    bit [63:0] prefix;
    int        len;
    int        record;
  } built_route_t;

  logic                            clk;
  logic                            rst_n;
  logic                            lookup_valid;
  logic                            lookup_v6;
  logic         [            63:0] lookup_addr;
  logic                            result_valid;
  logic                            hit;
  action_id_t                      action_id;
  action_data_t                    action_data;
  logic                            token_valid;
  token_t                          token;
  logic                            read_valid;
  logic         [TOKEN_DATA_W-1:0] read_data;
  logic                            init_done;

  dtx_lpm dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .stage_i       (STAGE),
      .lookup_valid_i(lookup_valid),
      .lookup_v6_i   (lookup_v6),
      .lookup_addr_i (lookup_addr),
      .result_valid_o(result_valid),
      .hit_o         (hit),
      .action_id_o   (action_id),
      .action_data_o (action_data),
      .token_valid_i (token_valid),
      .token_i       (token),
      .read_valid_o  (read_valid),
      .read_data_o   (read_data),
      .init_done_o   (init_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference routes
  route_t               routes4             [    route_key_t];
  route_t               routes6             [    route_key_t];
  change_t              change;

  // Route builder state: what the tables hold once every queued token has been sent
  logic          [15:0] seg_shadow          [SEGMENT_ENTRIES];
  int                   seg_base            [SEGMENT_ENTRIES];
  int                   seg_k               [SEGMENT_ENTRIES];
  int                   seg_long_count      [SEGMENT_ENTRIES];
  bit                   block_used          [    POOL_BLOCKS];
  next_hop_t            pool_shadow         [   POOL_ENTRIES];
  lpm_record_t          record_shadow       [    LPM_RECORDS];
  bit                   record_used         [    LPM_RECORDS];
  int                   record_of4          [    route_key_t];
  int                   record_of6          [    route_key_t];
  trie_entry_t          trie_shadow         [    TRIE_LEVELS] [TRIE_LEVEL_DEPTH];
  bit                   node_used           [    TRIE_LEVELS] [      TRIE_NODES];
  built_route_t         short_list          [              $];
  int                   free_blocks         [              $];
  int                   free_block_counts   [              $];
  int                   free_nodes          [              $];
  int                   free_records        [              $];
  bit                   alloc_failed;
  int                   record_cursor;

  // Rollback copies for the trie builder
  trie_entry_t          trie_saved          [    TRIE_LEVELS] [TRIE_LEVEL_DEPTH];
  bit                   node_saved          [    TRIE_LEVELS] [      TRIE_NODES];
  bit                   record_used_saved   [    LPM_RECORDS];

  // Test data
  int                   deep_segment;
  int                   mid_segment         [   MID_SEGMENTS];
  bit            [63:0] v6_base             [       V6_BASES];

  // Slots and checks
  queued_token_t        token_queue         [              $];
  expect_t              pending             [              $];
  int                   errors = 0;
  int                   checks = 0;
  int                   window_lookups = 0;
  int                   window_old_seen = 0;
  int                   window_new_seen = 0;
  int                   tests_passed = 0;
  int                   tests_failed = 0;
  int                   hits_seen = 0;
  int                   changes_made        [string];

  // Reference lookup: the longest route that covers the address, independent of the tables
  function automatic bit covers(input bit [63:0] prefix, input int len, input bit [63:0] addr);
    if (len == 0) return 1'b1;
    return (addr >> (64 - len)) == (prefix >> (64 - len));
  endfunction

  function automatic void consider(input route_t route, input bit [63:0] addr, inout int best_len,
                                   inout result_t result);
    if (covers(route.prefix, route.len, addr) && route.len > best_len) begin
      best_len = route.len;
      result.hit = 1'b1;
      result.action_id = route.action_id;
      result.action_data = route.action_data;
    end
  endfunction

  function automatic result_t reference(input bit v6, input bit [63:0] addr, input bit use_old);
    result_t result = '{default: 0};
    int best_len = -1;
    if (!v6) begin
      addr[31:0] = '0;
    end
    if (v6) begin
      foreach (routes6[key]) begin
        if (!(use_old && change.v6 && key == change.key)) begin
          consider(routes6[key], addr, best_len, result);
        end
      end
    end else begin
      foreach (routes4[key]) begin
        if (!(use_old && !change.v6 && key == change.key)) begin
          consider(routes4[key], addr, best_len, result);
        end
      end
    end
    if (use_old && change.active && change.v6 == v6 && change.old_present) begin
      consider(change.old_route, addr, best_len, result);
    end
    return result;
  endfunction

  function automatic route_key_t make_key(input bit [63:0] prefix, input int len);
    return {len[7:0], prefix};
  endfunction

  function automatic bit [63:0] mask_prefix(input bit [63:0] prefix, input int len);
    if (len == 0) return '0;
    return prefix & ~((64'd1 << (64 - len)) - 64'd1);
  endfunction

  // Token helpers
  function automatic token_t lpm_token(input token_op_e op, input lpm_memory_e memory,
                                       input int index, input bit [TOKEN_DATA_W-1:0] data);
    token_t t = '0;
    lpm_addr_t addr;
    addr.memory = memory;
    addr.index = LPM_INDEX_W'(index);
    t.stage = STAGE;
    t.op = op;
    t.tag = 8'($urandom());
    t.addr = addr;
    t.data = data;
    return t;
  endfunction

  function automatic void queue_write(input lpm_memory_e memory, input int index,
                                      input bit [TOKEN_DATA_W-1:0] data, input bit publish);
    queued_token_t q;
    q.token   = lpm_token(TOK_LPM_WRITE, memory, index, data);
    q.publish = publish;
    token_queue.push_back(q);
  endfunction

  // Records
  function automatic int alloc_record();
    for (int n = 1; n < LPM_RECORDS; n++) begin
      int i = 1 + (record_cursor + n) % (LPM_RECORDS - 1);
      if (!record_used[i]) begin
        record_used[i] = 1'b1;
        record_cursor  = i;
        return i;
      end
    end
    alloc_failed = 1'b1;
    return 0;
  endfunction

  function automatic void write_record(input int index, input route_t route, input bit publish);
    lpm_record_t record;
    record.action_id = route.action_id;
    record.action_data = route.action_data;
    record_shadow[index] = record;
    queue_write(LPM_MEM_RECORD, index, TOKEN_DATA_W'(record), publish);
  endfunction

  // IPv4 builder: pool blocks aligned to their own size
  // Small arrays are placed from the top of the pool and large ones from the bottom, so that
  // small arrays do not split the aligned space that a 64K-entry array needs
  function automatic int alloc_blocks(input int count);
    for (int n = 0; n < POOL_BLOCKS / count; n++) begin
      int b = (count < SMALL_ARRAY_BLOCKS) ? POOL_BLOCKS - count * (n + 1) : count * n;
      bit free = 1'b1;
      for (int i = 0; i < count && free; i++) begin
        free = !block_used[b+i];
      end
      if (free) begin
        for (int i = 0; i < count; i++) begin
          block_used[b+i] = 1'b1;
        end
        return b;
      end
    end
    alloc_failed = 1'b1;
    return -1;
  endfunction

  function automatic void make_short_list();
    short_list.delete();
    foreach (routes4[key]) begin
      if (routes4[key].len <= SEGMENT_BITS) begin
        built_route_t s;
        s.prefix = routes4[key].prefix;
        s.len = routes4[key].len;
        s.record = record_of4[key];
        short_list.push_back(s);
      end
    end
    short_list.rsort(s) with (s.len);
  endfunction

  function automatic int best_short(input int segment);
    foreach (short_list[i]) begin
      if (short_list[i].len == 0 ||
          (segment >> (SEGMENT_BITS - short_list[i].len)) ==
          (int'(short_list[i].prefix[63:48]) >> (SEGMENT_BITS - short_list[i].len))) begin
        return short_list[i].record;
      end
    end
    return 0;
  endfunction

  // Build the next-hop array of one segment in free pool space
  function automatic void build_array(input int segment, output logic [15:0] entry, output int base,
                                      output int k);
    built_route_t longs[$];
    int max_len = 0;
    int entries;
    int blocks;
    int rows;
    int fill;
    segment_entry_t word;
    foreach (routes4[key]) begin
      if (routes4[key].len > SEGMENT_BITS && int'(routes4[key].prefix[63:48]) == segment) begin
        built_route_t r;
        r.prefix = routes4[key].prefix;
        r.len = routes4[key].len;
        r.record = record_of4[key];
        longs.push_back(r);
        if (r.len > max_len) max_len = r.len;
      end
    end
    k = max_len - SEGMENT_BITS;
    entries = 1 << k;
    blocks = (entries + POOL_BLOCK_ENTRIES - 1) / POOL_BLOCK_ENTRIES;
    base = alloc_blocks(blocks);
    if (base < 0) begin
      entry = '0;
      return;
    end
    base = base * POOL_BLOCK_ENTRIES;
    rows = (entries + POOL_ROW_ENTRIES - 1) / POOL_ROW_ENTRIES;
    fill = best_short(segment);
    for (int i = 0; i < rows * POOL_ROW_ENTRIES; i++) begin
      pool_shadow[base+i] = (i < entries) ? next_hop_t'(fill) : '0;
    end
    // Paint each route over its range, shorter routes first
    longs.sort(r) with (r.len);
    foreach (longs[n]) begin
      int span = 1 << (max_len - longs[n].len);
      int first = int'(longs[n].prefix[47:32] >> (SEGMENT_BITS - k)) & ~(span - 1);
      for (int i = first; i < first + span; i++) begin
        pool_shadow[base+i] = next_hop_t'(longs[n].record);
      end
    end
    for (int r = 0; r < rows; r++) begin
      pool_row_t row;
      for (int c = 0; c < POOL_ROW_ENTRIES; c++) begin
        row[c] = pool_shadow[base+r*POOL_ROW_ENTRIES+c];
      end
      queue_write(LPM_MEM_POOL, base / POOL_ROW_ENTRIES + r, TOKEN_DATA_W'(row), 1'b0);
    end
    word.pointer.is_pointer = 1'b1;
    word.pointer.offset_length_m1 = OFFSET_LENGTH_W'(k - 1);
    word.pointer.block = POOL_BLOCK_W'(base / POOL_BLOCK_ENTRIES);
    entry = word;
  endfunction

  // Recompute segments first..last and publish their rows
  function automatic void rebuild_segments(input int first, input int last);
    bit row_changed[int];
    make_short_list();
    for (int s = first; s <= last; s++) begin
      logic [15:0] entry;
      int base = -1;
      int k = 0;
      if (seg_long_count[s] == 0) begin
        segment_entry_t word = '0;
        word.hop.next_hop = next_hop_t'(best_short(s));
        entry = word;
      end else begin
        build_array(s, entry, base, k);
        if (alloc_failed) return;
      end
      if (entry != seg_shadow[s] || base >= 0) begin
        if (seg_base[s] >= 0) begin
          free_blocks.push_back(seg_base[s] / POOL_BLOCK_ENTRIES);
          free_block_counts.push_back(
              ((1 << seg_k[s]) + POOL_BLOCK_ENTRIES - 1) / POOL_BLOCK_ENTRIES);
        end
        seg_shadow[s] = entry;
        seg_base[s] = base;
        seg_k[s] = k;
        row_changed[s/SEGMENT_ROW_ENTRIES] = 1'b1;
      end
    end
    foreach (row_changed[row]) begin
      segment_row_t data;
      for (int c = 0; c < SEGMENT_ROW_ENTRIES; c++) begin
        data[c] = segment_entry_t'(seg_shadow[row*SEGMENT_ROW_ENTRIES+c]);
      end
      queue_write(LPM_MEM_SEGMENT, row, TOKEN_DATA_W'(data), 1'b1);
    end
  endfunction

  // IPv6 builder
  function automatic int best6(input bit [63:0] path, input int path_len);
    int best_len = -1;
    int record = 0;
    foreach (routes6[key]) begin
      if (routes6[key].len <= path_len && routes6[key].len > best_len && covers(
              routes6[key].prefix, routes6[key].len, path
          )) begin
        best_len = routes6[key].len;
        record   = record_of6[key];
      end
    end
    return record;
  endfunction

  function automatic bit needs_child(input bit [63:0] path, input int path_len);
    foreach (routes6[key]) begin
      if (routes6[key].len > path_len && covers(path, path_len, routes6[key].prefix)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int alloc_node(input int level);
    for (int n = 1; n < TRIE_NODES; n++) begin
      if (!node_used[level][n]) begin
        node_used[level][n] = 1'b1;
        return n;
      end
    end
    alloc_failed = 1'b1;
    return 0;
  endfunction

  function automatic trie_entry_t make_entry(input int level, input bit [63:0] path);
    trie_entry_t entry;
    int path_len = TRIE_STRIDE * (level + 1);
    entry.next_hop = next_hop_t'(best6(path, path_len));
    entry.child = '0;
    if (level < TRIE_LEVELS - 1 && needs_child(path, path_len)) begin
      entry.child = trie_node_t'(build_node(level + 1, path));
    end
    return entry;
  endfunction

  function automatic int build_node(input int level, input bit [63:0] path);
    int node = alloc_node(level);
    if (alloc_failed) return 0;
    for (int e = 0; e < TRIE_FANOUT; e++) begin
      bit [63:0] child_path = path;
      trie_entry_t entry;
      child_path[63-TRIE_STRIDE*level-:TRIE_STRIDE] = 8'(e);
      entry = make_entry(level, child_path);
      if (alloc_failed) return 0;
      trie_shadow[level][node*TRIE_FANOUT+e] = entry;
      queue_write(trie_memory(3'(level)), node * TRIE_FANOUT + e, TOKEN_DATA_W'(entry), 1'b0);
    end
    return node;
  endfunction

  function automatic void collect_nodes(input int level, input int node);
    for (int e = 0; e < TRIE_FANOUT; e++) begin
      trie_entry_t entry = trie_shadow[level][node*TRIE_FANOUT+e];
      if (level < TRIE_LEVELS - 1 && entry.child != 0) begin
        collect_nodes(level + 1, int'(entry.child));
      end
    end
    free_nodes.push_back(level * TRIE_NODES + node);
  endfunction

  // Rebuild one entry and the subtree below it, and publish it by one write
  function automatic void rewrite_entry(input int level, input int node, input bit [63:0] path);
    int index = node * TRIE_FANOUT + int'(path[63-TRIE_STRIDE*level-:TRIE_STRIDE]);
    trie_entry_t old_entry = trie_shadow[level][index];
    trie_entry_t entry = make_entry(level, path);
    if (alloc_failed) return;
    if (level < TRIE_LEVELS - 1 && old_entry.child != 0) begin
      collect_nodes(level + 1, int'(old_entry.child));
    end
    trie_shadow[level][index] = entry;
    queue_write(trie_memory(3'(level)), index, TOKEN_DATA_W'(entry), 1'b1);
  endfunction

  function automatic void rebuild_trie(input bit [63:0] prefix, input int len);
    int node = 0;
    for (int level = 0; level < TRIE_LEVELS; level++) begin
      int path_len = TRIE_STRIDE * (level + 1);
      bit [63:0] path = mask_prefix(prefix, path_len);
      int index = node * TRIE_FANOUT + int'(prefix[63-TRIE_STRIDE*level-:TRIE_STRIDE]);
      trie_entry_t entry = trie_shadow[level][index];
      if (len <= path_len) begin
        // The route covers a range of entries in this node
        int span = 1 << (path_len - len);
        int first = int'(prefix[63-TRIE_STRIDE*level-:TRIE_STRIDE]) & ~(span - 1);
        for (int e = first; e < first + span; e++) begin
          path[63-TRIE_STRIDE*level-:TRIE_STRIDE] = 8'(e);
          rewrite_entry(level, node, path);
          if (alloc_failed) return;
        end
        return;
      end
      if (entry.child == 0 || !needs_child(path, path_len)) begin
        rewrite_entry(level, node, path);
        return;
      end
      node = int'(entry.child);
    end
  endfunction

  // Release space that the last change left unreachable
  function automatic void release_space();
    foreach (free_blocks[i]) begin
      for (int b = 0; b < free_block_counts[i]; b++) begin
        block_used[free_blocks[i]+b] = 1'b0;
      end
    end
    foreach (free_nodes[i]) begin
      node_used[free_nodes[i]/TRIE_NODES][free_nodes[i]%TRIE_NODES] = 1'b0;
    end
    foreach (free_records[i]) begin
      record_used[free_records[i]] = 1'b0;
    end
    free_blocks.delete();
    free_block_counts.delete();
    free_nodes.delete();
    free_records.delete();
  endfunction

  function automatic void clear_builder();
    routes4.delete();
    routes6.delete();
    record_of4.delete();
    record_of6.delete();
    token_queue.delete();
    free_blocks.delete();
    free_block_counts.delete();
    free_nodes.delete();
    free_records.delete();
    change = '{default: 0};
    alloc_failed = 1'b0;
    record_cursor = 0;
    for (int s = 0; s < SEGMENT_ENTRIES; s++) begin
      seg_shadow[s] = '0;
      seg_base[s] = -1;
      seg_k[s] = 0;
      seg_long_count[s] = 0;
    end
    for (int b = 0; b < POOL_BLOCKS; b++) block_used[b] = 1'b0;
    for (int i = 0; i < POOL_ENTRIES; i++) pool_shadow[i] = '0;
    for (int i = 0; i < LPM_RECORDS; i++) begin
      record_shadow[i] = '0;
      record_used[i]   = 1'b0;
    end
    record_used[0] = 1'b1;
    for (int l = 0; l < TRIE_LEVELS; l++) begin
      for (int i = 0; i < TRIE_LEVEL_DEPTH; i++) trie_shadow[l][i] = '0;
      for (int n = 0; n < TRIE_NODES; n++) node_used[l][n] = (n == 0);
    end
  endfunction

  // Queue the tokens of one route change and open its window; returns 0 if space ran out
  function automatic bit begin_change(input bit v6, input bit [63:0] prefix, input int len,
                                      input bit remove, input action_id_t new_id,
                                      input action_data_t new_data);
    route_key_t key;
    route_t route;
    bit present;
    string change_kind;
    prefix = mask_prefix(prefix, len);
    key = make_key(prefix, len);
    present = v6 ? routes6.exists(key) : routes4.exists(key);
    if (remove && !present) return 1'b0;
    change = '{default: 0};
    change.active = 1'b1;
    change.v6 = v6;
    change.key = key;
    change.old_present = present;
    if (present) change.old_route = v6 ? routes6[key] : routes4[key];
    route.prefix = prefix;
    route.len = len;
    route.action_id = new_id;
    route.action_data = new_data;
    alloc_failed = 1'b0;
    token_queue.delete();

    if (remove) change_kind = v6 ? "IPv6 delete" : "IPv4 delete";
    else if (present) change_kind = v6 ? "IPv6 modify" : "IPv4 modify";
    else change_kind = v6 ? "IPv6 add" : "IPv4 add";
    changes_made[change_kind]++;

    // Modify a present route by rewriting its record in place
    if (present && !remove) begin
      if (v6) begin
        routes6[key] = route;
        write_record(record_of6[key], route, 1'b1);
      end else begin
        routes4[key] = route;
        write_record(record_of4[key], route, 1'b1);
      end
      change.publishes_total = 1;
      return 1'b1;
    end

    if (v6) begin
      trie_saved = trie_shadow;
      node_saved = node_used;
      record_used_saved = record_used;
      if (remove) begin
        free_records.push_back(record_of6[key]);
        routes6.delete(key);
        record_of6.delete(key);
      end else begin
        routes6[key] = route;
        record_of6[key] = alloc_record();
        write_record(record_of6[key], route, 1'b0);
      end
      rebuild_trie(prefix, len);
      if (alloc_failed) begin
        // Undo the change and let the caller pick another one
        trie_shadow = trie_saved;
        node_used   = node_saved;
        record_used = record_used_saved;
        if (remove) begin
          routes6[key] = change.old_route;
          record_of6[key] = free_records.pop_back();
        end else begin
          routes6.delete(key);
          record_of6.delete(key);
        end
        free_nodes.delete();
        token_queue.delete();
        change = '{default: 0};
        changes_made[change_kind]--;
        changes_made["IPv6 retried for lack of nodes"]++;
        return 1'b0;
      end
    end else begin
      int segment = int'(prefix[63:48]);
      if (remove) begin
        free_records.push_back(record_of4[key]);
        routes4.delete(key);
        record_of4.delete(key);
        if (len > SEGMENT_BITS) seg_long_count[segment]--;
      end else begin
        routes4[key] = route;
        record_of4[key] = alloc_record();
        write_record(record_of4[key], route, 1'b0);
        if (len > SEGMENT_BITS) seg_long_count[segment]++;
      end
      if (len > SEGMENT_BITS) begin
        rebuild_segments(segment, segment);
      end else begin
        int span = 1 << (SEGMENT_BITS - len);
        rebuild_segments(segment & ~(span - 1), (segment & ~(span - 1)) + span - 1);
      end
      if (alloc_failed) begin
        int used = 0;
        foreach (block_used[b]) used += block_used[b];
        $display("ERROR: IPv4 builder ran out of pool space, %0d of %0d blocks in use", used,
                 POOL_BLOCKS);
        for (int s = 0; s < SEGMENT_ENTRIES; s++) begin
          if (seg_base[s] >= 0 && seg_k[s] > 7)
            $display("  segment %0d: k %0d at %0d", s, seg_k[s], seg_base[s]);
        end
        errors++;
      end
    end
    foreach (token_queue[i]) begin
      change.publishes_total += token_queue[i].publish;
    end
    return 1'b1;
  endfunction

  // Slots
  task automatic check_outputs();
    expect_t exp = pending.pop_front();
    checks++;
    if (result_valid !== exp.lookup || read_valid !== exp.read) begin
      errors++;
      $display("ERROR %0t: result_valid %b (exp %b) read_valid %b (exp %b)", $time, result_valid,
               exp.lookup, read_valid, exp.read);
      return;
    end
    if (exp.lookup) begin
      bit is_new = (hit === exp.new_result.hit) && (!hit || (action_id === exp.new_result.action_id &&
          action_data === exp.new_result.action_data));
      bit is_old = (hit === exp.old_result.hit) && (!hit || (action_id === exp.old_result.action_id &&
          action_data === exp.old_result.action_data));
      hits_seen += hit;
      if (exp.in_window && exp.new_result != exp.old_result) begin
        window_lookups++;
        window_old_seen += is_old;
        window_new_seen += is_new;
      end
      if (!(is_new || (exp.either && is_old))) begin
        errors++;
        $display("ERROR %0t: hit %b id %0d data %h, expected hit %b id %0d data %h%s", $time, hit,
                 action_id, action_data, exp.new_result.hit, exp.new_result.action_id,
                 exp.new_result.action_data, exp.either ? " or the old result" : "");
      end
    end
    if (exp.read && read_data !== exp.read_data) begin
      errors++;
      $display("ERROR %0t: read data %h, expected %h", $time, read_data, exp.read_data);
    end
  endtask

  task automatic begin_slot(output expect_t exp);
    @(negedge clk);
    if (pending.size() == LATENCY) begin
      check_outputs();
    end
    exp = '{default: 0};
    lookup_valid = 1'b0;
    token_valid = 1'b0;
    token = '0;
  endtask

  task automatic idle_slot();
    expect_t exp;
    begin_slot(exp);
    pending.push_back(exp);
  endtask

  task automatic lookup_slot(input bit v6, input bit [63:0] addr);
    expect_t exp;
    begin_slot(exp);
    if (!v6) addr[31:0] = 32'($urandom());
    lookup_valid = 1'b1;
    lookup_v6 = v6;
    lookup_addr = addr;
    exp.lookup = 1'b1;
    exp.new_result = reference(v6, addr, 1'b0);
    exp.old_result = exp.new_result;
    if (change.active && change.v6 == v6) begin
      exp.old_result = reference(v6, addr, 1'b1);
      if (change.publishes_sent == 0) begin
        exp.new_result = exp.old_result;
      end else if (change.publishes_sent < change.publishes_total) begin
        exp.either = 1'b1;
      end
      exp.in_window = 1'b1;
    end
    pending.push_back(exp);
  endtask

  task automatic token_slot(input queued_token_t q);
    expect_t exp;
    begin_slot(exp);
    token_valid = 1'b1;
    token = q.token;
    if (q.publish) change.publishes_sent++;
    pending.push_back(exp);
  endtask

  task automatic read_slot(input lpm_memory_e memory, input int index);
    expect_t exp;
    bit [TOKEN_DATA_W-1:0] data = '0;
    begin_slot(exp);
    token_valid = 1'b1;
    token = lpm_token(TOK_LPM_READ, memory, index, TOKEN_DATA_W'($urandom()));
    case (memory)
      LPM_MEM_SEGMENT: begin
        for (int c = 0; c < SEGMENT_ROW_ENTRIES; c++) begin
          data[16*c+:16] = seg_shadow[index*SEGMENT_ROW_ENTRIES+c];
        end
      end
      LPM_MEM_POOL: begin
        for (int c = 0; c < POOL_ROW_ENTRIES; c++) begin
          data[NEXT_HOP_W*c+:NEXT_HOP_W] = pool_shadow[index*POOL_ROW_ENTRIES+c];
        end
      end
      LPM_MEM_RECORD: data = TOKEN_DATA_W'(record_shadow[index]);
      default: begin
        if (memory >= LPM_MEM_TRIE0) begin
          int level = int'(memory) - int'(LPM_MEM_TRIE0);
          int entry = (level == 0) ? index % TRIE_FANOUT : index;
          data = TOKEN_DATA_W'(trie_shadow[level][entry]);
        end
      end
    endcase
    exp.read = 1'b1;
    exp.read_data = data;
    pending.push_back(exp);
  endtask

  // Address generators: inside a route most of the time, else anywhere
  function automatic bit [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit [63:0] address_in(input route_t route);
    bit [63:0] addr = random64();
    if (route.len == 0) return addr;
    return route.prefix | (addr & ((64'd1 << (64 - route.len)) - 64'd1));
  endfunction

  function automatic bit [63:0] pick_address(input bit v6);
    route_t choices[$];
    int pick = $urandom_range(9);
    if (v6) begin
      foreach (routes6[key]) choices.push_back(routes6[key]);
      if (pick < 2) return v6_base[$urandom_range(V6_BASES-1)] ^ (random64() >> $urandom_range(63));
    end else begin
      foreach (routes4[key]) choices.push_back(routes4[key]);
      if (pick < 2) begin
        int segment = (pick == 0) ? deep_segment : mid_segment[$urandom_range(MID_SEGMENTS-1)];
        return {16'(segment), 48'(random64())};
      end
    end
    if (pick < 8 && choices.size() != 0) begin
      return address_in(choices[$urandom_range(choices.size()-1)]);
    end
    return random64();
  endfunction

  // Send the queued tokens with lookups in between, then close the change
  task automatic send_change(input int percent);
    while (token_queue.size() != 0) begin
      if ($urandom_range(99) < percent) begin
        bit v6 = (change.active && $urandom_range(3) != 0) ? change.v6 : 1'($urandom());
        lookup_slot(v6, pick_address(v6));
      end else begin
        token_slot(token_queue.pop_front());
      end
    end
    release_space();
    change = '{default: 0};
  endtask

  // Random route generators
  function automatic void random_route4(output bit [63:0] prefix, output int len,
                                        input int forced_len = -1);
    route_t choices[$];
    len = (forced_len < 0) ? $urandom_range(32) : forced_len;
    prefix = random64();
    if (len > 24) begin
      prefix[63:48] = 16'(deep_segment);
    end else if (len > SEGMENT_BITS) begin
      prefix[63:48] =
          16'($urandom_range(3) == 0 ? deep_segment : mid_segment[$urandom_range(MID_SEGMENTS-1)]);
    end else if ($urandom_range(1) == 0) begin
      prefix[63:48] =
          16'($urandom_range(1) ? deep_segment : mid_segment[$urandom_range(MID_SEGMENTS-1)]);
    end
    // Nest inside a present route half of the time
    foreach (routes4[key]) begin
      if (routes4[key].len < len) choices.push_back(routes4[key]);
    end
    if (choices.size() != 0 && $urandom_range(1) == 0) begin
      route_t outer = choices[$urandom_range(choices.size()-1)];
      if (len <= 24 || (outer.len >= SEGMENT_BITS && int'(outer.prefix[63:48]) == deep_segment)) begin
        prefix = address_in(outer);
      end
    end
    prefix[31:0] = '0;
    prefix = mask_prefix(prefix, len);
  endfunction

  function automatic void random_route6(output bit [63:0] prefix, output int len,
                                        input int forced_len = -1);
    len = (forced_len < 0) ? $urandom_range(64) : forced_len;
    prefix = v6_base[$urandom_range(V6_BASES-1)];
    for (int n = $urandom_range(2); n > 0; n--) begin
      prefix[$urandom_range(63)] ^= 1'b1;
    end
    prefix = mask_prefix(prefix, len);
  endfunction

  function automatic route_t pick_route(input bit v6);
    route_t choices[$];
    if (v6) begin
      foreach (routes6[key]) choices.push_back(routes6[key]);
    end else begin
      foreach (routes4[key]) choices.push_back(routes4[key]);
    end
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // Make one random change: add below the low mark, remove above the high mark, else any
  task automatic random_change(input bit v6, input int low, input int high, input int percent);
    int size = v6 ? routes6.size() : routes4.size();
    int kind = $urandom_range(9);
    bit [63:0] prefix;
    int len;
    bit ok = 1'b0;
    for (int attempt = 0; attempt < 20 && !ok; attempt++) begin
      if (size > low && (size >= high || kind < 4)) begin
        route_t route = pick_route(v6);
        ok = begin_change(v6, route.prefix, route.len, 1'b1, '0, '0);
      end else if (size > 0 && kind < 6) begin
        route_t route = pick_route(v6);
        ok = begin_change(v6, route.prefix, route.len, 1'b0, action_id_t'($urandom()), random64());
      end else begin
        if (v6) random_route6(prefix, len);
        else random_route4(prefix, len);
        ok = begin_change(v6, prefix, len, 1'b0, action_id_t'($urandom()), random64());
      end
      kind = $urandom_range(9);
    end
    send_change(percent);
  endtask

  // Reset, then wait for the init
  task automatic reset_and_init();
    expect_t idle = '{default: 0};
    int cycles = 0;
    @(negedge clk);
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    token_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_builder();
    pending.delete();
    while (!init_done && cycles < TIMEOUT_CYCLES) begin
      if (result_valid !== 1'b0 || read_valid !== 1'b0) begin
        errors++;
        $display("ERROR %0t: output valid during init", $time);
      end
      @(negedge clk);
      cycles++;
    end
    $display("init took %0d cycles", cycles);
    if (!init_done || cycles > LPM_INIT_CYCLES + 2) begin
      errors++;
      $display("ERROR: init did not finish within %0d cycles", LPM_INIT_CYCLES);
    end
    repeat (LATENCY) pending.push_back(idle);
  endtask

  task automatic finish_test(input string name, input int start_errors);
    repeat (LATENCY + 1) idle_slot();
    if (errors == start_errors) begin
      tests_passed++;
      $display("PASS %s (%0d checks, %0d hits so far)", name, checks, hits_seen);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors - start_errors);
    end
  endtask

  task automatic lookups(input int count);
    for (int n = 0; n < count; n++) begin
      bit v6 = 1'($urandom());
      lookup_slot(v6, pick_address(v6));
    end
  endtask

  // Read a sample of every memory and compare it with the builder's copy
  task automatic read_back(input int count);
    for (int n = 0; n < count; n++) begin
      int level = $urandom_range(TRIE_LEVELS - 1);
      case ($urandom_range(
          5
      ))
        0:
        read_slot(LPM_MEM_SEGMENT, (n % 2) ? (deep_segment / SEGMENT_ROW_ENTRIES) : $urandom_range(
                  SEGMENT_ROWS - 1));
        1: read_slot(LPM_MEM_POOL, (n % 2) ? $urandom_range(63) : $urandom_range(POOL_ROWS - 1));
        2:
        read_slot(LPM_MEM_RECORD, (n % 2) ? $urandom_range(63) : $urandom_range(LPM_RECORDS - 1));
        3:
        read_slot(trie_memory(3'(level)), (n % 2) ? $urandom_range(TRIE_FANOUT * 4 - 1
                  ) : $urandom_range(TRIE_LEVEL_DEPTH - 1));
        4: read_slot(lpm_memory_e'($urandom_range(3, 7)), $urandom_range(8191));
        default: begin
          bit v6 = 1'($urandom());
          lookup_slot(v6, pick_address(v6));
        end
      endcase
    end
  endtask

  // Tests
  task automatic test_init();
    int start_errors = errors;
    reset_and_init();
    read_back(600);
    lookups(400);
    finish_test("init", start_errors);
  endtask

  task automatic test_ipv4_lengths();
    int start_errors = errors;
    int order[$];
    bit [63:0] prefix;
    int len;
    // One route of every length 0..32, in random order, then random overlapping routes
    for (int l = 0; l <= 32; l++) order.push_back(l);
    order.shuffle();
    foreach (order[i]) begin
      random_route4(prefix, len, order[i]);
      void'(begin_change(1'b0, prefix, len, 1'b0, action_id_t'($urandom()), random64()));
      send_change(50);
    end
    for (int n = 0; n < 80; n++) begin
      random_route4(prefix, len);
      void'(begin_change(1'b0, prefix, len, 1'b0, action_id_t'($urandom()), random64()));
      send_change(50);
    end
    $display("  %0d IPv4 routes", routes4.size());
    for (int n = 0; n < 20000; n++) begin
      lookup_slot(1'b0, pick_address(1'b0));
    end
    finish_test("IPv4 routes of every length", start_errors);
  endtask

  task automatic test_ipv6_lengths();
    int start_errors = errors;
    int order[$];
    bit [63:0] prefix;
    int len;
    for (int l = 0; l <= 64; l++) order.push_back(l);
    order.shuffle();
    // Add one route of each length, removing older ones to stay within the trie
    foreach (order[i]) begin
      bit ok = 1'b0;
      while (routes6.size() >= 14) begin
        route_t route = pick_route(1'b1);
        if (begin_change(1'b1, route.prefix, route.len, 1'b1, '0, '0)) send_change(50);
      end
      for (int attempt = 0; attempt < 20 && !ok; attempt++) begin
        random_route6(prefix, len, order[i]);
        ok = begin_change(1'b1, prefix, len, 1'b0, action_id_t'($urandom()), random64());
      end
      if (!ok) begin
        errors++;
        $display("ERROR: no room for an IPv6 route of length %0d", order[i]);
      end
      send_change(50);
      for (int n = 0; n < 200; n++) lookup_slot(1'b1, pick_address(1'b1));
    end
    $display("  %0d IPv6 routes", routes6.size());
    for (int n = 0; n < 10000; n++) begin
      lookup_slot(1'b1, pick_address(1'b1));
    end
    finish_test("IPv6 routes /0 to /64", start_errors);
  endtask

  task automatic test_read_back();
    int start_errors = errors;
    read_back(4000);
    finish_test("read back", start_errors);
  endtask

  // Publish changes of long routes with a lookup into the route in every other cycle
  task automatic test_pointer_swap();
    int start_errors = errors;
    int old_seen = window_old_seen;
    int new_seen = window_new_seen;
    for (int n = 0; n < 60; n++) begin
      bit v6 = (n % 2 == 1);
      bit [63:0] prefix;
      int len;
      route_t route;
      bit ok;
      if (v6) begin
        random_route6(prefix, len, $urandom_range(17, 64));
      end else begin
        prefix = {16'(deep_segment), 48'(random64())};
        len = $urandom_range(17, 32);
      end
      prefix = mask_prefix(prefix, len);
      route.prefix = prefix;
      route.len = len;
      ok = begin_change(
          v6,
          prefix,
          len,
          (v6 ? routes6.exists(
              make_key(prefix, len)
          ) : routes4.exists(
              make_key(prefix, len)
          )),
          action_id_t'($urandom()),
          random64()
      );
      if (!ok) continue;
      while (token_queue.size() != 0) begin
        int gap = token_queue[0].publish ? LATENCY : 1;
        for (int i = 0; i < gap; i++) begin
          lookup_slot(v6, address_in(route));
        end
        token_slot(token_queue.pop_front());
      end
      for (int i = 0; i < LATENCY; i++) lookup_slot(v6, address_in(route));
      release_space();
      change = '{default: 0};
      for (int i = 0; i < LATENCY; i++) lookup_slot(v6, address_in(route));
    end
    repeat (LATENCY + 1) idle_slot();
    $display("  lookups in flight across a publish: %0d saw the old route, %0d the new one",
             window_old_seen - old_seen, window_new_seen - new_seen);
    if (window_old_seen == old_seen || window_new_seen == new_seen) begin
      errors++;
      $display("ERROR: no lookup saw both sides of a publish");
    end
    finish_test("pointer swap during lookups", start_errors);
  endtask

  task automatic test_churn(input int changes);
    int start_errors = errors;
    for (int n = 0; n < changes; n++) begin
      bit v6 = ($urandom_range(9) < 3);
      random_change(v6, v6 ? 6 : 40, v6 ? 14 : 120, 50);
      if (n % 250 == 249) begin
        $display("  %0d changes, %0d IPv4 and %0d IPv6 routes, %0d checks, %0d errors", n + 1,
                 routes4.size(), routes6.size(), checks, errors - start_errors);
      end
    end
    lookups(2000);
    read_back(1000);
    finish_test($sformatf("%0d route changes under lookups", changes), start_errors);
  endtask

  task automatic test_reset_in_traffic();
    int start_errors = errors;
    bit [63:0] prefix;
    int len;
    // Reset with a change half sent and lookups in flight
    random_route4(prefix, len, 8);
    void'(begin_change(1'b0, prefix, len, 1'b0, 5'd3, random64()));
    for (int n = 0; n < 40 && token_queue.size() != 0; n++) begin
      if (n % 2 == 0) lookup_slot(1'b0, pick_address(1'b0));
      else token_slot(token_queue.pop_front());
    end
    reset_and_init();
    // Use the unit in the first cycle after init, then build again
    lookup_slot(1'b0, prefix);
    lookup_slot(1'b1, random64());
    read_slot(LPM_MEM_SEGMENT, int'(prefix[63:48]) / SEGMENT_ROW_ENTRIES);
    for (int n = 0; n < 40; n++) begin
      random_change(n % 3 == 0, 100, 200, 50);
    end
    lookups(3000);
    read_back(500);
    finish_test("reset in traffic", start_errors);
  endtask

  initial begin
    int seed = 1;
    int churn = 2000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("changes=%d", churn));
    void'($urandom(seed));
    $display("tb_lpm: seed %0d", seed);
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    lookup_v6 = 1'b0;
    lookup_addr = '0;
    token_valid = 1'b0;
    token = '0;
    deep_segment = $urandom_range(SEGMENT_ENTRIES - 1);
    for (int m = 0; m < MID_SEGMENTS; m++) mid_segment[m] = $urandom_range(SEGMENT_ENTRIES - 1);
    for (int b = 0; b < V6_BASES; b++) v6_base[b] = random64();

    test_init();
    test_ipv4_lengths();
    test_ipv6_lengths();
    test_read_back();
    test_pointer_swap();
    test_churn(churn);
    test_reset_in_traffic();

    foreach (changes_made[kind]) begin
      $display("  %0d %s", changes_made[kind], kind);
    end
    $display("%0d checks, %0d lookups in a publish window", checks, window_lookups);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "tb_lpm failed");
    end
    $finish;
  end

endmodule
