// Top-level bench classes

package ime_tb_pkg;
  import ime_tb_base_pkg::*;

  `include "ime_tb_crypto.svh"
  `include "ime_tb_store.svh"
  `include "ime_tb_image.svh"
  `include "ime_tb_txn.svh"
  `include "ime_tb_model.svh"
  `include "ime_tb_host.svh"
  `include "ime_tb_mem.svh"
  `include "ime_tb_ctl.svh"
  `include "ime_tb_env.svh"
  `include "ime_tb_tests.svh"
endpackage
