// One ime_tree_lvl at the formal size, its neighbours replaced by free inputs held to their
// protocol: chains from below in seq order, memory and hash answers for outstanding
// requests in any order and after any delay with any data, and releases in seq order of
// chains whose records from this level are in

module fv_tree_level
  import ime_pkg::*;
#(
    parameter int unsigned Level = 1,
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned Window = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs),
    localparam int unsigned PinCountWidth = $clog2(Cfg.upd_credits + 1),
    localparam int unsigned NodeBits = Cfg.region_log2_max - 12 - 3 * Level,
    localparam int unsigned NodeWidth = (NodeBits > 0) ? NodeBits : 1
) (
    input logic                          clk_i,
    input logic                          chain_valid_i,
    input chain_op_e                     chain_op_i,
    input logic                          chain_spec_i,
    input logic                          chain_child_fetched_i,
    input logic       [$clog2(Window)-1:0] chain_offset_i,
    input logic       [  NodeWidth+2:0] chain_child_i,
    input logic                          chain_entry_i,
    input logic                          chain_ready_i,
    input logic                          meta_ready_i,
    input logic                          meta_rsp_valid_i,
    input logic       [             3:0] meta_rsp_key_i,
    input logic                          meta_rsp_data_i,
    input logic                          meta_rsp_error_i,
    input logic                          hash_ready_i,
    input logic                          hash_rsp_valid_i,
    input logic       [             3:0] hash_rsp_key_i,
    input logic                          hash_rsp_value_i,
    input logic                          release_valid_i,
    input logic                          flush_i
);

  localparam int unsigned SlotWidth = $clog2(Window);

  typedef logic [SeqWidth-1:0] seq_t;

  // A chain's seq lies within the verifier's window ahead of the next release, child indices
  // stay inside the formal region, and entries carry one free bit because no decision of the
  // level reads them
  chain_msg_t chain_i;
  logic [SeqWidth-1:0] head;

  always_comb begin
    chain_i               = '0;
    chain_i.op            = chain_op_i;
    chain_i.spec          = chain_spec_i;
    chain_i.child_fetched = chain_child_fetched_i;
    chain_i.seq           = head + SeqWidth'(chain_offset_i);
    chain_i.index         = BlockIdxWidth'(chain_child_i);
    chain_i.entry         = EntryWidth'(chain_entry_i);
  end

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  // Level ports
  logic                     chain_ready;
  logic                     up_valid;
  chain_msg_t               up;
  logic                     meta_valid;
  meta_req_t                meta_req;
  meta_rsp_t                meta_rsp;
  logic                     hash_valid;
  aes_req_t                 hash_req;
  aes_rsp_t                 hash_rsp;
  logic                     due_valid;
  logic       [SeqWidth-1:0] due_seq;
  logic                     check_valid;
  check_rec_t               check;
  logic                     check_bad;
  logic                     expect_valid;
  expect_rec_t              expect_rec;
  logic                     end_valid;
  end_rec_t                 end_rec;
  release_t                 release_msg;
  logic                     probe_ready;
  logic                     probe_valid;
  logic                     probe_on_chip;
  logic                     flush_busy;
  logic                     idle;
  logic                     fault_valid;
  fault_t                   fault;

  ime_tree_lvl #(
      .Cfg  (Cfg),
      .Level(Level)
  ) u_level (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .chain_valid_i   (chain_valid_i),
      .chain_i         (chain_i),
      .chain_pins_i    (PinCountWidth'(0)),
      .chain_ready_o   (chain_ready),
      .chain_valid_o   (up_valid),
      .chain_o         (up),
      .chain_ready_i   (chain_ready_i),
      .meta_valid_o    (meta_valid),
      .meta_req_o      (meta_req),
      .meta_ready_i    (meta_ready_i),
      .meta_rsp_valid_i(meta_rsp_valid_i),
      .meta_rsp_i      (meta_rsp),
      .hash_valid_o    (hash_valid),
      .hash_req_o      (hash_req),
      .hash_ready_i    (hash_ready_i),
      .hash_rsp_valid_i(hash_rsp_valid_i),
      .hash_rsp_i      (hash_rsp),
      .due_valid_o     (due_valid),
      .due_seq_o       (due_seq),
      .check_valid_o   (check_valid),
      .check_o         (check),
      .check_bad_o     (check_bad),
      .expect_valid_o  (expect_valid),
      .expect_o        (expect_rec),
      .end_valid_o     (end_valid),
      .end_o           (end_rec),
      .release_valid_i (release_valid_i),
      .release_i       (release_msg),
      .probe_valid_i   (1'b0),
      .probe_node_i    (NodeWidth'(0)),
      .probe_ready_o   (probe_ready),
      .probe_valid_o   (probe_valid),
      .probe_on_chip_o (probe_on_chip),
      .flush_i         (flush_i),
      .flush_stop_i    (1'b0),
      .flush_busy_o    (flush_busy),
      .idle_o          (idle),
      .fault_valid_o   (fault_valid),
      .fault_o         (fault)
  );

  // Chains in flight, as the verifier sees them. head is the next seq to release, and every
  // live chain lies within Window of it.
  seq_t                 last_in;
  logic                 any_in;
  logic [Window-1:0]    taken;
  logic [Window-1:0]    left;
  logic [Window-1:0]    fetched_here;
  logic [Window-1:0]    checked;
  logic [Window-1:0]    bad;
  logic [Window-1:0]    announced;
  logic [Window-1:0]    expected;

  function automatic logic [SlotWidth-1:0] slot_of(seq_t seq);
    return SlotWidth'(seq);
  endfunction

  logic chain_take;
  logic up_take;

  assign chain_take = chain_valid_i && chain_ready;
  assign up_take = up_valid && chain_ready_i;
  assign release_msg = '{seq: head, early: 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head         <= '0;
      last_in      <= '0;
      any_in       <= 1'b0;
      taken        <= '0;
      left         <= '0;
      fetched_here <= '0;
      checked      <= '0;
      bad          <= '0;
      announced    <= '0;
      expected     <= '0;
    end else begin
      if (chain_take) begin
        any_in                      <= 1'b1;
        last_in                     <= chain_i.seq;
        taken[slot_of(chain_i.seq)] <= 1'b1;
      end
      if (up_take) begin
        left[slot_of(up.seq)] <= 1'b1;
        if (up.child_fetched) fetched_here[slot_of(up.seq)] <= 1'b1;
      end
      if (end_valid) left[slot_of(end_rec.seq)] <= 1'b1;
      if (check_valid) begin
        checked[slot_of(check.seq)] <= 1'b1;
        if (check_bad) bad[slot_of(check.seq)] <= 1'b1;
      end
      if (due_valid) announced[slot_of(due_seq)] <= 1'b1;
      if (expect_valid) expected[slot_of(expect_rec.seq)] <= 1'b1;
      if (release_valid_i) begin
        head                  <= head + 1'b1;
        taken[slot_of(head)]        <= 1'b0;
        left[slot_of(head)]         <= 1'b0;
        fetched_here[slot_of(head)] <= 1'b0;
        checked[slot_of(head)]      <= 1'b0;
        bad[slot_of(head)]          <= 1'b0;
        announced[slot_of(head)]    <= 1'b0;
        expected[slot_of(head)]     <= 1'b0;
      end
    end
  end

  // Memory and hash requests outstanding, by a key of their tag
  logic [15:0] meta_open;
  logic [15:0] hash_open;
  logic [ 3:0] meta_key;
  logic [ 3:0] hash_key;
  logic        meta_take;
  logic        hash_take;

  assign meta_key = {meta_req.write, meta_req.tag[2:0]};
  assign hash_key = {hash_req.tag[AesTagWidth-1], hash_req.tag[2:0]};
  assign meta_take = meta_valid && meta_ready_i;
  assign hash_take = hash_valid && hash_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_open <= '0;
      hash_open <= '0;
    end else begin
      if (meta_rsp_valid_i) meta_open[meta_rsp_key_i] <= 1'b0;
      if (meta_take) meta_open[meta_key] <= 1'b1;
      if (hash_rsp_valid_i) hash_open[hash_rsp_key_i] <= 1'b0;
      if (hash_take) hash_open[hash_key] <= 1'b1;
    end
  end

  // Any data, the low bit free, since no decision of the level reads node data or hashes
  always_comb begin
    meta_rsp       = '0;
    meta_rsp.write = meta_rsp_key_i[3];
    meta_rsp.tag   = MemTagWidth'(meta_rsp_key_i[2:0]);
    meta_rsp.data  = LineWidth'(meta_rsp_data_i);
    meta_rsp.error = meta_rsp_error_i;
    hash_rsp       = '0;
    hash_rsp.kind  = AesCmac;
    hash_rsp.tag   = {hash_rsp_key_i[3], (AesTagWidth - 4)'(0), hash_rsp_key_i[2:0]};
    hash_rsp.block = {hash_rsp_value_i, (BlockWidth - 1)'(0)};
  end

  // Neighbour protocol
  logic head_ready;

  // A chain offered now has not been taken, so it cannot have passed
  assign head_ready = !(chain_valid_i && chain_i.seq == head) &&
                      (!taken[slot_of(head)] || left[slot_of(head)]) &&
                      (!fetched_here[slot_of(head)] || (checked[slot_of(head)] &&
                                                        !bad[slot_of(head)])) &&
                      (!announced[slot_of(head)] || expected[slot_of(head)]);

  logic chain_held_q;
  chain_msg_t chain_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_held_q <= 1'b0;
      chain_last_q <= '0;
    end else begin
      chain_held_q <= chain_valid_i && !chain_ready;
      chain_last_q <= chain_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!release_valid_i || head_ready);
      assume (!chain_held_q || (chain_valid_i && chain_i == chain_last_q));
      assume (!chain_valid_i || !any_in || (chain_i.seq != last_in &&
                                            seq_le(last_in, chain_i.seq)));
      assume (!meta_rsp_valid_i || meta_open[meta_rsp_key_i]);
      assume (!hash_rsp_valid_i || hash_open[hash_rsp_key_i]);
    end
  end

  // Tags fit the keys above
  always_comb begin
    if (rst_ni) begin
      meta_tag_fits : assert (!meta_valid || meta_req.tag[MemTagWidth-1:3] == '0);
      hash_tag_fits : assert (!hash_valid || hash_req.tag[AesTagWidth-2:3] == '0);
      meta_key_free : assert (!meta_take || !meta_open[meta_key]);
      hash_key_free : assert (!hash_take || !hash_open[hash_key]);
    end
  end

endmodule
