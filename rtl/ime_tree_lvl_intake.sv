// Chain intake of one tree level

// Chains from the level below wait in a two-entry FIFO. The head chain is decoded against
// the buffer, cache and node table lookups of this cycle into what its intake does, and
// into the chain queue entry and buffer entry it would take. It is taken when the level
// chooses the intake as its central operation. A buffered node is read from its row like a
// cached one, so its expected entry and a copy of it both come a cycle later.
module ime_tree_lvl_intake
  import ime_pkg::*;
  import ime_tree_lvl_pkg::*;
#(
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned Slots = 8,
    parameter int unsigned NodeWidth = 8,
    parameter int unsigned PinCountWidth = 4,
    parameter type chain_t = chain_msg_t,
    parameter type chain_entry_t = logic,
    parameter type buf_entry_t = logic,
    parameter type node_slot_t = logic,
    localparam int unsigned QueueWidth = $clog2(QueueDepth),
    localparam int unsigned SlotIdxWidth = $clog2(Slots),
    localparam int unsigned OffsetWidth = 3
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             alive_i,
    // Chains from the level below
    input  logic                             chain_valid_i,
    input  chain_t                           chain_i,
    input  logic         [PinCountWidth-1:0] chain_pins_i,
    output logic                             chain_ready_o,
    // Head chain
    output logic                             valid_o,
    output chain_t                           msg_o,
    output logic         [PinCountWidth-1:0] pins_o,
    output logic         [    NodeWidth-1:0] node_o,
    output logic         [    NodeWidth-1:0] node_next_o,
    output logic         [  OffsetWidth-1:0] offset_o,
    input  logic                             take_i,
    // Lookups of the head node
    input  logic                             buf_hit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  buf_entry_t                       buf_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             cache_hit_i,
    input  logic                             slot_hit_i,
    input  logic         [ SlotIdxWidth-1:0] slot_found_i,
    input  logic                             slot_free_i,
    input  logic         [ SlotIdxWidth-1:0] slot_new_i,
    input  node_slot_t   [        Slots-1:0] slots_i,
    input  logic                             chain_full_i,
    input  logic                             buf_full_i,
    // Decision
    output logic                             stall_o,
    output logic                             update_o,
    output logic                             miss_o,
    output logic                             merge_o,
    output logic                             copy_o,
    output logic                             trusted_update_o,
    output logic                             read_o,
    output logic                             need_entry_o,
    output logic                             need_slot_o,
    output logic         [ SlotIdxWidth-1:0] slot_o,
    output chain_entry_t                     new_chain_o,
    output buf_entry_t                       new_entry_o,
    output logic                             merge_previous_o,
    output logic         [   QueueWidth-1:0] previous_waiter_o
);

  typedef struct packed {
    chain_t                   msg;
    logic [PinCountWidth-1:0] pins;
  } intake_t;

  // Intake FIFO of two entries. It is kept here rather than in ime_fifo because the tag
  // lookup needs the head node of the next cycle.
  intake_t       fifo_q      [2];
  logic          in_ready;
  intake_t       in_data;
  intake_t       intake;
  logic          read_ptr_q;
  logic          read_ptr_d;
  logic          write_ptr_q;
  logic    [1:0] count_q;
  logic          push;
  logic          pop;

  // No transfer is taken before the first cycle after reset
  assign chain_ready_o = in_ready && alive_i;

  assign in_data       = '{msg: chain_i, pins: chain_pins_i};
  assign in_ready      = (count_q != 2'd2);
  assign valid_o       = (count_q != 2'd0);
  assign intake        = fifo_q[read_ptr_q];
  assign push          = chain_valid_i && alive_i && in_ready;
  assign pop           = valid_o && take_i;
  assign read_ptr_d    = read_ptr_q ^ pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= 1'b0;
      write_ptr_q <= 1'b0;
      count_q     <= '0;
    end else begin
      read_ptr_q  <= read_ptr_d;
      write_ptr_q <= write_ptr_q ^ push;
      count_q     <= count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) fifo_q[write_ptr_q] <= in_data;
  end

  // Head node of the next cycle, formed for both outcomes of the take, which settles last
  logic [NodeWidth-1:0] next_kept;
  logic [NodeWidth-1:0] next_taken;

  assign next_kept = NodeWidth'(((push && write_ptr_q == read_ptr_q) ? chain_i.index :
                                 fifo_q[read_ptr_q].msg.index) >> OffsetWidth);
  assign next_taken = NodeWidth'(((push && write_ptr_q != read_ptr_q) ? chain_i.index :
                                  fifo_q[!read_ptr_q].msg.index) >> OffsetWidth);
  assign node_next_o = pop ? next_taken : next_kept;

  // Decision
  chain_t msg;
  logic   cache_hit;
  logic   pending;

  assign msg      = intake.msg;
  assign msg_o    = msg;
  assign pins_o   = intake.pins;
  assign node_o   = NodeWidth'(msg.index >> OffsetWidth);
  assign offset_o = msg.index[OffsetWidth-1:0];
  assign update_o = (msg.op == ChainUpd);

  always_comb begin
    slot_o = slot_hit_i ? slot_found_i : slot_new_i;
    cache_hit = !buf_hit_i && cache_hit_i;
    miss_o = !buf_hit_i && !cache_hit_i;
    // A node whose fetch has not been loaded for its check yet takes no other chain, except
    // an update that needs no expected entry from it, which lands under the row's mask
    // while the node is still on its way
    pending = buf_hit_i && (buf_entry_i.state != BufReady) &&
              !(buf_entry_i.state == BufFetch && update_o && !msg.child_fetched);
    // An update to a version that a job has read takes a new entry while the buffer has room,
    // so that the version still pops when its own chain passes. With the buffer full it folds
    // into that version's row instead, and the node's next job covers it, so chains never
    // queue behind a full buffer for a node that is already buffered.
    merge_o = update_o && buf_hit_i && (!buf_entry_i.sealed || buf_full_i);
    copy_o = update_o && ((cache_hit && msg.spec) ||
                          (buf_hit_i && buf_entry_i.sealed && !buf_full_i));
    trusted_update_o = update_o && cache_hit && !msg.spec;
    need_entry_o = miss_o || copy_o;
    need_slot_o = update_o || miss_o;
    read_o = !miss_o && (msg.child_fetched || copy_o);
    // With the buffer full only a miss or a copy of a cached line waits for an entry. The
    // sealed bit is left out of this term, which keeps its lookup off the stall path.
    stall_o           = chain_full_i || pending ||
                        ((miss_o || (update_o && cache_hit && msg.spec)) && buf_full_i) ||
                        (need_slot_o && !slot_hit_i && !slot_free_i);
  end

  // Chain queue entry and buffer entry of the intake
  always_comb begin
    new_chain_o         = '0;
    new_chain_o.seq     = msg.seq;
    new_chain_o.update  = update_o;
    new_chain_o.fetched = miss_o;
    new_chain_o.spec    = !cache_hit || msg.spec;
    new_chain_o.trusted = cache_hit && !update_o;
    new_chain_o.slot    = slot_o;
    new_chain_o.node    = node_o;
    new_chain_o.offset  = offset_o;
    if (update_o) begin
      new_chain_o.state = ChainWait;
    end else if (miss_o) begin
      new_chain_o.state = ChainForward;
    end else begin
      new_chain_o.state = ChainEnd;
    end

    new_entry_o              = '0;
    new_entry_o.state        = miss_o ? BufFetch : BufReady;
    new_entry_o.node         = node_o;
    new_entry_o.seq          = msg.seq;
    new_entry_o.dirty        = update_o;
    new_entry_o.fetch_seq    = msg.seq;
    new_entry_o.fetch_expect = msg.child_fetched;
    new_entry_o.fetch_offset = offset_o;
    new_entry_o.slot         = slot_o;

    // The older waiter on this node is merged into the new version
    merge_previous_o         = update_o && slot_hit_i && slots_i[slot_o].waiting;
    previous_waiter_o        = slots_i[slot_o].waiter;
  end

`ifndef SYNTHESIS
  take_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_o && !stall_o)
  else $error("ime_tree_lvl_intake chain taken while stalled");

  chain_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !take_i |=> valid_o && $stable(
      intake
  ))
  else $error("ime_tree_lvl_intake head chain changed before it was taken");

  fifo_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 2'd2)
  else $error("ime_tree_lvl_intake FIFO count out of range");

  no_ready_in_reset :
  assert property (@(posedge clk_i) !alive_i |-> !chain_ready_o)
  else $error("ime_tree_lvl ready before the first cycle after reset");

  entry_stall_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o |-> (((miss_o || (update_o && cache_hit && msg.spec)) && buf_full_i) ==
                                (need_entry_o && buf_full_i)))
  else $error("ime_tree_lvl_intake full-buffer stall differs from the entry the intake needs");

  one_intake_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $onehot0(
      {merge_o, copy_o, trusted_update_o}
  ))
  else $error("ime_tree_lvl_intake update decoded two ways");
`endif

endmodule
