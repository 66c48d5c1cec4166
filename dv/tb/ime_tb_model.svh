// Transaction-level reference model

typedef enum int {
  ExpectOkay,
  ExpectRefuse,
  ExpectEither
} expect_mode_e;

// One run of a write burst on one line
class ime_tb_line_write;
  ime_tb_txn txn;
  int unsigned run;
  line_idx_t line;
  line_t data;
  logic [63:0] mask;
  bit matched;
  bit durable;
  bit refused;
endclass

// One content of a line as memory holds it
class ime_tb_version;
  longint unsigned seq;
  line_t plain;
  ime_pkg::iv_t iv;
  ime_tb_line_write source;
  longint unsigned cycle_commit;
  bit durable;
  bit reencrypted;
endclass

class ime_tb_line_state;
  ime_tb_line_write pending[$];
  ime_tb_version versions[$];
  longint unsigned next_seq;
endclass

// First write of a line under an IV that memory received
class ime_tb_iv_use;
  line_t plain;
  longint unsigned used_at;
  string what;
endclass

class ime_tb_reenc_state;
  logic [ime_pkg::MajorWidth-1:0] new_major;
  logic [63:0] moved;
  logic [63:0][ime_pkg::MaxMinorWidth-1:0] new_minor;
endclass

class ime_tb_model;
  localparam int unsigned VersionsKept = 32;

  ime_tb_crypto crypto;
  ime_tb_image image;
  int unsigned region_log2;
  addr_t meta_base;
  int unsigned stop_loss;

  ime_pkg::ctr_block_t ctr[block_idx_t];
  line_t nodes[logic [63:0]];
  bit dirty[block_idx_t];
  logic [63:0] root;

  ime_tb_line_state lines[line_idx_t];
  ime_tb_reenc_state reenc[block_idx_t];
  bit overflow_refused[block_idx_t];
  ime_tb_iv_use iv_used[ime_pkg::iv_t];
  // IV repeats seen, and the first of them
  int unsigned iv_repeats;
  ime_pkg::iv_t first_repeat;
  expect_mode_e mode;
  ime_pkg::axi_resp_e line_expect[line_idx_t];
  int unsigned skip_limit;

  bit format_active;
  logic [ime_pkg::GenerationWidth-1:0] format_generation;
  longint unsigned format_lines;

  longint unsigned writes_matched;
  longint unsigned reenc_lines;
  longint unsigned runs_checked;
  longint unsigned reenc_pages;

  function new(ime_tb_crypto crypto_in);
    crypto = crypto_in;
    mode   = ExpectOkay;
  endfunction

  // Start from a built image, the state the engine boots into
  function void load_image(ime_tb_image image_in);
    image = image_in;
    region_log2 = image.region_log2;
    meta_base = image.meta_base;
    stop_loss = image.stop_loss;
    ctr = image.first_ctr;
    nodes = image.nodes;
    root = image.root;
    dirty.delete();
    lines.delete();
    reenc.delete();
    overflow_refused.delete();
    line_expect.delete();
  endfunction

  function logic [63:0] level_limit(int unsigned level);
    int unsigned span_log2 = 12 + 3 * level;
    if (region_log2 <= span_log2) return 1;
    return 64'd1 << (region_log2 - span_log2);
  endfunction

  function bit covers_line(line_idx_t line);
    return image != null && image.covers_line(line);
  endfunction

  function bit in_region(line_idx_t line);
    return (64'(line) << 6) < (64'd1 << region_log2);
  endfunction

  function ime_tb_line_state line_state(line_idx_t line);
    ime_tb_line_state state;
    ime_tb_version first;
    if (lines.exists(line)) return lines[line];
    state = new();
    first = new();
    first.seq = 0;
    first.plain = image != null ? image.init_plain(line) : '0;
    if (covers_line(line))
      first.iv = ime_tb_image::make_iv(line, image.first_ctr[block_idx_t'(line>>6)]);
    else first.iv = '0;
    first.durable = 1'b1;
    state.versions.push_back(first);
    state.next_seq = 1;
    lines[line] = state;
    return state;
  endfunction

  function line_t current_plain(line_idx_t line);
    ime_tb_line_state state = line_state(line);
    return state.versions[$].plain;
  endfunction

  // Counter the line is stored under now
  function ime_pkg::iv_t current_iv(line_idx_t line);
    block_idx_t   block = block_idx_t'(line >> 6);
    ime_pkg::iv_t iv;
    iv.line = line;
    if (reenc.exists(block) && reenc[block].moved[line[5:0]]) begin
      iv.major = reenc[block].new_major;
      iv.minor = reenc[block].new_minor[line[5:0]];
    end else begin
      iv.major = ctr[block].major;
      iv.minor = ctr[block].minor[line[5:0]];
    end
    return iv;
  endfunction

  function ime_pkg::axi_resp_e expect_for(line_idx_t line);
    if (!in_region(line)) return ime_pkg::AxiDecerr;
    if (line_expect.exists(line)) return line_expect[line];
    if (mode == ExpectRefuse) return ime_pkg::AxiSlverr;
    return ime_pkg::AxiOkay;
  endfunction

  // A burst AXI4 does not allow is answered as a whole, by its start address
  function ime_pkg::axi_resp_e expect_run(ime_tb_txn txn, int unsigned run);
    if (!txn.illegal) return expect_for(txn.run_line[run]);
    return in_region(line_idx_t'(txn.addr >> 6)) ? ime_pkg::AxiSlverr : ime_pkg::AxiDecerr;
  endfunction

  // Host side

  function void on_write_addr(ime_tb_txn txn);
    txn.run_expect.delete();
    txn.run_either.delete();
    txn.run_write.delete();
    for (int unsigned r = 0; r < txn.runs(); r++) begin
      ime_tb_line_write   write = new();
      ime_pkg::axi_resp_e expected = expect_run(txn, r);
      write.txn  = txn;
      write.run  = r;
      write.line = txn.run_line[r];
      txn.run_merge(r, write.data, write.mask);
      txn.run_expect.push_back(expected);
      txn.run_either.push_back(mode == ExpectEither && expected != ime_pkg::AxiDecerr &&
                               !txn.illegal);
      txn.run_write.push_back(write);
      if (expected == ime_pkg::AxiOkay || txn.run_either[r]) begin
        ime_tb_line_state state = line_state(write.line);
        state.pending.push_back(write);
      end else begin
        write.refused = 1'b1;
      end
    end
  endfunction

  // Newest version that a completed write made before the read arrived
  function longint unsigned low_version(line_idx_t line, longint unsigned arrival);
    ime_tb_line_state state = line_state(line);
    for (int i = state.versions.size() - 1; i >= 0; i--) begin
      ime_tb_version version = state.versions[i];
      if (version.source == null) return version.seq;
      if (version.source.txn.done && version.source.txn.cycle_done < arrival) return version.seq;
    end
    return state.versions[0].seq;
  endfunction

  function void on_read_addr(ime_tb_txn txn);
    txn.run_expect.delete();
    txn.run_either.delete();
    txn.run_low_version.delete();
    for (int unsigned r = 0; r < txn.runs(); r++) begin
      ime_pkg::axi_resp_e expected = expect_run(txn, r);
      txn.run_expect.push_back(expected);
      txn.run_either.push_back(mode == ExpectEither && expected != ime_pkg::AxiDecerr &&
                               !txn.illegal);
      if (expected != ime_pkg::AxiDecerr) begin
        txn.run_low_version.push_back(low_version(txn.run_line[r], txn.cycle_addr));
      end else begin
        txn.run_low_version.push_back(0);
      end
    end
  endfunction

  function beat_t poison_beat();
    beat_t value;
    for (int i = 0; i < DataBytes; i++) value[8*i+:8] = 8'hde;
    return value;
  endfunction

  // Bus-aligned part of a line that a read beat carries
  static function beat_t beat_of_line(ime_tb_txn txn, int unsigned n, line_t plain);
    int unsigned offset = int'(((txn.beat_addr[n] / DataBytes) * DataBytes) % 64);
    return plain[8*offset+:DataWidth];
  endfunction

  static function bit run_matches(ime_tb_txn txn, int unsigned r, line_t plain);
    for (int unsigned n = txn.run_first[r]; n <= txn.run_last[r]; n++) begin
      if (txn.rdata[n] != beat_of_line(txn, n, plain)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void check_read_run(ime_tb_txn txn, int unsigned r);
    ime_pkg::axi_resp_e actual = txn.rresp[txn.run_first[r]];
    ime_pkg::axi_resp_e expected = txn.run_expect[r];
    line_idx_t line = txn.run_line[r];
    runs_checked++;
    for (int unsigned n = txn.run_first[r]; n <= txn.run_last[r]; n++) begin
      if (txn.rresp[n] != actual) begin
        tb_error($sformatf("%s: RRESP changes within line %h", txn.describe(), line));
      end
    end

    if (actual == ime_pkg::AxiOkay) begin
      ime_tb_line_state state;
      bit found = 1'b0;
      if (expected != ime_pkg::AxiOkay && !txn.run_either[r]) begin
        tb_error($sformatf(
                 "%s: line %h returned OKAY, expected %s", txn.describe(), line, resp_name(expected)
                 ));
        return;
      end
      state = line_state(line);
      foreach (state.versions[i]) begin
        ime_tb_version version = state.versions[i];
        if (version.seq >= txn.run_low_version[r] &&
            version.cycle_commit <= txn.rcycle[txn.run_last[r]] &&
            run_matches(
                txn, r, version.plain
            )) begin
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        int unsigned n = txn.run_first[r];
        tb_error($sformatf(
                 "%s: line %h read data matches no allowed version (%0d kept, low %0d)",
                 txn.describe(),
                 line,
                 state.versions.size(),
                 txn.run_low_version[r]
                 ));
        tb_info($sformatf("  beat %0d got      %h", n, txn.rdata[n]));
        tb_info($sformatf("  beat %0d expected %h", n, beat_of_line(txn, n, current_plain(line))));
      end
      return;
    end

    if (actual == ime_pkg::AxiExokay) begin
      tb_error($sformatf("%s: line %h returned EXOKAY", txn.describe(), line));
      return;
    end
    if (actual != expected && !(txn.run_either[r] && actual == ime_pkg::AxiSlverr)) begin
      tb_error($sformatf(
               "%s: line %h returned %s, expected %s",
               txn.describe(),
               line,
               resp_name(
                   actual
               ),
               resp_name(
                   expected
               )
               ));
    end
    for (int unsigned n = txn.run_first[r]; n <= txn.run_last[r]; n++) begin
      if (txn.rdata[n] != poison_beat()) begin
        tb_error($sformatf(
                 "%s: beat %0d with %s does not carry the poison pattern",
                 txn.describe(),
                 n,
                 resp_name(
                     actual
                 )
                 ));
        break;
      end
    end
  endfunction

  static function ime_pkg::axi_resp_e combine_resp(ime_pkg::axi_resp_e a, ime_pkg::axi_resp_e b);
    if (a == ime_pkg::AxiSlverr || b == ime_pkg::AxiSlverr) return ime_pkg::AxiSlverr;
    if (a == ime_pkg::AxiDecerr || b == ime_pkg::AxiDecerr) return ime_pkg::AxiDecerr;
    return ime_pkg::AxiOkay;
  endfunction

  function void remove_pending(ime_tb_line_write write);
    ime_tb_line_state state = line_state(write.line);
    foreach (state.pending[i]) begin
      if (state.pending[i] == write) begin
        state.pending.delete(i);
        break;
      end
    end
  endfunction

  // A refused write that would have overflowed may have handed its page off before the
  // refusal. The ports do not show which, so we still accept the page's re-encryption.
  function void note_overflow_refused(ime_tb_line_write write);
    ime_tb_line_state state;
    ime_pkg::iv_t iv;
    if (!covers_line(write.line)) return;
    state = line_state(write.line);
    iv = current_iv(write.line);
    foreach (state.pending[i]) begin
      if (state.pending[i] != write) continue;
      if (int'(iv.minor) + i >= MinorMax) overflow_refused[block_idx_t'(write.line >> 6)] = 1'b1;
      break;
    end
  endfunction

  function void on_write_resp(ime_tb_txn txn, ime_pkg::axi_resp_e resp);
    ime_pkg::axi_resp_e expected = ime_pkg::AxiOkay;
    bit either = 1'b0;
    for (int unsigned r = 0; r < txn.runs(); r++) begin
      expected = combine_resp(expected, txn.run_expect[r]);
      either |= txn.run_either[r];
    end
    if (resp != expected && !(either && resp == ime_pkg::AxiSlverr)) begin
      tb_error($sformatf(
               "%s: BRESP %s, expected %s", txn.describe(), resp_name(resp), resp_name(expected)));
    end

    for (int unsigned r = 0; r < txn.runs(); r++) begin
      ime_tb_line_write write = txn.run_write[r];
      if (resp == ime_pkg::AxiOkay) begin
        if (!write.matched) begin
          tb_error($sformatf("%s: OKAY before line %h reached memory", txn.describe(), write.line));
          remove_pending(write);
        end else if (!write.durable) begin
          tb_error($sformatf("%s: OKAY before the memory B of line %h", txn.describe(), write.line
                   ));
        end
      end else if (!write.matched && !write.refused) begin
        write.refused = 1'b1;
        note_overflow_refused(write);
        remove_pending(write);
      end
    end
  endfunction

  // Memory side

  // Every IV under which a line reached memory is kept with its plaintext, across resets and
  // formats, and the image's own counters count as used
  function bit iv_check(ime_pkg::iv_t iv, line_t plain, string what);
    ime_tb_iv_use first;
    ime_tb_iv_use entry;
    if (iv_used.exists(iv)) begin
      first = iv_used[iv];
    end else if (covers_line(iv.line) &&
                 iv == image.make_iv(iv.line, image.first_ctr[block_idx_t'(iv.line>>6)])) begin
      first = new();
      first.plain = image.init_plain(iv.line);
      first.used_at = 0;
      first.what = "the image";
    end
    if (first != null) begin
      if (iv_repeats == 0) first_repeat = iv;
      iv_repeats++;
      tb_error($sformatf(
               "IV repeats under the data key: line %h major %h minor %0d (%s) with %s plaintext, first used at cycle %0d (%s)",
               iv.line,
               iv.major,
               iv.minor,
               what,
               first.plain == plain ? "the same" : "a different",
               first.used_at,
               first.what
               ));
      return 1'b0;
    end
    entry = new();
    entry.plain = plain;
    entry.used_at = cycle;
    entry.what = what;
    iv_used[iv] = entry;
    return 1'b1;
  endfunction

  function bit line_matches(line_t plain, ime_pkg::iv_t iv, line_t data, tag_t user);
    line_t cipher;
    tag_t  tag;
    crypto.encrypt_line(plain, iv, cipher, tag);
    return cipher == data && tag == user;
  endfunction

  function ime_tb_version add_version(line_idx_t line, line_t plain, ime_pkg::iv_t iv,
                                      ime_tb_line_write source, bit reencrypted);
    ime_tb_line_state state = line_state(line);
    ime_tb_version version = new();
    version.seq = state.next_seq++;
    version.plain = plain;
    version.iv = iv;
    version.source = source;
    version.cycle_commit = cycle;
    version.reencrypted = reencrypted;
    state.versions.push_back(version);
    while (state.versions.size() > VersionsKept) void'(state.versions.pop_front());
    return version;
  endfunction

  // A page waits for re-encryption once a pending write finds its minor at the top
  function bit overflow_waiting(block_idx_t block);
    for (int off = 0; off < 64; off++) begin
      line_idx_t line = {block, 6'(off)};
      if (lines.exists(
              line
          ) && lines[line].pending.size() != 0 && ctr[block].minor[off] == 7'(MinorMax))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function void finish_reenc(block_idx_t block);
    ctr[block].major = reenc[block].new_major;
    for (int off = 0; off < 64; off++) ctr[block].minor[off] = reenc[block].new_minor[off];
    reenc.delete(block);
    overflow_refused.delete(block);
    dirty[block] = 1'b1;
    reenc_pages++;
    ime_tb_cover::hit("page_reencrypted");
  endfunction

  function ime_tb_version on_mem_data_write(line_idx_t line, line_t data, tag_t user);
    block_idx_t block = block_idx_t'(line >> 6);
    ime_tb_line_state state;
    ime_pkg::iv_t iv;
    line_t plain;

    if (format_active) begin
      iv = '{line: line, major: {format_generation, 33'h0}, minor: '0};
      if (!line_matches('0, iv, data, user)) begin
        tb_error($sformatf(
                 "format write of line %h is not zero under generation %0d", line, format_generation
                 ));
        return null;
      end
      void'(iv_check(iv, '0, "format"));
      format_lines++;
      return add_version(line, '0, iv, null, 1'b0);
    end

    if (!covers_line(line)) begin
      tb_error($sformatf("memory write of line %h outside the pages the test built", line));
      return null;
    end
    state = line_state(line);
    plain = state.versions[$].plain;

    // Re-encryption of this line under the next major
    if ((reenc.exists(
            block
        ) && !reenc[block].moved[line[5:0]]) || (!reenc.exists(
            block
        ) && (overflow_waiting(
            block
        ) || overflow_refused.exists(
            block
        )))) begin
      iv = '{line: line, major: ctr[block].major + 1, minor: '0};
      if (line_matches(plain, iv, data, user)) begin
        ime_tb_version version;
        if (!reenc.exists(block)) begin
          reenc[block] = new();
          reenc[block].new_major = ctr[block].major + 1;
          reenc[block].moved = '0;
          reenc[block].new_minor = '0;
        end
        void'(iv_check(iv, plain, "re-encryption"));
        reenc[block].moved[line[5:0]] = 1'b1;
        version = add_version(line, plain, iv, state.versions[$].source, 1'b1);
        reenc_lines++;
        if (reenc[block].moved == '1) finish_reenc(block);
        return version;
      end
    end

    // The oldest pending write, or a later one when refusals are possible
    for (int i = 0; i < state.pending.size() && i <= int'(skip_limit); i++) begin
      ime_tb_line_write write = state.pending[i];
      line_t merged = plain;
      iv = current_iv(line);
      if (iv.minor == 7'(MinorMax)) break;
      iv.minor = iv.minor + 1;
      for (int b = 0; b < 64; b++) if (write.mask[b]) merged[8*b+:8] = write.data[8*b+:8];
      if (line_matches(merged, iv, data, user)) begin
        ime_tb_version version;
        for (int k = 0; k < i; k++) state.pending[k].refused = 1'b1;
        for (int k = 0; k <= i; k++) void'(state.pending.pop_front());
        void'(iv_check(iv, merged, "write"));
        if (reenc.exists(block) && reenc[block].moved[line[5:0]]) begin
          reenc[block].new_minor[line[5:0]] = iv.minor;
        end else begin
          ctr[block].minor[line[5:0]] = iv.minor;
        end
        dirty[block] = 1'b1;
        write.matched = 1'b1;
        version = add_version(line, merged, iv, write, 1'b0);
        writes_matched++;
        return version;
      end
    end

    diagnose_write(line, data, user);
    return null;
  endfunction

  // Name what an unexpected line write is, an IV repeat above all
  function void diagnose_write(line_idx_t line, line_t data, tag_t user);
    ime_tb_line_state state = line_state(line);
    ime_pkg::iv_t expected = current_iv(line);
    ime_pkg::iv_t trial;
    line_t plain;
    tag_t tag;
    expected.minor = expected.minor + 1;
    crypto.decrypt_line(data, expected, plain, tag);
    if (tag == user) begin
      tb_error($sformatf(
               "memory write of line %h under the expected counter %h/%0d carries data no pending write explains",
               line,
               expected.major,
               expected.minor
               ));
      return;
    end
    trial = expected;
    for (int major_step = -1; major_step <= 1; major_step++) begin
      trial.major = expected.major + major_step;
      for (int minor = 0; minor <= MinorMax; minor++) begin
        trial.minor = 7'(minor);
        crypto.decrypt_line(data, trial, plain, tag);
        if (tag == user) begin
          report_counter(line, trial, expected, iv_used.exists(trial
                         ) || trial == state.versions[0].iv);
          return;
        end
      end
    end
    tb_error($sformatf(
             "memory write of line %h matches no counter near %h/%0d (%0d pending)",
             line,
             expected.major,
             expected.minor,
             state.pending.size()
             ));
  endfunction

  function void report_counter(line_idx_t line, ime_pkg::iv_t found, ime_pkg::iv_t expected,
                               bit repeated);
    if (repeated) begin
      if (iv_repeats == 0) first_repeat = found;
      iv_repeats++;
      tb_error($sformatf(
               "IV repeats under the data key: line %h written under %h/%0d again",
               line,
               found.major,
               found.minor
               ));
    end else begin
      tb_error($sformatf(
               "memory write of line %h under %h/%0d, expected %h/%0d",
               line,
               found.major,
               found.minor,
               expected.major,
               expected.minor
               ));
    end
  endfunction

  function void on_mem_data_durable(ime_tb_version version);
    version.durable = 1'b1;
    if (version.source != null && !version.reencrypted) version.source.durable = 1'b1;
  endfunction

  // Power loss or reset: writes without a memory B are gone
  function void on_reset();
    overflow_refused.delete();
    foreach (lines[line]) begin
      ime_tb_line_state state = lines[line];
      block_idx_t block = block_idx_t'(line >> 6);
      ime_pkg::iv_t iv;
      state.pending.delete();
      while (state.versions.size() > 1 && !state.versions[$].durable) begin
        void'(state.versions.pop_back());
      end
      iv = state.versions[$].iv;
      if (reenc.exists(block) && iv.major == reenc[block].new_major) begin
        reenc[block].new_minor[line[5:0]] = iv.minor;
      end else if (covers_line(line)) begin
        if (reenc.exists(block)) reenc[block].moved[line[5:0]] = 1'b0;
        ctr[block].minor[line[5:0]] = iv.minor;
      end
      dirty[block] = 1'b1;
    end
  endfunction

  // A page in progress completes in a drain, and a page not started stays as it was
  function void check_reenc_settled();
    foreach (reenc[block]) begin
      tb_error($sformatf(
               "page %h partly re-encrypted, %0d of 64 lines moved",
               block,
               $countones(
                   reenc[block].moved
               )
               ));
    end
  endfunction

  // Tree folded over the current counters
  function logic [63:0] fold();
    logic [63:0] current[$];
    bit parents[logic [63:0]];
    foreach (dirty[block]) current.push_back(64'(block));
    dirty.delete();
    for (int unsigned level = 1; level <= TreeLevels; level++) begin
      parents.delete();
      foreach (current[i]) begin
        logic [63:0] child = current[i];
        logic [63:0] key = ime_tb_image::node_key(level, child >> 3);
        ime_pkg::tree_node_t node;
        line_t content;
        if (!nodes.exists(key)) begin
          tb_error($sformatf("model has no level-%0d node %h", level, child >> 3));
          continue;
        end
        node = ime_pkg::tree_node_t'(nodes[key]);
        if (level == 1) content = line_t'(ctr[block_idx_t'(child)]);
        else content = nodes[ime_tb_image::node_key(level-1, child)];
        node[child[2:0]] = crypto.entry(level - 1, child, content);
        nodes[key] = line_t'(node);
        parents[child>>3] = 1'b1;
      end
      current.delete();
      foreach (parents[index]) current.push_back(index);
    end
    root = crypto.entry(TreeLevels, 0, nodes[ime_tb_image::node_key(TreeLevels, 0)]);
    return root;
  endfunction

  // Every line the test touched holds its newest plaintext under its counter
  function void check_memory_lines(ime_tb_mem_store store);
    int unsigned checked = 0;
    foreach (lines[line]) begin
      ime_tb_line_state state = lines[line];
      ime_tb_version version = state.versions[$];
      line_t cipher;
      tag_t tag;
      line_t value;
      tag_t user;
      if (!covers_line(line)) continue;
      crypto.encrypt_line(version.plain, version.iv, cipher, tag);
      void'(store.read(mem_line_t'(line), value, user));
      if (value != cipher || user != tag) begin
        tb_error($sformatf(
                 "memory line %h is not its newest plaintext under %h/%0d",
                 line,
                 version.iv.major,
                 version.iv.minor
                 ));
      end
      if (state.pending.size() != 0) begin
        tb_error(
            $sformatf(
            "line %h still has %0d writes that never reached memory", line, state.pending.size()));
      end
      checked++;
    end
    tb_debug($sformatf("%0d memory lines checked", checked));
  endfunction

  // Stored counter blocks lag by less than N updates, or not at all when exact is set
  function void check_memory_counters(ime_tb_mem_store store, bit exact);
    foreach (ctr[block]) begin
      line_t value;
      tag_t user;
      ime_pkg::ctr_block_t stored;
      int unsigned lag = 0;
      void'(store.read(
          mem_line_t'(ime_tb_image::meta_addr(meta_base, 0, 64'(block)) >> 6), value, user
      ));
      stored = ime_pkg::ctr_block_t'(value);
      if (stored.zero != '0 || stored.major != ctr[block].major) begin
        tb_error($sformatf(
                 "counter block %h in memory has major %h, model %h",
                 block,
                 stored.major,
                 ctr[block].major
                 ));
        continue;
      end
      for (int off = 0; off < 64; off++) begin
        if (stored.minor[off] > ctr[block].minor[off]) begin
          tb_error($sformatf(
                   "counter block %h minor %0d in memory is ahead of the model", block, off));
        end else begin
          lag += ctr[block].minor[off] - stored.minor[off];
        end
      end
      if (exact ? lag != 0 : lag >= stop_loss) begin
        tb_error($sformatf(
                 "counter block %h in memory lags by %0d updates (N = %0d)", block, lag, stop_loss
                 ));
      end
    end
  endfunction

  // Every node of the model's tree as memory holds it, after a shutdown or a format
  function void check_memory_nodes(ime_tb_mem_store store);
    foreach (nodes[key]) begin
      line_t value;
      tag_t  user;
      void'(store.read(
          mem_line_t'(ime_tb_image::meta_addr(
              meta_base, int'(key[63:56]), {8'h0, key[55:0]}
          ) >> 6),
          value,
          user
      ));
      if (value != nodes[key]) begin
        tb_error($sformatf(
                 "level-%0d node %h in memory differs from the model", key[63:56], key[55:0]));
      end
    end
  endfunction
endclass
