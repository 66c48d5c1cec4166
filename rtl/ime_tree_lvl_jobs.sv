// Node table and hash requests of one tree level

// A node is active while a queued UPD chain names its slot, a hash job on it is out, or a
// chain waits to submit one. Every node has at most one active slot and at most one job in
// ime_aes. The newest waiting chain of a node takes the next job, and one request waits in
// a register until ime_aes takes it.
module ime_tree_lvl_jobs
  import ime_pkg::*;
  import ime_tree_lvl_pkg::*;
#(
    parameter int unsigned Level = 1,
    parameter int unsigned Slots = 8,
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned NodeWidth = 8,
    parameter int unsigned Queries = 1,
    parameter type chain_entry_t = logic,
    parameter type node_slot_t = logic,
    parameter type hash_req_t = aes_req_t,
    localparam int unsigned SlotIdxWidth = $clog2(Slots),
    localparam int unsigned QueueWidth = $clog2(QueueDepth)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Chains that hold a slot
    input  logic         [  QueueDepth-1:0]                chain_valid_i,
    input  chain_entry_t [  QueueDepth-1:0]                chain_entries_i,
    // Active slot of a node, query 0 also returns its index
    input  logic         [     Queries-1:0][NodeWidth-1:0] query_node_i,
    output logic         [     Queries-1:0]                query_hit_o,
    output logic         [SlotIdxWidth-1:0]                query_slot_o,
    output logic                                           free_o,
    output logic         [SlotIdxWidth-1:0]                free_slot_o,
    // Oldest slot with a waiter and no job
    output logic                                           submit_found_o,
    output logic         [   NodeWidth-1:0]                submit_node_o,
    output logic         [   NodeWidth-1:0]                submit_node_next_o,
    output logic         [  QueueWidth-1:0]                submit_chain_o,
    // Intake claims a slot
    input  logic                                           claim_i,
    input  logic                                           claim_new_i,
    input  logic         [SlotIdxWidth-1:0]                claim_slot_i,
    input  logic         [   NodeWidth-1:0]                claim_node_i,
    input  logic                                           claim_job_i,
    input  logic                                           claim_wait_i,
    input  logic         [  QueueWidth-1:0]                claim_waiter_i,
    // Job submitted on the submit slot, and a job returned
    input  logic                                           submit_i,
    input  logic                                           done_i,
    input  logic         [SlotIdxWidth-1:0]                done_slot_i,
    // Next hash request
    input  logic                                           job_valid_i,
    input  logic         [   NodeWidth-1:0]                job_node_i,
    input  tree_node_t                                     job_data_i,
    input  logic                                           job_check_i,
    input  logic         [ AesTagWidth-2:0]                job_index_i,
    output logic                                           pending_o,
    output logic                                           hash_valid_o,
    output hash_req_t                                      hash_req_o,
    input  logic                                           hash_ready_i,
    // Whole table
    output logic         [       Slots-1:0]                active_o,
    output node_slot_t   [       Slots-1:0]                slots_o
);

  typedef logic [SlotIdxWidth-1:0] slot_idx_t;

  function automatic hash_req_t node_job(logic [NodeWidth-1:0] node, tree_node_t data, logic check,
                                         logic [AesTagWidth-2:0] index);
    hash_req_t    req;
    cmac_header_t header;
    header   = '{level: 8'(Level), zero: '0, index: 64'(node)};
    req      = '0;
    req.kind = AesCmac;
    req.key  = KeyTree;
    req.tag  = {check, index};
    req.msg  = {header, data};
    return req;
  endfunction

  node_slot_t [Slots-1:0] slot_q;
  node_slot_t [Slots-1:0] slot_d;
  logic       [Slots-1:0] slot_active;
  slot_idx_t              submit_slot;
  logic                   hash_pending_q;
  hash_req_t              hash_q;

  assign active_o = slot_active;
  assign slots_o  = slot_q;

  // Every search below is a parallel reduction over its vector, not a loop of muxes
  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      logic [QueueDepth-1:0] named;
      for (int unsigned q = 0; q < QueueDepth; q++) begin
        named[q] = chain_valid_i[q] && chain_entries_i[q].update &&
                   (chain_entries_i[q].slot == slot_idx_t'(s));
      end
      slot_active[s] = (|named) || slot_q[s].job || slot_q[s].waiting;
    end
  end

  // Lookups
  logic [Slots-1:0] query_match;

  always_comb begin
    for (int unsigned n = 0; n < Queries; n++) begin
      logic [Slots-1:0] match;
      for (int unsigned s = 0; s < Slots; s++) begin
        match[s] = slot_active[s] && (slot_q[s].node == query_node_i[n]);
      end
      query_hit_o[n] = |match;
      if (n == 0) query_match = match;
    end
    query_slot_o = slot_idx_t'(onehot_index(pick_t'(query_match)));
  end

  logic [Slots-1:0] slot_idle;
  logic [Slots-1:0] free_pick;
  logic [Slots-1:0] submit_ready;
  logic [Slots-1:0] submit_pick;

  always_comb begin
    slot_idle   = ~slot_active;
    free_pick   = Slots'(first_one(pick_t'(slot_idle)));
    free_o      = |slot_idle;
    free_slot_o = slot_idx_t'(onehot_index(pick_t'(free_pick)));
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) submit_ready[s] = slot_q[s].waiting && !slot_q[s].job;
    submit_pick    = Slots'(first_one(pick_t'(submit_ready)));
    submit_found_o = |submit_ready;
    submit_slot    = slot_idx_t'(onehot_index(pick_t'(submit_pick)));
    submit_node_o  = slot_q[submit_slot].node;
    submit_chain_o = slot_q[submit_slot].waiter;
  end

  // Slot update, formed with and without the intake's claim
  node_slot_t [Slots-1:0] slot_kept;
  node_slot_t [Slots-1:0] slot_claimed;

  always_comb begin
    slot_kept = slot_q;
    if (done_i) slot_kept[done_slot_i].job = 1'b0;
    if (submit_i) begin
      slot_kept[submit_slot].job     = 1'b1;
      slot_kept[submit_slot].waiting = 1'b0;
    end

    // A fetched node holds its slot's job from intake until its check returns
    slot_claimed = slot_kept;
    if (claim_new_i) begin
      slot_claimed[claim_slot_i].node = claim_node_i;
      slot_claimed[claim_slot_i].job  = claim_job_i;
    end
    if (claim_wait_i) begin
      slot_claimed[claim_slot_i].waiting = 1'b1;
      slot_claimed[claim_slot_i].waiter  = claim_waiter_i;
    end

    slot_d = claim_i ? slot_claimed : slot_kept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) slot_q[s] <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  // Submit node of the next cycle, for the tag read a cycle ahead. It is found for both
  // outcomes of the claim, because the claim follows the intake decision, which settles last.
  function automatic logic [NodeWidth-1:0] next_submit_node(node_slot_t [Slots-1:0] slot);
    logic      [Slots-1:0] ready;
    slot_idx_t             pick;
    for (int unsigned s = 0; s < Slots; s++) ready[s] = slot[s].waiting && !slot[s].job;
    pick = slot_idx_t'(onehot_index(first_one(pick_t'(ready))));
    return slot[pick].node;
  endfunction

  logic [NodeWidth-1:0] submit_next_kept;
  logic [NodeWidth-1:0] submit_next_claimed;

  assign submit_next_kept    = next_submit_node(slot_kept);
  assign submit_next_claimed = next_submit_node(slot_claimed);
  assign submit_node_next_o  = claim_i ? submit_next_claimed : submit_next_kept;

  // Hash request register
  assign pending_o    = hash_pending_q;
  assign hash_valid_o = hash_pending_q;
  assign hash_req_o   = hash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_pending_q <= 1'b0;
      hash_q         <= '0;
    end else begin
      if (hash_pending_q && hash_ready_i) hash_pending_q <= 1'b0;
      if (job_valid_i) begin
        hash_pending_q <= 1'b1;
        hash_q         <= node_job(job_node_i, job_data_i, job_check_i, job_index_i);
      end
    end
  end

