// Hash stand-in and tree functions for the tree level testbench

package tb_tree_pkg;
  import ime_pkg::*;

  // The unit bench replaces CMAC with a keyed mixing function over the same 80-byte message.
  // It is not a MAC, but equal messages give equal results and a flipped bit changes the
  // result, which is all the chain protocol depends on. CMAC itself is checked in the AES
  // and top-level benches.
  localparam logic [63:0] HashKey0 = 64'h243f_6a88_85a3_08d3;
  localparam logic [63:0] HashKey1 = 64'h1319_8a2e_0370_7344;

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // A variable bound keeps Verilator from expanding the loop at every call
  int unsigned mac_words = CmacMsgWidth / 64;

  function automatic logic [BlockWidth-1:0] stand_in_mac(logic [CmacMsgWidth-1:0] msg);
    logic [63:0] a;
    logic [63:0] b;
    a = HashKey0;
    b = HashKey1;
    for (int i = 0; i < mac_words; i++) begin
      logic [63:0] word;
      word = msg[64*i+:64];
      a    = mix64(a ^ word ^ 64'(i));
      b    = mix64(b + word + {a[31:0], a[63:32]});
    end
    return {mix64(a ^ b), mix64(b ^ {a[15:0], a[63:16]})};
  endfunction

  // Entry of a child at (level, index) in its parent
  function automatic logic [EntryWidth-1:0] child_entry(int unsigned level, longint unsigned index,
                                                        tree_node_t child);
    cmac_header_t header;
    header = '{level: 8'(level), zero: '0, index: 64'(index)};
    return mac_entry(stand_in_mac({header, child}));
  endfunction

  // Counter block bookkeeping of one chain
  typedef struct {
    bit              update;
    longint unsigned block;
    bit              released;
    bit              early;
    bit              ended;
    bit              end_trusted;
    int              end_level;
    bit              credit;
    bit              miss_credit;
    bit              check_sent;
  } chain_info_t;

endpackage
