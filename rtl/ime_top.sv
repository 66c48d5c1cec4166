// Esbjerg-IME top level

// The host slave splits bursts into lines, the counter cache gives each line its counter,
// and the line data path encrypts or checks it with pads from the AES pipelines and tags
// from the GHASH multipliers. Counter changes and misses start chains that climb the tree
// levels to the root, and the verifier releases them in order. A page whose minor would
// overflow is re-encrypted on the side under its next major. Everything shares one memory
// master and one reset, synchronized here.
module ime_top
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter type host_req_t = host512_req_t,
    parameter type host_rsp_t = host512_rsp_t,
    parameter type mem_req_t = mem512_req_t,
    parameter type mem_rsp_t = mem512_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  host_req_t host_req_i,
    output host_rsp_t host_rsp_o,
    output mem_req_t  mem_req_o,
    input  mem_rsp_t  mem_rsp_i,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    input  key_req_t  key_req_i,
    output logic      key_ready_o,
    output nv_req_t   nv_req_o,
    input  nv_rsp_t   nv_rsp_i,
    input  logic      pf_warn_ni,
    output logic      drain_done_o,
    output logic      irq_o
);

  localparam int unsigned Levels = Cfg.tree_levels;
  localparam int unsigned Pipes = Cfg.aes_pipes;
  localparam int unsigned HashPorts = Levels + 1;
  localparam int unsigned MetaPorts = Levels + 2;
  localparam int unsigned RecoverMeta = Levels + 1;
  localparam int unsigned DataPorts = 3;
  localparam int unsigned RecoverData = 1;
  localparam int unsigned ReencData = 2;
  localparam int unsigned FaultPorts = Levels + 6;
  localparam int unsigned PinWidth = $clog2(Cfg.upd_credits + 1);

  // Reset
  logic rst_n;

  ime_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Control and status
  ctl_t                                             ctl;
  key_req_t                                         aes_key;
  logic                                             cmd_start;
  logic                                             cmd_format;
  logic                                             cmd_shutdown;
  logic                                             mode_refused;
  logic         [                3:0]               mode_state;
  logic                                             running;
  logic                                             accept;
  logic                                             need_format;
  logic                                             config_err;
  logic                                             lock;
  logic                                             data_key_loaded;
  logic                                             tree_key_loaded;
  logic                                             aes_keys_ready;
  logic                                             powers_ready;
  logic                                             keys_ready;
  fault_t                                           faults                [FaultPorts];

  // Boot and commit
  logic                                             boot_start;
  logic                                             read_slots;
  logic                                             slots_read;
  logic                                             boot_done;
  logic                                             boot_need_format;
  logic                                             boot_config_err;
  logic                                             boot_run;
  logic                                             boot_recover;
  logic                                             commit_valid;
  rec_state_e                                       commit_state;
  logic                                             commit_ready;
  logic                                             flush;
  logic                                             quiet;
  logic                                             nothing_live;
  logic                                             writes_live;
  logic                                             write_held;
  logic         [     EntryWidth-1:0]               root;
  logic         [GenerationWidth-1:0]               generation;
  logic         [               31:0]               record_seq;
  root_record_t                                     record;
  logic                                             root_load;

  // Format and recovery sweep
  logic                                             sweep_start;
  logic                                             sweep_format;
  logic                                             sweep_halt;
  logic                                             sweep_done;
  logic                                             sweep_ok;
  logic                                             sweep_busy;
  logic         [     EntryWidth-1:0]               sweep_root;
  logic                                             sweep_fault_valid;
  fault_t                                           sweep_fault;
  logic                                             rec_aes_valid;
  aes_req_t                                         rec_aes_req;
  logic                                             rec_aes_ready;
  logic         [          Pipes-1:0]               rec_aes_rsp_valid;
  aes_rsp_t     [          Pipes-1:0]               rec_aes_rsp;
  logic                                             rec_ghash_valid;
  ghash_req_t                                       rec_ghash_req;
  logic                                             rec_ghash_ready;
  logic                                             rec_ghash_rsp_valid;
  ghash_rsp_t                                       rec_ghash_rsp;

  // Host lines
  logic                                             line_req_valid;
  logic                                             line_req_ready;
  line_req_t                                        line_req;
  logic                                             line_ctr_valid;
  logic                                             line_ctr_ready;
  line_ctr_t                                        line_ctr;
  logic                                             line_done_valid;
  logic                                             line_done_ready;
  line_done_t                                       line_done;
  logic                                             line_ack_valid;
  logic                                             line_ack_ready;
  line_ack_t                                        line_ack;
  logic                                             wbuf_req_valid;
  logic                                             wbuf_req_ready;
  wbuf_req_t                                        wbuf_req;
  logic                                             wbuf_rsp_valid;
  wbuf_rsp_t                                        wbuf_rsp;
  logic                                             write_ctr;
  logic                                             write_done;

  // AES and GHASH
  logic                                             h_valid;
  logic         [     BlockWidth-1:0]               h_value;
  logic                                             rd_pad_valid;
  logic                                             rd_pad_ready;
  aes_req_t                                         rd_pad_req;
  logic         [          Pipes-1:0]               rd_pad_rsp_valid;
  aes_rsp_t     [          Pipes-1:0]               rd_pad_rsp;
  logic                                             wr_pad_valid;
  logic                                             wr_pad_ready;
  aes_req_t                                         wr_pad_req;
  logic         [          Pipes-1:0]               wr_pad_rsp_valid;
  aes_rsp_t     [          Pipes-1:0]               wr_pad_rsp;
  logic         [      HashPorts-1:0]               hash_valid;
  aes_req_t     [      HashPorts-1:0]               hash_req;
  logic         [      HashPorts-1:0]               hash_ready;
  logic         [      HashPorts-1:0]               hash_rsp_valid;
  aes_rsp_t     [      HashPorts-1:0]               hash_rsp;
  logic                                             ghash_rd_rsp_valid;
  ghash_rsp_t                                       ghash_rd_rsp;
  logic                                             ghash_wr_valid;
  logic                                             ghash_wr_ready;
  ghash_req_t                                       ghash_wr_req;
  logic                                             ghash_wr_rsp_valid;
  ghash_rsp_t                                       ghash_wr_rsp;

  // Memory clients
  // Data port 0 is the line data path, port 1 the sweep and port 2 re-encryption
  logic         [      DataPorts-1:0]               data_rd_valid;
  logic         [      DataPorts-1:0]               data_rd_ready;
  data_rd_req_t [      DataPorts-1:0]               data_rd_req;
  logic         [      DataPorts-1:0]               data_rd_rsp_valid;
  data_rd_rsp_t [      DataPorts-1:0]               data_rd_rsp;
  logic         [      DataPorts-1:0]               data_rd_beat_valid;
  data_rd_beat_t                                    data_rd_beat;
  logic         [      DataPorts-1:0]               data_wr_valid;
  logic         [      DataPorts-1:0]               data_wr_ready;
  data_wr_req_t [      DataPorts-1:0]               data_wr_req;
  logic         [      DataPorts-1:0]               data_wr_rsp_valid;
  data_wr_rsp_t [      DataPorts-1:0]               data_wr_rsp;
  logic         [      MetaPorts-1:0]               meta_valid;
  meta_req_t    [      MetaPorts-1:0]               meta_req;
  logic         [      MetaPorts-1:0]               meta_ready;
  logic         [      MetaPorts-1:0]               meta_rsp_valid;
  meta_rsp_t    [      MetaPorts-1:0]               meta_rsp;
  data_rd_rsp_t                                     data_rd_answer;
  data_wr_rsp_t                                     data_wr_answer;
  logic                                             mem_idle;
  logic                                             mem_writes_idle;
  logic                                             mem_meta_writes_idle;
  logic         [           Levels:0]               meta_write_offered;
  logic         [           Levels:0]               meta_answer_error;

  // Chains, index k is the message leaving level k (level 0 is the counter cache)
  logic         [           Levels:0]               chain_valid;
  chain_msg_t   [           Levels:0]               chain;
  logic         [           Levels:0]               chain_ready;

  // Verifier records, pair j is the check of level j and the expectation of level j+1
  logic         [           Levels:0]               check_valid;
  check_rec_t   [           Levels:0]               check;
  logic         [           Levels:0]               check_bad;
  logic         [           Levels:0]               expect_valid;
  expect_rec_t  [           Levels:0]               expect_rec;
  logic         [           Levels:0]               due_valid;
  logic         [           Levels:0][SeqWidth-1:0] due_seq;
  logic         [         Levels+1:0]               end_valid;
  end_rec_t     [         Levels+1:0]               end_rec;
  logic                                             release_valid;
  release_t                                         release_msg;
  logic         [       SeqWidth-1:0]               head_seq;
  logic                                             verify_fail;
  logic                                             verify_fault_valid;
  fault_t                                           verify_fault;
  logic                                             verify_fault_pending;
  logic                                             verify_lock;
  logic                                             meta_error_q;
  logic                                             meta_fail;
  logic                                             records_barred;

  // Counter cache side ports
  logic                                             inc_pending;
  logic                                             writes_open;
  logic                                             probe_valid;
  logic         [  BlockIdxWidth-1:0]               probe_node;
  logic                                             probe_ready;
  logic                                             probe_rsp_valid;
  logic                                             probe_on_chip;
  logic         [       PinWidth-1:0]               chain_pins;
  logic         [                3:0]               stop_loss_bound;
  logic                                             ctr_flush_done;
  logic                                             chains_live;
  logic                                             ctr_idle;
  logic                                             ctr_meta_idle;
  logic                                             ctr_chain_pending;
  logic                                             ctr_fault_valid;
  fault_t                                           ctr_fault;
  fault_t                                           line_fault;

  // Re-encryption
  logic                                             overflow_valid;
  logic         [  BlockIdxWidth-1:0]               overflow_block;
  ctr_block_t                                       overflow_ctr;
  logic                                             overflow_ready;
  logic                                             reenc_done_valid;
  logic                                             reenc_done_ready;
  logic                                             reenc_done_ok;
  logic         [  BlockIdxWidth-1:0]               reenc_done_block;
  logic         [     MajorWidth-1:0]               reenc_done_major;
  logic                                             write_answer_valid;
  logic         [      SlotWidth-1:0]               write_answer_slot;
  logic                                             reenc_page_valid;
  logic         [  BlockIdxWidth-1:0]               reenc_page;
  logic         [   LinesPerPage-1:0]               reenc_held;
  logic                                             reenc_lock_valid;
  logic         [PageOffsetWidth-1:0]               reenc_lock_line;
  logic                                             reenc_lock_free;
  logic                                             moved_valid;
  logic         [  BlockIdxWidth-1:0]               moved_page;
  logic         [     MajorWidth-1:0]               moved_major;
  logic         [   LinesPerPage-1:0]               moved;
  logic                                             reenc_aes_valid;
  logic                                             reenc_aes_ready;
  aes_req_t                                         reenc_aes_req;
  logic         [          Pipes-1:0]               reenc_aes_rsp_valid;
  aes_rsp_t     [          Pipes-1:0]               reenc_aes_rsp;
  logic                                             reenc_ghash_valid;
  logic                                             reenc_ghash_ready;
  ghash_req_t                                       reenc_ghash_req;
  logic                                             reenc_ghash_rsp_valid;
  ghash_rsp_t                                       reenc_ghash_rsp;
  logic                                             reenc_busy;
  logic                                             reenc_gave_up;
  fault_t                                           reenc_fault;
  logic                                             pf_seen_q;
  logic                                             host_writes_open;

  // Tree level side ports
  logic         [         Levels-1:0]               level_idle;
  logic         [         Levels-1:0]               level_flush_busy;
  logic         [         Levels-1:0]               level_fault_valid;
  fault_t       [         Levels-1:0]               level_fault;
  logic                                             root_busy;
  logic                                             root_fault_valid;
  fault_t                                           root_fault;

  // A new H comes with its data key's loaded flag, a cycle before the old powers of H are
  // dropped, so that cycle does not count as ready
  assign keys_ready = aes_keys_ready && powers_ready && !h_valid;

  // Register block
  ime_csr #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .NumFaults(FaultPorts)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .key_req_i        (key_req_i),
      .key_ready_o      (key_ready_o),
      .aes_key_o        (aes_key),
      .ctl_o            (ctl),
      .start_o          (cmd_start),
      .format_o         (cmd_format),
      .shutdown_o       (cmd_shutdown),
      .state_i          (mode_state),
      .data_key_loaded_i(data_key_loaded),
      .tree_key_loaded_i(tree_key_loaded),
      .keys_ready_i     (keys_ready),
      .lock_i           (verify_lock),
      .drain_done_i     (drain_done_o),
      .need_format_i    (need_format),
      .root_i           (root),
      .record_seq_i     (record_seq),
      .generation_i     (generation),
      .config_err_i     (config_err),
      .cmd_refused_i    (mode_refused),
      .fault_i          (faults),
      .lock_o           (lock),
      .irq_o            (irq_o)
  );

  // A memory error on a counter block or node counts as a failed check of it, so nothing is
  // committed after it, as after a hash mismatch. It is taken from the memory master's answer,
  // so it is set in the cycle the write table may first read idle, and no commit slips in.
  for (genvar p = 0; p <= Levels; p++) begin : g_meta_answer
    assign meta_answer_error[p]  = meta_rsp_valid[p] && meta_rsp[p].error;
    assign meta_write_offered[p] = meta_valid[p] && meta_req[p].write;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      meta_error_q <= 1'b0;
    end else if (meta_answer_error != '0) begin
      meta_error_q <= 1'b1;
    end
  end

  assign meta_fail = verify_lock || meta_error_q;

  // A page given up by re-encryption bars every later record as a failed metadata check
  // does, so the newest record stays OPEN and the next boot locks. A CLOSED record would
  // cover the page's old major, and a restored copy of the old page would then pass recovery
  // and have its moved lines' IVs handed out again.
  assign records_barred = meta_fail || reenc_gave_up;

  // Faults from every unit, a report is any kind other than none
  assign faults[0] = line_fault;
  assign faults[1] = ctr_fault_valid ? ctr_fault : '0;
  assign faults[2] = verify_fault_valid ? verify_fault : '0;
  assign faults[3] = root_fault_valid ? root_fault : '0;
  for (genvar k = 0; k < Levels; k++) begin : g_level_fault
    assign faults[4+k] = level_fault_valid[k] ? level_fault[k] : '0;
  end
  assign faults[Levels+4] = sweep_fault_valid ? sweep_fault : '0;
  assign faults[Levels+5] = reenc_fault;

  // Engine mode
  ime_mode #(
      .Cfg(Cfg)
  ) u_mode (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .start_i           (cmd_start),
      .format_i          (cmd_format),
      .shutdown_i        (cmd_shutdown),
      .cmd_refused_o     (mode_refused),
      .boot_start_o      (boot_start),
      .boot_done_i       (boot_done),
      .boot_need_format_i(boot_need_format),
      .boot_config_err_i (boot_config_err),
      .boot_run_i        (boot_run),
      .boot_recover_i    (boot_recover),
      .generation_i      (generation),
      .read_slots_o      (read_slots),
      .slots_read_i      (slots_read),
      .sweep_start_o     (sweep_start),
      .sweep_format_o    (sweep_format),
      .sweep_halt_o      (sweep_halt),
      .sweep_done_i      (sweep_done),
      .sweep_ok_i        (sweep_ok),
      .sweep_busy_i      (sweep_busy),
      .mem_writes_idle_i (mem_writes_idle),
      .root_load_o       (root_load),
      .lock_i            (lock),
      .meta_fail_i       (records_barred),
      .pf_warn_ni        (pf_warn_ni),
      .write_ctr_i       (write_ctr),
      .write_done_i      (write_done),
      .writes_live_o     (writes_live),
      .quiet_i           (quiet && !root_busy),
      .host_writes_open_i(host_writes_open),
      .flush_o           (flush),
      .ctr_flush_done_i  (ctr_flush_done),
      .ctr_meta_idle_i   (ctr_meta_idle),
      .level_flush_busy_i(level_flush_busy != '0),
      .commit_valid_o    (commit_valid),
      .commit_state_o    (commit_state),
      .commit_ready_i    (commit_ready),
      .state_o           (mode_state),
      .running_o         (running),
      .accept_o          (accept),
      .need_format_o     (need_format),
      .config_err_o      (config_err),
      .drain_done_o      (drain_done_o)
  );

  assign write_ctr  = line_ctr_valid && line_ctr_ready && (line_ctr.op == LineWrite);
  assign write_done = line_ack_valid && line_ack_ready && (line_ack.op == LineWrite);
  assign quiet      = ctr_idle && !chains_live && (level_idle == '1) && mem_idle && !reenc_busy;

  // Live work for the idle commit. A write is live from its increment until its memory B, and
  // a chain until it ends. Reads are not live, so the idle flags of the counter cache and the
  // memory master, which every read holds low, are left out. A counter fill belongs to its
  // VERI chain, so the counter cache's metadata queue counts, and it also holds the persist
  // write of a page commit before it is offered.
  assign write_held   = line_ctr_valid && (line_ctr.op == LineWrite);
  assign nothing_live = !chains_live && !ctr_chain_pending && ctr_meta_idle &&
                        (level_idle == '1) && !writes_live && !write_held &&
                        mem_meta_writes_idle && (meta_write_offered == '0) && !reenc_busy;

  // Status kept for the drain bound and the chain window, not used by any unit yet, and
  // the probe's bits above the level-1 node index
  logic unused_status;
  assign unused_status = ^{head_seq, verify_fail, probe_node};

  // Recovery takes the root and N of the newest record, the other fields stay in ime_root
  logic unused_record;
  assign unused_record = ^{record.magic, record.seq, record.state, record.generation,
                           record.region_log2, record.stop_loss[7:4], record.zero};

  // Format and recovery over the configured region
  ime_recover #(
      .Cfg(Cfg)
  ) u_recover (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .ctl_i              (ctl),
      .start_i            (sweep_start),
      .format_i           (sweep_format),
      .generation_i       (generation),
      .stop_loss_i        (record.stop_loss[3:0]),
      .root_expect_i      (record.root),
      .halt_i             (sweep_halt),
      .done_o             (sweep_done),
      .ok_o               (sweep_ok),
      .root_o             (sweep_root),
      .busy_o             (sweep_busy),
      .fault_valid_o      (sweep_fault_valid),
      .fault_o            (sweep_fault),
      .aes_valid_o        (rec_aes_valid),
      .aes_req_o          (rec_aes_req),
      .aes_ready_i        (rec_aes_ready),
      .aes_rsp_valid_i    (rec_aes_rsp_valid),
      .aes_rsp_i          (rec_aes_rsp),
      .ghash_valid_o      (rec_ghash_valid),
      .ghash_req_o        (rec_ghash_req),
      .ghash_ready_i      (rec_ghash_ready),
      .ghash_rsp_valid_i  (rec_ghash_rsp_valid),
      .ghash_rsp_i        (rec_ghash_rsp),
      .data_rd_valid_o    (data_rd_valid[RecoverData]),
      .data_rd_req_o      (data_rd_req[RecoverData]),
      .data_rd_ready_i    (data_rd_ready[RecoverData]),
      .data_rd_rsp_valid_i(data_rd_rsp_valid[RecoverData]),
      .data_rd_rsp_i      (data_rd_rsp[RecoverData]),
      .data_wr_valid_o    (data_wr_valid[RecoverData]),
      .data_wr_req_o      (data_wr_req[RecoverData]),
      .data_wr_ready_i    (data_wr_ready[RecoverData]),
      .data_wr_rsp_valid_i(data_wr_rsp_valid[RecoverData]),
      .data_wr_rsp_i      (data_wr_rsp[RecoverData]),
      .meta_valid_o       (meta_valid[RecoverMeta]),
      .meta_req_o         (meta_req[RecoverMeta]),
      .meta_ready_i       (meta_ready[RecoverMeta]),
      .meta_rsp_valid_i   (meta_rsp_valid[RecoverMeta]),
      .meta_rsp_i         (meta_rsp[RecoverMeta])
  );

  // A falling pf_warn_ni ends normal operation until reset, so no page starts re-encryption
  // after it, also in HALTED where the counter cache no longer sees a drain
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pf_seen_q <= 1'b0;
    end else if (!pf_warn_ni) begin
      pf_seen_q <= 1'b1;
    end
  end

  // Host slave, which stops handing write lines to the counter cache once a drain starts
  localparam logic [3:0] StateDraining = 4'd5;
  localparam logic [3:0] StateHalted = 4'd7;

  logic host_drain;

  assign host_drain = (mode_state == StateDraining) || (mode_state == StateHalted);

  ime_axi_slv #(
      .Cfg       (Cfg),
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t)
  ) u_axi_slv (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .host_req_i          (host_req_i),
      .host_rsp_o          (host_rsp_o),
      .ctl_i               (ctl),
      .running_i           (running),
      .lock_i              (lock),
      .accept_i            (accept),
      .drain_i             (host_drain),
      .writes_open_o       (host_writes_open),
      .line_req_valid_o    (line_req_valid),
      .line_req_ready_i    (line_req_ready),
      .line_req_o          (line_req),
      .line_done_valid_i   (line_done_valid),
      .line_done_ready_o   (line_done_ready),
      .line_done_i         (line_done),
      .line_ack_valid_i    (line_ack_valid),
      .line_ack_ready_o    (line_ack_ready),
      .line_ack_i          (line_ack),
      .wbuf_req_valid_i    (wbuf_req_valid),
      .wbuf_req_ready_o    (wbuf_req_ready),
      .wbuf_req_i          (wbuf_req),
      .wbuf_rsp_valid_o    (wbuf_rsp_valid),
      .wbuf_rsp_o          (wbuf_rsp),
      .write_answer_valid_i(write_answer_valid),
      .write_answer_slot_i (write_answer_slot),
      .reenc_page_valid_i  (reenc_page_valid),
      .reenc_page_i        (reenc_page),
      .reenc_held_i        (reenc_held),
      .reenc_lock_line_i   (reenc_lock_line),
      .reenc_lock_free_o   (reenc_lock_free)
  );

  // Level 0, the counter cache
  ime_ctr_cache #(
      .Cfg(Cfg)
  ) u_ctr_cache (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .ctl_i               (ctl),
      .lock_i              (lock),
      .fault_pending_i     (verify_fault_pending),
      .drain_i             (mode_state == StateDraining),
      .writes_open_i       (writes_open),
      .inc_pending_o       (inc_pending),
      .req_valid_i         (line_req_valid),
      .req_i               (line_req),
      .req_ready_o         (line_req_ready),
      .ctr_valid_o         (line_ctr_valid),
      .ctr_o               (line_ctr),
      .ctr_ready_i         (line_ctr_ready),
      .meta_valid_o        (meta_valid[0]),
      .meta_req_o          (meta_req[0]),
      .meta_ready_i        (meta_ready[0]),
      .meta_rsp_valid_i    (meta_rsp_valid[0]),
      .meta_rsp_i          (meta_rsp[0]),
      .hash_valid_o        (hash_valid[0]),
      .hash_req_o          (hash_req[0]),
      .hash_ready_i        (hash_ready[0]),
      .hash_rsp_valid_i    (hash_rsp_valid[0]),
      .hash_rsp_i          (hash_rsp[0]),
      .chain_valid_o       (chain_valid[0]),
      .chain_o             (chain[0]),
      .chain_pins_o        (chain_pins),
      .chain_ready_i       (chain_ready[0]),
      .check_valid_o       (check_valid[0]),
      .check_o             (check[0]),
      .check_ready_i       (1'b1),
      .release_valid_i     (release_valid),
      .release_i           (release_msg),
      .end_valid_i         (end_valid[Levels+1:1]),
      .end_i               (end_rec[Levels+1:1]),
      .probe_valid_o       (probe_valid),
      .probe_node_o        (probe_node),
      .probe_ready_i       (probe_ready),
      .probe_rsp_valid_i   (probe_rsp_valid),
      .probe_on_chip_i     (probe_on_chip),
      .overflow_valid_o    (overflow_valid),
      .overflow_block_o    (overflow_block),
      .overflow_major_o    (),
      .overflow_ctr_o      (overflow_ctr),
      .overflow_ready_i    (overflow_ready),
      .reenc_done_valid_i  (reenc_done_valid),
      .reenc_done_ready_o  (reenc_done_ready),
      .reenc_done_ok_i     (reenc_done_ok),
      .write_answer_valid_o(write_answer_valid),
      .write_answer_slot_o (write_answer_slot),
      .stop_loss_bound_o   (stop_loss_bound),
      .flush_i             (flush),
      .flush_done_o        (ctr_flush_done),
      .chains_live_o       (chains_live),
      .chain_pending_o     (ctr_chain_pending),
      .meta_idle_o         (ctr_meta_idle),
      .idle_o              (ctr_idle),
      .fault_valid_o       (ctr_fault_valid),
      .fault_o             (ctr_fault)
  );

  assign check_bad[0] = 1'b0;
  assign end_valid[0] = 1'b0;
  assign end_rec[0]   = '0;

  // Levels 1 to H
  for (genvar k = 1; k <= Levels; k++) begin : g_level
    localparam int unsigned NodeBits = Cfg.region_log2_max - 12 - 3 * k;
    localparam int unsigned NodeWidth = (NodeBits > 0) ? NodeBits : 1;

    logic                 level_probe_valid;
    logic [NodeWidth-1:0] level_probe_node;
    logic                 level_probe_ready;
    logic                 level_probe_rsp_valid;
    logic                 level_probe_on_chip;

    // Level 1 answers the counter cache's probe and takes back the pins its chains return
    if (k == 1) begin : g_probe
      assign level_probe_valid = probe_valid;
      assign level_probe_node  = NodeWidth'(probe_node);
      assign probe_ready       = level_probe_ready;
      assign probe_rsp_valid   = level_probe_rsp_valid;
      assign probe_on_chip     = level_probe_on_chip;
    end else begin : g_no_probe
      logic unused_probe;
      assign level_probe_valid = 1'b0;
      assign level_probe_node = '0;
      assign unused_probe = ^{level_probe_ready, level_probe_rsp_valid, level_probe_on_chip};
    end

    ime_tree_lvl #(
        .Cfg  (Cfg),
        .Level(k)
    ) u_level (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .chain_valid_i   (chain_valid[k-1]),
        .chain_i         (chain[k-1]),
        .chain_pins_i    ((k == 1) ? chain_pins : PinWidth'(0)),
        .chain_ready_o   (chain_ready[k-1]),
        .chain_valid_o   (chain_valid[k]),
        .chain_o         (chain[k]),
        .chain_ready_i   (chain_ready[k]),
        .meta_valid_o    (meta_valid[k]),
        .meta_req_o      (meta_req[k]),
        .meta_ready_i    (meta_ready[k]),
        .meta_rsp_valid_i(meta_rsp_valid[k]),
        .meta_rsp_i      (meta_rsp[k]),
        .hash_valid_o    (hash_valid[k]),
        .hash_req_o      (hash_req[k]),
        .hash_ready_i    (hash_ready[k]),
        .hash_rsp_valid_i(hash_rsp_valid[k]),
        .hash_rsp_i      (hash_rsp[k]),
        .due_valid_o     (due_valid[k-1]),
        .due_seq_o       (due_seq[k-1]),
        .check_valid_o   (check_valid[k]),
        .check_o         (check[k]),
        .check_bad_o     (check_bad[k]),
        .expect_valid_o  (expect_valid[k-1]),
        .expect_o        (expect_rec[k-1]),
        .end_valid_o     (end_valid[k]),
        .end_o           (end_rec[k]),
        .release_valid_i (release_valid),
        .release_i       (release_msg),
        .probe_valid_i   (level_probe_valid),
        .probe_node_i    (level_probe_node),
        .probe_ready_o   (level_probe_ready),
        .probe_valid_o   (level_probe_rsp_valid),
        .probe_on_chip_o (level_probe_on_chip),
        .flush_i         (flush),
        .flush_stop_i    (pf_seen_q || lock),
        .flush_busy_o    (level_flush_busy[k-1]),
        .idle_o          (level_idle[k-1]),
        .fault_valid_o   (level_fault_valid[k-1]),
        .fault_o         (level_fault[k-1])
    );
  end

  // Level H+1, the root, announces the pair of a fetched level-H node at intake
  assign due_valid[Levels] = chain_valid[Levels] && chain_ready[Levels] &&
                             chain[Levels].child_fetched;
  assign due_seq[Levels] = chain[Levels].seq;

  ime_root #(
      .Cfg(Cfg)
  ) u_root (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ctl_i             (ctl),
      .start_i           (boot_start),
      .read_slots_i      (read_slots),
      .boot_done_o       (boot_done),
      .boot_need_format_o(boot_need_format),
      .boot_config_err_o (boot_config_err),
      .boot_run_o        (boot_run),
      .boot_recover_o    (boot_recover),
      .boot_open_fault_o (),
      .record_o          (record),
      .slots_read_o      (slots_read),
      .chain_valid_i     (chain_valid[Levels]),
      .chain_i           (chain[Levels]),
      .chain_ready_o     (chain_ready[Levels]),
      .expect_valid_o    (expect_valid[Levels]),
      .expect_o          (expect_rec[Levels]),
      .expect_ready_i    (1'b1),
      .end_valid_o       (end_valid[Levels+1]),
      .end_o             (end_rec[Levels+1]),
      .end_ready_i       (1'b1),
      .release_valid_i   (release_valid),
      .release_i         (release_msg),
      .root_o            (root),
      .root_load_i       (root_load),
      .root_value_i      (sweep_root),
      .running_i         (running),
      .lock_i            (lock),
      .meta_fail_i       (records_barred),
      .inc_pending_i     (inc_pending),
      .writes_open_o     (writes_open),
      .quiet_i           (nothing_live),
      .stop_loss_bound_i (stop_loss_bound),
      .commit_valid_i    (commit_valid),
      .commit_state_i    (commit_state),
      .commit_ready_o    (commit_ready),
      .nv_req_o          (nv_req_o),
      .nv_rsp_i          (nv_rsp_i),
      .generation_o      (generation),
      .record_seq_o      (record_seq),
      .busy_o            (root_busy),
      .fault_valid_o     (root_fault_valid),
      .fault_o           (root_fault)
  );

  // Verifier
  ime_pverify #(
      .Cfg(Cfg)
  ) u_pverify (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .check_valid_i  (check_valid),
      .check_i        (check),
      .check_bad_i    (check_bad),
      .expect_valid_i (expect_valid),
      .expect_i       (expect_rec),
      .due_valid_i    (due_valid),
      .due_seq_i      (due_seq),
      .end_valid_i    (end_valid),
      .end_i          (end_rec),
      .release_valid_o(release_valid),
      .release_o      (release_msg),
      .head_seq_o     (head_seq),
      .fail_o         (verify_fail),
      .fault_valid_o  (verify_fault_valid),
      .fault_o        (verify_fault),
      .fault_pending_o(verify_fault_pending),
      .lock_o         (verify_lock)
  );

  // Re-encryption
  ime_reenc #(
      .Cfg(Cfg)
  ) u_reenc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .lock_i           (lock),
      .meta_fail_i      (meta_fail),
      .stop_i           (pf_seen_q),
      .start_valid_i    (overflow_valid),
      .start_ready_o    (overflow_ready),
      .start_block_i    (overflow_block),
      .start_ctr_i      (overflow_ctr),
      .page_valid_o     (reenc_page_valid),
      .page_o           (reenc_page),
      .held_o           (reenc_held),
      .lock_valid_o     (reenc_lock_valid),
      .lock_line_o      (reenc_lock_line),
      .lock_free_i      (reenc_lock_free),
      .moved_valid_o    (moved_valid),
      .moved_page_o     (moved_page),
      .moved_major_o    (moved_major),
      .moved_o          (moved),
      .aes_req_valid_o  (reenc_aes_valid),
      .aes_req_ready_i  (reenc_aes_ready),
      .aes_req_o        (reenc_aes_req),
      .aes_rsp_valid_i  (reenc_aes_rsp_valid),
      .aes_rsp_i        (reenc_aes_rsp),
      .rd_req_valid_o   (data_rd_valid[ReencData]),
      .rd_req_ready_i   (data_rd_ready[ReencData]),
      .rd_req_o         (data_rd_req[ReencData]),
      .rd_rsp_valid_i   (data_rd_rsp_valid[ReencData]),
      .rd_rsp_i         (data_rd_rsp[ReencData]),
      .wr_req_valid_o   (data_wr_valid[ReencData]),
      .wr_req_ready_i   (data_wr_ready[ReencData]),
      .wr_req_o         (data_wr_req[ReencData]),
      .wr_rsp_valid_i   (data_wr_rsp_valid[ReencData]),
      .wr_rsp_i         (data_wr_rsp[ReencData]),
      .ghash_req_valid_o(reenc_ghash_valid),
      .ghash_req_ready_i(reenc_ghash_ready),
      .ghash_req_o      (reenc_ghash_req),
      .ghash_rsp_valid_i(reenc_ghash_rsp_valid),
      .ghash_rsp_i      (reenc_ghash_rsp),
      .done_valid_o     (reenc_done_valid),
      .done_ready_i     (reenc_done_ready),
      .done_block_o     (reenc_done_block),
      .done_major_o     (reenc_done_major),
      .done_ok_o        (reenc_done_ok),
      .gave_up_o        (reenc_gave_up),
      .busy_o           (reenc_busy),
      .fault_o          (reenc_fault)
  );

  // The counter cache knows the pending page and its major, so it takes only the outcome
  // Recovery and re-encryption check their lines on the recovery port, not from beats
  logic unused_data_beats;
  assign unused_data_beats = ^data_rd_beat_valid[DataPorts-1:1];

  logic unused_reenc;
  assign unused_reenc = ^{reenc_done_block, reenc_done_major, reenc_lock_valid};

  // Line data path
  ime_line_dp #(
      .Cfg(Cfg)
  ) u_line_dp (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .line_ctr_valid_i    (line_ctr_valid),
      .line_ctr_ready_o    (line_ctr_ready),
      .line_ctr_i          (line_ctr),
      .moved_valid_i       (moved_valid),
      .moved_page_i        (moved_page),
      .moved_major_i       (moved_major),
      .moved_i             (moved),
      .rd_pad_req_valid_o  (rd_pad_valid),
      .rd_pad_req_ready_i  (rd_pad_ready),
      .rd_pad_req_o        (rd_pad_req),
      .rd_pad_rsp_valid_i  (rd_pad_rsp_valid),
      .rd_pad_rsp_i        (rd_pad_rsp),
      .wr_pad_req_valid_o  (wr_pad_valid),
      .wr_pad_req_ready_i  (wr_pad_ready),
      .wr_pad_req_o        (wr_pad_req),
      .wr_pad_rsp_valid_i  (wr_pad_rsp_valid),
      .wr_pad_rsp_i        (wr_pad_rsp),
      .data_rd_req_valid_o (data_rd_valid[0]),
      .data_rd_req_ready_i (data_rd_ready[0]),
      .data_rd_req_o       (data_rd_req[0]),
      .data_rd_rsp_valid_i (data_rd_rsp_valid[0]),
      .data_rd_rsp_i       (data_rd_rsp[0]),
      .data_wr_req_valid_o (data_wr_valid[0]),
      .data_wr_req_ready_i (data_wr_ready[0]),
      .data_wr_req_o       (data_wr_req[0]),
      .data_wr_rsp_valid_i (data_wr_rsp_valid[0]),
      .data_wr_rsp_i       (data_wr_rsp[0]),
      .wbuf_req_valid_o    (wbuf_req_valid),
      .wbuf_req_ready_i    (wbuf_req_ready),
      .wbuf_req_o          (wbuf_req),
      .wbuf_rsp_valid_i    (wbuf_rsp_valid),
      .wbuf_rsp_i          (wbuf_rsp),
      .ghash_rd_rsp_valid_i(ghash_rd_rsp_valid),
      .ghash_rd_rsp_i      (ghash_rd_rsp),
      .ghash_wr_req_valid_o(ghash_wr_valid),
      .ghash_wr_req_ready_i(ghash_wr_ready),
      .ghash_wr_req_o      (ghash_wr_req),
      .ghash_wr_rsp_valid_i(ghash_wr_rsp_valid),
      .ghash_wr_rsp_i      (ghash_wr_rsp),
      .line_done_valid_o   (line_done_valid),
      .line_done_ready_i   (line_done_ready),
      .line_done_o         (line_done),
      .line_ack_valid_o    (line_ack_valid),
      .line_ack_ready_i    (line_ack_ready),
      .line_ack_o          (line_ack),
      .fault_o             (line_fault)
  );

  // AES pipelines, hash port 0 is the counter cache and port k is level k
  ime_aes #(
      .Cfg         (Cfg),
      .NumHashPorts(HashPorts)
  ) u_aes (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .drain_i            (pf_seen_q),
      .key_valid_i        (aes_key.valid),
      .key_sel_i          (aes_key.sel),
      .key_i              (aes_key.key),
      .data_key_loaded_o  (data_key_loaded),
      .tree_key_loaded_o  (tree_key_loaded),
      .keys_ready_o       (aes_keys_ready),
      .h_valid_o          (h_valid),
      .h_o                (h_value),
      .rd_pad_valid_i     (rd_pad_valid),
      .rd_pad_req_i       (rd_pad_req),
      .rd_pad_ready_o     (rd_pad_ready),
      .rd_pad_rsp_valid_o (rd_pad_rsp_valid),
      .rd_pad_rsp_o       (rd_pad_rsp),
      .wr_pad_valid_i     (wr_pad_valid),
      .wr_pad_req_i       (wr_pad_req),
      .wr_pad_ready_o     (wr_pad_ready),
      .wr_pad_rsp_valid_o (wr_pad_rsp_valid),
      .wr_pad_rsp_o       (wr_pad_rsp),
      .reenc_valid_i      (reenc_aes_valid),
      .reenc_req_i        (reenc_aes_req),
      .reenc_ready_o      (reenc_aes_ready),
      .reenc_rsp_valid_o  (reenc_aes_rsp_valid),
      .reenc_rsp_o        (reenc_aes_rsp),
      .recover_valid_i    (rec_aes_valid),
      .recover_req_i      (rec_aes_req),
      .recover_ready_o    (rec_aes_ready),
      .recover_rsp_valid_o(rec_aes_rsp_valid),
      .recover_rsp_o      (rec_aes_rsp),
      .hash_valid_i       (hash_valid),
      .hash_req_i         (hash_req),
      .hash_ready_o       (hash_ready),
      .hash_rsp_valid_o   (hash_rsp_valid),
      .hash_rsp_o         (hash_rsp)
  );

  // The GHASH recovery port is shared with re-encryption. Recovery runs only at boot and
  // re-encryption only while running, so the port follows the sweep's busy flag.
  logic       ghash_rec_valid;
  logic       ghash_rec_ready;
  ghash_req_t ghash_rec_req;
  logic       ghash_rec_rsp_valid;
  ghash_rsp_t ghash_rec_rsp;

  assign ghash_rec_valid       = sweep_busy ? rec_ghash_valid : reenc_ghash_valid;
  assign ghash_rec_req         = sweep_busy ? rec_ghash_req : reenc_ghash_req;
  assign rec_ghash_ready       = sweep_busy && ghash_rec_ready;
  assign reenc_ghash_ready     = !sweep_busy && ghash_rec_ready;
  assign rec_ghash_rsp_valid   = sweep_busy && ghash_rec_rsp_valid;
  assign reenc_ghash_rsp_valid = !sweep_busy && ghash_rec_rsp_valid;
  assign rec_ghash_rsp         = ghash_rec_rsp;
  assign reenc_ghash_rsp       = ghash_rec_rsp;

  // GHASH multipliers, read lines straight from the memory master's R beats
  ime_ghash #(
      .Cfg(Cfg)
  ) u_ghash (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .h_valid_i      (h_valid),
      .h_i            (h_value),
      .powers_ready_o (powers_ready),
      .rd_beat_valid_i(data_rd_beat_valid[0]),
      .rd_beat_i      (data_rd_beat),
      .rd_rsp_valid_o (ghash_rd_rsp_valid),
      .rd_rsp_o       (ghash_rd_rsp),
      .wr_req_valid_i (ghash_wr_valid),
      .wr_req_ready_o (ghash_wr_ready),
      .wr_req_i       (ghash_wr_req),
      .wr_rsp_valid_o (ghash_wr_rsp_valid),
      .wr_rsp_o       (ghash_wr_rsp),
      .rec_req_valid_i(ghash_rec_valid),
      .rec_req_ready_o(ghash_rec_ready),
      .rec_req_i      (ghash_rec_req),
      .rec_rsp_valid_o(ghash_rec_rsp_valid),
      .rec_rsp_o      (ghash_rec_rsp)
  );

  // Memory master
  localparam logic [MemMetaPortsMax-1:0][15:0] MetaReadTags = cfg_meta_read_tags(Cfg);

  ime_mem_mst #(
      .Cfg         (Cfg),
      .mem_req_t   (mem_req_t),
      .mem_rsp_t   (mem_rsp_t),
      .NumDataPorts(DataPorts),
      .NumMetaPorts(MetaPorts),
      .DataReadTags(cfg_data_read_tags(Cfg)),
      .MetaReadTags(MetaReadTags[MetaPorts-1:0])
  ) u_mem_mst (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .ctl_i              (ctl),
      .data_rd_valid_i    (data_rd_valid),
      .data_rd_req_i      (data_rd_req),
      .data_rd_ready_o    (data_rd_ready),
      .data_rd_beat_valid_o(data_rd_beat_valid),
      .data_rd_beat_o      (data_rd_beat),
      .data_rd_rsp_valid_o(data_rd_rsp_valid),
      .data_rd_rsp_o      (data_rd_answer),
      .data_wr_valid_i    (data_wr_valid),
      .data_wr_req_i      (data_wr_req),
      .data_wr_ready_o    (data_wr_ready),
      .data_wr_rsp_valid_o(data_wr_rsp_valid),
      .data_wr_rsp_o      (data_wr_answer),
      .meta_valid_i       (meta_valid),
      .meta_req_i         (meta_req),
      .meta_ready_o       (meta_ready),
      .meta_rsp_valid_o   (meta_rsp_valid),
      .meta_rsp_o         (meta_rsp),
      .mem_req_o          (mem_req_o),
      .mem_rsp_i          (mem_rsp_i),
      .idle_o             (mem_idle),
      .writes_idle_o      (mem_writes_idle),
      .meta_writes_idle_o (mem_meta_writes_idle)
  );

  // One answer bus a class, each port qualified by its own valid
  for (genvar p = 0; p < DataPorts; p++) begin : g_data_answer
    assign data_rd_rsp[p] = data_rd_answer;
    assign data_wr_rsp[p] = data_wr_answer;
  end

