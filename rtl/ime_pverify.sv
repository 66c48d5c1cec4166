// Parallel verifier: pairs check and expect records and releases chains in seq order

// Every live chain owns a slot, its seq modulo the window. Levels announce each pair they
// will produce (due) when they take a message with child fetched, before the chain can end,
// so a chain passes once its end record is in and every due pair has compared equal. The
// head slot is released in order, one chain a cycle. A VERI chain with a trusted end may get
// an early release for its counter fill, and any mismatch locks everything at once.
module ime_pverify
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgSmall,
    // Live chains, ended or not, must stay within Window of the head
    parameter int unsigned Window = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs),
    localparam int unsigned Levels = Cfg.tree_levels + 1,
    localparam int unsigned EndPorts = Cfg.tree_levels + 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Port j carries pair level j: the check from level j, the expect and due from j+1
    input  logic        [  Levels-1:0]               check_valid_i,
    input  check_rec_t  [  Levels-1:0]               check_i,
    input  logic        [  Levels-1:0]               check_bad_i,
    input  logic        [  Levels-1:0]               expect_valid_i,
    input  expect_rec_t [  Levels-1:0]               expect_i,
    input  logic        [  Levels-1:0]               due_valid_i,
    input  logic        [  Levels-1:0][SeqWidth-1:0] due_seq_i,
    // Port k carries end records of level k, ime_root is Levels
    input  logic        [EndPorts-1:0]               end_valid_i,
    input  end_rec_t    [EndPorts-1:0]               end_i,
    output logic                                     release_valid_o,
    output release_t                                 release_o,
    output logic        [SeqWidth-1:0]               head_seq_o,
    output logic                                     fail_o,
    output logic                                     fault_valid_o,
    output fault_t                                   fault_o,
    output logic                                     lock_o
);

  localparam int unsigned WindowWidth = $clog2(Window);

  if (Window < 2 || (Window & (Window - 1)) != 0 || Window > (1 << (SeqWidth - 1))) begin : g_window_check
    $error("ime_pverify window must be a power of two of at most half the seq space");
  end

  typedef logic [WindowWidth-1:0] slot_t;
  typedef logic [SeqWidth-1:0] seq_t;

  function automatic slot_t slot_of(seq_t seq);
    return slot_t'(seq & seq_t'(Window - 1));
  endfunction

  // Records of every level
  logic [Levels-1:0][1:0]                    result_valid;
  logic [Levels-1:0][1:0][     SeqWidth-1:0] result_seq;
  logic [Levels-1:0][1:0]                    result_match;
  logic [Levels-1:0][1:0][BlockIdxWidth-1:0] result_index;

  for (genvar j = 0; j < Levels; j++) begin : g_pair
    localparam int unsigned Depth = (j == 0) ? Cfg.ctr_mshrs : Cfg.spec_entries;

    ime_pverify_pair #(
        .Depth(Depth)
    ) u_pair (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .check_valid_i (check_valid_i[j]),
        .check_i       (check_i[j]),
        .check_bad_i   (check_bad_i[j]),
        .expect_valid_i(expect_valid_i[j]),
        .expect_i      (expect_i[j]),
        .result_valid_o(result_valid[j]),
        .result_seq_o  (result_seq[j]),
        .result_match_o(result_match[j]),
        .result_index_o(result_index[j])
    );
  end

  // Due and end records take one register stage, like the pairs' inputs
  logic     [  Levels-1:0]               due_valid_q;
  logic     [  Levels-1:0][SeqWidth-1:0] due_seq_q;
  logic     [EndPorts-1:0]               end_valid_q;
  end_rec_t [EndPorts-1:0]               end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_valid_q <= '0;
      due_seq_q   <= '0;
      end_valid_q <= '0;
      end_q       <= '0;
    end else begin
      due_valid_q <= due_valid_i;
      due_seq_q   <= due_seq_i;
      end_valid_q <= end_valid_i;
      end_q       <= end_i;
    end
  end

  // Per-chain state
  logic [Window-1:0][Levels-1:0] due_q;
  logic [Window-1:0][Levels-1:0] done_q;
  logic [Window-1:0]             ended_q;
  logic [Window-1:0]             trusted_q;
  logic [Window-1:0]             early_q;
  seq_t                          head_q;
  logic                          failed_q;

  // Mismatch of this cycle, oldest seq first, then the lowest level, then port 0. Result r is
  // port r % 2 of level r / 2.
  localparam int unsigned Results = 2 * Levels;

  logic [      Results-1:0]              bad;
  logic [      Results-1:0][Results-1:0] ahead;
  logic [      Results-1:0]              oldest;
  logic                                  mismatch_valid;
  logic [   LevelWidth-1:0]              mismatch_level;
  logic [BlockIdxWidth-1:0]              mismatch_index;

  // Every pair of results is ordered at once and the winner is the one ahead of every other
  // mismatch, to avoid a chain of seq compares through all levels.
  always_comb begin
    for (int unsigned r = 0; r < Results; r++) begin
      bad[r] = result_valid[r/2][r%2] && !result_match[r/2][r%2];
    end

    ahead = '0;
    for (int unsigned r = 0; r < Results; r++) begin
      for (int unsigned q = r + 1; q < Results; q++) begin
        ahead[r][q] = seq_le(result_seq[r/2][r%2], result_seq[q/2][q%2]);
        ahead[q][r] = !ahead[r][q];
      end
    end

    for (int unsigned r = 0; r < Results; r++) begin
      oldest[r] = bad[r];
      for (int unsigned q = 0; q < Results; q++) begin
        if (q != r && bad[q] && !ahead[r][q]) oldest[r] = 1'b0;
      end
    end

    mismatch_valid = |bad;
    mismatch_level = '0;
    mismatch_index = '0;
    for (int unsigned r = 0; r < Results; r++) begin
      mismatch_level |= oldest[r] ? LevelWidth'(r / 2) : '0;
      mismatch_index |= oldest[r] ? result_index[r/2][r%2] : '0;
    end
  end

  // A mismatch locks at once, so nothing is released from the cycle it is found
  logic  [Window-1:0] passed;
  slot_t              head_slot;
  logic               stop;
  logic               head_pass;
  logic               early_found;
  slot_t              early_slot;
  seq_t               early_seq;

  assign head_slot = slot_of(head_q);
  assign stop      = failed_q || mismatch_valid;

  always_comb begin
    for (int unsigned s = 0; s < Window; s++) begin
      passed[s] = ended_q[s] && ((due_q[s] & ~done_q[s]) == '0);
    end
    head_pass   = !stop && passed[head_slot];

    // Oldest early candidate behind the head. Only a chain with a level-0 pair fetched a
    // counter block, a merged update that goes on as VERI may also end trusted.
    early_found = 1'b0;
    early_slot  = '0;
    early_seq   = '0;
    for (int i = Window - 1; i >= 1; i--) begin
      slot_t s;
      s = head_slot + slot_t'(i);
      if (passed[s] && trusted_q[s] && due_q[s][0] && !early_q[s]) begin
        early_found = 1'b1;
        early_slot  = s;
        early_seq   = head_q + seq_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q     <= '0;
      done_q    <= '0;
      ended_q   <= '0;
      trusted_q <= '0;
      early_q   <= '0;
      head_q    <= '0;
      failed_q  <= 1'b0;
    end else begin
      // A released slot is cleared for seq + Window
      if (head_pass) begin
        due_q[head_slot]     <= '0;
        done_q[head_slot]    <= '0;
        ended_q[head_slot]   <= 1'b0;
        trusted_q[head_slot] <= 1'b0;
        early_q[head_slot]   <= 1'b0;
        head_q               <= head_q + 1'b1;
      end else if (!stop && early_found) begin
        early_q[early_slot] <= 1'b1;
      end
      if (mismatch_valid) failed_q <= 1'b1;

      for (int unsigned j = 0; j < Levels; j++) begin
        if (due_valid_q[j]) due_q[slot_of(due_seq_q[j])][j] <= 1'b1;
        for (int unsigned p = 0; p < 2; p++) begin
          if (result_valid[j][p] && result_match[j][p]) begin
            done_q[slot_of(result_seq[j][p])][j] <= 1'b1;
          end
        end
      end

      for (int unsigned e = 0; e < EndPorts; e++) begin
        if (end_valid_q[e]) begin
          ended_q[slot_of(end_q[e].seq)]   <= 1'b1;
          trusted_q[slot_of(end_q[e].seq)] <= end_q[e].trusted;
        end
      end
    end
  end

  // Outputs, the fault is the first mismatch found
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_o       <= '0;
      fail_o          <= 1'b0;
      fault_valid_o   <= 1'b0;
      fault_o         <= '0;
    end else begin
      release_valid_o <= head_pass || (!stop && early_found);
      release_o       <= head_pass ? '{seq: head_q, early: 1'b0} : '{seq: early_seq, early: 1'b1};
      fail_o          <= mismatch_valid && !failed_q;
      fault_valid_o   <= mismatch_valid && !failed_q;
      if (mismatch_valid && !failed_q) begin
        fault_o <= '{
            kind: (mismatch_level == '0) ? FaultCounter : FaultNode,
            level: mismatch_level,
            index: LineIdxWidth'(mismatch_index)
        };
      end
    end
  end

  assign head_seq_o = head_q;
  assign lock_o     = failed_q;

