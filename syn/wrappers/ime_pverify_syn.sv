// Synthesis top for ime_pverify in either shipped build

module ime_pverify_syn
  import ime_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam ime_cfg_t Cfg = Small ? CfgSmall : CfgLarge,
    localparam int unsigned Levels = Cfg.tree_levels + 1,
    localparam int unsigned EndPorts = Cfg.tree_levels + 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic        [  Levels-1:0]               check_valid_i,
    input  check_rec_t  [  Levels-1:0]               check_i,
    input  logic        [  Levels-1:0]               check_bad_i,
    input  logic        [  Levels-1:0]               expect_valid_i,
    input  expect_rec_t [  Levels-1:0]               expect_i,
    input  logic        [  Levels-1:0]               due_valid_i,
    input  logic        [  Levels-1:0][SeqWidth-1:0] due_seq_i,
    input  logic        [EndPorts-1:0]               end_valid_i,
    input  end_rec_t    [EndPorts-1:0]               end_i,
    output logic                                     release_valid_o,
    output release_t                                 release_o,
    output logic        [SeqWidth-1:0]               head_seq_o,
    output logic                                     fail_o,
    output logic                                     fault_valid_o,
    output fault_t                                   fault_o,
    output logic                                     fault_pending_o,
    output logic                                     lock_o
);

  ime_pverify #(
      .Cfg(Cfg)
  ) u_pverify (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_valid_i  (check_valid_i),
      .check_i        (check_i),
      .check_bad_i    (check_bad_i),
      .expect_valid_i (expect_valid_i),
      .expect_i       (expect_i),
      .due_valid_i    (due_valid_i),
      .due_seq_i      (due_seq_i),
      .end_valid_i    (end_valid_i),
      .end_i          (end_i),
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
