// ime_pverify at the formal size with every record from the levels, level 0 and ime_root free
// within the record protocol

module fv_release_checked
  import ime_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned Levels = Cfg.tree_levels + 1,
    localparam int unsigned EndPorts = Cfg.tree_levels + 2,
    localparam int unsigned Window = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs),
    localparam int unsigned Offset = $clog2(Window)
) (
    input logic                                     clk_i,
    input logic        [  Levels-1:0]               check_valid_i,
    input logic        [  Levels-1:0][  Offset-1:0] check_offset_i,
    input logic        [  Levels-1:0]               check_hash_i,
    input logic        [  Levels-1:0]               check_bad_i,
    input logic        [  Levels-1:0]               expect_valid_i,
    input logic        [  Levels-1:0][  Offset-1:0] expect_offset_i,
    input logic        [  Levels-1:0]               expect_entry_i,
    input logic        [  Levels-1:0]               due_valid_i,
    input logic        [  Levels-1:0][  Offset-1:0] due_offset_i,
    input logic        [EndPorts-1:0]               end_valid_i,
    input logic        [EndPorts-1:0][  Offset-1:0] end_offset_i,
    input logic        [EndPorts-1:0]               end_trusted_i
);

  // Every record names a live chain, so its seq is the head's plus an offset inside the
  // window. Values enter only through equality, so one free bit per value shows every outcome
  // of every compare. Indices only reach the fault record and levels are those of the port.
  logic        [  Levels-1:0][SeqWidth-1:0] due_seq_i;
  check_rec_t  [  Levels-1:0]               check_i;
  expect_rec_t [  Levels-1:0]               expect_i;
  end_rec_t    [EndPorts-1:0]               end_i;
  logic        [SeqWidth-1:0]               head_seq;

  always_comb begin
    for (int unsigned e = 0; e < EndPorts; e++) begin
      end_i[e]         = '0;
      end_i[e].seq     = head_seq + SeqWidth'(end_offset_i[e]);
      end_i[e].level   = LevelWidth'(e);
      end_i[e].trusted = end_trusted_i[e];
    end
    for (int unsigned j = 0; j < Levels; j++) begin
      due_seq_i[j]      = head_seq + SeqWidth'(due_offset_i[j]);
      check_i[j]        = '0;
      check_i[j].seq    = head_seq + SeqWidth'(check_offset_i[j]);
      check_i[j].level  = LevelWidth'(j);
      check_i[j].hash   = EntryWidth'(check_hash_i[j]);
      expect_i[j]       = '0;
      expect_i[j].seq   = head_seq + SeqWidth'(expect_offset_i[j]);
      expect_i[j].level = LevelWidth'(j);
      expect_i[j].entry = EntryWidth'(expect_entry_i[j]);
    end
  end

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic                release_valid;
  release_t            release_msg;
  logic                fail;
  logic                fault_valid;
  fault_t              fault;
  logic                lock;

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
      .release_valid_o(release_valid),
      .release_o      (release_msg),
      .head_seq_o     (head_seq),
      .fail_o         (fail),
      .fault_valid_o  (fault_valid),
      .fault_o        (fault),
      .fault_pending_o(),
      .lock_o         (lock)
  );

endmodule
