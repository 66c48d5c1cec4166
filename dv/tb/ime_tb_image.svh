// Sparse preformatted image builder

class ime_tb_image;
  ime_tb_crypto crypto;
  int unsigned region_log2;
  addr_t meta_base;
  logic [ime_pkg::GenerationWidth-1:0] generation;
  int unsigned stop_loss;
  logic [63:0] plain_seed;
  bit zero_plain;
  ime_pkg::ctr_block_t first_ctr[block_idx_t];
  line_t nodes[logic [63:0]];
  logic [63:0] root;
  ime_tb_rand rng;
  int unsigned tree_levels = TreeLevels;

  function new(ime_tb_crypto crypto_in, int unsigned region_log2_in, addr_t meta_base_in,
               logic [15:0] generation_in, int unsigned stop_loss_in, logic [63:0] seed);
    crypto = crypto_in;
    region_log2 = region_log2_in;
    meta_base = meta_base_in;
    generation = generation_in;
    stop_loss = stop_loss_in;
    rng = new(seed);
    plain_seed = rng.next64();
  endfunction

  static function logic [63:0] node_key(int unsigned level, logic [63:0] index);
    return {8'(level), index[55:0]};
  endfunction

  // Level 0 is the counter blocks, levels 1..H the nodes
  static function addr_t meta_addr(addr_t base, int unsigned level, logic [63:0] index);
    logic [63:0] offset = 0;
    for (int unsigned j = 0; j < level; j++) offset += 64'd1 << (RegionLog2Max - 12 - 3 * j);
    return base + addr_t'((offset + index) << 6);
  endfunction

  // Children of a level inside the region; a region smaller than one child still has child 0
  function logic [63:0] level_limit(int unsigned level);
    int unsigned span_log2 = 12 + 3 * level;
    if (region_log2 <= span_log2) return 1;
    return 64'd1 << (region_log2 - span_log2);
  endfunction

  function line_t init_plain(line_idx_t line);
    line_t value;
    if (zero_plain) return '0;
    for (int w = 0; w < 8; w++) value[64*w+:64] = ime_tb_rand::mix(plain_seed ^ {line, 3'(w)});
    return value;
  endfunction

  static function ime_pkg::iv_t make_iv(line_idx_t line, ime_pkg::ctr_block_t ctr);
    return '{line: line, major: ctr.major, minor: ctr.minor[line[5:0]]};
  endfunction

  function bit covers_line(line_idx_t line);
    return first_ctr.exists(block_idx_t'(line >> 6));
  endfunction

  // First content of a data line of a built page
  function bit initial_line(mem_line_t addr, output line_t value, output tag_t tag);
    line_idx_t line = line_idx_t'(addr);
    value = '0;
    tag   = '0;
    if ({addr, 6'h0} >= (64'd1 << region_log2)) return 1'b0;
    if (!covers_line(line)) return 1'b0;
    crypto.encrypt_line(init_plain(line), make_iv(line, first_ctr[block_idx_t'(line>>6)]), value,
                        tag);
    return 1'b1;
  endfunction

  // Random counters with room before overflow, majors carrying the generation
  function void add_block(block_idx_t block);
    ime_pkg::ctr_block_t ctr;
    if (first_ctr.exists(block)) return;
    ctr = '0;
    ctr.major = {generation, 33'(rng.below(1 << 20))};
    for (int i = 0; i < 64; i++) ctr.minor[i] = 7'(rng.below(MinorMax - 24));
    first_ctr[block] = ctr;
  endfunction

  function void add_line_range(line_idx_t first, longint unsigned count);
    for (longint unsigned i = 0; i < count; i += 64) add_block(block_idx_t'((first + i) >> 6));
    add_block(block_idx_t'((first + count - 1) >> 6));
  endfunction

  // Formatted state: zero plaintext, majors from the generation, minors zero
  function void add_formatted_block(block_idx_t block);
    ime_pkg::ctr_block_t ctr = '0;
    ctr.major = {generation, 33'h0};
    first_ctr[block] = ctr;
  endfunction

  function line_t child_content(int unsigned level, logic [63:0] index);
    if (level == 0) return line_t'(first_ctr[block_idx_t'(index)]);
    return nodes[node_key(level, index)];
  endfunction

  function bit has_child(int unsigned level, logic [63:0] index);
    if (level == 0) return first_ctr.exists(block_idx_t'(index));
    return nodes.exists(node_key(level, index));
  endfunction

  // Hash bottom up over the touched paths and write the metadata into memory
  function void build(ime_tb_mem_store store, bit write_memory = 1'b1);
    logic [63:0] below_set[$];
    logic [63:0] parents  [logic [63:0]];
    nodes.delete();
    foreach (first_ctr[block]) below_set.push_back(64'(block));
    for (int unsigned level = 1; level <= tree_levels; level++) begin
      parents.delete();
      foreach (below_set[i]) parents[below_set[i]>>3] = 1;
      below_set.delete();
      foreach (parents[index]) begin
        ime_pkg::tree_node_t node;
        for (int j = 0; j < 8; j++) begin
          logic [63:0] child = {index[60:0], 3'(j)};
          if (child >= level_limit(level - 1)) node[j] = '0;
          else if (has_child(level - 1, child))
            node[j] = crypto.entry(level - 1, child, child_content(level - 1, child));
          else node[j] = rng.next64();
        end
        nodes[node_key(level, index)] = line_t'(node);
        below_set.push_back(index);
      end
    end
    root = crypto.entry(tree_levels, 0, nodes[node_key(tree_levels, 0)]);
    if (!write_memory) return;

    store.image = this;
    foreach (first_ctr[block]) begin
      store.write(mem_line_t'(meta_addr(meta_base, 0, 64'(block)) >> 6), line_t'(first_ctr[block]),
                  '0);
    end
    foreach (nodes[key]) begin
      store.write(mem_line_t'(meta_addr(meta_base, int'(key[63:56]), {8'h0, key[55:0]}) >> 6),
                  nodes[key], '0);
    end
  endfunction

  function ime_pkg::root_record_t record(logic [31:0] seq, ime_pkg::rec_state_e state);
    ime_pkg::root_record_t value = '0;
    value.magic = ime_pkg::RecordMagic;
    value.seq = seq;
    value.root = root;
    value.state = state;
    value.generation = generation;
    value.region_log2 = 8'(region_log2);
    value.stop_loss = 8'(stop_loss);
    return value;
  endfunction
endclass
