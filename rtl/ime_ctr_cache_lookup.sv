// Second stage of the counter cache: tag compare, MSHR match and victim choice

// The tag set read in the first stage is compared with the block. No set changes between
// that read and the fourth stage, because the entry holds back operations on a set that an
// older operation is still changing. A request hits, joins the waiting list of its MSHR or
// allocates one. In a drain every request that would wait, and every write without a credit,
// is refused. A fill picks a way that is neither pinned nor protected, an empty one first,
// otherwise by a rotating pointer.
module ime_ctr_cache_lookup
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter type op_t = logic,
    parameter type way_state_t = logic,
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned Ways = Cfg.ctr_ways,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned SetIdxWidth = (Sets > 1) ? SetBits : 1,
    localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned MshrIdxWidth = (Cfg.ctr_mshrs > 1) ? $clog2(Cfg.ctr_mshrs) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           lock_i,
    input  logic                           drain_i,
    // Operation in the second stage
    input  logic                           valid_i,
    // The whole operation comes in, each stage uses its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                            op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  way_state_t [         Ways-1:0] tags_i,
    // Ways that must stay
    input  logic       [         Ways-1:0] pin_ways_i,
    input  logic       [         Ways-1:0] protect_ways_i,
    // Page waiting for re-encryption, its line stays for the commit
    input  logic                           hold_valid_i,
    input  logic       [BlockIdxWidth-1:0] hold_block_i,
    // MSHR match
    input  logic                           mshr_hit_i,
    input  logic       [ MshrIdxWidth-1:0] mshr_hit_idx_i,
    // Decision
    output action_e                        act_o,
    output logic       [  WayIdxWidth-1:0] way_o,
    output way_state_t                     way_state_o
);

  localparam int unsigned Mshrs = Cfg.ctr_mshrs;
  localparam int unsigned ListIdxWidth = $clog2(Mshrs + 1);
  localparam logic [ListIdxWidth-1:0] OverflowList = ListIdxWidth'(Mshrs);
  localparam int unsigned LineTagWidth = BlockIdxWidth - SetBits;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BlockIdxWidth-1:0] block_of(logic [LineIdxWidth-1:0] line);
    return line[LineIdxWidth-1:PageOffsetWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LineTagWidth-1:0] tag_of(logic [BlockIdxWidth-1:0] block);
    return LineTagWidth'(block >> SetBits);
  endfunction

  way_state_t [Ways-1:0] tags;
  logic [Ways-1:0] hit_ways;
  logic hit;
  logic [WayIdxWidth-1:0] hit_way;
  logic [Ways-1:0] blocked;
  logic [Ways-1:0] hold_ways;
  logic victim_ok;
  logic [WayIdxWidth-1:0] victim;
  logic [WayIdxWidth-1:0] victim_ptr_q;
  logic own_replay;
  action_e act;

  assign tags = tags_i;

  always_comb begin
    hit     = 1'b0;
    hit_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      hit_ways[w] = tags[w].valid && (tags[w].tag == tag_of(block_of(op_i.req.line)));
      if (hit_ways[w]) begin
        hit     = 1'b1;
        hit_way = WayIdxWidth'(w);
      end
    end
  end

  // Pinned, protected and held for a commit are not evicted
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      hold_ways[w] = hold_valid_i && tags[w].valid && (tags[w].tag == tag_of(hold_block_i)) &&
          ((Sets == 1) || (op_i.set == SetIdxWidth'(hold_block_i)));
    end
    blocked = pin_ways_i | protect_ways_i | hold_ways;
    victim_ok = 1'b0;
    victim    = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!tags[w].valid && !blocked[w]) begin
        victim_ok = 1'b1;
        victim    = WayIdxWidth'(w);
      end
    end
    if (!victim_ok) begin
      for (int k = Ways - 1; k >= 0; k--) begin
        if (!blocked[WayIdxWidth'(32'(victim_ptr_q)+k)]) begin
          victim_ok = 1'b1;
          victim    = WayIdxWidth'(32'(victim_ptr_q) + k);
        end
      end
    end
  end

  assign own_replay = op_i.replay && (op_i.list != OverflowList) &&
                      mshr_hit_i && (MshrIdxWidth'(op_i.list) == mshr_hit_idx_i);

  always_comb begin
    act = ActNone;
    if (valid_i) begin
      unique case (op_i.kind)
        OpRequest: begin
          if (lock_i) act = ActRefuse;
          else if (drain_i && (!hit || (mshr_hit_i && !own_replay))) act = ActRefuse;
          else if (drain_i && op_i.req.op == LineWrite && !op_i.credit) act = ActRefuse;
          else if (own_replay) act = ActHit;
          else if (mshr_hit_i) act = ActAppend;
          else if (hit) act = ActHit;
          else act = ActAllocate;
        end
        OpFill:  act = victim_ok ? ActFill : ActFillRetry;
        OpSweep: act = ActSweep;
        OpCommit: act = ActHit;
        default: act = ActNone;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ptr_q <= '0;
    end else if (act == ActFill) begin
      victim_ptr_q <= victim_ptr_q + 1'b1;
    end
  end

  assign act_o       = act;
  assign way_o       = (act == ActFill) ? victim : (act == ActSweep) ? op_i.way : hit_way;
  assign way_state_o = tags[way_o];

`ifndef SYNTHESIS
  one_way_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> $onehot0(hit_ways))
  else $error("block cached in two ways of one set");

  hit_is_cached :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act == ActHit |-> hit)
  else $error("request served from a way that does not hold its block");

  victim_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act == ActFill |-> !blocked[victim])
  else $error("fill picked a pinned, protected or busy way");

  no_wait_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_i |-> !(act inside {ActAppend, ActAllocate}))
  else $error("request set to wait for a fill in a drain");

  action_fits_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> (op_i.kind == OpRequest) ?
                               (act inside {ActRefuse, ActAppend, ActAllocate, ActHit}) :
                               (op_i.kind == OpCommit) ? (act inside {ActRefuse, ActHit}) :
                               !(act inside {ActRefuse, ActAppend, ActAllocate, ActHit}))
  else $error("second-stage decision does not fit the operation");

  // A replay always finds its filled block
  replay_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && op_i.kind == OpRequest && op_i.replay && !lock_i && !drain_i &&
                   op_i.list != OverflowList |-> own_replay && hit)
  else $error("replayed request missed its filled block");

  commit_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && op_i.kind == OpCommit |-> hit)
  else $error("commit of a re-encrypted page missed its held line");
`endif

endmodule
