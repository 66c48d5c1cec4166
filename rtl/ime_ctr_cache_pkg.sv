// Operation kinds and second-stage decisions shared by the counter cache pipeline

package ime_ctr_cache_pkg;
  import ime_pkg::*;

  typedef enum logic [2:0] {
    OpNone,
    OpRequest,
    OpFill,
    OpSweep,
    OpCommit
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

  // A waiting request, and whether it holds a level-1 pin from an earlier probe
  typedef struct packed {
    line_req_t req;
    logic      pin;
  } wait_req_t;

endpackage
