// Pairs the check and expect records of one level and compares them

// Whichever record of a pair comes first waits in a small pool, found again by its seq.
// The pool never needs more entries than the fetches that can be open at this level (the
// speculative buffer entries, or the counter MSHRs at level 0). A record that finds the
// pool full is reported as a mismatch, so the chain fails closed.
module ime_pverify_pair
  import ime_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 check_valid_i,
    input  check_rec_t                           check_i,
    input  logic                                 check_bad_i,
    input  logic                                 expect_valid_i,
    input  expect_rec_t                          expect_i,
    // Port 0 finishes a check record, port 1 an expect record
    output logic        [1:0]                    result_valid_o,
    output logic        [1:0][     SeqWidth-1:0] result_seq_o,
    output logic        [1:0]                    result_match_o,
    output logic        [1:0][BlockIdxWidth-1:0] result_index_o
);

  localparam int unsigned IdxWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef struct packed {
    logic [SeqWidth-1:0]      seq;
    logic                     is_check;
    logic [EntryWidth-1:0]    value;
    logic                     bad;
    logic [BlockIdxWidth-1:0] index;
  } pool_entry_t;

  // Outcome of one comparison
  typedef struct packed {
    logic [SeqWidth-1:0]      seq;
    logic                     match;
    logic [BlockIdxWidth-1:0] index;
  } compare_t;

  // Registered inputs
  logic        check_valid_q;
  check_rec_t  check_q;
  logic        check_bad_q;
  logic        expect_valid_q;
  expect_rec_t expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q  <= 1'b0;
      check_q        <= '0;
      check_bad_q    <= 1'b0;
      expect_valid_q <= 1'b0;
      expect_q       <= '0;
    end else begin
      check_valid_q  <= check_valid_i;
      check_q        <= check_i;
      check_bad_q    <= check_bad_i;
      expect_valid_q <= expect_valid_i;
      expect_q       <= expect_i;
    end
  end

  // Pool lookup
  logic        [   Depth-1:0] pool_valid_q;
  pool_entry_t                pool_q          [Depth];
  logic                       check_found;
  logic        [IdxWidth-1:0] check_partner;
  logic                       expect_found;
  logic        [IdxWidth-1:0] expect_partner;
  logic                       same_cycle;
  logic                       check_store;
  logic                       expect_store;
  logic                       low_free;
  logic        [IdxWidth-1:0] low_slot;
  logic                       high_free;
  logic        [IdxWidth-1:0] high_slot;
  logic                       check_overflow;
  logic                       expect_overflow;

  always_comb begin
    check_found    = 1'b0;
    check_partner  = '0;
    expect_found   = 1'b0;
    expect_partner = '0;
    low_free       = 1'b0;
    low_slot       = '0;
    high_free      = 1'b0;
    high_slot      = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (pool_valid_q[i] && !pool_q[i].is_check && pool_q[i].seq == check_q.seq) begin
        check_found   = 1'b1;
        check_partner = IdxWidth'(i);
      end
      if (pool_valid_q[i] && pool_q[i].is_check && pool_q[i].seq == expect_q.seq) begin
        expect_found   = 1'b1;
        expect_partner = IdxWidth'(i);
      end
      if (!pool_valid_q[i]) begin
        high_free = 1'b1;
        high_slot = IdxWidth'(i);
      end
    end
    for (int i = Depth - 1; i >= 0; i--) begin
      if (!pool_valid_q[i]) begin
        low_free = 1'b1;
        low_slot = IdxWidth'(i);
      end
    end
    same_cycle = check_valid_q && expect_valid_q && (check_q.seq == expect_q.seq);
    check_store = check_valid_q && !same_cycle && !check_found;
    expect_store = expect_valid_q && !same_cycle && !expect_found;
    // The check takes the lowest free entry and the expect the highest
    check_overflow = check_store && !low_free;
    expect_overflow = expect_store &&
                      (!high_free || (check_store && low_free && high_slot == low_slot));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_valid_q <= '0;
      for (int unsigned i = 0; i < Depth; i++) pool_q[i] <= '0;
    end else begin
      if (check_valid_q && check_found) pool_valid_q[check_partner] <= 1'b0;
      if (expect_valid_q && expect_found) pool_valid_q[expect_partner] <= 1'b0;
      if (check_store && !check_overflow) begin
        pool_valid_q[low_slot] <= 1'b1;
        pool_q[low_slot] <= '{
            seq: check_q.seq,
            is_check: 1'b1,
            value: check_q.hash,
            bad: check_bad_q,
            index: check_q.index
        };
      end
      if (expect_store && !expect_overflow) begin
        pool_valid_q[high_slot] <= 1'b1;
        pool_q[high_slot] <= '{
            seq: expect_q.seq,
            is_check: 1'b0,
            value: expect_q.entry,
            bad: 1'b0,
            index: '0
        };
      end
    end
  end

  // Comparisons, registered with the lookup
  logic     [1:0] compare_valid_q;
  compare_t       compare_q       [2];
  logic           check_equal;
  logic           expect_equal;

  // Compare ahead of the register, so the verifier's mismatch selection starts at a flop
  assign check_equal  = check_q.hash == (same_cycle ? expect_q.entry : pool_q[check_partner].value);
  assign expect_equal = pool_q[expect_partner].value == expect_q.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= '0;
      compare_q[0]    <= '0;
      compare_q[1]    <= '0;
    end else begin
      compare_valid_q[0] <= check_valid_q && (same_cycle || check_found || check_overflow);
      compare_q[0] <= '{
          seq: check_q.seq,
          match: !check_overflow && !check_bad_q && check_equal,
          index: check_q.index
      };
      compare_valid_q[1] <= expect_valid_q && (expect_found || expect_overflow);
      compare_q[1] <= '{
          seq: expect_q.seq,
          match: !expect_overflow && !pool_q[expect_partner].bad && expect_equal,
          index: pool_q[expect_partner].index
      };
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      result_valid_o[p] = compare_valid_q[p];
      result_seq_o[p]   = compare_q[p].seq;
      result_match_o[p] = compare_q[p].match;
      result_index_o[p] = compare_q[p].index;
    end
  end

`ifndef SYNTHESIS
  no_pool_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !check_overflow && !expect_overflow)
  else $error("ime_pverify_pair record pool overflow");

  one_partner_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(check_valid_q && check_found && same_cycle))
  else $error("ime_pverify_pair check record arrived twice");

  expect_level_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check_valid_q && expect_valid_q |-> check_q.level == expect_q.level)
  else $error("ime_pverify_pair check and expect records of different levels");
`endif

endmodule