`ifndef SYNTHESIS
  hash_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_valid_o && !hash_ready_i |=> hash_valid_o && $stable(
      hash_req_o
  ))
  else $error("ime_tree_lvl hash request changed while stalled");

  one_request_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> !hash_pending_q)
  else $error("ime_tree_lvl_jobs request overwritten before ime_aes took it");

  one_slot_per_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nodes_unique())
  else $error("ime_tree_lvl two node table slots for one node");

  claim_free_or_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   claim_i |-> (claim_new_i ? !slot_active[claim_slot_i]
                                            : slot_q[claim_slot_i].node == claim_node_i))
  else $error("ime_tree_lvl_jobs intake claimed a slot of another node");

  // The slot update applies a submit before a claim, which is right only because the two
  // never meet
  claim_without_submit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_i |-> !submit_i)
  else $error("ime_tree_lvl_jobs claim and submit in one cycle");

  submit_without_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   submit_i |-> submit_found_o && !slot_q[submit_slot].job)
  else $error("ime_tree_lvl_jobs second job submitted on one node");

  done_has_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> slot_q[done_slot_i].job)
  else $error("ime_tree_lvl_jobs job returned on a slot without one");

  function automatic logic nodes_unique();
    logic unique_nodes;
    unique_nodes = 1'b1;
    for (int unsigned a = 0; a < Slots; a++) begin
      for (int unsigned b = a + 1; b < Slots; b++) begin
        if (slot_active[a] && slot_active[b] && slot_q[a].node == slot_q[b].node) begin
          unique_nodes = 1'b0;
        end
      end
    end
    return unique_nodes;
  endfunction
`endif

endmodule
