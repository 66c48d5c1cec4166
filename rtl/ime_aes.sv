// AES service: stored round keys, class arbiter, job issue, pipelines and result routing

// Requests from the pad, re-encryption, recovery and hash ports meet in a weighted arbiter
// whose grant is registered, so a port sees its ready from a flop in the cycle after the
// choice and the granted job goes into a short issue queue on that handshake. The queue
// spreads Single, Ctr5 and the first pass of Cmac jobs over Cfg.aes_pipes round pipelines,
// and returning CMAC passes take their pipeline back first. During a power-fail drain chain
// hashes and re-encryption go ahead of the other classes, and re-encryption wins two grants in
// three while it asks. Results go straight to the port that asked, with no backpressure and
// in any order across requests.
module ime_aes
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter int unsigned NumHashPorts = Cfg.tree_levels + 1,
    parameter type req_t = aes_req_t,
    parameter type rsp_t = aes_rsp_t,
    // Order follows aes_class_e: read pad, write pad, hash, reenc, recover
    parameter int unsigned ClassWeight[AesClasses] = '{6, 3, 3, 1, 2},
    localparam int unsigned Pipes = Cfg.aes_pipes
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Power-fail drain in progress
    input  logic                        drain_i,
    // Key load, key byte 0 in bits [255:248]
    input  logic                        key_valid_i,
    input  key_sel_e                    key_sel_i,
    input  logic     [    KeyWidth-1:0] key_i,
    output logic                        data_key_loaded_o,
    output logic                        tree_key_loaded_o,
    output logic                        keys_ready_o,
    output logic                        h_valid_o,
    output logic     [  BlockWidth-1:0] h_o,
    // Read pads
    input  logic                        rd_pad_valid_i,
    input  req_t                        rd_pad_req_i,
    output logic                        rd_pad_ready_o,
    output logic     [       Pipes-1:0] rd_pad_rsp_valid_o,
    output rsp_t     [       Pipes-1:0] rd_pad_rsp_o,
    // Write pads
    input  logic                        wr_pad_valid_i,
    input  req_t                        wr_pad_req_i,
    output logic                        wr_pad_ready_o,
    output logic     [       Pipes-1:0] wr_pad_rsp_valid_o,
    output rsp_t     [       Pipes-1:0] wr_pad_rsp_o,
    // Re-encryption
    input  logic                        reenc_valid_i,
    input  req_t                        reenc_req_i,
    output logic                        reenc_ready_o,
    output logic     [       Pipes-1:0] reenc_rsp_valid_o,
    output rsp_t     [       Pipes-1:0] reenc_rsp_o,
    // Recovery
    input  logic                        recover_valid_i,
    input  req_t                        recover_req_i,
    output logic                        recover_ready_o,
    output logic     [       Pipes-1:0] recover_rsp_valid_o,
    output rsp_t     [       Pipes-1:0] recover_rsp_o,
    // Hash ports, one per metadata level
    input  logic     [NumHashPorts-1:0] hash_valid_i,
    input  req_t     [NumHashPorts-1:0] hash_req_i,
    output logic     [NumHashPorts-1:0] hash_ready_o,
    output logic     [NumHashPorts-1:0] hash_rsp_valid_o,
    output rsp_t     [NumHashPorts-1:0] hash_rsp_o
);

  localparam int unsigned NumKeys = 2;
  localparam int unsigned Rounds = 14;
  localparam int unsigned PadPorts = 4;
  localparam int unsigned SlotsPerPipe = Cfg.cmac_slots / Cfg.aes_pipes;
  localparam int unsigned PipeIdxWidth = (Pipes > 1) ? $clog2(Pipes) : 1;
  localparam int unsigned SlotIdxWidth = (SlotsPerPipe > 1) ? $clog2(SlotsPerPipe) : 1;
  localparam int unsigned PortIdxWidth = (NumHashPorts > 1) ? $clog2(NumHashPorts) : 1;
  localparam int unsigned ClassIdxWidth = $clog2(AesClasses);
  localparam int unsigned IndexWidth = 3;
  localparam int unsigned ChildWidth = LineWidth;
  // Jobs looked at per dispatch, enough for CMAC first passes and Ctr5 jobs to fill 4 pipelines
  localparam int unsigned IssueWindow = (Pipes > 1) ? 4 : 2;
  // Re-encryption grants in a row before another class may win, during a drain
  localparam int unsigned DrainReencRun = 2;
  localparam int unsigned CounterWidth = 32;
  localparam logic [IndexWidth-1:0] CmacLastPass = IndexWidth'(4);
  localparam aes_class_e PadClass[PadPorts] = '{
      AesClassReadPad,
      AesClassWritePad,
      AesClassReenc,
      AesClassRecover
  };

  if (Cfg.cmac_slots % Cfg.aes_pipes != 0) begin : g_slot_check
    $error("ime_aes needs cmac_slots to be a multiple of aes_pipes");
  end

  // Travels with a block through a pipeline, index is the Ctr5 block or the CMAC pass
  typedef struct packed {
    logic                    internal;
    aes_class_e              cls;
    logic [PortIdxWidth-1:0] port;
    aes_kind_e               kind;
    logic [AesTagWidth-1:0]  tag;
    logic [IndexWidth-1:0]   index;
    logic [SlotIdxWidth-1:0] slot;
  } ctx_t;

  // A granted job, block holds the Single block, the IV in its low bits, or the CMAC header
  typedef struct packed {
    logic                    internal;
    aes_class_e              cls;
    logic [PortIdxWidth-1:0] port;
    aes_kind_e               kind;
    key_sel_e                key;
    logic [AesTagWidth-1:0]  tag;
    logic [PipeIdxWidth-1:0] pipe;
    logic [SlotIdxWidth-1:0] slot;
    logic [BlockWidth-1:0]   block;
  } job_t;

  // Keys
  logic [NumKeys-1:0] key_loaded;
  logic [NumKeys-1:0] key_quiet;
  logic zero_req;
  key_sel_e zero_key;
  logic zero_ack;
  logic zero_done;
  key_sel_e zero_done_key;
  logic [BlockWidth-1:0] zero_block;
  logic [NumKeys-1:0][BlockWidth-1:0] zero_enc;
  // The tree key's E(0) pulse has no user, K1 is taken from the stored value
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumKeys-1:0] zero_enc_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumKeys-1:0][Rounds:0][BlockWidth-1:0] round_keys;
  logic [NumKeys-1:0][BlockWidth-1:0] subkey;
  logic [NumKeys-1:0] key_pending;
  logic [Pipes-1:0][NumKeys-1:0] pipe_key_busy;

  // Requests
  logic [PadPorts-1:0] pad_valid;
  req_t [PadPorts-1:0] pad_req;
  logic [PadPorts-1:0] pad_ready;
  logic [PadPorts-1:0] pad_fire;
  logic [PadPorts-1:0] pad_eligible;
  logic [NumHashPorts-1:0] hash_fire;
  logic [NumHashPorts-1:0] hash_eligible;
  logic [AesClasses-1:0] class_req;
  logic [AesClasses-1:0] arb_req;
  logic drain_first;
  logic [AesClasses-1:0] class_gnt;
  logic [ClassIdxWidth-1:0] class_idx;
  logic class_valid;
  logic [NumHashPorts-1:0] hash_gnt;
  logic [PortIdxWidth-1:0] hash_idx;
  logic hash_arb_valid;
  logic class_req_hash;
  logic grant_open;
  logic class_ack;
  logic arb_ack;
  logic reenc_first;
  logic [1:0] reenc_run_q;
  logic [AesClasses-1:0] arb_gnt;
  logic [ClassIdxWidth-1:0] arb_idx;
  logic [PadPorts-1:0] pad_gnt_q;
  logic [NumHashPorts-1:0] hash_gnt_q;
  aes_class_e gnt_class_q;
  logic [PortIdxWidth-1:0] gnt_port_q;
  logic gnt_pending;
  logic cmac_pending;
  logic slot_next;
  logic fire;
  logic recover_header;
  aes_kind_e win_kind;
  key_sel_e win_key;
  logic [AesTagWidth-1:0] win_tag;
  logic [BlockWidth-1:0] win_block;
  logic [ChildWidth-1:0] win_child;
  job_t win_job;
  job_t zero_job;
  logic zero_push;
  logic push;
  job_t push_job;
  logic issue_ready;
  logic issue_room_next;

  // CMAC slots
  logic slot_free;
  logic slot_spare;
  logic [PipeIdxWidth-1:0] alloc_pipe;
  logic [SlotIdxWidth-1:0] alloc_slot;
  logic alloc;

  // Pipelines
  logic [Pipes-1:0] issue_valid;
  job_t issue_job[Pipes];
  logic [Pipes-1:0][IndexWidth-1:0] issue_index;
  logic [Pipes-1:0] reentry_valid;
  logic [Pipes-1:0][BlockWidth-1:0] reentry_block;
  ctx_t reentry_ctx[Pipes];
  logic [Pipes-1:0] in_valid;
  key_sel_e in_key[Pipes];
  logic [Pipes-1:0][BlockWidth-1:0] in_block;
  ctx_t in_ctx[Pipes];
  logic [Pipes-1:0] out_valid;
  key_sel_e out_key[Pipes];
  logic [Pipes-1:0][BlockWidth-1:0] out_block;
  ctx_t out_ctx[Pipes];
  logic [Pipes-1:0] ahead_valid;
  ctx_t ahead_ctx[Pipes];
  logic [Pipes-1:0] final_valid;
  rsp_t lane_rsp[Pipes];

  // CMAC subkey doubling in GF(2^128)
  function automatic logic [BlockWidth-1:0] double_block(logic [BlockWidth-1:0] value);
    return {value[BlockWidth-2:0], 1'b0} ^ (value[BlockWidth-1] ? BlockWidth'(8'h87) : '0);
  endfunction

  // Key schedule and round keys
  ime_aes_keyexp u_keyexp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_i          (key_valid_i),
      .load_sel_i      (key_sel_i),
      .key_i           (key_i),
      .quiet_i         (key_quiet),
      .zero_req_o      (zero_req),
      .zero_key_o      (zero_key),
      .zero_ack_i      (zero_ack),
      .zero_done_i     (zero_done),
      .zero_done_key_i (zero_done_key),
      .zero_block_i    (zero_block),
      .loaded_o        (key_loaded),
      .round_keys_o    (round_keys),
      .zero_enc_o      (zero_enc),
      .zero_enc_valid_o(zero_enc_valid)
  );

  for (genvar k = 0; k < NumKeys; k++) begin : g_key
    assign subkey[k] = double_block(zero_enc[k]);

    always_comb begin
      key_quiet[k] = !key_pending[k];
      for (int p = 0; p < Pipes; p++) begin
        if (pipe_key_busy[p][k]) key_quiet[k] = 1'b0;
      end
    end
  end

  assign data_key_loaded_o = key_loaded[KeyData];
  assign tree_key_loaded_o = key_loaded[KeyTree];
  assign keys_ready_o = &key_loaded;
  assign h_valid_o = zero_enc_valid[KeyData];
  assign h_o = zero_enc[KeyData];

  // Request ports in aes_class_e order
  assign pad_valid = {recover_valid_i, reenc_valid_i, wr_pad_valid_i, rd_pad_valid_i};
  assign pad_req[0] = rd_pad_req_i;
  assign pad_req[1] = wr_pad_req_i;
  assign pad_req[2] = reenc_req_i;
  assign pad_req[3] = recover_req_i;

  // The arbiter chooses a cycle ahead of the handshake, from the requests it sees now. A CMAC
  // job is chosen only if a slot stays free beside a CMAC grant already out, so that the
  // choice is seldom wasted. The ready below repeats every check from flops, because a port
  // that is granted again as its request is taken may present a different one next.
  assign cmac_pending = (hash_gnt_q != '0) || pad_gnt_q[PadPorts-1];
  assign slot_next = cmac_pending ? slot_spare : slot_free;

  always_comb begin
    for (int i = 0; i < PadPorts; i++) begin
      pad_eligible[i] = pad_valid[i] && key_loaded[pad_req[i].key]
                        && (pad_req[i].kind != AesCmac || slot_next);
    end
    for (int h = 0; h < NumHashPorts; h++) begin
      hash_eligible[h] = hash_valid_i[h] && key_loaded[hash_req_i[h].key] && slot_next;
    end
    class_req = '0;
    for (int i = 0; i < PadPorts; i++) begin
      class_req[PadClass[i]] = pad_eligible[i];
    end
    class_req[AesClassHash] = class_req_hash;
  end

  // Chain hashes and re-encryption ahead of every other class during a drain
  localparam logic [AesClasses-1:0] DrainClasses = AesClasses'((1 << AesClassHash) |
                                                                (1 << AesClassReenc));
  assign drain_first = drain_i && ((class_req & DrainClasses) != '0);
  assign arb_req = drain_first ? (class_req & DrainClasses) : class_req;

  // Arbitration
  ime_wrr_arb #(
      .N     (AesClasses),
      .Weight(ClassWeight)
  ) u_class_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .ack_i    (arb_ack),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx),
      .valid_o  (class_valid)
  );

  // The drain bound gives one page of re-encryption a fixed time, which a weight of one in
  // fifteen cannot meet on one pipeline, so during a drain re-encryption goes first until it
  // has won DrainReencRun grants in a row, and then yields one grant to the weighted choice.
  assign reenc_first = drain_i && class_req[AesClassReenc] && (reenc_run_q < 2'(DrainReencRun));
  assign class_gnt = reenc_first ? AesClasses'(1 << AesClassReenc) : arb_gnt;
  assign class_idx = reenc_first ? ClassIdxWidth'(AesClassReenc) : arb_idx;
  assign arb_ack = class_ack && !reenc_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reenc_run_q <= '0;
    end else if (!drain_i) begin
      reenc_run_q <= '0;
    end else if (class_ack) begin
      if (class_gnt[AesClassReenc]) begin
        if (reenc_run_q < 2'(DrainReencRun)) reenc_run_q <= reenc_run_q + 1'b1;
      end else begin
        reenc_run_q <= '0;
      end
    end
  end

  ime_rr_arb #(
      .N(NumHashPorts)
  ) u_hash_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (hash_eligible),
      .ack_i    (class_ack && class_gnt[AesClassHash]),
      .gnt_o    (hash_gnt),
      .gnt_idx_o(hash_idx),
      .valid_o  (hash_arb_valid)
  );

  assign class_req_hash = hash_arb_valid;

  // The key setup pass goes ahead of any port, so no grant is made while it waits
  assign grant_open = issue_room_next && !zero_req;
  assign class_ack = class_valid && grant_open;

  // Registered grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_gnt_q   <= '0;
      hash_gnt_q  <= '0;
      gnt_class_q <= AesClassReadPad;
      gnt_port_q  <= '0;
    end else begin
      for (int i = 0; i < PadPorts; i++) begin
        pad_gnt_q[i] <= class_ack && class_gnt[PadClass[i]];
      end
      hash_gnt_q <= (class_ack && class_gnt[AesClassHash]) ? hash_gnt : '0;
      if (class_ack) begin
        gnt_class_q <= aes_class_e'(class_idx);
        gnt_port_q  <= class_gnt[AesClassHash] ? hash_idx : '0;
      end
    end
  end

  assign gnt_pending = (pad_gnt_q != '0) || (hash_gnt_q != '0);

  // Ready from the registered grant and flops only, besides the port's own key and kind
  for (genvar i = 0; i < PadPorts; i++) begin : g_pad_ready
    assign pad_ready[i] = pad_gnt_q[i] && issue_ready && key_loaded[pad_req[i].key]
                          && (pad_req[i].kind != AesCmac || slot_free);
    assign pad_fire[i] = pad_valid[i] && pad_ready[i];
  end

  for (genvar h = 0; h < NumHashPorts; h++) begin : g_hash_ready
    assign hash_ready_o[h] = hash_gnt_q[h] && issue_ready && key_loaded[hash_req_i[h].key]
                             && slot_free;
    assign hash_fire[h] = hash_valid_i[h] && hash_ready_o[h];
  end

  assign rd_pad_ready_o = pad_ready[0];
  assign wr_pad_ready_o = pad_ready[1];
  assign reenc_ready_o = pad_ready[2];
  assign recover_ready_o = pad_ready[3];
  assign fire = (pad_fire != '0) || (hash_fire != '0);
  assign zero_push = zero_req && issue_ready && !fire;
  assign zero_ack = zero_push;

  // Granted job, an AND-OR of the registered one-hot grant over the ports. Hash ports carry
  // only Cmac and the pad and re-encryption ports never do, so only the recovery port
  // chooses between a header and a plain block.
  always_comb begin
    recover_header = (recover_req_i.kind == AesCmac);

    win_kind = aes_kind_e'('0);
    win_key = key_sel_e'('0);
    win_tag = '0;
    win_block = '0;
    win_child = '0;
    for (int i = 0; i < PadPorts; i++) begin
      win_kind = aes_kind_e'(win_kind | ({$bits(aes_kind_e) {pad_gnt_q[i]}} & pad_req[i].kind));
      win_key  = key_sel_e'(win_key | (pad_gnt_q[i] & pad_req[i].key));
      win_tag |= {AesTagWidth{pad_gnt_q[i]}} & pad_req[i].tag;
      if (i != PadPorts - 1) begin
        win_block |= {BlockWidth{pad_gnt_q[i]}} & pad_req[i].msg[BlockWidth-1:0];
      end
    end
    win_block |= {BlockWidth{pad_gnt_q[PadPorts-1] && !recover_header}}
                 & recover_req_i.msg[BlockWidth-1:0];
    win_block |= {BlockWidth{pad_gnt_q[PadPorts-1] && recover_header}}
                 & recover_req_i.msg[CmacMsgWidth-1-:BlockWidth];
    win_child |= {ChildWidth{pad_gnt_q[PadPorts-1]}} & recover_req_i.msg[ChildWidth-1:0];
    for (int h = 0; h < NumHashPorts; h++) begin
      win_kind = aes_kind_e'(win_kind | ({$bits(aes_kind_e) {hash_gnt_q[h]}} & hash_req_i[h].kind));
      win_key = key_sel_e'(win_key | (hash_gnt_q[h] & hash_req_i[h].key));
      win_tag |= {AesTagWidth{hash_gnt_q[h]}} & hash_req_i[h].tag;
      win_block |= {BlockWidth{hash_gnt_q[h]}} & hash_req_i[h].msg[CmacMsgWidth-1-:BlockWidth];
      win_child |= {ChildWidth{hash_gnt_q[h]}} & hash_req_i[h].msg[ChildWidth-1:0];
    end

    win_job.internal = 1'b0;
    win_job.cls = gnt_class_q;
    win_job.port = gnt_port_q;
    win_job.kind = win_kind;
    win_job.key = win_key;
    win_job.tag = win_tag;
    win_job.pipe = alloc_pipe;
    win_job.slot = alloc_slot;
    win_job.block = win_block;

    zero_job = '0;
    zero_job.internal = 1'b1;
    zero_job.kind = AesSingle;
    zero_job.key = zero_key;
  end

  assign push = zero_push || fire;
  assign push_job = zero_push ? zero_job : win_job;
  assign alloc = fire && (win_kind == AesCmac);

  ime_aes_issue #(
      .Pipes (Pipes),
      .Window(IssueWindow),
      .job_t (job_t)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push),
      .push_job_i   (push_job),
      .pending_i    (gnt_pending),
      .ready_o      (issue_ready),
      .room_next_o  (issue_room_next),
      .avail_i      (~reentry_valid),
      .issue_valid_o(issue_valid),
      .issue_job_o  (issue_job),
      .issue_index_o(issue_index),
      .key_pending_o(key_pending)
  );

  ime_aes_cmac #(
      .Pipes       (Pipes),
      .SlotsPerPipe(SlotsPerPipe),
      .ctx_t       (ctx_t)
  ) u_cmac (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_o         (slot_free),
      .spare_o        (slot_spare),
      .alloc_pipe_o   (alloc_pipe),
      .alloc_slot_o   (alloc_slot),
      .alloc_i        (alloc),
      .alloc_child_i  (win_child),
      .ahead_valid_i  (ahead_valid),
      .ahead_ctx_i    (ahead_ctx),
      .out_valid_i    (out_valid),
      .out_key_i      (out_key),
      .out_block_i    (out_block),
      .out_ctx_i      (out_ctx),
      .subkey_i       (subkey),
      .reentry_valid_o(reentry_valid),
      .reentry_block_o(reentry_block),
      .reentry_ctx_o  (reentry_ctx)
  );

  // Pipelines
  for (genvar p = 0; p < Pipes; p++) begin : g_pipe
    always_comb begin
      in_valid[p] = reentry_valid[p] || issue_valid[p];
      if (reentry_valid[p]) begin
        in_key[p]   = out_key[p];
        in_block[p] = reentry_block[p];
        in_ctx[p]   = reentry_ctx[p];
      end else begin
        in_key[p] = issue_job[p].key;
        if (issue_job[p].kind == AesCtr5) begin
          in_block[p] = {issue_job[p].block[IvWidth-1:0], CounterWidth'(issue_index[p]) + 1'b1};
        end else begin
          in_block[p] = issue_job[p].block;
        end
        in_ctx[p].internal = issue_job[p].internal;
        in_ctx[p].cls = issue_job[p].cls;
        in_ctx[p].port = issue_job[p].port;
        in_ctx[p].kind = issue_job[p].kind;
        in_ctx[p].tag = issue_job[p].tag;
        in_ctx[p].index = issue_index[p];
        in_ctx[p].slot = issue_job[p].slot;
      end
    end

    ime_aes_pipe #(
        .ctx_t(ctx_t)
    ) u_pipe (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .in_valid_i   (in_valid[p]),
        .in_key_i     (in_key[p]),
        .in_block_i   (in_block[p]),
        .in_ctx_i     (in_ctx[p]),
        .round_keys_i (round_keys),
        .out_valid_o  (out_valid[p]),
        .out_key_o    (out_key[p]),
        .out_block_o  (out_block[p]),
        .out_ctx_o    (out_ctx[p]),
        .ahead_valid_o(ahead_valid[p]),
        .ahead_ctx_o  (ahead_ctx[p]),
        .key_busy_o   (pipe_key_busy[p])
    );

    // A CMAC result leaves only after its last pass
    assign final_valid[p] = out_valid[p] && !out_ctx[p].internal
                            && (out_ctx[p].kind != AesCmac || out_ctx[p].index == CmacLastPass);

    always_comb begin
      lane_rsp[p].kind  = out_ctx[p].kind;
      lane_rsp[p].tag   = out_ctx[p].tag;
      lane_rsp[p].index = (out_ctx[p].kind == AesCmac) ? '0 : out_ctx[p].index;
      lane_rsp[p].block = out_block[p];
    end

    assign rd_pad_rsp_valid_o[p] = final_valid[p] && (out_ctx[p].cls == AesClassReadPad);
    assign wr_pad_rsp_valid_o[p] = final_valid[p] && (out_ctx[p].cls == AesClassWritePad);
    assign reenc_rsp_valid_o[p] = final_valid[p] && (out_ctx[p].cls == AesClassReenc);
    assign recover_rsp_valid_o[p] = final_valid[p] && (out_ctx[p].cls == AesClassRecover);
    assign rd_pad_rsp_o[p] = lane_rsp[p];
    assign wr_pad_rsp_o[p] = lane_rsp[p];
    assign reenc_rsp_o[p] = lane_rsp[p];
    assign recover_rsp_o[p] = lane_rsp[p];
  end

  // Hash results, at most one a cycle per port because a port's jobs start in distinct cycles
  always_comb begin
    hash_rsp_valid_o = '0;
    for (int h = 0; h < NumHashPorts; h++) begin
      hash_rsp_o[h] = lane_rsp[0];
      for (int p = 0; p < Pipes; p++) begin
        if (final_valid[p] && out_ctx[p].cls == AesClassHash && 32'(out_ctx[p].port) == h) begin
          hash_rsp_valid_o[h] = 1'b1;
          hash_rsp_o[h] = lane_rsp[p];
        end
      end
    end
  end

  // Key setup passes, at most one in flight
  always_comb begin
    zero_done     = 1'b0;
    zero_done_key = KeyData;
    zero_block    = '0;
    for (int p = 0; p < Pipes; p++) begin
      if (out_valid[p] && out_ctx[p].internal) begin
        zero_done     = 1'b1;
        zero_done_key = out_key[p];
        zero_block    = out_block[p];
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned CountWidth = 16;

  // Requester handshakes
  for (genvar i = 0; i < PadPorts; i++) begin : g_pad_check
    pad_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pad_valid[i] && !pad_ready[i] |=> pad_valid[i] && $stable(
        pad_req[i]
    ))
    else $error("ime_aes pad-class request dropped or changed before its grant");

    pad_grant_needs_key :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pad_fire[i] |-> key_loaded[pad_req[i].key] && issue_ready)
    else $error("ime_aes took a request whose key is not loaded");

    pad_ready_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pad_ready[i] |-> $past(
        class_ack && class_gnt[PadClass[i]]
    ))
    else $error("ime_aes pad-class ready without a grant the cycle before");
  end

  for (genvar i = 0; i < PadPorts - 1; i++) begin : g_pad_kind_check
    pad_request_not_cmac :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pad_valid[i] |-> pad_req[i].kind != AesCmac)
    else $error("ime_aes Cmac request on a pad or re-encryption port");
  end

  for (genvar h = 0; h < NumHashPorts; h++) begin : g_hash_check
    hash_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hash_valid_i[h] && !hash_ready_o[h] |=> hash_valid_i[h] && $stable(
        hash_req_i[h]
    ))
    else $error("ime_aes hash request dropped or changed before its grant");

    hash_request_is_cmac :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hash_valid_i[h] |-> hash_req_i[h].kind == AesCmac)
    else $error("ime_aes hash port carries a kind other than Cmac");

    hash_grant_needs_key_and_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hash_fire[h] |-> key_loaded[hash_req_i[h].key] && slot_free && issue_ready)
    else $error("ime_aes hash request taken without a key or a slot");

    hash_ready_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hash_ready_o[h] |-> $past(
        class_ack && class_gnt[AesClassHash] && hash_gnt[h]
    ))
    else $error("ime_aes hash ready without a grant the cycle before");
  end

  one_grant_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {pad_gnt_q, hash_gnt_q}
  ) && $onehot0(
      {pad_fire, hash_fire, zero_push}
  ))
  else $error("ime_aes more than one job granted or taken in a cycle");

  drain_classes_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_first && class_ack |-> (class_gnt & ~DrainClasses) == '0)
  else $error("ime_aes granted another class ahead of a chain hash or re-encryption in a drain");

  grant_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_pending |-> issue_ready)
  else $error("ime_aes grant made without room in the issue queue");

  drain_reenc_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_i && class_req[AesClassReenc] && reenc_run_q < 2'(DrainReencRun) && class_ack
      |-> class_gnt[AesClassReenc])
  else $error("ime_aes re-encryption lost a grant it is owed during a drain");

  reentry_and_issue_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reentry_valid & issue_valid) == '0)
  else $error("ime_aes new block and CMAC pass sent to one pipeline");

  // One result per requested block, counted per port
  logic [PadPorts+NumHashPorts-1:0][CountWidth-1:0] owed_q;
  logic [PadPorts+NumHashPorts-1:0][CountWidth-1:0] owed_add;
  logic [PadPorts+NumHashPorts-1:0][CountWidth-1:0] owed_sub;

  always_comb begin
    owed_add = '0;
    owed_sub = '0;
    for (int i = 0; i < PadPorts; i++) begin
      if (pad_fire[i]) owed_add[i] = (pad_req[i].kind == AesCtr5) ? CountWidth'(5) : CountWidth'(1);
    end
    for (int h = 0; h < NumHashPorts; h++) begin
      if (hash_fire[h]) owed_add[PadPorts+h] = CountWidth'(1);
      owed_sub[PadPorts+h] = CountWidth'(hash_rsp_valid_o[h]);
    end
    owed_sub[0] = CountWidth'($countones(rd_pad_rsp_valid_o));
    owed_sub[1] = CountWidth'($countones(wr_pad_rsp_valid_o));
    owed_sub[2] = CountWidth'($countones(reenc_rsp_valid_o));
    owed_sub[3] = CountWidth'($countones(recover_rsp_valid_o));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int i = 0; i < PadPorts + NumHashPorts; i++) begin
        owed_q[i] <= owed_q[i] + owed_add[i] - owed_sub[i];
      end
    end
  end

  for (genvar i = 0; i < PadPorts + NumHashPorts; i++) begin : g_owed_check
    result_was_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owed_sub[i] <= owed_q[i])
    else $error("ime_aes result returned that no request is owed");
  end

  // Live CMAC jobs match the busy slots
  logic [CountWidth-1:0] cmac_live_q;
  logic [CountWidth-1:0] cmac_done;

  always_comb begin
    cmac_done = '0;
    for (int p = 0; p < Pipes; p++) begin
      if (final_valid[p] && out_ctx[p].kind == AesCmac) cmac_done = cmac_done + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmac_live_q <= '0;
    end else begin
      cmac_live_q <= cmac_live_q + CountWidth'(alloc) - cmac_done;
    end
  end

  slots_match_live_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      u_cmac.busy_q
  ) == int'(cmac_live_q))
  else $error("ime_aes busy CMAC slots differ from live CMAC jobs");

  slots_within_config :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmac_live_q <= CountWidth'(Cfg.cmac_slots))
  else $error("ime_aes more CMAC jobs live than slots");
`endif

endmodule
