// Miss status registers of the counter cache

// An MSHR holds one missing counter block from allocation until it is filled and its waiting
// requests have moved on. Its fetched block lands in the fetch store row of the same index. It
// offers the block for hashing, is released when its VERI chain passes, and then asks for a fill.
// A filled line is protected from eviction until the MSHR is freed, so the waiting requests hit.
module ime_ctr_cache_mshr
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    localparam int unsigned Mshrs = Cfg.ctr_mshrs,
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned Ways = Cfg.ctr_ways,
    localparam int unsigned MshrIdxWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned SetIdxWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           lock_i,
    // Lookup and allocation in the pipeline's second stage
    input  logic     [  BlockIdxWidth-1:0] lookup_block_i,
    output logic                           lookup_hit_o,
    output logic     [   MshrIdxWidth-1:0] lookup_idx_o,
    input  logic                           alloc_i,
    output logic     [   MshrIdxWidth-1:0] alloc_idx_o,
    output logic     [$clog2(Mshrs+1)-1:0] free_count_o,
    // VERI chain start in the third stage
    input  logic                           start_i,
    input  logic     [   MshrIdxWidth-1:0] start_idx_i,
    input  logic     [       SeqWidth-1:0] start_seq_i,
    // Fetched block
    input  logic                           fetch_valid_i,
    input  logic     [   MshrIdxWidth-1:0] fetch_idx_i,
    output logic     [  BlockIdxWidth-1:0] fetch_block_o,
    // Hash of the fetched block
    output logic                           hash_valid_o,
    output logic     [   MshrIdxWidth-1:0] hash_idx_o,
    output logic     [  BlockIdxWidth-1:0] hash_block_o,
    input  logic                           hash_take_i,
    input  logic                           hash_done_i,
    input  logic     [   MshrIdxWidth-1:0] hash_done_idx_i,
    input  logic     [   MshrIdxWidth-1:0] check_idx_i,
    output logic     [       SeqWidth-1:0] check_seq_o,
    output logic     [  BlockIdxWidth-1:0] check_block_o,
    // Releases
    input  logic                           release_valid_i,
    input  release_t                       release_i,
    // Fills
    output logic                           fill_valid_o,
    output logic     [   MshrIdxWidth-1:0] fill_idx_o,
    output logic     [  BlockIdxWidth-1:0] fill_block_o,
    input  logic                           fill_take_i,
    input  logic                           fill_done_i,
    input  logic                           fill_retry_i,
    input  logic     [   MshrIdxWidth-1:0] fill_result_idx_i,
    input  logic     [    SetIdxWidth-1:0] fill_set_i,
    input  logic     [    WayIdxWidth-1:0] fill_way_i,
    // Filled lines still protected in one set
    input  logic     [    SetIdxWidth-1:0] protect_set_i,
    output logic     [           Ways-1:0] protect_ways_o,
    // Freeing, allowed by the owner of the waiting lists
    input  logic     [          Mshrs-1:0] free_ok_i,
    output logic     [          Mshrs-1:0] valid_o,
    output logic     [          Mshrs-1:0] filled_o,
    output logic                           idle_o
);

  logic [          Mshrs-1:0]                    valid_q;
  logic [          Mshrs-1:0]                    started_q;
  logic [          Mshrs-1:0]                    fetched_q;
  logic [          Mshrs-1:0]                    hash_sent_q;
  logic [          Mshrs-1:0]                    hash_done_q;
  logic [          Mshrs-1:0]                    released_q;
  logic [          Mshrs-1:0]                    fill_busy_q;
  logic [          Mshrs-1:0]                    filled_q;
  logic [          Mshrs-1:0][BlockIdxWidth-1:0] block_q;
  logic [          Mshrs-1:0][     SeqWidth-1:0] seq_q;
  logic [          Mshrs-1:0][  SetIdxWidth-1:0] set_q;
  logic [          Mshrs-1:0][  WayIdxWidth-1:0] way_q;
  logic [          Mshrs-1:0]                    hash_want;
  logic [          Mshrs-1:0]                    fill_want;
  logic [          Mshrs-1:0]                    free_now;
  logic [          Mshrs-1:0]                    released_now;
  logic [$clog2(Mshrs+1)-1:0]                    free_count;

  always_comb begin
    lookup_hit_o = 1'b0;
    lookup_idx_o = '0;
    alloc_idx_o  = '0;
    hash_idx_o   = '0;
    fill_idx_o   = '0;
    free_count   = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (valid_q[m] && block_q[m] == lookup_block_i) begin
        lookup_hit_o = 1'b1;
        lookup_idx_o = MshrIdxWidth'(m);
      end
      if (!valid_q[m]) alloc_idx_o = MshrIdxWidth'(m);
      if (hash_want[m]) hash_idx_o = MshrIdxWidth'(m);
      if (fill_want[m]) fill_idx_o = MshrIdxWidth'(m);
    end
    for (int m = 0; m < Mshrs; m++) begin
      free_count = free_count + {{($bits(free_count) - 1) {1'b0}}, !valid_q[m]};
    end
  end

  assign free_count_o = free_count;

  // Hash once fetched, fill once released, never under lock
  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      hash_want[m] = valid_q[m] && fetched_q[m] && !hash_sent_q[m];
      fill_want[m] = valid_q[m] && released_q[m] && !filled_q[m] && !fill_busy_q[m] && !lock_i;
      // Under lock the list is answered refused, the MSHR waits only for its own hash
      free_now[m]  = valid_q[m] && free_ok_i[m] && !fill_busy_q[m] &&
                     (filled_q[m] || (lock_i && hash_done_q[m]));
      released_now[m] = release_valid_i && valid_q[m] && started_q[m] && !released_q[m] &&
                        (release_i.early ? (seq_q[m] == release_i.seq)
                                         : seq_le(seq_q[m], release_i.seq));
    end
  end

  assign fetch_block_o = block_q[fetch_idx_i];
  assign hash_valid_o  = (hash_want != '0);
  assign hash_block_o  = block_q[hash_idx_o];
  assign check_seq_o   = seq_q[check_idx_i];
  assign check_block_o = block_q[check_idx_i];
  assign fill_valid_o  = (fill_want != '0);
  assign fill_block_o  = block_q[fill_idx_o];
  assign valid_o       = valid_q;
  assign filled_o      = filled_q;
  assign idle_o        = (valid_q == '0);

  always_comb begin
    protect_ways_o = '0;
    for (int m = 0; m < Mshrs; m++) begin
      if (valid_q[m] && filled_q[m] && set_q[m] == protect_set_i) begin
        protect_ways_o[way_q[m]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      started_q   <= '0;
      fetched_q   <= '0;
      hash_sent_q <= '0;
      hash_done_q <= '0;
      released_q  <= '0;
      fill_busy_q <= '0;
      filled_q    <= '0;
      block_q     <= '0;
      seq_q       <= '0;
      set_q       <= '0;
      way_q       <= '0;
    end else begin
      for (int m = 0; m < Mshrs; m++) begin
        if (free_now[m]) valid_q[m] <= 1'b0;
        if (released_now[m]) released_q[m] <= 1'b1;
      end
      if (alloc_i) begin
        valid_q[alloc_idx_o]     <= 1'b1;
        started_q[alloc_idx_o]   <= 1'b0;
        fetched_q[alloc_idx_o]   <= 1'b0;
        hash_sent_q[alloc_idx_o] <= 1'b0;
        hash_done_q[alloc_idx_o] <= 1'b0;
        released_q[alloc_idx_o]  <= 1'b0;
        fill_busy_q[alloc_idx_o] <= 1'b0;
        filled_q[alloc_idx_o]    <= 1'b0;
        block_q[alloc_idx_o]     <= lookup_block_i;
      end
      if (start_i) begin
        started_q[start_idx_i] <= 1'b1;
        seq_q[start_idx_i]     <= start_seq_i;
      end
      if (fetch_valid_i) begin
        fetched_q[fetch_idx_i] <= 1'b1;
      end
      if (hash_take_i) begin
        hash_sent_q[hash_idx_o] <= 1'b1;
      end
      if (hash_done_i) begin
        hash_done_q[hash_done_idx_i] <= 1'b1;
      end
      if (fill_take_i) begin
        fill_busy_q[fill_idx_o] <= 1'b1;
      end
      if (fill_done_i || fill_retry_i) begin
        fill_busy_q[fill_result_idx_i] <= 1'b0;
      end
      if (fill_done_i) begin
        filled_q[fill_result_idx_i] <= 1'b1;
        set_q[fill_result_idx_i]    <= fill_set_i;
        way_q[fill_result_idx_i]    <= fill_way_i;
      end
    end
  end

`ifndef SYNTHESIS
  alloc_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_count != '0 && !lookup_hit_o)
  else $error("MSHR allocated while full or for a block that has one");

  fetch_for_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_valid_i |-> valid_q[fetch_idx_i] && !fetched_q[fetch_idx_i])
  else $error("fetched block for an MSHR that does not wait for one");

  hash_done_for_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_done_i |-> valid_q[hash_done_idx_i] && hash_sent_q[hash_done_idx_i] &&
                                   !hash_done_q[hash_done_idx_i])
  else $error("MSHR hash result without a request");

  released_after_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released_q & ~fetched_q & valid_q) == '0)
  else $error("MSHR released before its block arrived");

  one_block_one_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !lookup_hit_o)
  else $error("second MSHR for one block");

  start_after_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> valid_q[start_idx_i] && !started_q[start_idx_i])
  else $error("chain start for an MSHR that is not waiting for one");
`endif

endmodule
