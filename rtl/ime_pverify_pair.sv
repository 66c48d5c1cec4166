// Pairs the check and expect records of one level and compares them

// Every record is written to its own RAM row, indexed by the chain's slot, and a small pool
// of slots remembers which halves wait for a partner. The second half of a pair queues its
// slot, and a compare reads both rows at once, so no value is held in flops beyond the
// input register. The pool never needs more entries than the fetches that can be open at
// this level (the speculative buffer entries, or the counter MSHRs at level 0). A record
// that finds the pool full is reported as bad, so the chain fails closed.
module ime_pverify_pair
  import ime_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter int unsigned Window = 32,
    parameter int unsigned IndexWidth = 21,
    localparam int unsigned WindowWidth = $clog2(Window)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      check_valid_i,
    input  check_rec_t                check_i,
    input  logic                      check_bad_i,
    input  logic                      expect_valid_i,
    input  expect_rec_t               expect_i,
    // A pair compared equal, straight from the compare
    output logic                      pass_valid_o,
    output logic      [WindowWidth-1:0] pass_slot_o,
    // A mismatch or a full pool, registered
    output logic                      bad_valid_o,
    output logic      [WindowWidth-1:0] bad_slot_o,
    output logic                      bad_has_index_o,
    // Read of the check row of a failed chain for the fault log
    input  logic                      fault_read_i,
    input  logic      [WindowWidth-1:0] fault_slot_i,
    output logic                      fault_index_valid_o,
    output logic     [IndexWidth-1:0] fault_index_o
);

  localparam int unsigned IdxWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned QueueDepth = Depth;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);

  typedef logic [WindowWidth-1:0] slot_t;

  typedef struct packed {
    logic                  bad;
    logic [IndexWidth-1:0] index;
    logic [EntryWidth-1:0] hash;
  } check_row_t;

  typedef struct packed {
    slot_t slot;
    logic  is_check;
  } pool_entry_t;

  // Input register, which drives the RAM writes
  logic       check_valid_q;
  slot_t      check_slot_q;
  check_row_t check_row_q;
  logic       expect_valid_q;
  slot_t      expect_slot_q;
  logic [EntryWidth-1:0] expect_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q  <= 1'b0;
      expect_valid_q <= 1'b0;
    end else begin
      check_valid_q  <= check_valid_i;
      expect_valid_q <= expect_valid_i;
    end
  end

  // Record values need no reset, they are used only with their valid
  always_ff @(posedge clk_i) begin
    check_slot_q   <= slot_t'(check_i.seq);
    check_row_q    <= '{bad: check_bad_i, index: IndexWidth'(check_i.index), hash: check_i.hash};
    expect_slot_q  <= slot_t'(expect_i.seq);
    expect_entry_q <= expect_i.entry;
  end

  // Pool lookup. A chain sends one check and one expect per level, and a slot is reused only
  // after its chain is released, so a waiting entry of the same slot is always the partner
  // and its kind need not be compared. The kind is kept for the assertions only.
  logic        [   Depth-1:0] pool_valid_q;
  pool_entry_t                pool_q         [Depth];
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
  logic                       check_complete;
  logic                       expect_complete;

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
      if (pool_valid_q[i] && pool_q[i].slot == check_slot_q) begin
        check_found   = 1'b1;
        check_partner = IdxWidth'(i);
      end
      if (pool_valid_q[i] && pool_q[i].slot == expect_slot_q) begin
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
    same_cycle = check_valid_q && expect_valid_q && (check_slot_q == expect_slot_q);
    check_store = check_valid_q && !same_cycle && !check_found;
    expect_store = expect_valid_q && !same_cycle && !expect_found;
    // The check takes the lowest free entry and the expect the highest
    check_overflow = check_store && !low_free;
    expect_overflow = expect_store &&
                      (!high_free || (check_store && low_free && high_slot == low_slot));
    check_complete = check_valid_q && (same_cycle || check_found);
    expect_complete = expect_valid_q && expect_found;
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
        pool_q[low_slot]       <= '{slot: check_slot_q, is_check: 1'b1};
      end
      if (expect_store && !expect_overflow) begin
        pool_valid_q[high_slot] <= 1'b1;
        pool_q[high_slot]       <= '{slot: expect_slot_q, is_check: 1'b0};
      end
    end
  end

  // Completed pairs wait here for the read port, oldest first. Two can complete in one
  // cycle but only one is read, and each cycle with two completions used two records that
  // were waiting in the pool, so the queue never holds more than Depth / 2 + 1.
  slot_t                  queue_q        [QueueDepth];
  logic  [CountWidth-1:0] queue_count_q;
  logic  [           1:0] pushes;
  slot_t                  first_push;
  logic                   read_valid_q;
  logic                   read_fault_q;
  slot_t                  read_slot_q;

  assign pushes     = 2'(check_complete) + 2'(expect_complete);
  assign first_push = check_complete ? check_slot_q : expect_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      read_valid_q  <= 1'b0;
      read_fault_q  <= 1'b0;
    end else begin
      read_valid_q  <= fault_read_i || (queue_count_q != '0) || (pushes != '0);
      read_fault_q  <= fault_read_i;
      queue_count_q <= (32'(queue_count_q) + 32'(pushes) == 0) ? '0 :
                       CountWidth'(32'(queue_count_q) + 32'(pushes) - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fault_read_i) begin
      read_slot_q <= fault_slot_i;
    end else if (queue_count_q != '0) begin
      read_slot_q <= queue_q[0];
    end else begin
      read_slot_q <= first_push;
    end
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (i + 1 < 32'(queue_count_q)) begin
        queue_q[i] <= queue_q[(i+1)%QueueDepth];
      end else if (i + 1 == 32'(queue_count_q)) begin
        queue_q[i] <= first_push;
      end else begin
        queue_q[i] <= expect_slot_q;
      end
    end
  end

  // Check and expect rows
  check_row_t            check_row;
  logic [EntryWidth-1:0] expect_entry;

  ime_ram_1r1w #(
      .Depth(Window),
      .Width($bits(check_row_t))
  ) u_check_ram (
      .clk_i  (clk_i),
      .we_i   (check_valid_q),
      .waddr_i(check_slot_q),
      .wdata_i(check_row_q),
      .re_i   (read_valid_q),
      .raddr_i(read_slot_q),
      .rdata_o(check_row)
  );

  ime_ram_1r1w #(
      .Depth(Window),
      .Width(EntryWidth)
  ) u_expect_ram (
      .clk_i  (clk_i),
      .we_i   (expect_valid_q),
      .waddr_i(expect_slot_q),
      .wdata_i(expect_entry_q),
      .re_i   (read_valid_q),
      .raddr_i(read_slot_q),
      .rdata_o(expect_entry)
  );

  // Compare of the rows read in the last cycle
  logic  compare_valid_q;
  logic  compare_fault_q;
  slot_t compare_slot_q;
  logic  match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      compare_fault_q <= 1'b0;
    end else begin
      compare_valid_q <= read_valid_q && !read_fault_q;
      compare_fault_q <= read_valid_q && read_fault_q;
    end
  end

  always_ff @(posedge clk_i) begin
    compare_slot_q <= read_slot_q;
  end

  assign match        = !check_row.bad && (check_row.hash == expect_entry);
  assign pass_valid_o = compare_valid_q && match;
  assign pass_slot_o  = compare_slot_q;

  // Bad records, a mismatch ahead of a full pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_valid_o     <= 1'b0;
      bad_slot_o      <= '0;
      bad_has_index_o <= 1'b0;
    end else begin
      bad_valid_o <= (compare_valid_q && !match) || check_overflow || expect_overflow;
      if (compare_valid_q && !match) begin
        bad_slot_o      <= compare_slot_q;
        bad_has_index_o <= 1'b1;
      end else if (check_overflow) begin
        bad_slot_o      <= check_slot_q;
        bad_has_index_o <= 1'b1;
      end else begin
        bad_slot_o      <= expect_slot_q;
        bad_has_index_o <= 1'b0;
      end
    end
  end

  assign fault_index_valid_o = compare_fault_q;
  assign fault_index_o       = check_row.index;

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
                   check_valid_i && expect_valid_i |-> check_i.level == expect_i.level)
  else $error("ime_pverify_pair check and expect records of different levels");

  index_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check_valid_i |-> (check_i.index >> IndexWidth) == '0)
  else $error("ime_pverify_pair check index beyond the node count of its level");

  check_partner_is_expect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check_valid_q && check_found |-> !pool_q[check_partner].is_check)
  else $error("ime_pverify_pair second check record for a slot");

  expect_partner_is_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   expect_valid_q && expect_found |-> pool_q[expect_partner].is_check)
  else $error("ime_pverify_pair second expect record for a slot");

  queue_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(queue_count_q) + 32'(pushes) <= QueueDepth + 1)
  else $error("ime_pverify_pair compare queue overflow");
`endif

endmodule
