// States shared by the tree level and its parts

package ime_tree_lvl_pkg;

  typedef enum logic [1:0] {
    BufFetch  = 2'd0,
    BufLoaded = 2'd1,
    BufReady  = 2'd2
  } buf_state_e;

  typedef enum logic [2:0] {
    ChainWait    = 3'd0,
    ChainHashing = 3'd1,
    ChainHashed  = 3'd2,
    ChainEnd     = 3'd3,
    ChainForward = 3'd4
  } chain_state_e;

  typedef enum logic [2:0] {
    OpNone   = 3'd0,
    OpPop    = 3'd1,
    OpCheck  = 3'd2,
    OpSubmit = 3'd3,
    OpFlush  = 3'd4,
    OpIntake = 3'd5
  } op_e;

  typedef enum logic [2:0] {
    FinNone      = 3'd0,
    FinExpect    = 3'd1,
    FinCopy      = 3'd2,
    FinSubmit    = 3'd3,
    FinWriteBack = 3'd4,
    FinPop       = 3'd5,
    FinCheck     = 3'd6
  } finish_e;

  // Widest one-hot search the level needs (chain queue, node table, buffer)
  localparam int unsigned PickWidth = 32;

  typedef logic [PickWidth-1:0] pick_t;

  // Lowest set bit as a one-hot vector. Each bit ORs the bits below it as one reduction,
  // so the search is a tree and not a chain of muxes.
  function automatic pick_t first_one(pick_t bits);
    pick_t below;
    for (int unsigned i = 0; i < PickWidth; i++) below[i] = |(bits & ((pick_t'(1) << i) - 1));
    return bits & ~below;
  endfunction

  // Index of a one-hot vector, one OR reduction a bit
  function automatic logic [4:0] onehot_index(pick_t onehot);
    logic [4:0] index;
    for (int unsigned b = 0; b < 5; b++) begin
      pick_t mask;
      for (int unsigned i = 0; i < PickWidth; i++) mask[i] = 1'((i >> b) & 1);
      index[b] = |(onehot & mask);
    end
    return index;
  endfunction

endpackage
