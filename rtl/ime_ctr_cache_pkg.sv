// Operation kinds and second-stage decisions shared by the counter cache pipeline

package ime_ctr_cache_pkg;

  typedef enum logic [1:0] {
    OpNone,
    OpRequest,
    OpFill,
    OpSweep
  } op_kind_e;

  // What the second stage decided
  typedef enum logic [2:0] {
    ActNone,
    ActRefuse,
    ActAppend,
    ActAllocate,
    ActHit,
    ActFill,
    ActFillRetry,
    ActSweep
  } action_e;

endpackage
