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
    FinWriteBack = 3'd4
  } finish_e;

endpackage
