// Chain queue and chain records of one tree level

// Chains are taken in at the tail in seq order and leave from the head in the same order,
// once their state is final. Hash results and merges update entries anywhere in the queue.
// The hash results live in a RAM beside the state, written through a port register, and a
// chain counts as hashed once its result has landed. The head's result is read from an
// address registered as the head moves, so a hashed head leaves one cycle after it becomes
// the head. The head sends its end record to ime_pverify as it leaves.
module ime_tree_lvl_chain
  import ime_pkg::*;
  import ime_tree_lvl_pkg::*;
#(
    parameter int unsigned Level = 1,
    parameter int unsigned Depth = 4,
    parameter type chain_t = chain_msg_t,
    parameter type chain_entry_t = logic,
    localparam int unsigned IdxWidth = $clog2(Depth)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Intake at the tail, and the older waiter it merges
    input  logic                          push_i,
    input  chain_entry_t                  push_entry_i,
    input  logic                          merge_i,
    input  logic         [  IdxWidth-1:0] merge_chain_i,
    output logic         [  IdxWidth-1:0] tail_o,
    output logic                          full_o,
    // Hash results and job submission
    input  logic                          hash_valid_i,
    input  logic         [  IdxWidth-1:0] hash_chain_i,
    input  logic         [EntryWidth-1:0] hash_entry_i,
    input  logic                          submit_i,
    input  logic         [  IdxWidth-1:0] submit_chain_i,

    // Emission to the level above
    output logic                     chain_valid_o,
    output chain_t                   chain_o,
    input  logic                     chain_ready_i,
    // End records to ime_pverify
    output logic                     end_valid_o,
    output end_rec_t                 end_o,
    // Whole queue
    output logic         [Depth-1:0] valid_o,
    output chain_entry_t [Depth-1:0] entries_o
);

  if ((Depth & (Depth - 1)) != 0 || Depth < 2) begin : g_depth_check
    $error("ime_tree_lvl_chain needs a power-of-two depth of at least 2");
  end

  localparam logic [LevelWidth-1:0] ThisLevel = LevelWidth'(Level);

  typedef logic [IdxWidth-1:0] idx_t;

  logic         [     Depth-1:0] chain_valid_q;
  chain_entry_t [     Depth-1:0] chain_q;
  idx_t                          chain_head_q;
  idx_t                          chain_tail_q;
  idx_t                          head_next;

  // Hash result RAM and its port registers
  logic                          hash_we_q;
  idx_t                          hash_waddr_q;
  logic         [EntryWidth-1:0] hash_wdata_q;
  idx_t                          hash_raddr_q;
  logic         [EntryWidth-1:0] head_hash;
  logic                          head_hash_valid_q;

  assign valid_o   = chain_valid_q;
  assign entries_o = chain_q;
  assign tail_o    = chain_tail_q;
  assign full_o    = chain_valid_q[chain_tail_q];

  // Emission from the head
  // Fields for the wait and hash states are not used at emission
  /* verilator lint_off UNUSEDSIGNAL */
  chain_entry_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         head_final;
  logic         head_sends_chain;
  logic         head_ready;
  logic         emit;

  assign head = chain_q[chain_head_q];
  assign head_final        = (head.state == ChainEnd) || (head.state == ChainForward) ||
                             (head.state == ChainHashed);

  assign head_sends_chain = (head.state == ChainForward) || (head.state == ChainHashed);
  assign head_ready = chain_valid_q[chain_head_q] && head_final &&
                      (head.state != ChainHashed || head_hash_valid_q);
  assign emit = head_ready && (!head_sends_chain || chain_ready_i);
  assign head_next = emit ? chain_head_q + 1'b1 : chain_head_q;


  always_comb begin
    chain_valid_o         = head_ready && head_sends_chain;
    chain_o               = '0;
    chain_o.op            = (head.state == ChainHashed) ? ChainUpd : ChainVeri;
    chain_o.spec          = (head.state == ChainHashed) && head.spec;
    chain_o.child_fetched = head.fetched;
    chain_o.seq           = head.seq;
    chain_o.index         = BlockIdxWidth'(head.node);
    chain_o.entry         = (head.state == ChainHashed) ? head_hash : '0;
  end

  assign end_valid_o = emit && (head.state == ChainEnd);
  assign end_o = '{seq: head.seq, level: ThisLevel, trusted: head.trusted};

  // Queue update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= '0;
      chain_head_q  <= '0;
      chain_tail_q  <= '0;
      for (int unsigned q = 0; q < Depth; q++) chain_q[q] <= '0;
    end else begin
      if (emit) begin
        chain_valid_q[chain_head_q] <= 1'b0;
        chain_head_q                <= chain_head_q + 1'b1;
      end

      if (hash_we_q) chain_q[hash_waddr_q].state <= ChainHashed;

      if (push_i) begin
        chain_valid_q[chain_tail_q] <= 1'b1;
        chain_q[chain_tail_q]       <= push_entry_i;
        chain_tail_q                <= chain_tail_q + 1'b1;
        // A merged waiter that fetched the node here goes on as VERI, so its check is paired
        if (merge_i) begin
          chain_q[merge_chain_i].state <= chain_q[merge_chain_i].fetched ? ChainForward : ChainEnd;
        end
      end

      if (submit_i) chain_q[submit_chain_i].state <= ChainHashing;

    end
  end

  ime_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryWidth)
  ) u_hash (
      .clk_i  (clk_i),
      .we_i   (hash_we_q),
      .waddr_i(hash_waddr_q),
      .wdata_i(hash_wdata_q),
      .re_i   (1'b1),
      .raddr_i(hash_raddr_q),
      .rdata_o(head_hash)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_we_q         <= 1'b0;
      hash_waddr_q      <= '0;
      hash_raddr_q      <= '0;
      head_hash_valid_q <= 1'b0;
    end else begin
      hash_we_q         <= hash_valid_i;
      hash_waddr_q      <= hash_chain_i;
      hash_raddr_q      <= head_next;
      head_hash_valid_q <= chain_valid_q[chain_head_q] && (head.state == ChainHashed) && !emit;
    end
  end

  always_ff @(posedge clk_i) begin
    hash_wdata_q <= hash_entry_i;
  end

`ifndef SYNTHESIS
  head_hash_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hash_raddr_q == chain_head_q)
  else $error("ime_tree_lvl_chain hash read address differs from the head");

  chain_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chain_valid_o && !chain_ready_i |=> chain_valid_o && $stable(
      chain_o
  ))
  else $error("ime_tree_lvl chain output changed while stalled");

  chain_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else $error("ime_tree_lvl chain queue overflow");

  hash_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_valid_i |->
                   chain_valid_q[hash_chain_i] && chain_q[hash_chain_i].state == ChainHashing)
  else $error("ime_tree_lvl hash result for a chain that is not hashing");

  merged_waiter_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i && merge_i |-> chain_q[merge_chain_i].state == ChainWait)
  else $error("ime_tree_lvl merged a chain that was not waiting");

  submit_on_waiting_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   submit_i |->
                   chain_valid_q[submit_chain_i] && chain_q[submit_chain_i].state == ChainWait)
  else $error("ime_tree_lvl_chain job submitted for a chain that is not waiting");

  occupied_between_head_and_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (chain_head_q == chain_tail_q) |->
                   (chain_valid_q == '0) || (chain_valid_q == '1))
  else $error("ime_tree_lvl_chain valid bits disagree with the head and tail");
`endif

endmodule
