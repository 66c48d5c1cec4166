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
    // Locked by a failed chain whose fault has not been reported yet
    output logic                                     fault_pending_o,
    output logic                                     lock_o
);

  localparam int unsigned WindowWidth = $clog2(Window);
  // Node and block indices stay below the largest region's count of counter blocks
  localparam int unsigned IndexWidth = Cfg.region_log2_max - 12;
  localparam int unsigned LevelIdxWidth = $clog2(Levels);

  if (Window < 2 || (Window & (Window - 1)) != 0 || Window > (1 << (SeqWidth - 1))) begin : g_window_check
    $error("ime_pverify window must be a power of two of at most half the seq space");
  end

  typedef logic [WindowWidth-1:0] slot_t;
  typedef logic [SeqWidth-1:0] seq_t;

  // Lowest set bit of a slot vector, as a tree of two-way picks
  function automatic logic [WindowWidth:0] lowest_set(logic [Window-1:0] bits);
    logic [Window-1:0]                  found;
    logic [Window-1:0][WindowWidth-1:0] index;
    found = bits;
    index = '0;
    for (int unsigned k = 0; k < WindowWidth; k++) begin
      for (int unsigned i = 0; i < (Window >> (k + 1)); i++) begin
        index[i] = found[2*i] ? index[2*i] : (index[2*i+1] | WindowWidth'(1 << k));
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // Pairs of every level
  logic  [Levels-1:0]                 pass_valid;
  slot_t [Levels-1:0]                 pass_slot;
  logic  [Levels-1:0]                 bad_valid;
  slot_t [Levels-1:0]                 bad_slot;
  logic  [Levels-1:0]                 bad_has_index;
  logic  [Levels-1:0]                 fault_read;
  logic  [Levels-1:0]                 fault_index_valid;
  logic  [Levels-1:0][IndexWidth-1:0] fault_index;
  slot_t                              fault_slot_q;

  for (genvar j = 0; j < Levels; j++) begin : g_pair
    localparam int unsigned Depth = (j == 0) ? Cfg.ctr_mshrs : Cfg.spec_entries;
    // Each level up has an eighth of the nodes, so its rows keep three index bits fewer
    localparam int LevelIndexBits = int'(IndexWidth) - 3 * int'(j);
    localparam int unsigned LevelIndexWidth = (LevelIndexBits > 0) ? LevelIndexBits : 1;

    logic [LevelIndexWidth-1:0] level_fault_index;

    assign fault_index[j] = IndexWidth'(level_fault_index);

    ime_pverify_pair #(
        .Depth     (Depth),
        .Window    (Window),
        .IndexWidth(LevelIndexWidth)
    ) u_pair (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .check_valid_i      (check_valid_i[j]),
        .check_i            (check_i[j]),
        .check_bad_i        (check_bad_i[j]),
        .expect_valid_i     (expect_valid_i[j]),
        .expect_i           (expect_i[j]),
        .pass_valid_o       (pass_valid[j]),
        .pass_slot_o        (pass_slot[j]),
        .bad_valid_o        (bad_valid[j]),
        .bad_slot_o         (bad_slot[j]),
        .bad_has_index_o    (bad_has_index[j]),
        .fault_read_i       (fault_read[j]),
        .fault_slot_i       (fault_slot_q),
        .fault_index_valid_o(fault_index_valid[j]),
        .fault_index_o      (level_fault_index)
    );
  end

  // Due and end records take one register stage, like the pairs' inputs
  logic  [  Levels-1:0] due_valid_q;
  slot_t [  Levels-1:0] due_slot_q;
  logic  [EndPorts-1:0] end_valid_q;
  slot_t [EndPorts-1:0] end_slot_q;
  logic  [EndPorts-1:0] end_trusted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_valid_q <= '0;
      end_valid_q <= '0;
    end else begin
      due_valid_q <= due_valid_i;
      end_valid_q <= end_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < Levels; j++) due_slot_q[j] <= slot_t'(due_seq_i[j]);
    for (int unsigned e = 0; e < EndPorts; e++) begin
      end_slot_q[e]    <= slot_t'(end_i[e].seq);
      end_trusted_q[e] <= end_i[e].trusted;
    end
  end

  // Per-chain state. A pair is open from its due record until it compares equal.
  logic [Window-1:0][Levels-1:0] open_q;
  logic [Window-1:0]             counter_pair_q;
  logic [Window-1:0]             ended_q;
  logic [Window-1:0]             trusted_q;
  logic [Window-1:0]             early_q;
  seq_t                          head_q;
  logic                          failed_q;

  // A bad record locks at once, so nothing is released from the cycle it is reported
  logic  [Window-1:0] passed;
  logic  [Window-1:0] candidate;
  logic  [Window-1:0] after_head;
  slot_t              head_slot;
  logic               stop;
  logic               head_pass;
  logic               upper_found;
  slot_t              upper_slot;
  logic               lower_found;
  slot_t              lower_slot;
  logic               early_found;
  slot_t              early_slot;
  seq_t               early_seq;

  assign head_slot = slot_t'(head_q);
  assign stop      = failed_q || (bad_valid != '0);

  // Oldest early candidate behind the head. Only a chain with a level-0 pair fetched a
  // counter block, a merged update that goes on as VERI may also end trusted. The search
  // looks above the head slot first and then wraps, each half through a tree of two-way
  // picks.
  always_comb begin
    for (int unsigned s = 0; s < Window; s++) begin
      passed[s]     = ended_q[s] && (open_q[s] == '0);
      candidate[s]  = passed[s] && trusted_q[s] && counter_pair_q[s] && !early_q[s];
      after_head[s] = (slot_t'(s) > head_slot);
    end
    head_pass                 = !stop && passed[head_slot];
    {upper_found, upper_slot} = lowest_set(candidate & after_head);
    {lower_found, lower_slot} = lowest_set(candidate & ~after_head);
    early_found               = upper_found || (lower_found && lower_slot != head_slot);
    early_slot                = upper_found ? upper_slot : lower_slot;
    early_seq = {head_q[SeqWidth-1:WindowWidth] + (SeqWidth - WindowWidth)'(!upper_found),
                 early_slot};
  end

  // Slot decodes of every record that changes the state
  logic [Window-1:0]             release_hot;
  logic [Window-1:0]             early_hot;
  logic [Window-1:0]             ended_hot;
  logic [Window-1:0]             trusted_hot;
  logic [Levels-1:0][Window-1:0] due_hot;
  logic [Levels-1:0][Window-1:0] pass_hot;
  logic [Window-1:0][Levels-1:0] open_next;

  always_comb begin
    release_hot = head_pass ? Window'(1) << head_slot : '0;
    early_hot   = (!head_pass && !stop && early_found) ? Window'(1) << early_slot : '0;
    ended_hot   = '0;
    trusted_hot = '0;
    for (int unsigned e = 0; e < EndPorts; e++) begin
      ended_hot   |= end_valid_q[e] ? Window'(1) << end_slot_q[e] : '0;
      trusted_hot |= (end_valid_q[e] && end_trusted_q[e]) ? Window'(1) << end_slot_q[e] : '0;
    end
    for (int unsigned j = 0; j < Levels; j++) begin
      due_hot[j]  = due_valid_q[j] ? Window'(1) << due_slot_q[j] : '0;
      pass_hot[j] = pass_valid[j] ? Window'(1) << pass_slot[j] : '0;
    end
    for (int unsigned s = 0; s < Window; s++) begin
      for (int unsigned j = 0; j < Levels; j++) begin
        open_next[s][j] = due_hot[j][s] || (open_q[s][j] && !pass_hot[j][s]);
      end
    end
  end

  // A released slot is cleared for seq + Window. Each chain ends once, so its end bits are
  // only ever set until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= '0;
      counter_pair_q <= '0;
      ended_q        <= '0;
      trusted_q      <= '0;
      early_q        <= '0;
      head_q         <= '0;
      failed_q       <= 1'b0;
    end else begin
      open_q         <= open_next;
      counter_pair_q <= (counter_pair_q | due_hot[0]) & ~release_hot;
      ended_q        <= (ended_q | ended_hot) & ~release_hot;
      trusted_q      <= (trusted_q | trusted_hot) & ~release_hot;
      early_q        <= (early_q | early_hot) & ~release_hot;
      if (head_pass) head_q <= head_q + 1'b1;
      if (bad_valid != '0) failed_q <= 1'b1;
    end
  end

  // Bad records of this cycle, the oldest chain first and then the lowest level. Each level's
  // distance from the head is taken at once, and a tree of two-way picks keeps the nearer one,
  // the lower level on a tie.
  localparam int unsigned PickRounds = (Levels > 1) ? $clog2(Levels) : 1;
  localparam int unsigned PickLeaves = 1 << PickRounds;

  typedef struct packed {
    logic                     valid;
    slot_t                    distance;
    logic [LevelIdxWidth-1:0] level;
    slot_t                    slot;
    logic                     has_index;
  } bad_pick_t;

  function automatic bad_pick_t nearer(bad_pick_t low, bad_pick_t high);
    return (low.valid && (!high.valid || low.distance <= high.distance)) ? low : high;
  endfunction

  slot_t     [    Levels-1:0] distance;
  bad_pick_t [PickLeaves-1:0] picks;
  bad_pick_t                  oldest_pick;
  logic      [LevelIdxWidth-1:0] bad_level;
  slot_t                      oldest_slot;
  logic                       oldest_has_index;

  always_comb begin
    picks = '0;
    for (int unsigned j = 0; j < Levels; j++) begin
      distance[j] = bad_slot[j] - head_slot;
      picks[j]    = '{
          valid: bad_valid[j],
          distance: distance[j],
          level: LevelIdxWidth'(j),
          slot: bad_slot[j],
          has_index: bad_has_index[j]
      };
    end
    for (int unsigned r = 0; r < PickRounds; r++) begin
      for (int unsigned i = 0; i < (PickLeaves >> (r + 1)); i++) begin
        picks[i] = nearer(picks[2*i], picks[2*i+1]);
      end
    end
    oldest_pick      = picks[0];
    bad_level        = oldest_pick.level;
    oldest_slot      = oldest_pick.slot;
    oldest_has_index = oldest_pick.has_index;
  end

  // The fault belongs to the chain of the first bad record, at its lowest failing level. A
  // lower pair of that chain may still be open and fail later, so the level is taken down
  // by its bad records and settles once no pair below it is open. A failing pair stays
  // open, so it is never passed over. The check row is then read back for the index, which
  // keeps the indices out of flops.
  logic                     fault_read_q;
  logic                     fault_wait_q;
  logic [LevelIdxWidth-1:0] fault_level_q;
  logic                     fault_has_index_q;
  logic                     first_bad;
  logic                     lower_bad;
  logic [LevelIdxWidth-1:0] lower_bad_level;
  logic                     lower_bad_has_index;
  logic [LevelIdxWidth-1:0] wait_level;
  logic [       Levels-1:0] open_below;
  logic                     fault_settled;
  logic [   IndexWidth-1:0] read_index;

  assign first_bad = (bad_valid != '0) && !failed_q;

  always_comb begin
    lower_bad           = 1'b0;
    lower_bad_level     = fault_level_q;
    lower_bad_has_index = fault_has_index_q;
    for (int j = int'(Levels) - 1; j >= 0; j--) begin
      if (bad_valid[j] && bad_slot[j] == fault_slot_q && LevelIdxWidth'(j) < fault_level_q) begin
        lower_bad           = 1'b1;
        lower_bad_level     = LevelIdxWidth'(j);
        lower_bad_has_index = bad_has_index[j];
      end
    end
    wait_level = lower_bad ? lower_bad_level : fault_level_q;
    for (int unsigned j = 0; j < Levels; j++) begin
      open_below[j] = open_q[fault_slot_q][j] && (LevelIdxWidth'(j) < wait_level);
    end
    fault_settled = fault_wait_q && (open_below == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_read_q      <= 1'b0;
      fault_wait_q      <= 1'b0;
      fault_level_q     <= '0;
      fault_slot_q      <= '0;
      fault_has_index_q <= 1'b0;
    end else begin
      fault_read_q <= fault_settled;
      fault_wait_q <= first_bad || (fault_wait_q && !fault_settled);
      if (first_bad) begin
        fault_level_q     <= bad_level;
        fault_slot_q      <= oldest_slot;
        fault_has_index_q <= oldest_has_index;
      end else if (fault_wait_q && lower_bad) begin
        fault_level_q     <= lower_bad_level;
        fault_has_index_q <= lower_bad_has_index;
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < Levels; j++) begin
      fault_read[j] = fault_read_q && (fault_level_q == LevelIdxWidth'(j));
    end
    read_index = '0;
    for (int unsigned j = 0; j < Levels; j++) begin
      read_index |= fault_index_valid[j] ? fault_index[j] : '0;
    end
  end

  // The fault goes out once, in the cycle after its row is read
  logic fault_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_sent_q <= 1'b0;
    end else if (fault_index_valid != '0) begin
      fault_sent_q <= 1'b1;
    end
  end

  // Outputs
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
      fail_o          <= first_bad;
      fault_valid_o   <= fault_index_valid != '0;
      if (fault_index_valid != '0) begin
        fault_o <= '{
            kind: (fault_level_q == '0) ? FaultCounter : FaultNode,
            level: LevelWidth'(fault_level_q),
            index: fault_has_index_q ? LineIdxWidth'(read_index) : '0
        };
      end
    end
  end

  assign head_seq_o      = head_q;
  assign lock_o          = failed_q;
  assign fault_pending_o = failed_q && !fault_sent_q;

`ifndef SYNTHESIS
  function automatic logic in_window(seq_t seq);
    seq_t distance_from_head;
    distance_from_head = seq - head_q;
    return 32'(distance_from_head) < Window;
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
      if (end_valid_q[e] && ended_q[end_slot_q[e]]) single = 1'b0;
      for (int unsigned f = e + 1; f < EndPorts; f++) begin
        if (end_valid_q[e] && end_valid_q[f] && end_slot_q[e] == end_slot_q[f]) single = 1'b0;
      end
    end
    return single;
  endfunction

  // An expect is sent no earlier than its due, so a pair never compares before it is open
  function automatic logic passes_were_due();
    logic all_due;
    all_due = 1'b1;
    for (int unsigned j = 0; j < Levels; j++) begin
      if (pass_valid[j] && !open_q[pass_slot[j]][j]) all_due = 1'b0;
    end
    return all_due;
  endfunction

  pairs_were_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni || failed_q) passes_were_due())
  else $error("ime_pverify pair compared before it was announced");

  no_release_after_failure :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_q |=> !release_valid_o)
  else $error("ime_pverify release after a failure");

  // No bad record of this cycle is nearer the head, or as near on a lower level
  function automatic logic oldest_is_first();
    logic first;
    first = oldest_pick.valid;
    for (int unsigned j = 0; j < Levels; j++) begin
      if (bad_valid[j] && (distance[j] < oldest_pick.distance ||
                           (distance[j] == oldest_pick.distance && j < 32'(oldest_pick.level)))) begin
        first = 1'b0;
      end
    end
    return first && bad_valid[oldest_pick.level];
  endfunction

  oldest_bad_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bad_valid != '0) |-> oldest_is_first())
  else $error("ime_pverify a younger bad record was selected");

  no_release_from_bad :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bad_valid != '0) |=> !release_valid_o)
  else $error("ime_pverify release in the cycle of a bad record");

  early_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !head_pass && !stop && early_found |-> in_window(early_seq) && early_seq != head_q)
  else $error("ime_pverify early release outside the live chains");

  fault_follows_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_valid_o |-> failed_q)
  else $error("ime_pverify fault reported without a lock");

  lock_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_q |=> failed_q)
  else $error("ime_pverify lock dropped");

  fault_waits_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_wait_q |-> failed_q)
  else $error("ime_pverify fault level awaited without a lock");

  fault_sent_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_sent_q |-> !fault_valid_o ||
                   $rose(fault_sent_q))
  else $error("ime_pverify second fault report");

  // Once the level has settled, no pair of the failed chain below it reports bad
  fault_level_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_q && !fault_wait_q |-> !lower_bad)
  else $error("ime_pverify failed chain reported a lower level after its fault settled");
`endif

endmodule
