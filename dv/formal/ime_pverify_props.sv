// Release properties of ime_pverify, bound into the unit and top-level benches and proved
// by fv_release_checked

// One watched seq carries the record values. In a proof it is any constant. In simulation
// it is the seq one window ahead of the head, picked again after each release of it, since
// no record for that seq can have arrived yet. The flags of every live slot only serve the
// assumptions on the record protocol.
module ime_pverify_props
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgSmall,
    parameter int unsigned Window = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs),
    localparam int unsigned Levels = Cfg.tree_levels + 1,
    localparam int unsigned EndPorts = Cfg.tree_levels + 2
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic        [  Levels-1:0]               check_valid_i,
    input check_rec_t  [  Levels-1:0]               check_i,
    input logic        [  Levels-1:0]               check_bad_i,
    input logic        [  Levels-1:0]               expect_valid_i,
    input expect_rec_t [  Levels-1:0]               expect_i,
    input logic        [  Levels-1:0]               due_valid_i,
    input logic        [  Levels-1:0][SeqWidth-1:0] due_seq_i,
    input logic        [EndPorts-1:0]               end_valid_i,
    input end_rec_t    [EndPorts-1:0]               end_i,
    input logic                                     release_valid_o,
    input release_t                                 release_o,
    input logic        [SeqWidth-1:0]               head_seq_o,
    input logic                                     lock_o
);

  localparam int unsigned WindowWidth = $clog2(Window);

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [WindowWidth-1:0] slot_t;

  function automatic slot_t slot_of(seq_t seq);
    return slot_t'(seq & seq_t'(Window - 1));
  endfunction

  function automatic logic in_window(seq_t seq, seq_t head);
    seq_t distance;
    distance = seq - head;
    return 32'(distance) < Window;
  endfunction

  // Watched seq
  seq_t watch;
  logic watch_release;

  assign watch_release = release_valid_o && !release_o.early && release_o.seq == watch;

