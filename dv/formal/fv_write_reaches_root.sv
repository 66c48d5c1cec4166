// ime_root at the formal size with chains from level H and releases free within their
// protocol, no boot, commit or root load, and every chain's entry its seq with the top bit
// set, which the reset root never is

module fv_write_reaches_root
  import ime_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned Window = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs),
    localparam int unsigned Offset = $clog2(Window)
) (
    input logic              clk_i,
    input logic              chain_valid_i,
    input chain_op_e         chain_op_i,
    input logic              chain_spec_i,
    input logic              chain_child_fetched_i,
    input logic [Offset-1:0] chain_offset_i,
    input logic              expect_ready_i,
    input logic              end_ready_i,
    input logic              release_valid_i,
    input logic              release_early_i,
    input logic [Offset-1:0] release_offset_i
);

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic                           expect_valid;
  expect_rec_t                    expect_rec;
  logic                           end_valid;
  end_rec_t                       end_rec;
  logic        [EntryWidth-1:0]   root;
  logic                           boot_done;
  logic                           boot_need_format;
  logic                           boot_config_err;
  logic                           boot_run;
  logic                           boot_recover;
  logic                           boot_open_fault;
  root_record_t                   record;
  logic                           slots_read;
  logic                           writes_open;
  logic                           commit_ready;
  nv_req_t                        nv_req;
  logic        [GenerationWidth-1:0] generation;
  logic        [31:0]             record_seq;
  logic                           busy;
  logic                           fault_valid;
  fault_t                         fault;

  // Chains arrive in seq order within the window ahead of the next in-order release. An
  // early release may name any live chain.
  logic [SeqWidth-1:0] head;
  logic [SeqWidth-1:0] last_in;
  logic                any_in;
  chain_msg_t          chain;
  release_t            release_msg;
  logic                chain_ready;

  always_comb begin
    chain               = '0;
    chain.op            = chain_op_i;
    chain.spec          = chain_spec_i;
    chain.child_fetched = chain_child_fetched_i;
    chain.seq           = head + SeqWidth'(chain_offset_i);
    chain.entry         = {1'b1, (EntryWidth - SeqWidth - 1)'(0), chain.seq};
    release_msg.early   = release_early_i;
    release_msg.seq     = release_early_i ? head + SeqWidth'(release_offset_i) : head;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head    <= '0;
      last_in <= '0;
      any_in  <= 1'b0;
    end else begin
      if (release_valid_i && !release_early_i) head <= head + 1'b1;
      if (chain_valid_i && chain_ready) begin
        last_in <= chain.seq;
        any_in  <= 1'b1;
      end
    end
  end

  logic [Window-1:0] taken;
  logic [Window-1:0] ended;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken <= '0;
      ended <= '0;
    end else begin
      if (chain_valid_i && chain_ready) taken[Offset'(chain.seq)] <= 1'b1;
      if (end_valid && end_ready_i) ended[Offset'(end_rec.seq)] <= 1'b1;
      if (release_valid_i && !release_early_i) begin
        taken[Offset'(head)] <= 1'b0;
        ended[Offset'(head)] <= 1'b0;
      end
    end
  end

  logic       chain_held_q;
  chain_msg_t chain_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_held_q <= 1'b0;
      chain_last_q <= '0;
    end else begin
      chain_held_q <= chain_valid_i && !chain_ready;
      chain_last_q <= chain;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!chain_held_q || (chain_valid_i && chain == chain_last_q));
      assume (!chain_valid_i || !any_in || (chain.seq != last_in && seq_le(last_in, chain.seq)));
      // A chain still offered here has not passed
      assume (!(release_valid_i && !release_early_i && chain_valid_i && chain.seq == head));
      // A chain taken here passes only once the verifier has its end record from here
      assume (!(release_valid_i && !release_early_i && taken[Offset'(head)] &&
                !ended[Offset'(head)]));
      assume (!(release_valid_i && release_early_i && taken[Offset'(release_msg.seq)] &&
                !ended[Offset'(release_msg.seq)]));
    end
  end

  ime_root #(
      .Cfg(Cfg)
  ) u_root (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctl_i             ('0),
      .start_i           (1'b0),
      .read_slots_i      (1'b0),
      .boot_done_o       (boot_done),
      .boot_need_format_o(boot_need_format),
      .boot_config_err_o (boot_config_err),
      .boot_run_o        (boot_run),
      .boot_recover_o    (boot_recover),
      .boot_open_fault_o (boot_open_fault),
      .record_o          (record),
      .slots_read_o      (slots_read),
      .chain_valid_i     (chain_valid_i),
      .chain_i           (chain),
      .chain_ready_o     (chain_ready),
      .expect_valid_o    (expect_valid),
      .expect_o          (expect_rec),
      .expect_ready_i    (expect_ready_i),
      .end_valid_o       (end_valid),
      .end_o             (end_rec),
      .end_ready_i       (end_ready_i),
      .release_valid_i   (release_valid_i),
      .release_i         (release_msg),
      .root_o            (root),
      .root_load_i       (1'b0),
      .root_value_i      ('0),
      .running_i         (1'b0),
      .lock_i            (1'b0),
      .meta_fail_i       (1'b0),
      .inc_pending_i     (1'b0),
      .writes_open_o     (writes_open),
      .quiet_i           (1'b0),
      .stop_loss_bound_i (4'd1),
      .commit_valid_i    (1'b0),
      .commit_state_i    (RecClosed),
      .commit_ready_o    (commit_ready),
      .nv_req_o          (nv_req),
      .nv_rsp_i          ('0),
      .generation_o      (generation),
      .record_seq_o      (record_seq),
      .busy_o            (busy),
      .fault_valid_o     (fault_valid),
      .fault_o           (fault)
  );

endmodule
