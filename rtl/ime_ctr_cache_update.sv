// Fourth stage of the counter cache: answer, increment, persist, fill and sweep

// A read hit is answered with its counter, a write hit raises its minor and starts an UPD
// chain, and every Nth increment of a line persists the block. A write that finds its page
// overflowing waits, or is refused in a drain. A fill copies the released block from the
// fetch store into the chosen way and hands a dirty victim, read in the same cycle, to the
// write-back register, or is retried while that register is taken. The commit of a re-encrypted page writes major+1 with every minor at
// zero, persists it and starts its chain like an increment. Store writes leave this stage as
// decisions and are registered at the store pins.
module ime_ctr_cache_update
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter type op_t = logic,
    parameter type way_state_t = logic,
    parameter type desc_t = logic,
    parameter int unsigned PersistCountWidth = 3,
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned Ways = Cfg.ctr_ways,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned SetIdxWidth = (Sets > 1) ? SetBits : 1,
    localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned LineAddrWidth = $clog2(Cfg.ctr_lines),
    localparam int unsigned ListIdxWidth = $clog2(Cfg.ctr_mshrs + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Tag-set initialization after reset
    output logic                           init_o,
    input  logic                           drain_i,
    // Operation in the fourth stage
    input  logic                           valid_i,
    // The whole operation comes in, each stage uses its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                            op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  action_e                        act_i,
    input  way_state_t                     way_state_i,
    input  logic       [    LineWidth-1:0] data_rdata_i,
    input  logic       [    LineWidth-1:0] fetch_rdata_i,
    input  logic       [              3:0] n_i,
    // Store writes, registered at the store pins
    output logic       [         Ways-1:0] tag_we_o,
    output logic       [  SetIdxWidth-1:0] tag_waddr_o,
    output way_state_t                     tag_wdata_o,
    output logic                           data_we_o,
    output logic       [LineAddrWidth-1:0] data_waddr_o,
    output logic       [    LineWidth-1:0] data_wdata_o,
    // Counter answers, metadata requests and victim write-backs
    output logic                           out_push_o,
    output line_ctr_t                      out_o,
    output logic                           desc_push_o,
    output desc_t                          desc_o,
    output logic                           victim_o,
    output logic       [BlockIdxWidth-1:0] victim_block_o,
    input  logic                           victim_room_i,
    // Fill outcome for its MSHR
    output logic                           fill_done_o,
    output logic                           fill_retry_o,
    // Increments and chains
    output logic                           increment_o,
    output logic       [LineAddrWidth-1:0] row_o,
    output logic                           chain_start_o,
    output chain_op_e                      chain_start_op_o,
    // Waiting lists
    output logic                           wait_append_o,
    output logic       [ ListIdxWidth-1:0] wait_append_list_o,
    // Page overflow hand-off
    output logic                           overflow_valid_o,
    output logic       [BlockIdxWidth-1:0] overflow_block_o,
    output logic       [   MajorWidth-1:0] overflow_major_o,
    output ctr_block_t                     overflow_ctr_o,
    input  logic                           overflow_ready_i,
    // Re-encryption finished, and the commit that follows
    input  logic                           reenc_done_valid_i,
    output logic                           reenc_done_ready_o,
    input  logic                           reenc_done_ok_i,
    output logic                           commit_valid_o,
    output logic       [BlockIdxWidth-1:0] commit_block_o,
    input  logic                           commit_take_i,
    output logic                           hold_valid_o,
    output logic       [BlockIdxWidth-1:0] hold_block_o
);

  localparam int unsigned LineTagWidth = BlockIdxWidth - SetBits;
  localparam logic [ListIdxWidth-1:0] OverflowList = ListIdxWidth'(Cfg.ctr_mshrs);
  localparam logic [MaxMinorWidth-1:0] MinorMax = MaxMinorWidth'((1 << Cfg.minor_width) - 1);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BlockIdxWidth-1:0] block_of(logic [LineIdxWidth-1:0] line);
    return line[LineIdxWidth-1:PageOffsetWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LineTagWidth-1:0] tag_of(logic [BlockIdxWidth-1:0] block);
    return LineTagWidth'(block >> SetBits);
  endfunction

  function automatic logic [BlockIdxWidth-1:0] block_at(logic [LineTagWidth-1:0] tag,
                                                        logic [SetIdxWidth-1:0] set);
    logic [BlockIdxWidth-1:0] block;
    block = BlockIdxWidth'(tag) << SetBits;
    if (Sets > 1) block = block | BlockIdxWidth'(set);
    return block;
  endfunction

  function automatic logic [LineAddrWidth-1:0] line_addr(logic [SetIdxWidth-1:0] set,
                                                         logic [WayIdxWidth-1:0] way);
    return LineAddrWidth'(32'(set) * Ways + 32'(way));
  endfunction

  logic init_q;
  logic [SetIdxWidth-1:0] init_set_q;
  logic [BlockIdxWidth-1:0] op_block;
  ctr_block_t block;
  ctr_block_t new_block;
  logic [MaxMinorWidth-1:0] minor;
  logic is_write;
  logic commit;
  logic park;
  logic park_refused;
  logic overflow;
  logic increment;
  logic persist;
  logic [PersistCountWidth:0] count_next;
  logic fill;
  logic victim_dirty;
  logic fill_commit;
  logic sweep_dirty;
  logic ovf_pending;
  logic [BlockIdxWidth-1:0] ovf_block;

  // Tag-set initialization after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_set_q <= '0;
    end else if (init_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (32'(init_set_q) == Sets - 1) init_q <= 1'b0;
    end
  end

  assign init_o = init_q;

  assign op_block = block_of(op_i.req.line);
  assign block = ctr_block_t'(data_rdata_i);
  assign minor = block.minor[op_i.req.line[PageOffsetWidth-1:0]];
  assign is_write = valid_i && (act_i == ActHit) && (op_i.kind == OpRequest) &&
                    (op_i.req.op == LineWrite);
  assign commit = valid_i && (act_i == ActHit) && (op_i.kind == OpCommit);
  assign overflow = is_write && (minor == MinorMax);
  assign park = is_write && (overflow || (ovf_pending && op_block == ovf_block));
  assign park_refused = park && drain_i;
  assign increment = (is_write && !park) || commit;
  assign count_next = {1'b0, way_state_i.count} + 1'b1;
  assign persist = (increment && (count_next >= n_i)) || commit;
  assign fill = valid_i && (act_i == ActFill);
  assign victim_dirty = way_state_i.valid && (way_state_i.count != '0);
  assign fill_commit = fill && (!victim_dirty || victim_room_i);
  assign sweep_dirty = valid_i && (act_i == ActSweep) && way_state_i.valid &&
                       (way_state_i.count != '0);

  always_comb begin
    new_block = block;
    new_block.minor[op_i.req.line[PageOffsetWidth-1:0]] = minor + 1'b1;
    if (commit) begin
      new_block.major = block.major + 1'b1;
      new_block.minor = '0;
    end
  end

  // Tag and data writes. The tag store has no write mask, so a way is written whole.
  always_comb begin
    tag_we_o    = '0;
    tag_waddr_o = op_i.set;
    tag_wdata_o = way_state_i;
    if (init_q) begin
      tag_we_o    = '1;
      tag_waddr_o = init_set_q;
      tag_wdata_o = '0;
    end else if (increment || fill_commit || sweep_dirty) begin
      tag_we_o[op_i.way] = 1'b1;
    end
    if (increment) begin
      tag_wdata_o.count = persist ? '0 : count_next[PersistCountWidth-1:0];
    end else if (fill_commit) begin
      tag_wdata_o.valid = 1'b1;
      tag_wdata_o.tag   = tag_of(op_block);
      tag_wdata_o.count = '0;
    end else if (sweep_dirty) begin
      tag_wdata_o.count = '0;
    end
  end

  assign data_we_o    = increment || fill_commit;
  assign data_waddr_o = line_addr(op_i.set, op_i.way);
  assign data_wdata_o = fill_commit ? fetch_rdata_i : new_block;
  assign row_o        = data_waddr_o;
  assign increment_o  = increment;

  // Counter answers
  always_comb begin
    out_push_o    = 1'b0;
    out_o.op      = op_i.req.op;
    out_o.slot    = op_i.req.slot;
    out_o.line    = op_i.req.line;
    out_o.major   = block.major;
    out_o.minor   = increment ? minor + 1'b1 : minor;
    out_o.refused = 1'b0;
    if ((valid_i && act_i == ActRefuse && op_i.kind == OpRequest) || park_refused) begin
      out_push_o    = 1'b1;
      out_o.major   = '0;
      out_o.minor   = '0;
      out_o.refused = 1'b1;
    end else if (valid_i && act_i == ActHit && op_i.kind == OpRequest && !park) begin
      out_push_o = 1'b1;
    end
  end

  // Fetches, persists and sweep write-backs. A write names its row and takes the data from it
  // when it leaves, because an increment in between only makes the persisted block newer.
  always_comb begin
    desc_push_o  = 1'b0;
    desc_o.write = 1'b1;
    desc_o.tag   = '0;
    desc_o.index = op_block;
    desc_o.row   = line_addr(op_i.set, op_i.way);
    if (valid_i && act_i == ActAllocate) begin
      desc_push_o  = 1'b1;
      desc_o.write = 1'b0;
      desc_o.tag   = MemTagWidth'(op_i.mshr);
    end else if (persist) begin
      desc_push_o = 1'b1;
    end else if (sweep_dirty) begin
      desc_push_o  = 1'b1;
      desc_o.index = block_at(way_state_i.tag, op_i.set);
    end
  end

  // A dirty victim leaves with the data read for it in this cycle. When the victim of the
  // fill before still holds the request register, the fill changes nothing and is retried.
  assign victim_o         = fill_commit && victim_dirty;
  assign fill_done_o      = fill_commit;
  assign fill_retry_o     = (valid_i && act_i == ActFillRetry) || (fill && !fill_commit);
  assign victim_block_o   = block_at(way_state_i.tag, op_i.set);

  // Chains start in this stage only, so sequence numbers follow pipeline order
  assign chain_start_o    = (valid_i && act_i == ActAllocate) || increment;
  assign chain_start_op_o = increment ? ChainUpd : ChainVeri;

  // Waiting lists take appends, allocations and parked writes
  always_comb begin
    wait_append_o      = 1'b0;
    wait_append_list_o = ListIdxWidth'(op_i.mshr);
    if (valid_i && (act_i == ActAppend || act_i == ActAllocate)) begin
      wait_append_o = 1'b1;
    end else if (park && !drain_i) begin
      wait_append_o      = 1'b1;
      wait_append_list_o = OverflowList;
    end
  end

  ime_ctr_cache_overflow u_overflow (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (overflow && !drain_i),
      .start_block_i   (op_block),
      .start_ctr_i     (block),
      .pending_o       (ovf_pending),
      .pending_block_o (ovf_block),
      .overflow_valid_o(overflow_valid_o),
      .overflow_block_o(overflow_block_o),
      .overflow_major_o(overflow_major_o),
      .overflow_ctr_o  (overflow_ctr_o),
      .overflow_ready_i(overflow_ready_i),
      .done_valid_i    (reenc_done_valid_i),
      .done_ready_o    (reenc_done_ready_o),
      .done_ok_i       (reenc_done_ok_i),
      .commit_valid_o  (commit_valid_o),
      .commit_block_o  (commit_block_o),
      .commit_take_i   (commit_take_i),
      .commit_done_i   (commit)
  );

  assign hold_valid_o = ovf_pending;
  assign hold_block_o = ovf_block;

`ifndef SYNTHESIS
  refused_takes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_push_o && out_o.refused |-> !increment && !chain_start_o && !data_we_o)
  else $error("refused request changed a counter");

  no_park_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_i |-> !(wait_append_o && wait_append_list_o == OverflowList))
  else $error("write parked behind an overflow in a drain");

  no_writes_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !valid_i && !data_we_o)
  else $error("operation in the fourth stage before the tag sets were cleared");

  // Increments use credits that were reserved for them
  increment_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) increment |-> op_i.credit)
  else $error("increment without an update credit");

  commit_of_pending_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit |-> ovf_pending && op_block == ovf_block)
  else $error("commit of a page that is not pending");

  hit_way_holds_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && act_i == ActHit |-> way_state_i.valid &&
                                                  way_state_i.tag == tag_of(
      op_block
  ))
  else $error("fourth stage works on a way that does not hold its block");
`endif

endmodule