`ifndef SYNTHESIS
  function automatic logic in_window(seq_t seq);
    seq_t distance;
    distance = seq - head_q;
    return 32'(distance) < Window;
  endfunction

  function automatic logic records_in_window();
    logic all_inside;
    all_inside = 1'b1;
    for (int unsigned j = 0; j < Levels; j++) begin
      if (check_valid_i[j] && !in_window(check_i[j].seq)) all_inside = 1'b0;
      if (expect_valid_i[j] && !in_window(expect_i[j].seq)) all_inside = 1'b0;
      if (due_valid_i[j] && !in_window(due_seq_i[j])) all_inside = 1'b0;
    end
    for (int unsigned e = 0; e < EndPorts; e++) begin
      if (end_valid_i[e] && !in_window(end_i[e].seq)) all_inside = 1'b0;
    end
    return all_inside;
  endfunction

  records_inside_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || failed_q) records_in_window())
  else $error("ime_pverify record outside the window of live chains");

  expect_on_its_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_ports_match())
  else $error("ime_pverify expect or check record on the wrong level port");

  function automatic logic expect_ports_match();
    logic all_match;
    all_match = 1'b1;
    for (int unsigned j = 0; j < Levels; j++) begin
      if (expect_valid_i[j] && 32'(expect_i[j].level) != j) all_match = 1'b0;
      if (check_valid_i[j] && 32'(check_i[j].level) != j) all_match = 1'b0;
    end
    return all_match;
  endfunction

  one_end_per_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_ends())
  else $error("ime_pverify second end record for a chain");

  function automatic logic single_ends();
    logic single;
    single = 1'b1;
    for (int unsigned e = 0; e < EndPorts; e++) begin
      if (end_valid_q[e] && ended_q[slot_of(end_q[e].seq)]) single = 1'b0;
      for (int unsigned f = e + 1; f < EndPorts; f++) begin
        if (end_valid_q[e] && end_valid_q[f] && end_q[e].seq == end_q[f].seq) single = 1'b0;
      end
    end
    return single;
  endfunction

  pairs_were_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_pass |-> (done_q[head_slot] & ~due_q[head_slot]) == '0)
  else $error("ime_pverify chain passed with a pair that was never announced");

  no_release_after_failure :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_q |=> !release_valid_o)
  else $error("ime_pverify release after a failure");

  function automatic logic oldest_is_first();
    seq_t chosen;
    logic first;
    chosen = '0;
    for (int unsigned r = 0; r < Results; r++) begin
      if (oldest[r]) chosen = result_seq[r/2][r%2];
    end
    first = 1'b1;
    for (int unsigned r = 0; r < Results; r++) begin
      if (bad[r] && !seq_le(chosen, result_seq[r/2][r%2])) first = 1'b0;
    end
    return first;
  endfunction

  one_oldest_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mismatch_valid |-> $onehot(oldest))
  else $error("ime_pverify no single oldest mismatch");

  oldest_mismatch_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mismatch_valid |-> oldest_is_first())
  else $error("ime_pverify a younger mismatch was selected");

  no_release_from_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mismatch_valid |=> !release_valid_o)
  else $error("ime_pverify release in the cycle of a mismatch");

  lock_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_q |=> failed_q)
  else $error("ime_pverify lock dropped");
`endif

endmodule