`ifdef FORMAL
  // A register without reset or initial value that keeps its value is a free constant
  always_ff @(posedge clk_i) watch <= watch;
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch <= seq_t'(Window);
    end else if (watch_release) begin
      watch <= release_o.seq + seq_t'(Window + 1);
    end
  end
`endif

  // Records of the watched seq
  logic                                  seen_end;
  logic                                  seen_trusted;
  logic [Levels-1:0]                     seen_due;
  logic [Levels-1:0]                     seen_check;
  logic [Levels-1:0]                     seen_expect;
  logic [Levels-1:0]                     seen_bad;
  logic [Levels-1:0][EntryWidth-1:0]     check_value;
  logic [Levels-1:0][EntryWidth-1:0]     expect_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_end     <= 1'b0;
      seen_trusted <= 1'b0;
      seen_due     <= '0;
      seen_check   <= '0;
      seen_expect  <= '0;
      seen_bad     <= '0;
      check_value  <= '0;
      expect_value <= '0;
    end else if (watch_release) begin
      seen_end     <= 1'b0;
      seen_trusted <= 1'b0;
      seen_due     <= '0;
      seen_check   <= '0;
      seen_expect  <= '0;
      seen_bad     <= '0;
    end else begin
      for (int unsigned e = 0; e < EndPorts; e++) begin
        if (end_valid_i[e] && end_i[e].seq == watch) begin
          seen_end     <= 1'b1;
          seen_trusted <= end_i[e].trusted;
        end
      end
      for (int unsigned j = 0; j < Levels; j++) begin
        if (due_valid_i[j] && due_seq_i[j] == watch) seen_due[j] <= 1'b1;
        if (check_valid_i[j] && check_i[j].seq == watch) begin
          seen_check[j]  <= 1'b1;
          seen_bad[j]    <= check_bad_i[j];
          check_value[j] <= check_i[j].hash;
        end
        if (expect_valid_i[j] && expect_i[j].seq == watch) begin
          seen_expect[j]  <= 1'b1;
          expect_value[j] <= expect_i[j].entry;
        end
      end
    end
  end

  // Every announced pair of the watched seq has both records, equal and not bad
  logic pairs_good;

  always_comb begin
    pairs_good = 1'b1;
    for (int unsigned j = 0; j < Levels; j++) begin
      if (seen_due[j] && !(seen_check[j] && seen_expect[j] && !seen_bad[j] &&
                           check_value[j] == expect_value[j])) begin
        pairs_good = 1'b0;
      end
    end
  end

  // Releases in seq order, from seq 0 after reset
  seq_t next_release;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_release <= '0;
    end else if (release_valid_o && !release_o.early) begin
      next_release <= next_release + 1'b1;
    end
  end

  // Lock
  logic lock_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_seen <= 1'b0;
    end else if (lock_o) begin
      lock_seen <= 1'b1;
    end
  end

  logic release_watch;
  logic early_watch;

  assign release_watch = release_valid_o && !release_o.early &&
                         release_o.seq == watch;
  assign early_watch = release_valid_o && release_o.early && release_o.seq == watch;

  // Record protocol of the levels, level 0 and ime_root, for every live slot
  logic [Window-1:0]             slot_end;
  logic [Window-1:0][Levels-1:0] slot_due;
  logic [Window-1:0][Levels-1:0] slot_check;
  logic [Window-1:0][Levels-1:0] slot_expect;
  logic [Window-1:0]             end_now;
  logic [Window-1:0][Levels-1:0] due_now;
  logic [Window-1:0][Levels-1:0] check_now;
  logic [Window-1:0][Levels-1:0] expect_now;
  seq_t                          head_last;

  always_comb begin
    end_now    = '0;
    due_now    = '0;
    check_now  = '0;
    expect_now = '0;
    for (int unsigned e = 0; e < EndPorts; e++) begin
      if (end_valid_i[e]) end_now[slot_of(end_i[e].seq)] = 1'b1;
    end
    for (int unsigned j = 0; j < Levels; j++) begin
      if (due_valid_i[j]) due_now[slot_of(due_seq_i[j])][j] = 1'b1;
      if (check_valid_i[j]) check_now[slot_of(check_i[j].seq)][j] = 1'b1;
      if (expect_valid_i[j]) expect_now[slot_of(expect_i[j].seq)][j] = 1'b1;
    end
  end

  // A slot is cleared when the head leaves it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_end    <= '0;
      slot_due    <= '0;
      slot_check  <= '0;
      slot_expect <= '0;
      head_last   <= '0;
    end else begin
      head_last <= head_seq_o;
      for (int unsigned s = 0; s < Window; s++) begin
        if (head_seq_o != head_last && slot_of(head_last) == slot_t'(s)) begin
          slot_end[s]    <= 1'b0;
          slot_due[s]    <= '0;
          slot_check[s]  <= '0;
          slot_expect[s] <= '0;
        end else begin
          slot_end[s]    <= slot_end[s] | end_now[s];
          slot_due[s]    <= slot_due[s] | due_now[s];
          slot_check[s]  <= slot_check[s] | check_now[s];
          slot_expect[s] <= slot_expect[s] | expect_now[s];
        end
      end
    end
  end

  logic records_inside;
  logic records_once;
  logic records_ordered;
  logic records_ported;

  always_comb begin
    records_inside  = 1'b1;
    records_once    = 1'b1;
    records_ordered = 1'b1;
    records_ported  = 1'b1;
    for (int unsigned e = 0; e < EndPorts; e++) begin
      if (end_valid_i[e] && !in_window(end_i[e].seq, head_seq_o)) records_inside = 1'b0;
      for (int unsigned f = e + 1; f < EndPorts; f++) begin
        if (end_valid_i[e] && end_valid_i[f] && end_i[e].seq == end_i[f].seq) records_once = 1'b0;
      end
    end
    for (int unsigned j = 0; j < Levels; j++) begin
      if (due_valid_i[j] && !in_window(due_seq_i[j], head_seq_o)) records_inside = 1'b0;
      if (check_valid_i[j] && !in_window(check_i[j].seq, head_seq_o)) records_inside = 1'b0;
      if (expect_valid_i[j] && !in_window(expect_i[j].seq, head_seq_o)) records_inside = 1'b0;
      if (check_valid_i[j] && 32'(check_i[j].level) != j) records_ported = 1'b0;
      if (expect_valid_i[j] && 32'(expect_i[j].level) != j) records_ported = 1'b0;
    end
    for (int unsigned s = 0; s < Window; s++) begin
      if (end_now[s] && slot_end[s]) records_once = 1'b0;
      if ((due_now[s] & slot_due[s]) != '0) records_once = 1'b0;
      if ((check_now[s] & slot_check[s]) != '0) records_once = 1'b0;
      if ((expect_now[s] & slot_expect[s]) != '0) records_once = 1'b0;
      // No pair is announced after its chain ended, and an end finds every pair it has
      // records of announced
      if (slot_end[s] && due_now[s] != '0) records_ordered = 1'b0;
      if ((end_now[s] || slot_end[s]) &&
          (((slot_check[s] | check_now[s] | slot_expect[s] | expect_now[s]) &
            ~(slot_due[s] | due_now[s])) != '0)) begin
        records_ordered = 1'b0;
      end
    end
  end

  // Properties
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifdef IME_FV_PATH
      // With the levels and the root in place the record protocol is theirs to keep
      records_inside_kept : assert (records_inside);
      records_once_kept : assert (records_once);
      records_ordered_kept : assert (records_ordered);
      records_ported_kept : assert (records_ported);
`else
      assume (records_inside);
      assume (records_once);
      assume (records_ordered);
      assume (records_ported);
`endif
    end
  end

  always_comb begin
    if (rst_ni) begin
      release_checked : assert (!release_watch || (seen_end && pairs_good));
      early_checked : assert (!early_watch || (seen_end && seen_trusted && seen_due[0] &&
                                               pairs_good));
      release_in_order : assert (!(release_valid_o && !release_o.early) ||
                                 release_o.seq == next_release);
      nothing_after_lock : assert (!(lock_seen || lock_o) || !release_valid_o);
      lock_latched : assert (!lock_seen || lock_o);
      release_with_pair_reached : cover (release_watch && seen_due != '0);
    end
  end
`else
  records_inside_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || lock_seen) records_inside)
  else $error("ime_pverify_props record outside the window of live chains");

  records_at_most_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) records_once)
  else $error("ime_pverify_props record repeated for one chain");

  records_before_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni || lock_seen) records_ordered)
  else $error("ime_pverify_props pair record not announced before its chain ended");

  records_on_level_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) records_ported)
  else $error("ime_pverify_props record on another level's port");

  release_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_watch |-> seen_end && pairs_good)
  else $error("ime_pverify_props chain %0d released before its checks passed", watch);

  early_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   early_watch |-> seen_end && seen_trusted && seen_due[0] && pairs_good)
  else $error("ime_pverify_props early release of chain %0d before its checks passed", watch);

  release_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid_o && !release_o.early |-> release_o.seq == next_release)
  else $error("ime_pverify_props release of %0d out of order", release_o.seq);

  nothing_after_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_o |-> !release_valid_o)
  else $error("ime_pverify_props release after a failed check");

  lock_latched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_o |=> lock_o)
  else $error("ime_pverify_props lock dropped before reset");
`endif

endmodule