`ifndef SYNTHESIS
  // Write bursts accepted at the host port and not yet answered
  logic [15:0] host_writes_unanswered_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      host_writes_unanswered_q <= '0;
    end else begin
      host_writes_unanswered_q <= host_writes_unanswered_q +
          16'(host_req_i.aw_valid && host_rsp_o.aw_ready) -
          16'(host_rsp_o.b_valid && host_req_i.b_ready);
    end
  end

  drain_done_with_writes_answered :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   drain_done_o |-> host_writes_unanswered_q == '0)
  else $error("drain_done high while an accepted write burst has no B");

  no_write_line_when_halted :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   line_req_valid && (line_req.op != LineRead) |-> mode_state != StateHalted)
  else $error("write line offered to the counter cache in HALTED");

  // Recovery and re-encryption share the GHASH recovery port
  recovery_and_reenc_apart :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(sweep_busy && reenc_busy))
  else $error("recovery and re-encryption active at once");

  reenc_ghash_outside_recovery :
  assert property (@(posedge clk_i) disable iff (!rst_n) reenc_ghash_valid |-> !sweep_busy)
  else $error("re-encryption asked for GHASH during recovery");

  recovery_ghash_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_n) rec_ghash_valid |-> sweep_busy)
  else $error("recovery asked for GHASH while not busy");

  // Re-encryption writes a line under the new counter only while the newest record is OPEN,
  // and after a give-up no record is written until reset, except by a format
  localparam logic [3:0] StateFormatting = 4'd2;

  reenc_writes_under_open_record :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   data_wr_valid[ReencData] |-> record.state == RecOpen)
  else $error("re-encryption wrote a line while the newest record was not OPEN");

  no_record_after_give_up :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   reenc_gave_up && nv_req_o.valid && nv_req_o.write |->
                   mode_state == StateFormatting)
  else $error("record written after a page was given up");

  // KEYS_READY falls only after a key handshake, so a command judged on it finds the keys
  keys_ready_falls_on_load :
  assert property (@(posedge clk_i) disable iff (!rst_n) keys_ready && !aes_key.valid |=> keys_ready)
  else $error("KEYS_READY fell without a key load");
`endif

endmodule
