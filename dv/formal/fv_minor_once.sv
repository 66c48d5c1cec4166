// ime_ctr_cache at the formal size with its neighbours replaced by free inputs held to their
// protocol: line requests over four pages of one level-1 node, memory and hash answers for
// outstanding requests in any order and after any delay, end records for sent chains and
// releases in seq order of chains that have ended and sent their check record

module fv_minor_once
  import ime_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned NumEnds = Cfg.tree_levels + 1,
    localparam int unsigned Window = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs + 4),
    localparam int unsigned Offset = $clog2(Window),
    localparam int unsigned PinCountWidth = $clog2(Cfg.upd_credits + 1)
) (
    input logic                             clk_i,
    input logic       [              3:0] stop_loss_i,
    input logic                           lock_i,
    input logic                           fault_pending_i,
    input logic                           drain_i,
    input logic                           writes_open_i,
    input logic                           flush_i,
    input logic                           req_valid_i,
    input line_op_e                       req_op_i,
    input logic       [              1:0] req_block_i,
    input logic                           req_offset_i,
    input logic                           ctr_ready_i,
    input logic                           meta_ready_i,
    input logic                           meta_rsp_valid_i,
    input logic                           meta_rsp_write_i,
    input logic                           meta_rsp_tag_i,
    input logic                           meta_rsp_major_i,
    input logic       [1:0][         2:0] meta_rsp_minor_i,
    input logic                           hash_ready_i,
    input logic                           hash_rsp_valid_i,
    input logic       [              3:0] hash_rsp_key_i,
    input logic                           chain_ready_i,
    input logic                           check_ready_i,
    input logic                           release_valid_i,
    input logic       [      NumEnds-1:0] end_valid_i,
    input logic       [NumEnds-1:0][Offset-1:0] end_offset_i,
    input logic                           probe_ready_i,
    input logic                           probe_rsp_valid_i,
    input logic                           probe_on_chip_i,
    input logic                           overflow_ready_i,
    input logic                           reenc_done_valid_i,
    input logic                           reenc_done_ok_i
);

  typedef logic [SeqWidth-1:0] seq_t;

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  // Requests over lines 0 and 1 of pages 0 to 3, which share one level-1 node. Three pages
  // are enough to evict from the single two-way set.
  line_req_t req;

  always_comb begin
    req      = '0;
    req.op   = req_op_i;
    req.line = {(LineIdxWidth - PageOffsetWidth - 2)'(0), req_block_i,
                (PageOffsetWidth - 1)'(0), req_offset_i};
  end

  // The stop-loss interval and the record state hold after start
  ctl_t ctl;

  always_comb begin
    ctl           = '0;
    ctl.stop_loss = stop_loss_i;
  end

  logic                             req_ready;
  logic                             ctr_valid;
  line_ctr_t                        ctr;
  logic                             meta_valid;
  meta_req_t                        meta_req;
  meta_rsp_t                        meta_rsp;
  logic                             hash_valid;
  aes_req_t                         hash_req;
  aes_rsp_t                         hash_rsp;
  logic                             chain_valid;
  chain_msg_t                       chain;
  logic       [PinCountWidth-1:0]   chain_pins;
  logic                             check_valid;
  check_rec_t                       check;
  release_t                         release_msg;
  end_rec_t   [      NumEnds-1:0]   end_rec;
  logic                             probe_valid;
  logic       [BlockIdxWidth-1:0]   probe_node;
  logic                             overflow_valid;
  logic       [BlockIdxWidth-1:0]   overflow_block;
  logic       [   MajorWidth-1:0]   overflow_major;
  ctr_block_t                       overflow_ctr;
  logic                             reenc_done_ready;
  logic                             write_answer_valid;
  logic       [    SlotWidth-1:0]   write_answer_slot;
  logic       [              3:0]   stop_loss_bound;
  logic                             flush_done;
  logic                             inc_pending;
  logic                             chains_live;
  logic                             idle;
  logic                             fault_valid;
  fault_t                           fault;

  ime_ctr_cache #(
      .Cfg(Cfg)
  ) u_cache (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctl_i               (ctl),
      .lock_i              (lock_i),
      .fault_pending_i     (fault_pending_i),
      .drain_i             (drain_i),
      .writes_open_i       (writes_open_i),
      .inc_pending_o       (inc_pending),
      .req_valid_i         (req_valid_i),
      .req_i               (req),
      .req_ready_o         (req_ready),
      .ctr_valid_o         (ctr_valid),
      .ctr_o               (ctr),
      .ctr_ready_i         (ctr_ready_i),
      .meta_valid_o        (meta_valid),
      .meta_req_o          (meta_req),
      .meta_ready_i        (meta_ready_i),
      .meta_rsp_valid_i    (meta_rsp_valid_i),
      .meta_rsp_i          (meta_rsp),
      .hash_valid_o        (hash_valid),
      .hash_req_o          (hash_req),
      .hash_ready_i        (hash_ready_i),
      .hash_rsp_valid_i    (hash_rsp_valid_i),
      .hash_rsp_i          (hash_rsp),
      .chain_valid_o       (chain_valid),
      .chain_o             (chain),
      .chain_pins_o        (chain_pins),
      .chain_ready_i       (chain_ready_i),
      .check_valid_o       (check_valid),
      .check_o             (check),
      .check_ready_i       (check_ready_i),
      .release_valid_i     (release_valid_i),
      .release_i           (release_msg),
      .end_valid_i         (end_valid_i),
      .end_i               (end_rec),
      .probe_valid_o       (probe_valid),
      .probe_node_o        (probe_node),
      .probe_ready_i       (probe_ready_i),
      .probe_rsp_valid_i   (probe_rsp_valid_i),
      .probe_on_chip_i     (probe_on_chip_i),
      .overflow_valid_o    (overflow_valid),
      .overflow_block_o    (overflow_block),
      .overflow_major_o    (overflow_major),
      .overflow_ctr_o      (overflow_ctr),
      .overflow_ready_i    (overflow_ready_i),
      .reenc_done_valid_i  (reenc_done_valid_i),
      .reenc_done_ready_o  (reenc_done_ready),
      .reenc_done_ok_i     (reenc_done_ok_i),
      .write_answer_valid_o(write_answer_valid),
      .write_answer_slot_o (write_answer_slot),
      .stop_loss_bound_o   (stop_loss_bound),
      .flush_i             (flush_i),
      .flush_done_o        (flush_done),
      .chains_live_o       (chains_live),
      .chain_pending_o     (),
      .meta_idle_o         (),
      .idle_o              (idle),
      .fault_valid_o       (fault_valid),
      .fault_o             (fault)
  );

  // Chains as the verifier sees them. head is the next seq to release, and every chain the
  // cache has started and not yet released lies within Window of it.
  seq_t              head;
  logic [Window-1:0] sent;
  logic [Window-1:0] ended;
  logic [Window-1:0] veri;
  logic [Window-1:0] checked;
  logic              chain_take;
  logic              check_take;

  function automatic logic [Offset-1:0] slot_of(seq_t seq);
    return Offset'(seq);
  endfunction

  assign chain_take  = chain_valid && chain_ready_i;
  assign check_take  = check_valid && check_ready_i;
  assign release_msg = '{seq: head, early: 1'b0};

  always_comb begin
    for (int i = 0; i < NumEnds; i++) begin
      end_rec[i]       = '0;
      end_rec[i].seq   = head + SeqWidth'(end_offset_i[i]);
      end_rec[i].level = LevelWidth'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head    <= '0;
      sent    <= '0;
      ended   <= '0;
      veri    <= '0;
      checked <= '0;
    end else begin
      if (chain_take) begin
        sent[slot_of(chain.seq)] <= 1'b1;
        veri[slot_of(chain.seq)] <= (chain.op == ChainVeri);
      end
      for (int i = 0; i < NumEnds; i++) begin
        if (end_valid_i[i]) ended[slot_of(end_rec[i].seq)] <= 1'b1;
      end
      if (check_take) checked[slot_of(check.seq)] <= 1'b1;
      if (release_valid_i) begin
        head                   <= head + 1'b1;
        sent[slot_of(head)]    <= 1'b0;
        ended[slot_of(head)]   <= 1'b0;
        veri[slot_of(head)]    <= 1'b0;
        checked[slot_of(head)] <= 1'b0;
      end
    end
  end

  // Memory reads outstanding by MSHR tag, hash jobs by a key of their tag
  logic [1:0]  meta_open;
  logic [15:0] hash_open;
  logic [3:0]  hash_key;
  logic        meta_read_take;
  logic        hash_take;

  assign meta_read_take = meta_valid && meta_ready_i && !meta_req.write;
  assign hash_key = {hash_req.tag[AesTagWidth-1], hash_req.tag[2:0]};
  assign hash_take = hash_valid && hash_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_open <= '0;
      hash_open <= '0;
    end else begin
      if (meta_rsp_valid_i && !meta_rsp_write_i) meta_open[meta_rsp_tag_i] <= 1'b0;
      if (meta_read_take) meta_open[meta_req.tag[0]] <= 1'b1;
      if (hash_rsp_valid_i) hash_open[hash_rsp_key_i] <= 1'b0;
      if (hash_take) hash_open[hash_key] <= 1'b1;
    end
  end

  // A fetched block carries a free major bit and free 3-bit minors for the two lines in use.
  // Hashes are zero and memory answers carry no error, because the cache only moves hashes
  // and reports errors, and the lock they would raise is a free input here.
  ctr_block_t fetched;

  always_comb begin
    fetched          = '0;
    fetched.major    = MajorWidth'(meta_rsp_major_i);
    fetched.minor[0] = MaxMinorWidth'(meta_rsp_minor_i[0]);
    fetched.minor[1] = MaxMinorWidth'(meta_rsp_minor_i[1]);
    meta_rsp         = '0;
    meta_rsp.write   = meta_rsp_write_i;
    meta_rsp.tag     = MemTagWidth'(meta_rsp_tag_i);
    meta_rsp.data    = LineWidth'(fetched);
    hash_rsp         = '0;
    hash_rsp.kind    = AesCmac;
    hash_rsp.tag     = {hash_rsp_key_i[3], (AesTagWidth - 4)'(0), hash_rsp_key_i[2:0]};
  end

  // Probe and re-encryption answers follow their requests
  logic probe_open;
  logic handed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_open <= 1'b0;
      handed     <= 1'b0;
    end else begin
      if (probe_valid && probe_ready_i) probe_open <= 1'b1;
      if (probe_rsp_valid_i) probe_open <= 1'b0;
      if (overflow_valid && overflow_ready_i) handed <= 1'b1;
      if (reenc_done_valid_i) handed <= 1'b0;
    end
  end

  // Host side, and the lock once it is set
  logic lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lock_q <= 1'b0;
    else lock_q <= lock_i;
  end

  ime_fv_host #(
      .Cfg(Cfg)
  ) u_host (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_ready_i (req_ready),
      .req_i       (req),
      .ctr_valid_i (ctr_valid),
      .ctr_ready_i (ctr_ready_i),
      .ctr_i       (ctr),
      .stop_loss_i (stop_loss_i),
      .drain_i     (drain_i),
      .req_held_o  (),
      .drain_held_o()
  );

  logic head_ready;

  assign head_ready = sent[slot_of(head)] && ended[slot_of(head)] &&
                      (!veri[slot_of(head)] || checked[slot_of(head)]);

  always_comb begin
    if (rst_ni) begin
      assume (!lock_q || lock_i);
      assume (!release_valid_i || head_ready);
      assume (!meta_rsp_valid_i || meta_rsp_write_i || meta_open[meta_rsp_tag_i]);
      assume (!hash_rsp_valid_i || hash_open[hash_rsp_key_i]);
      assume (!probe_rsp_valid_i || probe_open || (probe_valid && probe_ready_i));
      assume (!reenc_done_valid_i || handed);
      for (int i = 0; i < NumEnds; i++) begin
        assume (!end_valid_i[i] || (sent[end_offset_i[i] + Offset'(head)] &&
                                    !ended[end_offset_i[i] + Offset'(head)]));
        for (int j = 0; j < i; j++) begin
          assume (!end_valid_i[i] || !end_valid_i[j] || end_offset_i[i] != end_offset_i[j]);
        end
      end
    end
  end

  // Tags fit the keys above
  always_comb begin
    if (rst_ni) begin
      meta_tag_fits : assert (!meta_valid || meta_req.write || meta_req.tag[MemTagWidth-1:1] == '0);
      hash_tag_fits : assert (!hash_valid || hash_req.tag[AesTagWidth-2:3] == '0);
      hash_key_free : assert (!hash_take || !hash_open[hash_key]);
      meta_key_free : assert (!meta_read_take || !meta_open[meta_req.tag[0]]);
    end
  end

endmodule
