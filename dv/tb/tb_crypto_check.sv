// Check of the reference model's crypto against the Python reference

module tb_crypto_check;
  import ime_tb_base_pkg::*;
  import ime_tb_pkg::*;

  localparam int unsigned MaxCases = 256;
  localparam int unsigned MaxEntries = 4096;

  string dir;
  string phase;
  int unsigned count = 64;
  int unsigned passed;
  int unsigned failed;

  function automatic void compare(string what, int unsigned index, logic [639:0] got,
                                  logic [639:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s case %0d: got %h", what, index, got);
        $display("     %s case %0d: expected %h", what, index, expected);
      end
    end
  endfunction

  function automatic logic [255:0] doc_key(int unsigned first);
    logic [255:0] key;
    for (int i = 0; i < 32; i++) key[255-8*i-:8] = 8'(first + i);
    return key;
  endfunction

  // AES-256 single blocks
  logic [255:0] aes_key[MaxCases];
  logic [127:0] aes_block[MaxCases];
  logic [127:0] aes_cipher[MaxCases];

  task automatic check_aes();
    $readmemh({dir, "/aes_key.hex"}, aes_key, 0, count - 1);
    $readmemh({dir, "/aes_block.hex"}, aes_block, 0, count - 1);
    $readmemh({dir, "/aes_cipher.hex"}, aes_cipher, 0, count - 1);
    for (int unsigned i = 0; i < count; i++) begin
      ime_tb_aes aes = new(aes_key[i]);
      compare("aes", i, 640'(aes.encrypt(aes_block[i])), 640'(aes_cipher[i]));
    end
  endtask

  // GCM line format
  logic [255:0] gcm_key[MaxCases];
  logic [39:0] gcm_line[MaxCases];
  logic [48:0] gcm_major[MaxCases];
  logic [6:0] gcm_minor[MaxCases];
  logic [511:0] gcm_plaintext[MaxCases];
  logic [95:0] gcm_iv[MaxCases];
  logic [127:0] gcm_mask[MaxCases];
  logic [127:0] gcm_pad1[MaxCases];
  logic [127:0] gcm_pad2[MaxCases];
  logic [127:0] gcm_pad3[MaxCases];
  logic [127:0] gcm_pad4[MaxCases];
  logic [511:0] gcm_ciphertext[MaxCases];
  logic [127:0] gcm_ghash[MaxCases];
  logic [127:0] gcm_fulltag[MaxCases];
  logic [63:0] gcm_user[MaxCases];

  task automatic check_gcm();
    $readmemh({dir, "/gcm_key.hex"}, gcm_key, 0, count - 1);
    $readmemh({dir, "/gcm_line.hex"}, gcm_line, 0, count - 1);
    $readmemh({dir, "/gcm_major.hex"}, gcm_major, 0, count - 1);
    $readmemh({dir, "/gcm_minor.hex"}, gcm_minor, 0, count - 1);
    $readmemh({dir, "/gcm_plaintext.hex"}, gcm_plaintext, 0, count - 1);
    $readmemh({dir, "/gcm_iv.hex"}, gcm_iv, 0, count - 1);
    $readmemh({dir, "/gcm_mask.hex"}, gcm_mask, 0, count - 1);
    $readmemh({dir, "/gcm_pad1.hex"}, gcm_pad1, 0, count - 1);
    $readmemh({dir, "/gcm_pad2.hex"}, gcm_pad2, 0, count - 1);
    $readmemh({dir, "/gcm_pad3.hex"}, gcm_pad3, 0, count - 1);
    $readmemh({dir, "/gcm_pad4.hex"}, gcm_pad4, 0, count - 1);
    $readmemh({dir, "/gcm_ciphertext.hex"}, gcm_ciphertext, 0, count - 1);
    $readmemh({dir, "/gcm_ghash.hex"}, gcm_ghash, 0, count - 1);
    $readmemh({dir, "/gcm_fulltag.hex"}, gcm_fulltag, 0, count - 1);
    $readmemh({dir, "/gcm_user.hex"}, gcm_user, 0, count - 1);
    for (int unsigned i = 0; i < count; i++) begin
      ime_tb_crypto crypto = new(gcm_key[i], '0);
      ime_pkg::iv_t iv = '{line: gcm_line[i], major: gcm_major[i], minor: gcm_minor[i]};
      line_t cipher;
      line_t plain;
      tag_t user;
      tag_t check_user;
      logic [3:0][127:0] blocks;
      compare("gcm iv", i, 640'(iv), 640'(gcm_iv[i]));
      compare("gcm mask", i, 640'(crypto.data_aes.encrypt(ime_tb_crypto::counter_block(iv, 1))),
              640'(gcm_mask[i]));
      compare("gcm pad1", i, 640'(crypto.data_aes.encrypt(ime_tb_crypto::counter_block(iv, 2))),
              640'(gcm_pad1[i]));
      compare("gcm pad2", i, 640'(crypto.data_aes.encrypt(ime_tb_crypto::counter_block(iv, 3))),
              640'(gcm_pad2[i]));
      compare("gcm pad3", i, 640'(crypto.data_aes.encrypt(ime_tb_crypto::counter_block(iv, 4))),
              640'(gcm_pad3[i]));
      compare("gcm pad4", i, 640'(crypto.data_aes.encrypt(ime_tb_crypto::counter_block(iv, 5))),
              640'(gcm_pad4[i]));
      crypto.encrypt_line(gcm_plaintext[i], iv, cipher, user);
      compare("gcm ciphertext", i, 640'(cipher), 640'(gcm_ciphertext[i]));
      compare("gcm user", i, 640'(user), 640'(gcm_user[i]));
      for (int b = 0; b < 4; b++) blocks[b] = ime_pkg::line_block(gcm_ciphertext[i], b);
      compare("gcm ghash", i, 640'(crypto.ghash(blocks)), 640'(gcm_ghash[i]));
      compare("gcm fulltag", i, 640'(crypto.ghash(blocks) ^ crypto.data_aes.encrypt(
              ime_tb_crypto::counter_block(iv, 1))), 640'(gcm_fulltag[i]));
      crypto.decrypt_line(gcm_ciphertext[i], iv, plain, check_user);
      compare("gcm decrypt", i, 640'(plain), 640'(gcm_plaintext[i]));
      compare("gcm decrypt tag", i, 640'(check_user), 640'(gcm_user[i]));
    end
  endtask

  // CMAC node entries
  logic [255:0] cmac_key[MaxCases];
  logic [7:0] cmac_level[MaxCases];
  logic [63:0] cmac_index[MaxCases];
  logic [511:0] cmac_child[MaxCases];
  logic [127:0] cmac_header[MaxCases];
  logic [127:0] cmac_mac[MaxCases];
  logic [63:0] cmac_entry[MaxCases];

  task automatic check_cmac();
    $readmemh({dir, "/cmac_key.hex"}, cmac_key, 0, count - 1);
    $readmemh({dir, "/cmac_level.hex"}, cmac_level, 0, count - 1);
    $readmemh({dir, "/cmac_index.hex"}, cmac_index, 0, count - 1);
    $readmemh({dir, "/cmac_child.hex"}, cmac_child, 0, count - 1);
    $readmemh({dir, "/cmac_header.hex"}, cmac_header, 0, count - 1);
    $readmemh({dir, "/cmac_mac.hex"}, cmac_mac, 0, count - 1);
    $readmemh({dir, "/cmac_entry.hex"}, cmac_entry, 0, count - 1);
    for (int unsigned i = 0; i < count; i++) begin
      ime_tb_crypto crypto = new('0, cmac_key[i]);
      ime_pkg::cmac_header_t header = '{level: cmac_level[i], zero: '0, index: cmac_index[i]};
      compare("cmac header", i, 640'(header), 640'(cmac_header[i]));
      compare("cmac mac", i, 640'(crypto.cmac_child(cmac_level[i], cmac_index[i], cmac_child[i])),
              640'(cmac_mac[i]));
      compare("cmac entry", i, 640'(crypto.entry(cmac_level[i], cmac_index[i], cmac_child[i])),
              640'(cmac_entry[i]));
    end
  endtask

  // Subkeys and the powers of H
  logic [255:0] power_key[1];
  logic [127:0] power_h[1];
  logic [127:0] power_h2[1];
  logic [127:0] power_h3[1];
  logic [127:0] power_h4[1];
  logic [127:0] power_h5[1];
  logic [127:0] power_lh[1];
  logic [255:0] subkey_key[1];
  logic [127:0] subkey_h[1];
  logic [127:0] subkey_k1[1];

  task automatic check_keys();
    $readmemh({dir, "/subkeys_key.hex"}, subkey_key);
    $readmemh({dir, "/subkeys_h.hex"}, subkey_h);
    $readmemh({dir, "/subkeys_k1.hex"}, subkey_k1);
    begin
      ime_tb_crypto crypto = new(subkey_key[0], subkey_key[0]);
      compare("subkeys h", 0, 640'(crypto.h), 640'(subkey_h[0]));
      compare("subkeys k1", 0, 640'(crypto.k1), 640'(subkey_k1[0]));
    end
    $readmemh({dir, "/powers_key.hex"}, power_key);
    $readmemh({dir, "/powers_h.hex"}, power_h);
    $readmemh({dir, "/powers_h2.hex"}, power_h2);
    $readmemh({dir, "/powers_h3.hex"}, power_h3);
    $readmemh({dir, "/powers_h4.hex"}, power_h4);
    $readmemh({dir, "/powers_h5.hex"}, power_h5);
    $readmemh({dir, "/powers_lh.hex"}, power_lh);
    begin
      ime_tb_crypto crypto = new(power_key[0], '0);
      logic [127:0] h2 = ime_tb_gf_mul(crypto.h, crypto.h);
      logic [127:0] h3 = ime_tb_gf_mul(h2, crypto.h);
      logic [127:0] h4 = ime_tb_gf_mul(h3, crypto.h);
      logic [127:0] h5 = ime_tb_gf_mul(h4, crypto.h);
      compare("powers h", 0, 640'(crypto.h), 640'(power_h[0]));
      compare("powers h2", 0, 640'(h2), 640'(power_h2[0]));
      compare("powers h3", 0, 640'(h3), 640'(power_h3[0]));
      compare("powers h4", 0, 640'(h4), 640'(power_h4[0]));
      compare("powers h5", 0, 640'(h5), 640'(power_h5[0]));
      compare("powers lh", 0, 640'(ime_tb_gf_mul(ime_tb_crypto::LengthBlock, crypto.h)),
              640'(power_lh[0]));
    end
  endtask

  // Images whose entries the reference recomputes, for both builds' tree heights: a sparse
  // one over the largest region and a formatted 64 KiB one
  function automatic void build_images(ref ime_tb_image images[$], input ime_tb_crypto crypto);
    ime_tb_mem_store store = new();
    int unsigned heights[2] = '{ime_pkg::CfgLarge.tree_levels, ime_pkg::CfgSmall.tree_levels};
    int unsigned regions[2] = '{
        ime_pkg::CfgLarge.region_log2_max,
        ime_pkg::CfgSmall.region_log2_max
    };
    foreach (heights[b]) begin
      ime_tb_image sparse = new(crypto, regions[b], '0, 16'd3, 4, 64'h5eed + 64'(b));
      ime_tb_image formatted = new(crypto, 16, '0, 16'd1, 4, 64'h5eed);
      sparse.tree_levels = heights[b];
      formatted.tree_levels = heights[b];
      for (int i = 0; i < 12; i++) begin
        sparse.add_block(block_idx_t'(sparse.rng.below(64'd1 << (regions[b] - 12))));
      end
      sparse.add_block(block_idx_t'(0));
      sparse.add_block(block_idx_t'(9));
      sparse.build(store, 1'b0);
      formatted.zero_plain = 1'b1;
      for (int i = 0; i < 16; i++) formatted.add_formatted_block(block_idx_t'(i));
      formatted.build(store, 1'b0);
      images.push_back(sparse);
      images.push_back(formatted);
    end
  endfunction

  // Every hashed child of every image, in a fixed order
  function automatic void tree_cases(ref ime_tb_image images[$], ref logic [7:0] levels[$],
                                     ref logic [63:0] indices[$], ref line_t children[$],
                                     ref logic [63:0] entries[$]);
    foreach (images[n]) begin
      ime_tb_image image = images[n];
      foreach (image.nodes[key]) begin
        int unsigned level = int'(key[63:56]);
        logic [63:0] index = {8'h0, key[55:0]};
        ime_pkg::tree_node_t node = ime_pkg::tree_node_t'(image.nodes[key]);
        for (int j = 0; j < 8; j++) begin
          logic [63:0] child = {index[60:0], 3'(j)};
          if (child < image.level_limit(level - 1) && image.has_child(level - 1, child)) begin
            levels.push_back(8'(level - 1));
            indices.push_back(child);
            children.push_back(image.child_content(level - 1, child));
            entries.push_back(node[j]);
          end
        end
      end
      levels.push_back(8'(image.tree_levels));
      indices.push_back(0);
      children.push_back(image.nodes[ime_tb_image::node_key(image.tree_levels, 0)]);
      entries.push_back(image.root);
    end
  endfunction

  logic [63:0] tree_entry[MaxEntries];

  initial begin
    ime_tb_crypto crypto;
    ime_tb_image images[$];
    logic [7:0] levels[$];
    logic [63:0] indices[$];
    line_t children[$];
    logic [63:0] entries[$];

    crypto = new(doc_key(0), doc_key(32));
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("phase=%s", phase)) phase = "check";
    void'($value$plusargs("count=%d", count));
    if (count > MaxCases) count = MaxCases;
    build_images(images, crypto);
    tree_cases(images, levels, indices, children, entries);

    if (phase == "dump") begin
      int file;
      file = $fopen({dir, "/tree_cases.txt"}, "w");
      foreach (levels[i]) begin
        $fdisplay(file, "%h %h %h %h", crypto.tree_key, levels[i], indices[i], children[i]);
      end
      $fclose(file);
      $display("%0d tree cases written", levels.size());
    end else begin
      check_aes();
      check_gcm();
      check_cmac();
      check_keys();
      $readmemh({dir, "/tree_entry.hex"}, tree_entry, 0, entries.size() - 1);
      foreach (entries[i]) compare("tree entry", i, 640'(entries[i]), 640'(tree_entry[i]));

      // Formatted 64 KiB region of the interface specification's worked example
      compare("formatted root, large", 0, 640'(images[1].root), 640'(64'hb5a4_ec1d_ac68_7cfe));
      compare("formatted root, small", 0, 640'(images[3].root), 640'(64'h9e7c_9fdd_7159_9be4));

      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "crypto check failed");
    end
    $finish;
  end
endmodule
