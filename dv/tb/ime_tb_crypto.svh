// AES-256, GCM and CMAC of the reference model

// AES-256 encryption with one expanded key
class ime_tb_aes;
  static logic [7:0] sbox[256];
  static bit tables_ready;
  logic [127:0] round_key[15];

  function new(logic [255:0] key);
    if (!tables_ready) build_sbox();
    expand(key);
  endfunction

  static function logic [7:0] rotl8(logic [7:0] x, int unsigned n);
    return 8'((x << n) | (x >> (8 - n)));
  endfunction

  // Walk the multiplicative group with generator 3 to get every inverse
  static function void build_sbox();
    logic [7:0] p = 8'h01;
    logic [7:0] q = 8'h01;
    logic [7:0] x;
    do begin
      p = p ^ 8'(p << 1) ^ (p[7] ? 8'h1b : 8'h00);
      q = q ^ 8'(q << 1);
      q = q ^ 8'(q << 2);
      q = q ^ 8'(q << 4);
      if (q[7]) q = q ^ 8'h09;
      x = q ^ rotl8(q, 1) ^ rotl8(q, 2) ^ rotl8(q, 3) ^ rotl8(q, 4);
      sbox[p] = x ^ 8'h63;
    end while (p != 8'h01);
    sbox[0] = 8'h63;
    tables_ready = 1'b1;
  endfunction

  static function logic [31:0] sub_word(logic [31:0] w);
    return {sbox[w[31:24]], sbox[w[23:16]], sbox[w[15:8]], sbox[w[7:0]]};
  endfunction

  // Key byte 0 is bits [255:248]
  function void expand(logic [255:0] key);
    logic [31:0] w[60];
    logic [31:0] temp;
    logic [7:0] rcon = 8'h01;
    for (int i = 0; i < 8; i++) w[i] = key[255-32*i-:32];
    for (int i = 8; i < 60; i++) begin
      temp = w[i-1];
      if (i % 8 == 0) begin
        temp = sub_word({temp[23:0], temp[31:24]}) ^ {rcon, 24'h0};
        rcon = 8'(rcon << 1) ^ (rcon[7] ? 8'h1b : 8'h00);
      end else if (i % 8 == 4) begin
        temp = sub_word(temp);
      end
      w[i] = w[i-8] ^ temp;
    end
    for (int r = 0; r < 15; r++) round_key[r] = {w[4*r], w[4*r+1], w[4*r+2], w[4*r+3]};
  endfunction

  static function logic [7:0] xtime(logic [7:0] x);
    return 8'(x << 1) ^ (x[7] ? 8'h1b : 8'h00);
  endfunction

  // Block byte i is bits [127-8i -: 8], column c holds bytes 4c..4c+3
  function logic [127:0] encrypt(logic [127:0] block);
    logic [7:0] s[16];
    logic [7:0] t[16];
    logic [127:0] state;
    logic [7:0] a0, a1, a2, a3;
    state = block ^ round_key[0];
    for (int round = 1; round <= 14; round++) begin
      for (int i = 0; i < 16; i++) s[i] = sbox[state[127-8*i-:8]];

      for (int c = 0; c < 4; c++) begin
        for (int r = 0; r < 4; r++) t[4*c+r] = s[4*((c+r)%4)+r];
      end

      if (round != 14) begin
        for (int c = 0; c < 4; c++) begin
          a0 = t[4*c];
          a1 = t[4*c+1];
          a2 = t[4*c+2];
          a3 = t[4*c+3];
          t[4*c] = xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3;
          t[4*c+1] = a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3;
          t[4*c+2] = a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3;
          t[4*c+3] = xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3);
        end
      end

      for (int i = 0; i < 16; i++) state[127-8*i-:8] = t[i];
      state = state ^ round_key[round];
    end
    return state;
  endfunction
endclass

// Product in GCM's GF(2^128) bit order, bit 127 of the vector is x^0
function automatic logic [127:0] ime_tb_gf_mul(logic [127:0] x, logic [127:0] y);
  logic [127:0] z = '0;
  logic [127:0] v = y;
  for (int i = 0; i < 128; i++) begin
    if (x[127-i]) z = z ^ v;
    if (v[0]) v = (v >> 1) ^ {8'he1, 120'h0};
    else v = v >> 1;
  end
  return z;
endfunction

// Both keys of one engine and what derives from them
class ime_tb_crypto;
  localparam logic [127:0] LengthBlock = 128'h0000_0000_0000_0000_0000_0000_0000_0200;

  ime_tb_aes data_aes;
  ime_tb_aes tree_aes;
  logic [255:0] data_key;
  logic [255:0] tree_key;
  logic [127:0] h;
  logic [127:0] k1;

  function new(logic [255:0] data_key_in, logic [255:0] tree_key_in);
    logic [127:0] l;
    data_key = data_key_in;
    tree_key = tree_key_in;
    data_aes = new(data_key);
    tree_aes = new(tree_key);
    h = data_aes.encrypt('0);
    l = tree_aes.encrypt('0);
    k1 = {l[126:0], 1'b0} ^ (l[127] ? 128'h87 : 128'h0);
  endfunction

  static function logic [127:0] counter_block(ime_pkg::iv_t iv, int unsigned i);
    return {iv, 32'(i)};
  endfunction

  function logic [127:0] ghash(logic [3:0][127:0] cipher);
    logic [127:0] y = '0;
    for (int b = 0; b < 4; b++) y = ime_tb_gf_mul(y ^ cipher[b], h);
    return ime_tb_gf_mul(y ^ LengthBlock, h);
  endfunction

  // GCM with a 96-bit IV and no AAD, tag truncated into user-bit order
  function void encrypt_line(input line_t plain, input ime_pkg::iv_t iv, output line_t cipher,
                             output tag_t user);
    logic [3:0][127:0] blocks;
    logic [127:0] full_tag;
    for (int b = 0; b < 4; b++) begin
      blocks[b] = ime_pkg::line_block(plain, b) ^ data_aes.encrypt(counter_block(iv, b + 2));
    end
    cipher = ime_pkg::blocks_line(blocks);
    full_tag = ghash(blocks) ^ data_aes.encrypt(counter_block(iv, 1));
    user = ime_pkg::mac_entry(full_tag);
  endfunction

  // Plaintext under an IV and the tag the ciphertext should carry
  function void decrypt_line(input line_t cipher, input ime_pkg::iv_t iv, output line_t plain,
                             output tag_t user);
    logic [3:0][127:0] blocks;
    logic [3:0][127:0] plain_blocks;
    logic [127:0] full_tag;
    for (int b = 0; b < 4; b++) begin
      blocks[b] = ime_pkg::line_block(cipher, b);
      plain_blocks[b] = blocks[b] ^ data_aes.encrypt(counter_block(iv, b + 2));
    end
    plain = ime_pkg::blocks_line(plain_blocks);
    full_tag = ghash(blocks) ^ data_aes.encrypt(counter_block(iv, 1));
    user = ime_pkg::mac_entry(full_tag);
  endfunction

  // NIST SP 800-38B over five whole blocks, so the last one takes K1
  function logic [127:0] cmac(logic [4:0][127:0] message);
    logic [127:0] chain = '0;
    for (int b = 0; b < 5; b++) begin
      logic [127:0] m = message[4-b];
      if (b == 4) m = m ^ k1;
      chain = tree_aes.encrypt(chain ^ m);
    end
    return chain;
  endfunction

  function logic [127:0] cmac_child(int unsigned level, logic [63:0] index, line_t child);
    ime_pkg::cmac_header_t header;
    logic [4:0][127:0] message;
    header = '{level: 8'(level), zero: '0, index: index};
    message[4] = header;
    for (int b = 0; b < 4; b++) message[3-b] = ime_pkg::line_block(child, b);
    return cmac(message);
  endfunction

  // Entry for a child at the given level, as its parent stores it
  function logic [63:0] entry(int unsigned level, logic [63:0] index, line_t child);
    return ime_pkg::mac_entry(cmac_child(level, index, child));
  endfunction
endclass
