// Performance counters of the top-level bench, read through hierarchical references

module ime_tb_perf;
  import ime_tb_base_pkg::*;

  localparam int unsigned Pipes = Cfg.aes_pipes;
  localparam int unsigned Levels = Cfg.tree_levels;
  localparam int unsigned Mshrs = Cfg.ctr_mshrs;
  localparam int unsigned Seqs = 1 << ime_pkg::SeqWidth;

  typedef struct {
    longint unsigned sum;
    longint unsigned peak;
  } level_stat_t;

  // Window
  longint unsigned cycles;
  bit was_on;

  // AES pipelines, by class and for the key setup pass
  longint unsigned aes_class_use[ime_pkg::AesClasses];
  longint unsigned aes_internal_use;
  longint unsigned aes_no_slot;
  longint unsigned aes_issue_full;
  longint unsigned cmac_sum;
  longint unsigned cmac_peak;
  longint unsigned hash_wait[Levels+1];

  // Counter cache
  longint unsigned mshr_sum;
  longint unsigned mshr_peak;
  longint unsigned fill_count;
  longint unsigned fill_sum;
  longint unsigned fill_peak;
  longint unsigned mshr_start[Mshrs];
  logic [Mshrs-1:0] mshr_valid_prev;
  logic [Mshrs-1:0] mshr_filled_prev;
  longint unsigned upd_sum;
  longint unsigned upd_peak;
  longint unsigned miss_sum;
  longint unsigned miss_peak;
  longint unsigned no_upd_room;
  longint unsigned no_miss_room;
  longint unsigned no_hash_room;
  longint unsigned no_mshr_room;
  longint unsigned probes;
  longint unsigned probes_off_chip;
  longint unsigned probes_refused;
  longint unsigned pin_sum;
  longint unsigned pin_peak;

  // Chains, from leaving the counter cache to their end
  longint unsigned chain_start[Seqs];
  bit chain_upd[Seqs];
  bit chain_live[Seqs];
  longint unsigned end_count[2][Levels+2];
  longint unsigned end_sum[2][Levels+2];

  // Tree levels, index 1 to Levels
  longint unsigned level_busy[Levels+1];
  longint unsigned level_intake[Levels+1];
  longint unsigned level_merge[Levels+1];
  longint unsigned level_buf_merge[Levels+1];
  longint unsigned level_wait[Levels+1];
  level_stat_t level_buf[Levels+1];
  longint unsigned level_buf_full[Levels+1];

  // Power-fail drain, from pf_warn_n sampled low to drain_done, and the load as it starts
  bit drain_on;
  logic pf_prev;
  longint unsigned drain_from;
  longint unsigned drain_chain_last;
  longint unsigned drain_chain_longest;
  int unsigned drain_chain_ends;
  int unsigned drain_chains_at_start;
  longint unsigned drain_nv_first;
  longint unsigned drain_nv_taken;
  bit drain_hash_queued[$];
  int unsigned upd_now;
  int unsigned cost_now;
  int unsigned miss_now;
  int unsigned mshr_now;

  // Sampled values
  logic [Pipes-1:0] aes_in_valid;
  logic [2:0] aes_in_class[Pipes];
  logic aes_in_internal[Pipes];
  logic [Levels:0] aes_hash_valid;
  logic [Levels:0] aes_hash_ready;
  logic [Levels:1] lvl_busy;
  logic [Levels:1] lvl_intake;
  logic [Levels:1] lvl_merge;
  logic [Levels:1] lvl_buf_merge;
  logic [Levels:1] lvl_wait;
  int unsigned lvl_buf[Levels+1];
  logic [Levels+1:1] chain_end_valid;
  logic [ime_pkg::SeqWidth-1:0] chain_end_seq[Levels+2];

  for (genvar p = 0; p < Pipes; p++) begin : g_pipe
    assign aes_in_valid[p] = tb_top.u_dut.u_top.u_aes.in_valid[p];
    assign aes_in_class[p] = 3'(tb_top.u_dut.u_top.u_aes.in_ctx[p].cls);
    assign aes_in_internal[p] = tb_top.u_dut.u_top.u_aes.in_ctx[p].internal;
  end

  assign aes_hash_valid = tb_top.u_dut.u_top.u_aes.hash_valid_i;
  assign aes_hash_ready = tb_top.u_dut.u_top.u_aes.hash_ready_o;

  // The level count comes from the build, so each build names only its own levels
  for (genvar k = 1; k <= Levels; k++) begin : g_level
    logic [2:0] op;
    assign op = 3'(tb_top.u_dut.u_top.g_level[k].u_level.op);
    assign lvl_busy[k] = op != 3'd0 || tb_top.u_dut.u_top.g_level[k].u_level.finish_busy;
    assign lvl_intake[k] = op == 3'd5;
    assign lvl_merge[k] = op == 3'd5 && tb_top.u_dut.u_top.g_level[k].u_level.merge_previous;
    assign lvl_buf_merge[k] = op == 3'd5 && tb_top.u_dut.u_top.g_level[k].u_level.in_merge;
    assign lvl_wait[k] = tb_top.u_dut.u_top.g_level[k].u_level.intake_valid && op != 3'd5;
    assign lvl_buf[k] = 32'(tb_top.u_dut.u_top.g_level[k].u_level.u_buf.buf_count_q);
  end

  for (genvar k = 1; k <= Levels + 1; k++) begin : g_end
    assign chain_end_valid[k] = tb_top.u_dut.u_top.end_valid[k];
    assign chain_end_seq[k] = tb_top.u_dut.u_top.end_rec[k].seq;
  end

  function automatic void clear();
    cycles = 0;
    aes_class_use = '{default: 0};
    aes_internal_use = 0;
    aes_no_slot = 0;
    aes_issue_full = 0;
    cmac_sum = 0;
    cmac_peak = 0;
    hash_wait = '{default: 0};
    mshr_sum = 0;
    mshr_peak = 0;
    fill_count = 0;
    fill_sum = 0;
    fill_peak = 0;
    upd_sum = 0;
    upd_peak = 0;
    miss_sum = 0;
    miss_peak = 0;
    no_upd_room = 0;
    no_miss_room = 0;
    no_hash_room = 0;
    no_mshr_room = 0;
    probes = 0;
    probes_off_chip = 0;
    probes_refused = 0;
    pin_sum = 0;
    pin_peak = 0;
    end_count = '{default: '{default: 0}};
    end_sum = '{default: '{default: 0}};
    level_busy = '{default: 0};
    level_intake = '{default: 0};
    level_merge = '{default: 0};
    level_buf_merge = '{default: 0};
    level_wait = '{default: 0};
    level_buf_full = '{default: 0};
    for (int k = 0; k <= Levels; k++) level_buf[k] = '{sum: 0, peak: 0};
  endfunction

  function automatic string ratio(longint unsigned count, longint unsigned total);
    return $sformatf("%0.4f", total == 0 ? 0.0 : real'(count) / real'(total));
  endfunction

  function automatic void show(string name, string value);
    $display("MEASURED %s.%s %s", perf_label, name, value);
  endfunction

  function automatic void report();
    longint unsigned slots = cycles * Pipes;
    show("cycles", $sformatf("%0d", cycles));
    show("aes_use_read_pad", ratio(aes_class_use[ime_pkg::AesClassReadPad], slots));
    show("aes_use_write_pad", ratio(aes_class_use[ime_pkg::AesClassWritePad], slots));
    show("aes_use_hash", ratio(aes_class_use[ime_pkg::AesClassHash], slots));
    show("aes_use_recover", ratio(aes_class_use[ime_pkg::AesClassRecover], slots));
    show("aes_use_reenc", ratio(aes_class_use[ime_pkg::AesClassReenc], slots));
    show("aes_use_key_setup", ratio(aes_internal_use, slots));
    show("aes_no_cmac_slot", ratio(aes_no_slot, cycles));
    show("aes_issue_full", ratio(aes_issue_full, cycles));
    show("cmac_jobs_mean", ratio(cmac_sum, cycles));
    show("cmac_jobs_peak", $sformatf("%0d", cmac_peak));
    show("cmac_jobs_capacity", $sformatf("%0d", Cfg.cmac_slots));
    for (int k = 0; k <= Levels; k++) begin
      show($sformatf("hash_port%0d_wait", k), ratio(hash_wait[k], cycles));
    end
    show("mshr_mean", ratio(mshr_sum, cycles));
    show("mshr_peak", $sformatf("%0d", mshr_peak));
    show("mshr_capacity", $sformatf("%0d", Mshrs));
    show("mshr_fills", $sformatf("%0d", fill_count));
    show("mshr_fill_latency_mean", ratio(fill_sum, fill_count));
    show("mshr_fill_latency_peak", $sformatf("%0d", fill_peak));
    show("upd_credits_mean", ratio(upd_sum, cycles));
    show("upd_credits_peak", $sformatf("%0d", upd_peak));
    show("upd_credits_capacity", $sformatf("%0d", Cfg.upd_credits));
    show("miss_credits_mean", ratio(miss_sum, cycles));
    show("miss_credits_peak", $sformatf("%0d", miss_peak));
    show("miss_credits_capacity", $sformatf("%0d", Cfg.miss_credits));
    show("ctr_no_upd_room", ratio(no_upd_room, cycles));
    show("ctr_no_miss_room", ratio(no_miss_room, cycles));
    show("ctr_no_hash_room", ratio(no_hash_room, cycles));
    show("ctr_no_mshr_room", ratio(no_mshr_room, cycles));
    show("l1_probes", $sformatf("%0d", probes));
    show("l1_probes_off_chip", $sformatf("%0d", probes_off_chip));
    show("l1_probes_refused_on_chip", $sformatf("%0d", probes_refused));
    show("l1_pins_mean", ratio(pin_sum, cycles));
    show("l1_pins_peak", $sformatf("%0d", pin_peak));
    show("l1_pins_capacity", $sformatf(
         "%0d", $bits(tb_top.u_dut.u_top.g_level[1].u_level.g_probe.u_pin.valid_q)));
    for (int k = 1; k <= Levels + 1; k++) begin
      string where = k == Levels + 1 ? "root" : $sformatf("l%0d", k);
      show($sformatf("chain_upd_end_%s", where), $sformatf("%0d", end_count[1][k]));
      show($sformatf("chain_upd_life_%s", where), ratio(end_sum[1][k], end_count[1][k]));
      show($sformatf("chain_veri_end_%s", where), $sformatf("%0d", end_count[0][k]));
      show($sformatf("chain_veri_life_%s", where), ratio(end_sum[0][k], end_count[0][k]));
    end
    for (int k = 1; k <= Levels; k++) begin
      show($sformatf("l%0d_busy", k), ratio(level_busy[k], cycles));
      show($sformatf("l%0d_intake_wait", k), ratio(level_wait[k], cycles));
      show($sformatf("l%0d_intakes", k), $sformatf("%0d", level_intake[k]));
      show($sformatf("l%0d_merges", k), $sformatf("%0d", level_merge[k]));
      show($sformatf("l%0d_buf_merges", k), $sformatf("%0d", level_buf_merge[k]));
      show($sformatf("l%0d_spec_mean", k), ratio(level_buf[k].sum, cycles));
      show($sformatf("l%0d_spec_peak", k), $sformatf("%0d", level_buf[k].peak));
      show($sformatf("l%0d_spec_full", k), ratio(level_buf_full[k], cycles));
    end
  endfunction

  // A hash port waiting for the AES is logged for every cycle of the drain
  function automatic void sample_drain();
    if (!tb_top.tb_if.rst_n) begin
      drain_on = 1'b0;
    end else if (pf_prev && !tb_top.tb_if.pf_warn_n && !tb_top.tb_if.drain_done) begin
      drain_on = 1'b1;
      drain_from = cycle;
      drain_chain_last = 0;
      drain_chain_longest = 0;
      drain_chain_ends = 0;
      drain_chains_at_start = 0;
      foreach (chain_live[seq]) if (chain_live[seq]) drain_chains_at_start++;
      drain_nv_first = 0;
      drain_nv_taken = 0;
      drain_hash_queued.delete();
    end
    pf_prev = tb_top.tb_if.pf_warn_n;
    if (!drain_on) return;
    drain_hash_queued.push_back((aes_hash_valid & ~aes_hash_ready) != 0);
    if (tb_top.tb_if.nv_req.valid && tb_top.tb_if.nv_req.write) begin
      if (drain_nv_first == 0) drain_nv_first = cycle;
      if (tb_top.tb_if.nv_rsp.ready) drain_nv_taken = cycle;
    end
    if (tb_top.tb_if.drain_done) drain_on = 1'b0;
  endfunction

  // Fill latency and chain start times are kept outside the window as well
  function automatic void sample();
    logic [Mshrs-1:0] valid;
    logic [Mshrs-1:0] filled;
    valid  = tb_top.u_dut.u_top.u_ctr_cache.u_miss.u_mshr.valid_q;
    filled = tb_top.u_dut.u_top.u_ctr_cache.u_miss.u_mshr.filled_q;
    for (int m = 0; m < Mshrs; m++) begin
      if (valid[m] && !mshr_valid_prev[m]) mshr_start[m] = cycle;
      if (perf_on && filled[m] && !mshr_filled_prev[m]) begin
        longint unsigned latency = cycle - mshr_start[m];
        fill_count++;
        fill_sum += latency;
        if (latency > fill_peak) fill_peak = latency;
      end
    end
    mshr_valid_prev  = valid;
    mshr_filled_prev = filled;
    upd_now  = 32'(tb_top.u_dut.u_top.u_ctr_cache.upd_used);
    cost_now = 32'(tb_top.u_dut.u_top.u_ctr_cache.cost_q);
    miss_now = 32'(tb_top.u_dut.u_top.u_ctr_cache.miss_used);
    mshr_now = $countones(valid);
    sample_drain();

    if (tb_top.u_dut.u_top.chain_valid[0] && tb_top.u_dut.u_top.chain_ready[0]) begin
      int unsigned seq = 32'(tb_top.u_dut.u_top.chain[0].seq);
      chain_start[seq] = cycle;
      chain_upd[seq]   = tb_top.u_dut.u_top.chain[0].op == ime_pkg::ChainUpd;
      chain_live[seq]  = 1'b1;
    end
    for (int k = 1; k <= Levels + 1; k++) begin
      if (chain_end_valid[k]) begin
        int unsigned seq = 32'(chain_end_seq[k]);
        if (perf_on && chain_live[seq]) begin
          end_count[chain_upd[seq]][k]++;
          end_sum[chain_upd[seq]][k] += cycle - chain_start[seq];
        end
        if (drain_on && chain_live[seq]) begin
          drain_chain_ends++;
          drain_chain_last = cycle;
          if (cycle - chain_start[seq] > drain_chain_longest) begin
            drain_chain_longest = cycle - chain_start[seq];
          end
        end
        chain_live[seq] = 1'b0;
      end
    end

    if (perf_on) begin
      int unsigned cmac;
      int unsigned mshr;
      int unsigned upd;
      int unsigned miss;
      int unsigned pins;
      cycles++;
      for (int p = 0; p < Pipes; p++) begin
        if (aes_in_valid[p]) begin
          if (aes_in_internal[p]) aes_internal_use++;
          else aes_class_use[aes_in_class[p]]++;
        end
      end
      if (!tb_top.u_dut.u_top.u_aes.slot_free) aes_no_slot++;
      if (!tb_top.u_dut.u_top.u_aes.issue_ready) aes_issue_full++;
      cmac = $countones(tb_top.u_dut.u_top.u_aes.u_cmac.busy_q);
      cmac_sum += cmac;
      if (cmac > cmac_peak) cmac_peak = cmac;
      for (int k = 0; k <= Levels; k++) begin
        if (aes_hash_valid[k] && !aes_hash_ready[k]) hash_wait[k]++;
      end

      mshr = $countones(valid);
      mshr_sum += mshr;
      if (mshr > mshr_peak) mshr_peak = mshr;
      upd  = 32'(tb_top.u_dut.u_top.u_ctr_cache.upd_used);
      miss = 32'(tb_top.u_dut.u_top.u_ctr_cache.miss_used);
      upd_sum += upd;
      miss_sum += miss;
      if (upd > upd_peak) upd_peak = upd;
      if (miss > miss_peak) miss_peak = miss;
      if (!tb_top.u_dut.u_top.u_ctr_cache.room_upd) no_upd_room++;
      if (!tb_top.u_dut.u_top.u_ctr_cache.room_miss) no_miss_room++;
      if (!tb_top.u_dut.u_top.u_ctr_cache.room_hash) no_hash_room++;
      if (!tb_top.u_dut.u_top.u_ctr_cache.room_mshr) no_mshr_room++;
      if (tb_top.u_dut.u_top.u_ctr_cache.u_issue.probe_now) begin
        probes++;
        if (!tb_top.u_dut.u_top.u_ctr_cache.u_issue.probe_on_chip_i) probes_off_chip++;
      end
      if (tb_top.u_dut.u_top.g_level[1].u_level.g_probe.u_pin.probe_valid_o &&
          tb_top.u_dut.u_top.g_level[1].u_level.g_probe.u_pin.probe_on_chip_i &&
          !tb_top.u_dut.u_top.g_level[1].u_level.g_probe.u_pin.accept) begin
        probes_refused++;
      end
      pins = $countones(tb_top.u_dut.u_top.g_level[1].u_level.g_probe.u_pin.valid_q);
      pin_sum += pins;
      if (pins > pin_peak) pin_peak = pins;

      for (int k = 1; k <= Levels; k++) begin
        if (lvl_busy[k]) level_busy[k]++;
        if (lvl_intake[k]) level_intake[k]++;
        if (lvl_merge[k]) level_merge[k]++;
        if (lvl_buf_merge[k]) level_buf_merge[k]++;
        if (lvl_wait[k]) level_wait[k]++;
        level_buf[k].sum += lvl_buf[k];
        if (lvl_buf[k] > level_buf[k].peak) level_buf[k].peak = lvl_buf[k];
        if (lvl_buf[k] >= Cfg.spec_entries) level_buf_full[k]++;
      end
    end

    if (was_on && !perf_on) begin
      report();
      clear();
    end
    was_on = perf_on;
  endfunction

  // Count while perf_on is set and print when it clears. Sampling at the falling edge sees
  // every register and combinational value settled for that cycle.
  initial begin
    clear();
    pf_prev = 1'b1;
    forever begin
      @(negedge tb_top.clk);
      sample();
    end
  end
endmodule
