// Every tree level of one build and ime_pverify, for lint and elaboration (Build 0 formal,
// 1 small, 2 large)

module ime_tree_lint
  import ime_pkg::*;
#(
    parameter int unsigned Build = 1,
    localparam ime_cfg_t Cfg = (Build == 2) ? CfgLarge : ((Build == 1) ? CfgSmall : CfgFormal),
    localparam int unsigned H = Cfg.tree_levels,
    localparam int unsigned PinCountWidth = $clog2(Cfg.upd_credits + 1),
    localparam int unsigned ProbeWidth = Cfg.region_log2_max - 15
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            chain_valid_i,
    input  chain_msg_t                      chain_i,
    input  logic        [PinCountWidth-1:0] chain_pins_i,
    output logic                            chain_ready_o,
    output logic                            root_valid_o,
    output chain_msg_t                      root_o,
    input  logic                            root_ready_i,
    output logic        [            H-1:0] meta_valid_o,
    output meta_req_t   [            H-1:0] meta_req_o,
    input  logic        [            H-1:0] meta_ready_i,
    input  logic        [            H-1:0] meta_rsp_valid_i,
    input  meta_rsp_t   [            H-1:0] meta_rsp_i,
    output logic        [            H-1:0] hash_valid_o,
    output aes_req_t    [            H-1:0] hash_req_o,
    input  logic        [            H-1:0] hash_ready_i,
    input  logic        [            H-1:0] hash_rsp_valid_i,
    input  aes_rsp_t    [            H-1:0] hash_rsp_i,
    input  logic                            counter_check_valid_i,
    input  check_rec_t                      counter_check_i,
    input  logic                            counter_check_bad_i,
    input  logic                            counter_end_valid_i,
    input  end_rec_t                        counter_end_i,
    input  logic                            root_expect_valid_i,
    input  expect_rec_t                     root_expect_i,
    input  logic                            root_due_valid_i,
    input  logic        [     SeqWidth-1:0] root_due_seq_i,
    input  logic                            root_end_valid_i,
    input  end_rec_t                        root_end_i,
    input  logic                            probe_valid_i,
    input  logic        [   ProbeWidth-1:0] probe_node_i,
    output logic                            probe_ready_o,
    output logic                            probe_valid_o,
    output logic                            probe_on_chip_o,
    input  logic                            flush_i,
    input  logic                            flush_stop_i,
    output logic        [            H-1:0] flush_busy_o,
    output logic        [            H-1:0] idle_o,
    output logic        [            H-1:0] level_fault_valid_o,
    output fault_t      [            H-1:0] level_fault_o,
    output logic                            release_valid_o,
    output release_t                        release_o,
    output logic        [     SeqWidth-1:0] head_seq_o,
    output logic                            fail_o,
    output logic                            fault_valid_o,
    output fault_t                          fault_o,
    output logic                            fault_pending_o,
    output logic                            lock_o
);

  logic        [  H:0]               link_valid;
  chain_msg_t  [  H:0]               link;
  logic        [  H:0]               link_ready;
  logic        [  H:0]               check_valid;
  check_rec_t  [  H:0]               check;
  logic        [  H:0]               check_bad;
  logic        [  H:0]               expect_valid;
  expect_rec_t [  H:0]               expect_rec;
  logic        [  H:0]               due_valid;
  logic        [  H:0][SeqWidth-1:0] due_seq;
  logic        [H+1:0]               end_valid;
  end_rec_t    [H+1:0]               end_rec;
  logic        [H-1:0]               level_probe_ready;
  logic        [H-1:0]               level_probe_valid;
  logic        [H-1:0]               level_probe_on_chip;
  logic        [H-1:0]               unused_probe;

  assign link_valid[0]   = chain_valid_i;
  assign link[0]         = chain_i;
  assign chain_ready_o   = link_ready[0];
  assign root_valid_o    = link_valid[H];
  assign root_o          = link[H];
  assign link_ready[H]   = root_ready_i;
  assign check_valid[0]  = counter_check_valid_i;
  assign check[0]        = counter_check_i;
  assign check_bad[0]    = counter_check_bad_i;
  assign end_valid[0]    = counter_end_valid_i;
  assign end_rec[0]      = counter_end_i;
  assign expect_valid[H] = root_expect_valid_i;
  assign expect_rec[H]   = root_expect_i;
  assign due_valid[H]    = root_due_valid_i;
  assign due_seq[H]      = root_due_seq_i;
  assign end_valid[H+1]  = root_end_valid_i;
  assign end_rec[H+1]    = root_end_i;
  assign probe_ready_o   = level_probe_ready[0];
  assign probe_valid_o   = level_probe_valid[0];
  assign probe_on_chip_o = level_probe_on_chip[0];

  for (genvar k = 1; k <= H; k++) begin : g_level
    localparam int unsigned NodeBits = Cfg.region_log2_max - 12 - 3 * k;
    localparam int unsigned NodeWidth = (NodeBits > 0) ? NodeBits : 1;

    ime_tree_lvl #(
        .Cfg  (Cfg),
        .Level(k)
    ) u_level (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .chain_valid_i   (link_valid[k-1]),
        .chain_i         (link[k-1]),
        .chain_pins_i    ((k == 1) ? chain_pins_i : '0),
        .chain_ready_o   (link_ready[k-1]),
        .chain_valid_o   (link_valid[k]),
        .chain_o         (link[k]),
        .chain_ready_i   (link_ready[k]),
        .meta_valid_o    (meta_valid_o[k-1]),
        .meta_req_o      (meta_req_o[k-1]),
        .meta_ready_i    (meta_ready_i[k-1]),
        .meta_rsp_valid_i(meta_rsp_valid_i[k-1]),
        .meta_rsp_i      (meta_rsp_i[k-1]),
        .hash_valid_o    (hash_valid_o[k-1]),
        .hash_req_o      (hash_req_o[k-1]),
        .hash_ready_i    (hash_ready_i[k-1]),
        .hash_rsp_valid_i(hash_rsp_valid_i[k-1]),
        .hash_rsp_i      (hash_rsp_i[k-1]),
        .due_valid_o     (due_valid[k-1]),
        .due_seq_o       (due_seq[k-1]),
        .check_valid_o   (check_valid[k]),
        .check_o         (check[k]),
        .check_bad_o     (check_bad[k]),
        .expect_valid_o  (expect_valid[k-1]),
        .expect_o        (expect_rec[k-1]),
        .end_valid_o     (end_valid[k]),
        .end_o           (end_rec[k]),
        .release_valid_i (release_valid_o),
        .release_i       (release_o),
        .probe_valid_i   ((k == 1) ? probe_valid_i : 1'b0),
        .probe_node_i    (NodeWidth'(probe_node_i)),
        .probe_ready_o   (level_probe_ready[k-1]),
        .probe_valid_o   (level_probe_valid[k-1]),
        .probe_on_chip_o (level_probe_on_chip[k-1]),
        .flush_i         (flush_i),
        .flush_stop_i    (flush_stop_i),
        .flush_busy_o    (flush_busy_o[k-1]),
        .idle_o          (idle_o[k-1]),
        .fault_valid_o   (level_fault_valid_o[k-1]),
        .fault_o         (level_fault_o[k-1])
    );

    assign unused_probe[k-1] = (k == 1) ? 1'b0 :
        level_probe_ready[k-1] ^ level_probe_valid[k-1] ^ level_probe_on_chip[k-1];
  end

  ime_pverify #(
      .Cfg(Cfg)
  ) u_pverify (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_valid_i  (check_valid),
      .check_i        (check),
      .check_bad_i    (check_bad),
      .expect_valid_i (expect_valid),
      .expect_i       (expect_rec),
      .due_valid_i    (due_valid),
      .due_seq_i      (due_seq),
      .end_valid_i    (end_valid),
      .end_i          (end_rec),
      .release_valid_o(release_valid_o),
      .release_o      (release_o),
      .head_seq_o     (head_seq_o),
      .fail_o         (fail_o),
      .fault_valid_o  (fault_valid_o),
      .fault_o        (fault_o),
      .fault_pending_o(fault_pending_o),
      .lock_o         (lock_o)
  );

endmodule
