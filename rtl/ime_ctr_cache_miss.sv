// Misses of the counter cache: MSHRs, the requests waiting on them, and their replays

// A request whose block misses allocates an MSHR or joins the one that fetches its block, and
// waits in that MSHR's list until the verified block has been filled. Writes of a page under
// re-encryption wait in the overflow list. A list is replayed through the cache's entry, and
// an MSHR is freed once its list is empty and none of its replays is still on the way.
module ime_ctr_cache_miss
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter int unsigned WaitEntries = 40,
    parameter int unsigned ReplayDepth = 4,
    localparam int unsigned Mshrs = Cfg.ctr_mshrs,
    localparam int unsigned Lists = Mshrs + 1,
    localparam int unsigned ListIdxWidth = $clog2(Lists),
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned Ways = Cfg.ctr_ways,
    localparam int unsigned MshrIdxWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned SetIdxWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              lock_i,
    input  logic                                              fault_pending_i,
    input  logic                                              drain_i,
    // Lookup and allocation in the second stage
    input  logic      [  BlockIdxWidth-1:0]                   lookup_block_i,
    output logic                                              lookup_hit_o,
    output logic      [   MshrIdxWidth-1:0]                   lookup_idx_o,
    input  logic                                              alloc_i,
    output logic      [   MshrIdxWidth-1:0]                   alloc_idx_o,
    output logic      [$clog2(Mshrs+1)-1:0]                   free_count_o,
    // VERI chain start
    input  logic                                              start_i,
    input  logic      [   MshrIdxWidth-1:0]                   start_idx_i,
    input  logic      [       SeqWidth-1:0]                   start_seq_i,
    // Fetched blocks and their hashes
    input  logic                                              fetch_valid_i,
    input  logic      [   MshrIdxWidth-1:0]                   fetch_idx_i,
    output logic      [  BlockIdxWidth-1:0]                   fetch_block_o,
    output logic                                              hash_valid_o,
    output logic      [   MshrIdxWidth-1:0]                   hash_idx_o,
    output logic      [  BlockIdxWidth-1:0]                   hash_block_o,
    input  logic                                              hash_take_i,
    input  logic                                              hash_done_i,
    input  logic      [   MshrIdxWidth-1:0]                   hash_done_idx_i,
    input  logic      [   MshrIdxWidth-1:0]                   check_idx_i,
    output logic      [       SeqWidth-1:0]                   check_seq_o,
    output logic      [  BlockIdxWidth-1:0]                   check_block_o,
    // Releases and fills
    input  logic                                              release_valid_i,
    input  release_t                                          release_i,
    output logic                                              fill_valid_o,
    output logic      [   MshrIdxWidth-1:0]                   fill_idx_o,
    output logic      [  BlockIdxWidth-1:0]                   fill_block_o,
    input  logic                                              fill_take_i,
    input  logic                                              fill_done_i,
    input  logic                                              fill_retry_i,
    input  logic      [   MshrIdxWidth-1:0]                   fill_result_idx_i,
    input  logic      [    SetIdxWidth-1:0]                   fill_set_i,
    input  logic      [    WayIdxWidth-1:0]                   fill_way_i,
    input  logic      [    SetIdxWidth-1:0]                   protect_set_i,
    output logic      [           Ways-1:0]                   protect_ways_o,
    // Requests set to wait by the fourth stage
    input  logic                                              append_i,
    input  logic      [   ListIdxWidth-1:0]                   append_list_i,
    input  wait_req_t                                         append_req_i,
    // Replays into the entry
    input  logic                                              overflow_pending_i,
    input  logic                                              replay_room_i,
    output logic                                              replay_valid_o,
    output logic      [   ListIdxWidth-1:0]                   replay_list_o,
    output wait_req_t                                         replay_req_o,
    // Requests of the second and third stages about to join an MSHR, and replays leaving
    input  logic      [                1:0]                   join_i,
    input  logic      [                1:0][MshrIdxWidth-1:0] join_idx_i,
    input  logic                                              done_i,
    input  logic      [   ListIdxWidth-1:0]                   done_list_i,
    output logic                                              idle_o
);

  logic [       Mshrs-1:0] mshr_free_ok;
  logic [       Mshrs-1:0] mshr_valid;
  logic [       Mshrs-1:0] mshr_filled;
  logic                    mshr_idle;
  logic                    pop;
  logic [ListIdxWidth-1:0] pop_list;
  logic [       Lists-1:0] list_empty;
  logic                    wait_full;
  logic                    wait_idle;

  ime_ctr_cache_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lock_i           (lock_i),
      .lookup_block_i   (lookup_block_i),
      .lookup_hit_o     (lookup_hit_o),
      .lookup_idx_o     (lookup_idx_o),
      .alloc_i          (alloc_i),
      .alloc_idx_o      (alloc_idx_o),
      .free_count_o     (free_count_o),
      .start_i          (start_i),
      .start_idx_i      (start_idx_i),
      .start_seq_i      (start_seq_i),
      .fetch_valid_i    (fetch_valid_i),
      .fetch_idx_i      (fetch_idx_i),
      .fetch_block_o    (fetch_block_o),
      .hash_valid_o     (hash_valid_o),
      .hash_idx_o       (hash_idx_o),
      .hash_block_o     (hash_block_o),
      .hash_take_i      (hash_take_i),
      .hash_done_i      (hash_done_i),
      .hash_done_idx_i  (hash_done_idx_i),
      .check_idx_i      (check_idx_i),
      .check_seq_o      (check_seq_o),
      .check_block_o    (check_block_o),
      .release_valid_i  (release_valid_i),
      .release_i        (release_i),
      .fill_valid_o     (fill_valid_o),
      .fill_idx_o       (fill_idx_o),
      .fill_block_o     (fill_block_o),
      .fill_take_i      (fill_take_i),
      .fill_done_i      (fill_done_i),
      .fill_retry_i     (fill_retry_i),
      .fill_result_idx_i(fill_result_idx_i),
      .fill_set_i       (fill_set_i),
      .fill_way_i       (fill_way_i),
      .protect_set_i    (protect_set_i),
      .protect_ways_o   (protect_ways_o),
      .free_ok_i        (mshr_free_ok),
      .valid_o          (mshr_valid),
      .filled_o         (mshr_filled),
      .idle_o           (mshr_idle)
  );

  ime_ctr_cache_wait #(
      .Entries(WaitEntries),
      .Lists  (Lists)
  ) u_wait (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_i      (append_i),
      .append_list_i (append_list_i),
      .append_req_i  (append_req_i),
      .pop_i         (pop),
      .pop_list_i    (pop_list),
      .replay_valid_o(replay_valid_o),
      .replay_list_o (replay_list_o),
      .replay_req_o  (replay_req_o),
      .empty_o       (list_empty),
      .full_o        (wait_full),
      .idle_o        (wait_idle)
  );

  ime_ctr_cache_replay #(
      .Mshrs      (Mshrs),
      .ReplayDepth(ReplayDepth)
  ) u_replay (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lock_i            (lock_i),
      .fault_pending_i   (fault_pending_i),
      .drain_i           (drain_i),
      .overflow_pending_i(overflow_pending_i),
      .list_empty_i      (list_empty),
      .mshr_valid_i      (mshr_valid),
      .mshr_filled_i     (mshr_filled),
      .mshr_free_ok_o    (mshr_free_ok),
      .replay_room_i     (replay_room_i),
      .pop_o             (pop),
      .pop_list_o        (pop_list),
      .join_i            (join_i),
      .join_idx_i        (join_idx_i),
      .append_i          (append_i),
      .append_list_i     (append_list_i),
      .done_i            (done_i),
      .done_list_i       (done_list_i)
  );

  assign idle_o = mshr_idle && wait_idle && (list_empty == '1);

`ifndef SYNTHESIS
  wait_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append_i |-> !wait_full)
  else $error("more waiting requests than line slots");
`endif

endmodule
