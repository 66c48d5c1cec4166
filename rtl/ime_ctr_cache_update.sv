// Third stage of the counter cache: answer, increment, persist, fill and sweep

// A read hit is answered with its counter, a write hit raises its minor, writes the line
// back and starts an UPD chain, and every Nth increment of a line persists the block. A
// write that finds its page overflowing waits, or is refused in a drain. A
// fill writes the released block into the chosen way after writing back a dirty victim. The
// set and line written here are also held for one cycle, because the RAMs return the old
// contents to a read in the next cycle.
module ime_ctr_cache_update
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter type op_t = logic,
    parameter type way_state_t = logic,
    parameter type set_state_t = logic,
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
    // Operation in the third stage
    input  logic                           valid_i,
    // The whole operation comes in, each stage uses its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                            op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  action_e                        act_i,
    input  set_state_t                     tags_i,
    input  logic       [    LineWidth-1:0] data_rdata_i,
    input  logic       [              3:0] n_i,
    input  logic       [    LineWidth-1:0] fill_data_i,
    // RAM writes, and the last one for the bypass
    output logic                           tag_we_o,
    output logic       [  SetIdxWidth-1:0] tag_waddr_o,
    output set_state_t                     tag_wdata_o,
    output logic                           data_we_o,
    output logic       [LineAddrWidth-1:0] data_waddr_o,
    output logic       [    LineWidth-1:0] data_wdata_o,
    output logic                           last_tag_valid_o,
    output logic       [  SetIdxWidth-1:0] last_tag_set_o,
    output set_state_t                     last_tag_o,
    // Forwarding to the second stage
    output logic                           fill_commit_o,
    output set_state_t                     fill_tags_o,
    output logic                           touch_o,
    // Counter answers and metadata requests
    output logic                           out_push_o,
    output line_ctr_t                      out_o,
    output logic                           meta_push_o,
    output meta_req_t                      meta_o,
    // Increments and chains
    output logic                           increment_o,
    output logic       [    LineWidth-1:0] new_block_o,
    output logic                           chain_start_o,
    output chain_op_e                      chain_start_op_o,
    // Waiting lists
    output logic                           wait_append_o,
    output logic       [ ListIdxWidth-1:0] wait_append_list_o,
    // Page overflow hand-off
    output logic                           overflow_valid_o,
    output logic       [BlockIdxWidth-1:0] overflow_block_o,
    output logic       [   MajorWidth-1:0] overflow_major_o,
    input  logic                           overflow_ready_i
);

  localparam int unsigned LineTagWidth = BlockIdxWidth - SetBits;
  localparam logic [ListIdxWidth-1:0] OverflowList = ListIdxWidth'(Cfg.ctr_mshrs);
  localparam logic [MaxMinorWidth-1:0] MinorMax = MaxMinorWidth'((1 << Cfg.minor_width) - 1);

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
  logic last_data_valid_q;
  logic [LineAddrWidth-1:0] last_data_addr_q;
  logic [LineWidth-1:0] last_data_q;
  set_state_t tags;
  logic [LineWidth-1:0] data;
  ctr_block_t block;
  ctr_block_t new_block;
  logic [MaxMinorWidth-1:0] minor;
  logic is_write;
  logic park;
  logic park_refused;
  logic overflow;
  logic increment;
  logic persist;
  logic [PersistCountWidth:0] count_next;
  way_state_t way_state;
  set_state_t tags_new;
  set_state_t fill_tags;
  logic fill_commit;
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

  // Newest set and line, the write of the previous cycle is not yet in the RAMs
  always_comb begin
    tags = tags_i;
    if (last_tag_valid_o && last_tag_set_o == op_i.set) tags = last_tag_o;
    data = data_rdata_i;
    if (last_data_valid_q && last_data_addr_q == line_addr(op_i.set, op_i.way)) begin
      data = last_data_q;
    end
  end

  assign block = ctr_block_t'(data);
  assign minor = block.minor[op_i.req.line[PageOffsetWidth-1:0]];
  assign is_write = valid_i && (act_i == ActHit) && (op_i.req.op == LineWrite);
  assign overflow = is_write && (minor == MinorMax);
  assign park = is_write && (overflow || (ovf_pending && op_i.block == ovf_block));
  assign park_refused = park && drain_i;
  assign increment = is_write && !park;
  assign way_state = tags[op_i.way];
  assign count_next = {1'b0, way_state.count} + 1'b1;
  assign persist = increment && (count_next >= n_i);
  assign fill_commit = valid_i && (act_i == ActFill);

  always_comb begin
    new_block = block;
    new_block.minor[op_i.req.line[PageOffsetWidth-1:0]] = minor + 1'b1;
  end

  // The set after a fill, kept apart from the data so the second stage does not wait for it
  always_comb begin
    fill_tags                 = tags;
    fill_tags[op_i.way].valid = 1'b1;
    fill_tags[op_i.way].tag   = tag_of(op_i.block);
    fill_tags[op_i.way].count = '0;
  end

  always_comb begin
    tags_new = tags;
    if (increment) begin
      tags_new[op_i.way].count = persist ? '0 : count_next[PersistCountWidth-1:0];
    end
    if (fill_commit) begin
      tags_new = fill_tags;
    end
    if (valid_i && act_i == ActSweep) begin
      tags_new[op_i.way].count = '0;
    end
  end

  // Tag and data writes
  always_comb begin
    tag_we_o     = 1'b0;
    tag_waddr_o  = op_i.set;
    tag_wdata_o  = tags_new;
    data_we_o    = 1'b0;
    data_waddr_o = line_addr(op_i.set, op_i.way);
    data_wdata_o = new_block;
    if (init_q) begin
      tag_we_o    = 1'b1;
      tag_waddr_o = init_set_q;
      tag_wdata_o = '0;
    end else if (increment || fill_commit ||
                 (valid_i && act_i == ActSweep && way_state.count != '0)) begin
      tag_we_o = 1'b1;
    end
    if (increment) begin
      data_we_o = 1'b1;
    end else if (fill_commit) begin
      data_we_o    = 1'b1;
      data_wdata_o = fill_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_tag_valid_o  <= 1'b0;
      last_tag_set_o    <= '0;
      last_tag_o        <= '0;
      last_data_valid_q <= 1'b0;
      last_data_addr_q  <= '0;
      last_data_q       <= '0;
    end else begin
      last_tag_valid_o  <= tag_we_o;
      last_tag_set_o    <= tag_waddr_o;
      last_tag_o        <= tag_wdata_o;
      last_data_valid_q <= data_we_o;
      last_data_addr_q  <= data_waddr_o;
      last_data_q       <= data_wdata_o;
    end
  end

  assign fill_commit_o = fill_commit;
  assign fill_tags_o   = fill_tags;
  assign touch_o       = fill_commit || is_write;
  assign increment_o   = increment;
  assign new_block_o   = new_block;

  // Counter answers
  always_comb begin
    out_push_o    = 1'b0;
    out_o.op      = op_i.req.op;
    out_o.slot    = op_i.req.slot;
    out_o.line    = op_i.req.line;
    out_o.major   = block.major;
    out_o.minor   = increment ? minor + 1'b1 : minor;
    out_o.refused = 1'b0;
    if ((valid_i && act_i == ActRefuse) || park_refused) begin
      out_push_o    = 1'b1;
      out_o.major   = '0;
      out_o.minor   = '0;
      out_o.refused = 1'b1;
    end else if (valid_i && act_i == ActHit && !park) begin
      out_push_o = 1'b1;
    end
  end

  // Fetches, persists, write-backs and sweep writes
  always_comb begin
    meta_push_o  = 1'b0;
    meta_o.write = 1'b1;
    meta_o.tag   = '0;
    meta_o.level = '0;
    meta_o.index = op_i.block;
    meta_o.data  = new_block;
    if (valid_i && act_i == ActAllocate) begin
      meta_push_o  = 1'b1;
      meta_o.write = 1'b0;
      meta_o.tag   = MemTagWidth'(op_i.mshr);
    end else if (persist) begin
      meta_push_o = 1'b1;
    end else if ((fill_commit || (valid_i && act_i == ActSweep)) &&
                 way_state.valid && way_state.count != '0) begin
      meta_push_o  = 1'b1;
      meta_o.index = block_at(way_state.tag, op_i.set);
      meta_o.data  = data;
    end
    // The tag only tells write answers apart in traces, the answer names the block in its data
    if (meta_o.write) meta_o.tag = MemTagWidth'(meta_o.index);
  end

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
      .start_block_i   (op_i.block),
      .start_major_i   (block.major),
      .pending_o       (ovf_pending),
      .pending_block_o (ovf_block),
      .overflow_valid_o(overflow_valid_o),
      .overflow_block_o(overflow_block_o),
      .overflow_major_o(overflow_major_o),
      .overflow_ready_i(overflow_ready_i)
  );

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
  else $error("operation in the third stage before the tag sets were cleared");

  // Increments use credits that were reserved for them
  increment_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) increment |-> op_i.credit)
  else $error("increment without an update credit");
`endif

endmodule
