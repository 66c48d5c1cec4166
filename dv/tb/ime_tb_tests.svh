// Test cases of the top-level bench

class ime_tb_tests;
  ime_tb_env env;

  function new(ime_tb_env env_in);
    env = env_in;
  endfunction

  static function void names(ref string list[$]);
    string all[$] = '{
        "top_registers",
        "top_registers_header",
        "top_before_start",
        "top_smoke",
        "top_burst_types",
        "top_partial_narrow",
        "top_many_ids",
        "top_backpressure",
        "top_same_line",
        "top_same_block",
        "top_counter_miss",
        "top_decerr",
        "top_key_refused",
        "top_root_idle_commit",
        "top_mem_error",
        "top_tamper_line",
        "top_tamper_tag",
        "top_tamper_counter",
        "top_tamper_node",
        "top_fault_irq_before_slverr",
        "top_splice",
        "top_replay",
        "top_reset_first_cycle",
        "top_read_latency",
        "top_read_latency_saturated",
        "top_read_latency_loaded",
        "top_read_latency_loaded_16mib",
        "top_read_allowance_held",
        "top_read_allowance_partial",
        "top_read_allowance_zero",
        "top_read_check_partial_ahead",
        "top_read_check_held_ahead",
        "top_read_check_partials_ahead",
        "top_read_check_random",
        "top_perf_seq_read",
        "top_perf_random_write",
        "top_perf_random_write_16mib",
        "top_perf_random_write_uniform",
        "top_upd_then_veri_same_node",
        "top_upd_miss_only_l1",
        "top_merge_one_block_aes_loaded",
        "top_persist_reorder_n1",
        "top_read_then_write_slow_read",
        "top_merge_fetched_node_checked",
        "top_merge_fetched_node_tampered",
        "top_merge_aba_release",
        "top_early_counter_fill",
        "top_overflow_with_traffic",
        "top_overflow_partial_write",
        "top_unwarned_reset_restore_locks",
        "top_lock_node_fault_stays_open",
        "top_lock_transient_tag_recovers",
        "top_reset_quiet_then_boot",
        "top_reset_midtraffic_then_format",
        "top_format_twice_iv_unique",
        "top_format_refused_after_reset",
        "top_format_refused_after_boot",
        "top_format_after_reset_generation",
        "top_format_after_reset_last_generation",
        "top_shutdown_clean",
        "top_replay_after_reboot",
        "top_drain_worst_large",
        "top_drain_l1_miss_worst",
        "top_pf_during_format",
        "top_pf_during_recovery",
        "top_pf_while_locked",
        "top_pf_after_lower_n",
        "top_pf_cut_recover",
        "top_sweep_pf_traffic_n1_part0",
        "top_sweep_pf_traffic_n1_part1",
        "top_sweep_pf_traffic_n1_part2",
        "top_sweep_pf_traffic_n1_part3",
        "top_sweep_pf_traffic_n4_part0",
        "top_sweep_pf_traffic_n4_part1",
        "top_sweep_pf_traffic_n4_part2",
        "top_sweep_pf_traffic_n4_part3",
        "top_sweep_pf_traffic_n8_part0",
        "top_sweep_pf_traffic_n8_part1",
        "top_sweep_pf_traffic_n8_part2",
        "top_sweep_pf_traffic_n8_part3",
        "top_sweep_cut_drain_part0",
        "top_sweep_cut_drain_part1",
        "top_sweep_cut_drain_part2",
        "top_sweep_cut_drain_part3",
        "top_recover_replay_after_reboot",
        "top_recover_tamper_line",
        "top_recover_tamper_counter",
        "top_recover_tamper_node",
        "top_recover_no_trial",
        "top_recover_root_differs",
        "top_recover_region_sizes",
        "top_recover_stop_loss",
        "top_reenc_traffic_full",
        "top_reenc_traffic_partial",
        "top_reenc_two_pages_back_to_back",
        "top_reenc_two_pages_at_once",
        "top_reenc_other_page_miss",
        "top_reenc_tamper_line",
        "top_reenc_major_limit",
        "top_reenc_pf_points",
        "top_reenc_throughput",
        "top_sweep_speed",
        "top_same_line_long",
        "top_drain_worst",
        "top_drain_worst_reenc",
        "top_drain_refused_lines",
        "top_shutdown_every_level",
        "top_shutdown_pf",
        "top_locked_start_stopped",
        "top_locked_shutdown",
        "top_locked_format_halted",
        "top_reset_ports_first_cycle",
        "top_reset_during_reenc",
        "top_reset_during_format",
        "top_reset_during_recovery",
        "top_reset_during_shutdown",
        "top_reenc_read_error",
        "top_same_line_overflow",
        "top_stress_mixed",
        "top_stress_fill_release",
        "top_stress_tamper_line",
        "top_stress_tamper_node",
        "top_limit_reads",
        "top_limit_writes",
        "top_limit_host_backpressure",
        "top_limit_read_release",
        "top_limit_write_release",
        "top_limit_write_slow_w",
        "top_limit_long_burst",
        "top_drain_full_credits",
        "top_shutdown_pf_worst",
        "top_drain_bready_held",
        "top_drain_w_held",
        "top_drain_w_held_burst",
        "top_boot_after_locked_drain",
        "top_illegal_bursts",
        "top_mem_error_counter",
        "top_mem_error_node",
        "top_mem_error_write",
        "top_mem_error_persist",
        "top_boot_records",
        "top_wrong_key",
        "top_keys_ready",
        "top_format_locked_running",
        "top_pf_stopped",
        "top_stress_crash_mix",
        "top_idle_commit_reads",
        "top_lock_record_prompt",
        "top_shutdown_meta_error",
        "top_shutdown_tag_lock",
        "top_fault_lowest_level",
        "top_config_err_keys",
        "top_config_err_boot_region",
        "top_drain_path_backlog",
        "top_lock_reenc_inflight",
        "top_lock_reenc_reboot",
        "top_reenc_bus_fault_lines",
        "top_reenc_bus_fault_spread",
        "top_reenc_giveup_replay",
        "top_reenc_giveup_drain"
    };
    // The worst-case drain is specified for the large build
    foreach (all[i])
    if (BuildName == "large" || all[i] != "top_drain_worst_large")
      list.push_back(all[i]);
  endfunction

  // Cycle budgets, about twice what a case takes on the slower build where it passes. For
  // a case that passes on no build yet, twice what its stimulus should need by the
  // specification (a page re-encryption, a 16-page format or recovery), so that a hang
  // ends here and not at a long wait inside the case.
  function longint unsigned budget(string name);
    longint unsigned same_line_cycles = 200_000;
    if (persist_budget(name) != 0) return persist_budget(name);
    if (reset_budget(name) != 0) return reset_budget(name);
    if (stress_budget(name) != 0) return stress_budget(name);
    if (limit_budget(name) != 0) return limit_budget(name);
    if (limit_rules_budget(name) != 0) return limit_rules_budget(name);
    if (drain_edges_budget(name) != 0) return drain_edges_budget(name);
    if (features_budget(name) != 0) return features_budget(name);
    if (records_budget(name) != 0) return records_budget(name);
    if (backlog_budget(name) != 0) return backlog_budget(name);
    if (allowance_budget(name) != 0) return allowance_budget(name);
    if (giveup_budget(name) != 0) return giveup_budget(name);
    case (name)
      "top_sweep_speed": return 600_000;
      "top_read_latency_loaded": begin
        int unsigned read_low;
        int unsigned read_high;
        read_latency_range(read_low, read_high);
        return 40_000 + 400 * read_high;
      end
      "top_read_latency_loaded_16mib": begin
        int unsigned read_low;
        int unsigned read_high;
        int unsigned usual = Cfg.wr_outstanding / 4;
        int unsigned spread = spread_in_flight();
        read_latency_range(read_low, read_high);
        return (70_000 + 400 * read_high) * (spread > usual ? (spread + usual - 1) / usual : 1);
      end
      "top_registers_header": return 60_000;
      "top_registers", "top_decerr", "top_reset_first_cycle", "top_upd_then_veri_same_node",
      "top_upd_miss_only_l1", "top_replay", "top_replay_after_reboot", "top_splice",
      "top_tamper_counter", "top_tamper_node", "top_read_then_write_slow_read",
      "top_fault_irq_before_slverr",
      "top_merge_fetched_node_checked", "top_merge_fetched_node_tampered",
      "top_merge_aba_release", "top_smoke", "top_before_start":
      return 20_000;
      "top_mem_error", "top_read_latency", "top_tamper_line", "top_tamper_tag",
      "top_lock_node_fault_stays_open", "top_pf_while_locked", "top_key_refused",
      "top_locked_start_stopped", "top_locked_shutdown", "top_locked_format_halted",
      "top_drain_l1_miss_worst", "top_drain_worst_large":
      return 40_000;
      "top_root_idle_commit", "top_same_block", "top_same_line", "top_burst_types",
      "top_merge_one_block_aes_loaded", "top_shutdown_clean", "top_unwarned_reset_restore_locks",
      "top_read_latency_saturated", "top_early_counter_fill", "top_overflow_with_traffic",
      "top_drain_refused_lines",
      "top_overflow_partial_write":
      return 80_000;
      "top_backpressure", "top_many_ids", "top_partial_narrow", "top_counter_miss",
      "top_perf_seq_read", "top_shutdown_every_level", "top_lock_transient_tag_recovers",
      "top_reset_quiet_then_boot", "top_reset_midtraffic_then_format",
      "top_format_twice_iv_unique", "top_pf_during_format", "top_pf_during_recovery",
      "top_pf_after_lower_n":
      return 120_000;
      "top_persist_reorder_n1", "top_shutdown_pf", "top_drain_worst", "top_drain_worst_reenc",
      "top_pf_cut_recover":
      return 250_000;
      "top_same_line_long": begin
        void'($value$plusargs("same_line_cycles=%d", same_line_cycles));
        return 2 * same_line_cycles + 100_000;
      end
      "top_same_line_overflow": begin
        same_line_cycles = 60_000;
        void'($value$plusargs("same_line_overflow_cycles=%d", same_line_cycles));
        return 2 * same_line_cycles + 100_000;
      end
      "top_perf_random_write", "top_perf_random_write_16mib", "top_perf_random_write_uniform":
      return 3_000_000;
      default: return 400_000;
    endcase
  endfunction

  task run(string name, output bit known);
    string base;
    int unsigned part;
    int unsigned parts;
    known = 1'b1;
    drain_knobs_default();
    if (sweep_part_of(name, base, part, parts)) begin
      logic [63:0] seed = 64'h1e5b_3e60;
      // Every part sweeps the trials of the whole case, so it starts from that case's seed
      void'($value$plusargs("seed=%d", seed));
      env.begin_test(seed ^ name_hash(base));
      case (base)
        "top_sweep_pf_traffic_n1": top_sweep_pf_traffic(1, part, parts);
        "top_sweep_pf_traffic_n4": top_sweep_pf_traffic(4, part, parts);
        "top_sweep_pf_traffic_n8": top_sweep_pf_traffic(8, part, parts);
        "top_sweep_cut_drain": top_sweep_cut_drain(part, parts);
        default: known = 1'b0;
      endcase
      return;
    end
    case (name)
      "top_registers": top_registers();
      "top_registers_header": top_registers_header();
      "top_before_start": top_before_start();
      "top_smoke": top_smoke();
      "top_burst_types": top_burst_types();
      "top_partial_narrow": top_partial_narrow();
      "top_many_ids": top_many_ids();
      "top_backpressure": top_backpressure();
      "top_same_line": top_same_line();
      "top_same_block": top_same_block();
      "top_counter_miss": top_counter_miss();
      "top_decerr": top_decerr();
      "top_key_refused": top_key_refused();
      "top_root_idle_commit": top_root_idle_commit();
      "top_mem_error": top_mem_error();
      "top_tamper_line": top_tamper_data(1'b0);
      "top_tamper_tag": top_tamper_data(1'b1);
      "top_tamper_counter": top_tamper_counter();
      "top_tamper_node": top_tamper_node();
      "top_fault_irq_before_slverr": top_fault_irq_before_slverr();
      "top_splice": top_splice();
      "top_replay": top_replay();
      "top_reset_first_cycle": top_reset_first_cycle();
      "top_read_latency": top_read_latency();
      "top_read_latency_saturated": top_read_latency_saturated();
      "top_read_latency_loaded": read_latency_loaded(1'b0);
      "top_read_latency_loaded_16mib": read_latency_loaded(1'b1);
      "top_read_allowance_held": top_read_allowance_held();
      "top_read_allowance_partial": top_read_allowance_partial();
      "top_read_allowance_zero": top_read_allowance_zero();
      "top_read_check_partial_ahead": top_read_check_partial_ahead();
      "top_read_check_held_ahead": top_read_check_held_ahead();
      "top_read_check_partials_ahead": top_read_check_partials_ahead();
      "top_read_check_random": top_read_check_random();
      "top_perf_seq_read": top_perf_seq_read();
      "top_perf_random_write": top_perf_random_write();
      "top_perf_random_write_16mib": top_perf_random_write_other(1'b0);
      "top_perf_random_write_uniform": top_perf_random_write_other(1'b1);
      "top_upd_then_veri_same_node": top_upd_then_veri_same_node();
      "top_upd_miss_only_l1": top_upd_miss_only_l1();
      "top_merge_one_block_aes_loaded": top_merge_one_block_aes_loaded();
      "top_persist_reorder_n1": top_persist_reorder_n1();
      "top_read_then_write_slow_read": top_read_then_write_slow_read();
      "top_merge_fetched_node_checked": top_merge_fetched_node(1'b0);
      "top_merge_fetched_node_tampered": top_merge_fetched_node(1'b1);
      "top_merge_aba_release": top_merge_aba_release();
      "top_early_counter_fill": top_early_counter_fill();
      "top_overflow_with_traffic": top_overflow(1'b0);
      "top_overflow_partial_write": top_overflow(1'b1);
      "top_unwarned_reset_restore_locks": top_unwarned_reset_restore_locks();
      "top_lock_node_fault_stays_open": top_lock_node_fault_stays_open();
      "top_lock_transient_tag_recovers": top_lock_transient_tag_recovers();
      "top_reset_quiet_then_boot": top_reset_quiet_then_boot();
      "top_reset_midtraffic_then_format": top_reset_midtraffic_then_format();
      "top_format_twice_iv_unique": top_format_twice_iv_unique();
      "top_format_refused_after_reset": top_format_refused_after_reset();
      "top_format_refused_after_boot": top_format_refused_after_boot();
      "top_format_after_reset_generation": top_format_after_reset_generation();
      "top_format_after_reset_last_generation": top_format_after_reset_last_generation();
      "top_shutdown_clean": top_shutdown_clean();
      "top_replay_after_reboot": top_replay_after_reboot();
      "top_drain_worst_large": top_drain_worst_large();
      "top_drain_l1_miss_worst": top_drain_l1_miss_worst();
      "top_pf_during_format": top_pf_during_format();
      "top_pf_during_recovery": top_pf_during_recovery();
      "top_pf_while_locked": top_pf_while_locked();
      "top_pf_after_lower_n": top_pf_after_lower_n();
      "top_pf_cut_recover": top_pf_cut_recover();
      "top_sweep_pf_traffic_n1": top_sweep_pf_traffic(1);
      "top_sweep_pf_traffic_n4": top_sweep_pf_traffic(4);
      "top_sweep_pf_traffic_n8": top_sweep_pf_traffic(8);
      "top_sweep_cut_drain": top_sweep_cut_drain();
      "top_recover_replay_after_reboot": top_recover_replay_after_reboot();
      "top_recover_tamper_line": top_recover_tamper_line();
      "top_recover_tamper_counter": top_recover_tamper_counter();
      "top_recover_tamper_node": top_recover_tamper_node();
      "top_recover_no_trial": top_recover_no_trial();
      "top_recover_root_differs": top_recover_root_differs();
      "top_recover_region_sizes": top_recover_region_sizes();
      "top_recover_stop_loss": top_recover_stop_loss();
      "top_reenc_traffic_full": reenc_traffic(1'b0);
      "top_reenc_traffic_partial": reenc_traffic(1'b1);
      "top_reenc_two_pages_back_to_back": reenc_two_pages(1'b0);
      "top_reenc_two_pages_at_once": reenc_two_pages(1'b1);
      "top_reenc_other_page_miss": top_reenc_other_page_miss();
      "top_reenc_tamper_line": top_reenc_tamper_line();
      "top_reenc_major_limit": top_reenc_major_limit();
      "top_reenc_pf_points": top_reenc_pf_points();
      "top_reenc_throughput": top_reenc_throughput();
      "top_sweep_speed": top_sweep_speed();
      "top_same_line_long": top_same_line_long();
      "top_drain_worst": top_drain_worst(1'b0);
      "top_drain_worst_reenc": top_drain_worst(1'b1);
      "top_drain_refused_lines": top_drain_refused_lines();
      "top_shutdown_every_level": top_shutdown_every_level();
      "top_shutdown_pf": top_shutdown_pf();
      "top_locked_start_stopped": top_locked_start_stopped();
      "top_locked_shutdown": top_locked_shutdown();
      "top_locked_format_halted": top_locked_format_halted();
      "top_reset_ports_first_cycle": top_reset_ports_first_cycle();
      "top_reset_during_reenc": top_reset_during_reenc();
      "top_reset_during_format": top_reset_during_format();
      "top_reset_during_recovery": top_reset_during_recovery();
      "top_reset_during_shutdown": top_reset_during_shutdown();
      "top_reenc_read_error": top_reenc_read_error();
      "top_same_line_overflow": top_same_line_overflow();
      "top_stress_mixed": top_stress_mixed();
      "top_stress_fill_release": top_stress_fill_release();
      "top_stress_tamper_line": top_stress_tamper_line();
      "top_stress_tamper_node": top_stress_tamper_node();
      "top_limit_reads": top_limit_reads();
      "top_limit_writes": top_limit_writes();
      "top_limit_host_backpressure": top_limit_host_backpressure();
      "top_limit_read_release": top_limit_read_release();
      "top_limit_write_release": top_limit_write_release();
      "top_limit_write_slow_w": top_limit_write_slow_w();
      "top_limit_long_burst": top_limit_long_burst();
      "top_drain_full_credits": top_drain_full_credits();
      "top_shutdown_pf_worst": top_shutdown_pf_worst();
      "top_drain_bready_held": top_drain_bready_held();
      "top_drain_w_held": top_drain_w_held();
      "top_drain_w_held_burst": top_drain_w_held_burst();
      "top_boot_after_locked_drain": top_boot_after_locked_drain();
      "top_illegal_bursts": top_illegal_bursts();
      "top_mem_error_counter": top_mem_error_counter();
      "top_mem_error_node": top_mem_error_node();
      "top_mem_error_write": top_mem_error_write();
      "top_mem_error_persist": top_mem_error_persist();
      "top_boot_records": top_boot_records();
      "top_wrong_key": top_wrong_key();
      "top_keys_ready": top_keys_ready();
      "top_format_locked_running": top_format_locked_running();
      "top_pf_stopped": top_pf_stopped();
      "top_stress_crash_mix": top_stress_crash_mix();
      "top_idle_commit_reads": top_idle_commit_reads();
      "top_lock_record_prompt": top_lock_record_prompt();
      "top_shutdown_meta_error": top_shutdown_meta_error();
      "top_shutdown_tag_lock": top_shutdown_tag_lock();
      "top_fault_lowest_level": top_fault_lowest_level();
      "top_config_err_keys": top_config_err_keys();
      "top_config_err_boot_region": top_config_err_boot_region();
      "top_drain_path_backlog": top_drain_path_backlog();
      "top_lock_reenc_inflight": top_lock_reenc_inflight();
      "top_lock_reenc_reboot": top_lock_reenc_reboot();
      "top_reenc_bus_fault_lines": top_reenc_bus_fault_lines();
      "top_reenc_bus_fault_spread": top_reenc_bus_fault_spread();
      "top_reenc_giveup_replay": top_reenc_giveup_replay();
      "top_reenc_giveup_drain": top_reenc_giveup_drain();
      default: known = 1'b0;
    endcase
  endtask

  // Helpers

  // The hash tb_top gives each case's stream, so a sweep part can take its whole case's seed
  static function logic [63:0] name_hash(string name);
    logic [63:0] hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) hash = (hash ^ 64'(name[i])) * 64'h0000_0100_0000_01b3;
    return hash;
  endfunction

  task boot_pages(block_idx_t first, int unsigned count, output bit ok);
    env.build_pages(first, count);
    env.boot_clean(ok);
  endtask

  // Random bursts over a window, never more than the given number in flight
  task random_traffic(line_idx_t first, longint unsigned count, int unsigned bursts,
                      int unsigned write_percent, int unsigned partial_percent,
                      int unsigned in_flight, output bit ok);
    for (int unsigned i = 0; i < bursts; i++) begin
      while (env.host.outstanding() >= in_flight) @(posedge env.vif.clk);
      if (env.rng.chance(write_percent)) begin
        env.host.write(env.random_burst(1'b1, first, count, env.rng.chance(partial_percent)));
      end else begin
        env.host.read(env.random_burst(1'b0, first, count, 1'b0));
      end
    end
    env.wait_idle(200000, ok);
  endtask

  task wait_txn(ime_tb_txn txn, longint unsigned timeout, output bit ok);
    longint unsigned start = cycle;
    while (!txn.done) begin
      if (cycle - start > timeout) begin
        tb_abort($sformatf("%s not answered within %0d cycles", txn.describe(), timeout));
        ok = 1'b0;
        return;
      end
      @(posedge env.vif.clk);
    end
    ok = 1'b1;
  endtask

  task write_line(line_idx_t line, output ime_tb_txn txn);
    bit ok;
    txn = env.line_txn(1'b1, line);
    env.host.write(txn);
    wait_txn(txn, 20000, ok);
  endtask

  task read_line(line_idx_t line, output ime_tb_txn txn);
    bit ok;
    txn = env.line_txn(1'b0, line);
    env.host.read(txn);
    wait_txn(txn, 20000, ok);
  endtask

  // Lines of a number of pages, written then read once each so their counters are cached
  task warm_lines(line_idx_t lines[$], bit write);
    bit ok;
    foreach (lines[i]) begin
      while (env.host.outstanding() >= 64) @(posedge env.vif.clk);
      if (write) env.host.write(env.line_txn(1'b1, lines[i]));
      else env.host.read(env.line_txn(1'b0, lines[i]));
    end
    env.wait_idle(400000, ok);
  endtask

  function mem_line_t node_addr(int unsigned level, logic [63:0] index);
    return mem_line_t'(ime_tb_image::meta_addr(env.meta_base, level, index) >> 6);
  endfunction

  // Flip one bit of a node entry other than the one on the path of the given block
  function void tamper_node(int unsigned level, block_idx_t block);
    logic [63:0] index = 64'(block) >> (3 * level);
    int unsigned path_entry = int'((64'(block) >> (3 * (level - 1))) & 7);
    int unsigned entry = (path_entry + 1 + int'(env.rng.below(7))) % 8;
    env.store.flip_data_bit(node_addr(level, index), 64 * entry + int'(env.rng.below(64)));
  endfunction

  task expect_state(engine_state_e state, bit locked, string when);
    logic [31:0] status;
    env.read_reg(RegStatus, status);
    if (status[3:0] != state || status[StatusLocked] != locked) begin
      tb_error(
          $sformatf(
          "%s: STATUS %h, expected state %s locked %0d", when, status, state_name(state), locked));
    end
  endtask

  // Lines in flight and later requests may end either way
  function void expect_either_in_flight();
    foreach (env.host.writes[i]) begin
      foreach (env.host.writes[i].run_either[r]) env.host.writes[i].run_either[r] = 1'b1;
    end
    foreach (env.host.reads[i]) begin
      foreach (env.host.reads[i].run_either[r]) env.host.reads[i].run_either[r] = 1'b1;
    end
    env.model.mode = ExpectEither;
    env.model.skip_limit = 64;
  endfunction

  // pf_warn_n low; lines in flight may now end either way
  task pf_start();
    expect_either_in_flight();
    // The drain bound assumes memory answers within 128 cycles, so memory runs at 64 cycles
    // in order and without stalls from here on, unless a case asks for a slower memory
    env.mem.set_stalls(pf_stall, 0);
    env.mem.jitter = pf_jitter;
    env.mem.latency = pf_latency;
    env.nv.stall = pf_nv_stall;
    env.mem.reorder = 1'b0;
    env.mem.track_from = cycle;
    env.mem.worst_response = 0;
    env.mem.untracked_done = 0;
    @(negedge env.vif.clk);
    if (pf_release_held) env.mem.answer_within(pf_latency);
    env.vif.pf_warn_n = 1'b0;
  endtask

  // Power-fail drain until drain_done, measured against the bound. A host that holds back
  // W beats or BREADY for some cycles adds them to the bound as the allowance.
  task drain(output longint unsigned cycles, output bit ok, input longint unsigned allowance = 0);
    longint unsigned start;
    logic [31:0] status;
    pf_start();
    start = cycle;
    ok = 1'b1;
    while (!env.vif.drain_done) begin
      if (cycle - start > 4 * Cfg.drain_bound + allowance + 20000) begin
        tb_abort("drain_done did not rise");
        ok = 1'b0;
        cycles = cycle - start;
        return;
      end
      @(negedge env.vif.clk);
    end
    cycles = cycle - start;
    if (allowance == 0) note_drain(cycles);
    tb_info($sformatf("drain took %0d cycles (bound %0d)", cycles, Cfg.drain_bound));
    ime_tb_cover::hit("drain_done");
    if (cycles > Cfg.drain_bound + allowance) begin
      tb_miss("drain_bound", $sformatf("drain took %0d cycles, more than %0d", cycles,
                                       Cfg.drain_bound + allowance));
    end
    check_drain_margin(cycles, allowance);
    if (env.mem.worst_response > 128) begin
      tb_miss("drain_memory", $sformatf(
              "memory took %0d cycles to answer during the drain, more than the 128 the bound assumes",
              env.mem.worst_response
              ));
    end
    env.read_reg(RegStatus, status);
    if (status[3:0] != StateHalted || !status[StatusDrainDone]) begin
      tb_miss("drain_status", $sformatf(
              "after the drain STATUS is %h, expected HALTED with DRAIN_DONE", status));
    end
  endtask

  // After a drain in RUNNING: every written line in memory, CLOSED record with the model root
  task check_drain_record();
    ime_pkg::root_record_t newest;
    logic [63:0] root;
    logic [63:0] expected = env.model.fold();
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecClosed || newest.root != expected) begin
      tb_miss("drain_record", $sformatf(
              "record after the drain: %s, model root %h", ime_tb_nv::describe(newest), expected));
    end
    env.read_root(root);
    if (root != expected)
      tb_error($sformatf("ROOT registers %h after the drain, model %h", root, expected));
    env.model.check_reenc_settled();
    env.model.check_memory_lines(env.store);
    env.model.check_memory_counters(env.store, 1'b0);
  endtask

  // Power back with pf_warn_n high and the engine reset; the slots and memory stay
  task power_cycle();
    env.reset_engine(16);
    env.vif.pf_warn_n = 1'b1;
    env.model.mode = ExpectOkay;
    env.model.skip_limit = 0;
  endtask

  // Start after a reset and expect recovery to bring the region back
  task start_expect_running(string when, output bit ok);
    engine_state_e state;
    logic [31:0] status;
    env.start_engine(state, status, ok, 60000);
    if (!ok) return;
    if (state != StateRunning || status[StatusLocked]) begin
      tb_error($sformatf("%s: boot ended in %s with STATUS %h", when, state_name(state), status));
      ok = 1'b0;
    end
  endtask

  task start_expect_open_lock(string when);
    engine_state_e state;
    logic [31:0] status;
    bit ok;
    env.start_engine(state, status, ok, 60000);
    if (!ok) return;
    if (state != StateStopped || !status[StatusLocked]) begin
      tb_error(
          $sformatf(
          "%s: boot ended in %s with STATUS %h, expected a lock", when, state_name(state), status));
    end
    env.expect_fault(ime_pkg::FaultOpenRecord, 0, 0);
  endtask

  // Format the configured region; on success the model holds the formatted image
  task format_region(bit from_lock, output bit ok);
    ime_pkg::root_record_t newest;
    logic [15:0] generation = 16'd1;
    engine_state_e state;
    logic [31:0] status;
    ime_tb_image formatted;
    if (env.nv_store.newest(newest)) generation = newest.generation + 1;
    env.model.format_lines = 0;
    env.model.format_active = 1'b1;
    env.model.format_generation = generation;
    env.mem.require_open = 1'b0;
    env.mem.require_quiet = 1'b0;
    env.write_reg(RegCtrl, CtrlFormat);
    // The format ends with its CLOSED commit
    begin
      longint unsigned start = cycle;
      forever begin
        ime_pkg::root_record_t last;
        if (env.nv_store.last_written(
                last
            ) && last.state == ime_pkg::RecClosed && last.generation == generation)
          break;
        if (cycle - start > 100_000) begin
          tb_abort("format did not commit its CLOSED record");
          env.model.format_active = 1'b0;
          ok = 1'b0;
          return;
        end
        env.wait_cycles(64);
      end
    end
    env.wait_settled(20000, state, status);
    env.model.format_active = 1'b0;
    ok = from_lock ? state == StateStopped : state == StateRunning;
    if (!ok || (status[StatusLocked] != from_lock) || status[StatusNeedFormat]) begin
      tb_error($sformatf("format ended in %s with STATUS %h", state_name(state), status));
      ok = 1'b0;
      return;
    end

    formatted = new(env.crypto, env.region_log2, env.meta_base, generation, env.stop_loss,
                    env.rng.next64());
    formatted.zero_plain = 1'b1;
    for (longint unsigned b = 0; b < formatted.level_limit(0); b++) begin
      formatted.add_formatted_block(block_idx_t'(b));
    end
    formatted.build(env.store, 1'b0);
    env.image = formatted;
    env.store.image = formatted;
    env.model.load_image(formatted);
    if (env.model.format_lines != formatted.level_limit(0) * 64) begin
      tb_error($sformatf(
               "format wrote %0d lines, the region has %0d",
               env.model.format_lines,
               formatted.level_limit(
                   0
               ) * 64
               ));
    end
    env.model.format_lines = 0;
    env.model.check_memory_counters(env.store, 1'b1);
    env.model.check_memory_nodes(env.store);
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecClosed || newest.generation != generation ||
        newest.root != formatted.root) begin
      tb_error($sformatf(
               "record after format: %s, expected CLOSED generation %0d root %h",
               ime_tb_nv::describe(
                   newest
               ),
               generation,
               formatted.root
               ));
    end
    if (state == StateRunning) env.mem.require_open = 1'b1;
    else env.mem.require_quiet = 1'b1;
  endtask

  // Registers and commands before any key is loaded

  task top_registers();
    logic [31:0] value;
    bit slverr;
    bit ok;
    logic [31:0] build = 32'(DataWidth) | (32'(TreeLevels) << 10) | (32'(Cfg.aes_pipes) << 14) |
        (32'(Cfg.ghash_mults) << 18);
    env.reset_engine();
    env.read_reg(RegId, value);
    if (value != 32'h494d_4531) tb_error($sformatf("ID reads %h", value));
    env.read_reg(RegBuild, value);
    if (value != build) tb_error($sformatf("BUILD reads %h, expected %h", value, build));
    env.read_reg(RegStatus, value);
    if (value != 32'h0) tb_error($sformatf("STATUS after reset reads %h", value));
    env.read_reg(RegRegion, value);
    if (value != 32'(RegionLog2Max)) tb_error($sformatf("REGION after reset reads %h", value));
    env.read_reg(RegStopLoss, value);
    if (value != 32'd4) tb_error($sformatf("STOP_LOSS after reset reads %h", value));
    env.read_reg(RegIdleCycles, value);
    if (value != 32'd1024) tb_error($sformatf("IDLE_CYCLES after reset reads %h", value));
    env.read_reg(RegIrqEnable, value);
    if (value != 32'h0) tb_error($sformatf("IRQ_ENABLE after reset reads %h", value));
    env.read_reg(RegFaultInfo, value);
    if (value != 32'h0) tb_error($sformatf("FAULT_INFO after reset reads %h", value));

    // Unlisted address
    env.apb.access(1'b0, 12'h02c, '0, value, slverr, ok);
    if (ok && (!slverr || value != 0))
      tb_error("unlisted address 0x02c did not read 0 with PSLVERR");
    env.apb.access(1'b0, 12'hffc, '0, value, slverr, ok);
    if (ok && (!slverr || value != 0))
      tb_error("unlisted address 0xffc did not read 0 with PSLVERR");

    // Field rules
    env.write_reg(RegRegion, 32'd15);
    env.read_reg(RegRegion, value);
    if (value != 32'(RegionLog2Max)) tb_error("REGION took a value below 16");
    env.write_reg(RegRegion, 32'd20);
    env.read_reg(RegRegion, value);
    if (value != 32'd20) tb_error($sformatf("REGION reads %h after writing 20", value));
    env.write_reg(RegStopLoss, 32'd9);
    env.read_reg(RegStopLoss, value);
    if (value != 32'd4) tb_error("STOP_LOSS took 9");
    env.write_reg(RegStopLoss, 32'd0);
    env.read_reg(RegStopLoss, value);
    if (value != 32'd4) tb_error("STOP_LOSS took 0");
    env.write_reg(RegMetaBaseLo, 32'hffff_ffff);
    env.read_reg(RegMetaBaseLo, value);
    if (value != 32'hffff_f000) tb_error($sformatf("META_BASE_LO reads %h", value));
    env.write_reg(RegId, 32'h0);
    env.read_reg(RegId, value);
    if (value != 32'h494d_4531) tb_error("ID changed by a write");

    // Commands that are not allowed
    env.write_reg(RegIrqEnable, IrqCmdRefused);
    env.write_reg(RegCtrl, CtrlShutdown);
    env.read_reg(RegStatus, value);
    if (!value[StatusCmdRefused]) tb_error("SHUTDOWN in STOPPED did not set CMD_REFUSED");
    env.write_reg(RegCtrl, CtrlStart);
    env.read_reg(RegStatus, value);
    if (value[3:0] != StateStopped) tb_error("START without keys left STOPPED");
    env.read_reg(RegIrqStatus, value);
    if (!value[3]) tb_error("IRQ_STATUS.CMD_REFUSED not set");
    @(negedge env.vif.clk);
    if (!env.vif.irq) tb_error("irq_o low with CMD_REFUSED set and enabled");
    env.write_reg(RegIrqStatus, IrqCmdRefused);
    env.read_reg(RegIrqStatus, value);
    if (value[3]) tb_error("IRQ_STATUS.CMD_REFUSED not cleared by writing 1");
    @(negedge env.vif.clk);
    if (env.vif.irq) tb_error("irq_o high after IRQ_STATUS was cleared");

    // Keys, then START with META_BASE below the region
    env.load_keys(ok);
    if (!ok) return;
    env.wait_status_bit(StatusKeysReady, 1'b1, 4000, ok);
    if (!ok) tb_error("KEYS_READY did not rise");
    env.read_reg(RegStatus, value);
    if (!value[StatusDataKey] || !value[StatusTreeKey]) begin
      tb_error($sformatf("STATUS %h does not show both keys loaded", value));
    end
    env.write_reg(RegRegion, 32'd30);
    env.write_reg(RegMetaBaseHi, 32'h0);
    env.write_reg(RegMetaBaseLo, 32'h1000_0000);
    env.write_reg(RegCtrl, CtrlStart);
    env.wait_cycles(16);
    env.read_reg(RegStatus, value);
    if (!value[StatusConfigErr] || value[3:0] != StateStopped) begin
      tb_error($sformatf("START with META_BASE below the region: STATUS %h", value));
    end
  endtask

  // Requests before START get SLVERR, outside the region DECERR, and nothing reaches memory
  task top_before_start();
    engine_state_e state;
    logic [31:0] status;
    bit ok;
    env.build_pages(0, 4);
    env.write_clean_record();
    env.reset_engine();
    env.model.mode = ExpectRefuse;
    for (int i = 0; i < 8; i++) begin
      env.host.read(env.random_burst(1'b0, 0, 256, 1'b0));
      env.host.write(env.random_burst(1'b1, 0, 256, 1'b0));
    end
    env.wait_idle(20000, ok);
    env.load_keys(ok);
    if (!ok) return;
    env.wait_status_bit(StatusKeysReady, 1'b1, 4000, ok);
    env.configure();
    env.host.read(env.line_txn(1'b0, line_idx_t'(64'd1 << (env.region_log2 - 6))));
    env.host.write(env.line_txn(1'b1, line_idx_t'((64'd1 << (env.region_log2 - 6)) + 7)));
    for (int i = 0; i < 4; i++) env.host.read(env.random_burst(1'b0, 0, 256, 1'b0));
    env.wait_idle(20000, ok);
    if (env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads + env.mem.meta_writes != 0) begin
      tb_error("memory was accessed before START");
    end

    env.model.mode = ExpectOkay;
    env.mem.require_quiet = 1'b0;
    env.write_reg(RegCtrl, CtrlStart);
    env.wait_settled(20000, state, status);
    if (state != StateRunning) begin
      tb_error($sformatf("START ended in %s", state_name(state)));
      return;
    end
    env.mem.require_open = 1'b1;
    random_traffic(0, 256, 40, 50, 20, 16, ok);
    env.check_invariants();
  endtask

  task top_smoke();
    bit ok;
    ime_tb_txn txn;
    boot_pages(0, 4, ok);
    if (!ok) return;
    write_line(3, txn);
    read_line(3, txn);
    for (int i = 0; i < 32; i++) env.host.write(env.line_txn(1'b1, line_idx_t'(i)));
    for (int i = 0; i < 32; i++) env.host.read(env.line_txn(1'b0, line_idx_t'(i)));
    env.wait_idle(50000, ok);
    env.check_invariants();
  endtask

  // Every burst type and size, aligned and not, as reads and writes
  task top_burst_types();
    bit ok;
    ime_pkg::axi_burst_e kinds[3] = '{
        ime_pkg::AxiBurstIncr,
        ime_pkg::AxiBurstWrap,
        ime_pkg::AxiBurstFixed
    };
    boot_pages(0, 8, ok);
    if (!ok) return;
    foreach (kinds[k]) begin
      for (int unsigned size = 0; size <= SizeLog2; size++) begin
        for (int rep = 0; rep < 6; rep++) begin
          longint unsigned bytes = 64'd1 << size;
          int unsigned len;
          longint unsigned addr = env.rng.below(8 * 4096 - 1024);
          ime_tb_txn txn;
          bit write = rep % 2 == 0;
          case (kinds[k])
            ime_pkg::AxiBurstWrap: begin
              len  = (2 << (rep % 4)) - 1;
              addr = (addr / bytes) * bytes;
            end
            ime_pkg::AxiBurstFixed: len = int'(env.rng.below(16));
            default: begin
              len = int'(env.rng.below(16));
              if (rep < 3) addr = (addr / bytes) * bytes;
              if ((addr % 4096) + (len + 1) * bytes > 4096) addr = (addr / 4096) * 4096;
            end
          endcase
          txn = new(write, 8'(env.rng.below(16)), addr_t'(addr), len, size, kinds[k]);
          if (write) txn.fill_write(env.rng, 1'b0);
          if (write) env.host.write(txn);
          else env.host.read(txn);
        end
      end
      env.wait_idle(50000, ok);
    end
    // Long INCR bursts across lines, up to 4 KiB
    for (int i = 0; i < 4; i++) begin
      ime_tb_txn txn = new(
          i % 2 == 0,
          8'(i),
          addr_t'(4096 * i),
          4096 / DataBytes - 1,
          SizeLog2,
          ime_pkg::AxiBurstIncr
      );
      if (txn.write) begin
        txn.fill_write(env.rng, 1'b0);
        env.host.write(txn);
      end else begin
        env.host.read(txn);
      end
    end
    env.wait_idle(50000, ok);
    env.check_invariants();
  endtask

  task top_partial_narrow();
    bit ok;
    boot_pages(0, 4, ok);
    if (!ok) return;
    random_traffic(0, 256, 300, 70, 80, 24, ok);
    env.check_invariants();
  endtask

  // Up to every ID at once, full lines over many pages
  task top_many_ids();
    bit ok;
    boot_pages(0, 64, ok);
    if (!ok) return;
    env.id_range = 256;
    for (int i = 0; i < 600; i++) begin
      while (env.host.outstanding() >= 220) @(posedge env.vif.clk);
      if (env.rng.chance(50)) env.host.write(env.line_txn(1'b1, line_idx_t'(env.rng.below(4096))));
      else env.host.read(env.random_burst(1'b0, 0, 4096, 1'b0, 1'b0, 1'b0));
    end
    env.wait_idle(200000, ok);
    env.check_invariants();
  endtask

  task top_backpressure();
    bit ok;
    boot_pages(0, 8, ok);
    if (!ok) return;
    env.host.set_stalls(60, 70);
    env.mem.set_stalls(60, 60);
    env.mem.jitter = 60;
    env.nv.stall   = 60;
    random_traffic(0, 512, 250, 50, 30, 32, ok);
    env.host.set_stalls(10, 10);
    env.mem.set_stalls(10, 10);
    env.check_invariants();
  endtask

  // Reads, writes and partial writes of a few lines from many IDs at once
  task top_same_line();
    bit ok;
    boot_pages(0, 2, ok);
    if (!ok) return;
    env.id_range = 32;
    for (int round = 0; round < 40; round++) begin
      line_idx_t line = line_idx_t'(env.rng.below(4));
      for (int i = 0; i < 6; i++) begin
        int unsigned kind = int'(env.rng.below(3));
        if (kind == 0) env.host.read(env.line_txn(1'b0, line));
        else if (kind == 1) env.host.write(env.line_txn(1'b1, line));
        else env.host.write(env.random_burst(1'b1, line, 1, 1'b1, 1'b1, 1'b0));
      end
      ime_tb_cover::hit("same_line_round");
      if (round % 8 == 7) env.wait_idle(50000, ok);
    end
    env.wait_idle(50000, ok);
    env.check_invariants();
  endtask

  // Many lines of one counter block written together, with reads between
  task top_same_block();
    bit ok;
    boot_pages(0, 2, ok);
    if (!ok) return;
    env.id_range = 64;
    for (int i = 0; i < 300; i++) begin
      line_idx_t line = line_idx_t'(env.rng.below(64));
      while (env.host.outstanding() >= 48) @(posedge env.vif.clk);
      if (env.rng.chance(70)) env.host.write(env.line_txn(1'b1, line));
      else env.host.read(env.line_txn(1'b0, line));
    end
    env.wait_idle(100000, ok);
    env.check_invariants();
  endtask

  // More pages than the counter cache holds, each access most likely a miss
  task top_counter_miss();
    bit ok;
    int unsigned pages = 2 * Cfg.ctr_lines;
    line_idx_t lines[$];
    boot_pages(0, pages, ok);
    if (!ok) return;
    env.id_range = 64;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      lines.delete();
      for (int unsigned p = 0; p < pages; p++) begin
        lines.push_back(line_idx_t'(64 * p + env.rng.below(64)));
      end
      warm_lines(lines, pass == 0);
    end
    env.check_invariants();
  endtask

  // Addresses at and above 2^region_log2
  task top_decerr();
    bit ok;
    logic [31:0] info;
    logic [31:0] status;
    line_idx_t outside = line_idx_t'(64'd1 << (env.region_log2 - 6));
    boot_pages(0, 4, ok);
    if (!ok) return;
    env.mem.count_accesses = 1'b1;
    for (int i = 0; i < 20; i++) begin
      line_idx_t line = outside + line_idx_t'(env.rng.below(4096));
      if (env.rng.chance(50)) env.host.read(env.random_burst(1'b0, line, 8, 1'b0));
      else env.host.write(env.random_burst(1'b1, line, 8, env.rng.chance(50)));
      if (i % 4 == 0) env.host.write(env.line_txn(1'b1, line_idx_t'(env.rng.below(256))));
    end
    env.wait_idle(50000, ok);
    foreach (env.mem.access_count[addr]) begin
      if ({addr, 6'h0} < env.meta_base && !env.model.in_region(line_idx_t'(addr))) begin
        tb_error($sformatf("memory access to %h outside the region", {addr, 6'h0}));
      end
    end
    env.read_reg(RegFaultInfo, info);
    env.read_reg(RegStatus, status);
    if (info != 0 || status[StatusLocked]) begin
      tb_error($sformatf("DECERR left FAULT_INFO %h STATUS %h", info, status));
    end
    env.check_invariants();
  endtask

  // A key offered while running is dropped and reported, the old key keeps working
  task top_key_refused();
    bit ok;
    bit taken;
    logic [31:0] value;
    boot_pages(0, 4, ok);
    if (!ok) return;
    random_traffic(0, 256, 40, 60, 0, 16, ok);
    env.keys.load(ime_pkg::KeyData, env.rng.key(), 64, taken);
    env.wait_cycles(4);
    env.read_reg(RegStatus, value);
    if (!value[StatusKeyRefused]) tb_error("STATUS.KEY_REFUSED not set by a key while running");
    env.read_reg(RegIrqStatus, value);
    if (!value[1]) tb_error("IRQ_STATUS.KEY_REFUSED not set");
    @(negedge env.vif.clk);
    if (!env.vif.irq) tb_error("irq_o low with KEY_REFUSED set and enabled");
    env.write_reg(RegIrqStatus, IrqKeyRefused);
    @(negedge env.vif.clk);
    if (env.vif.irq) tb_error("irq_o still high after KEY_REFUSED was cleared");
    env.read_reg(RegStatus, value);
    if (value[3:0] != StateRunning || value[StatusLocked]) begin
      tb_error($sformatf("refused key changed STATUS to %h", value));
    end
    random_traffic(0, 256, 40, 40, 0, 16, ok);
    env.check_invariants();
  endtask

  // OPEN before the first write after each commit, CLOSED with the model's root when idle
  task top_root_idle_commit();
    bit ok;
    int unsigned first;
    boot_pages(0, 16, ok);
    if (!ok) return;
    first = env.nv_store.history.size();
    for (int round = 0; round < 3; round++) begin
      random_traffic(0, 1024, 60, 70, 10, 16, ok);
      env.wait_idle_commit(ok);
      env.check_root(ok);
    end
    if (env.nv_store.history.size() < first + 6) begin
      tb_error($sformatf(
               "%0d commits for three busy and quiet periods", env.nv_store.history.size() - first
               ));
    end
    for (int i = first; i < env.nv_store.history.size(); i++) begin
      ime_pkg::rec_state_e expected = (i - first) % 2 == 0 ? ime_pkg::RecOpen : ime_pkg::RecClosed;
      if (env.nv_store.history[i].state != expected) begin
        tb_error($sformatf(
                 "commit %0d is %s, expected %s",
                 i - first,
                 rec_state_name(
                     env.nv_store.history[i].state
                 ),
                 rec_state_name(
                     expected
                 )
                 ));
      end
    end
    ime_tb_cover::hit("idle_commit", env.nv_store.history.size() - first);
    env.check_invariants();
  endtask

  // A memory error on a data line: SLVERR, FaultMemError, no lock
  task top_mem_error();
    bit ok;
    ime_tb_txn txn;
    line_idx_t line = 70;
    logic [31:0] status;
    boot_pages(0, 4, ok);
    if (!ok) return;
    random_traffic(0, 256, 30, 50, 0, 16, ok);
    env.mem.error_lines[mem_line_t'(line)] = ime_pkg::AxiSlverr;
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.mem.error_lines.delete();
    env.model.line_expect.delete();
    env.expect_fault(ime_pkg::FaultMemError, 0, 40'(line), 1'b0);
    env.read_reg(RegStatus, status);
    if (status[StatusLocked]) tb_error("memory error on a data line locked the region");
    env.write_reg(RegIrqStatus, IrqFault);
    random_traffic(0, 256, 30, 50, 0, 16, ok);
    env.check_invariants();
  endtask

  // A flipped data or tag bit: SLVERR with poison, fault log, interrupt, lock
  task top_tamper_data(bit tag);
    bit ok;
    ime_tb_txn txn;
    line_idx_t line = line_idx_t'(64 + env.rng.below(64));
    boot_pages(0, 4, ok);
    if (!ok) return;
    random_traffic(0, 256, 40, 60, 0, 16, ok);
    read_line(line, txn);
    if (tag) env.store.flip_tag_bit(mem_line_t'(line), int'(env.rng.below(64)));
    else env.store.flip_data_bit(mem_line_t'(line), int'(env.rng.below(512)));
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(line));
    env.expect_locked_traffic(0, 256, 20);
    check_lock_record(1'b1);
  endtask

  // After a lock: CLOSED with the model's root when only a data tag failed, no commit after
  // a failed counter-block or node check
  task check_lock_record(bit data_fault);
    ime_pkg::root_record_t earlier;
    ime_pkg::root_record_t newest;
    int unsigned commits = env.nv_store.history.size();
    void'(env.nv_store.newest(earlier));
    env.wait_cycles(env.idle_cycles + 3000);
    void'(env.nv_store.newest(newest));
    if (data_fault) begin
      if (newest.state != ime_pkg::RecClosed || newest.root != env.model.fold()) begin
        tb_error($sformatf(
                 "record after a data-tag lock: %s, model root %h",
                 ime_tb_nv::describe(
                     newest
                 ),
                 env.model.fold()
                 ));
      end
    end else if (env.nv_store.history.size() != commits || newest != earlier) begin
      tb_error($sformatf(
               "record committed after a metadata check failed: %s", ime_tb_nv::describe(newest)));
    end
  endtask

  // A flipped minor of another line in a counter block that is not cached
  task top_tamper_counter();
    bit ok;
    ime_tb_txn txn;
    block_idx_t block = 2;
    line_idx_t line = line_idx_t'(64 * block + 5);
    boot_pages(0, 4, ok);
    if (!ok) return;
    env.store.flip_data_bit(node_addr(0, 64'(block)), 7 * 40 + int'(env.rng.below(7)));
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultCounter, 0, 40'(block));
    env.expect_locked_traffic(0, 256, 20);
    check_lock_record(1'b0);
  endtask

  // A flipped entry, off the path, of a node at a random level that is not cached
  task top_tamper_node();
    bit ok;
    ime_tb_txn txn;
    int unsigned level = int'(env.rng.range(1, TreeLevels));
    block_idx_t block = 9;
    line_idx_t line = line_idx_t'(64 * block + 1);
    boot_pages(8, 4, ok);
    if (!ok) return;
    tamper_node(level, block);
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultNode, level, 40'(64'(block) >> (3 * level)));
    env.expect_locked_traffic(512, 256, 20);
    check_lock_record(1'b0);
  endtask

  // At every level in turn, the path entry of an uncached node is flipped, so the node and
  // its child on the path both fail. The child's fetch is answered late, so its check
  // finishes well after the lock. The read gets SLVERR, irq_o is already high at its first
  // R beat, and the log names the child.
  localparam int unsigned ChildDelay = 300;

  task top_fault_irq_before_slverr();
    bit ok;
    ime_tb_txn txn;
    block_idx_t block = 9;
    line_idx_t line = line_idx_t'(64 * block + 1);
    for (int unsigned level = 1; level <= TreeLevels; level++) begin
      logic [63:0] child = 64'(block) >> (3 * (level - 1));
      bit beat_seen = 1'b0;
      boot_pages(8, 4, ok);
      if (!ok) return;
      env.store.flip_data_bit(node_addr(level, child >> 3),
                              64 * int'(child & 7) + int'(env.rng.below(64)));
      env.mem.extra_latency[node_addr(level - 1, child)] = ChildDelay;
      env.write_reg(RegIrqStatus, 32'hf);
      env.model.line_expect[line] = ime_pkg::AxiSlverr;
      txn = env.line_txn(1'b0, line);
      env.host.read(txn);
      while (!txn.done && !beat_seen) begin
        @(negedge env.vif.clk);
        if (env.vif.host_rsp.r_valid && env.vif.host_req.r_ready) begin
          beat_seen = 1'b1;
          if (!env.vif.irq) begin
            tb_error($sformatf("level %0d: first R beat of the failed read before irq_o", level));
          end
        end
      end
      wait_txn(txn, 20000, ok);
      env.mem.extra_latency.delete();
      if (!ok) return;
      if (level == 1) env.expect_fault(ime_pkg::FaultCounter, 0, 40'(block));
      else env.expect_fault(ime_pkg::FaultNode, level - 1, 40'(child));
    end
  endtask

  // Two lines swapped together with their tags
  task top_splice();
    bit ok;
    ime_tb_txn txn;
    boot_pages(0, 4, ok);
    if (!ok) return;
    write_line(10, txn);
    write_line(130, txn);
    env.wait_idle(20000, ok);
    env.store.splice(10, 130);
    env.model.line_expect[10] = ime_pkg::AxiSlverr;
    read_line(10, txn);
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'd10);
    env.expect_locked_traffic(0, 256, 10);
  endtask

  // An old line, tag and counter block put back while the counter stays cached
  task top_replay();
    bit ok;
    ime_tb_txn txn;
    ime_tb_snapshot old = new();
    line_idx_t line = 77;
    env.stop_loss = 1;
    boot_pages(0, 4, ok);
    if (!ok) return;
    write_line(line, txn);
    env.wait_idle(20000, ok);
    old.take(env.store, mem_line_t'(line));
    old.take(env.store, node_addr(0, 64'(line >> 6)));
    write_line(line, txn);
    write_line(line, txn);
    env.wait_idle(20000, ok);
    old.restore(env.store);
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(line));
    env.expect_locked_traffic(0, 256, 10);
  endtask

  // Reset in mid-traffic, a request in the first cycle after it, then a boot on OPEN
  task top_reset_first_cycle();
    bit ok;
    ime_tb_txn read_txn;
    ime_tb_txn write_txn;
    boot_pages(0, 8, ok);
    if (!ok) return;
    for (int i = 0; i < 60; i++) begin
      if (env.rng.chance(60)) env.host.write(env.random_burst(1'b1, 0, 512, env.rng.chance(20)));
      else env.host.read(env.random_burst(1'b0, 0, 512, 1'b0));
    end
    // Reset once writes are reaching memory, so the record is OPEN
    while (env.mem.data_writes == 0 && !env.host.idle()) @(posedge env.vif.clk);
    env.wait_cycles(env.rng.below(200));
    ime_tb_cover::hit("reset_with_traffic", env.host.outstanding() != 0);

    @(posedge env.vif.clk);
    #2;
    env.vif.rst_n = 1'b0;
    env.host.reset();
    env.mem.reset();
    env.nv.reset();
    env.model.on_reset();
    env.mem.require_open = 1'b0;
    env.mem.require_quiet = 1'b1;
    env.model.mode = ExpectRefuse;
    env.host.set_stalls(0, 0);
    read_txn  = env.line_txn(1'b0, 5);
    write_txn = env.line_txn(1'b1, 6);
    env.host.read(read_txn);
    env.host.write(write_txn);
    env.wait_cycles(6);
    // Offered from the first cycle after reset ends
    #2;
    env.vif.rst_n = 1'b1;
    wait_txn(read_txn, 2000, ok);
    wait_txn(write_txn, 2000, ok);
    env.host.set_stalls(10, 10);
    env.model.mode = ExpectOkay;
    start_expect_open_lock("boot after a reset in mid-traffic");
  endtask

  // One line's read as the read rule sees it
  typedef struct {
    line_idx_t line;
    longint unsigned mem_ar;
    longint unsigned mem_first;
    longint unsigned mem_last;
    longint unsigned host_first;
    longint unsigned other_beats;
  } read_rule_t;

  // The first memory read of a line issued at or after a cycle, and the cycles between its
  // last beat and the host's first beat in which the host took a beat of another line
  function bit read_rule_sample(line_idx_t line, longint unsigned from, longint unsigned host_first,
                                output read_rule_t sample);
    sample = '{line: line, host_first: host_first, default: 0};
    if (!env.mem.data_read_log.exists(line)) return 1'b0;
    foreach (env.mem.data_read_log[line][i]) begin
      ime_tb_mem_rsp read = env.mem.data_read_log[line][i];
      if (read.issued < from) continue;
      sample.mem_ar = read.issued;
      sample.mem_first = read.first_beat;
      sample.mem_last = read.last_beat;
      for (longint unsigned c = read.last_beat + 1; c < host_first; c++) begin
        if (env.host.r_beat_line.exists(c) && env.host.r_beat_line[c] != line) sample.other_beats++;
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function string describe_read(read_rule_t sample, longint unsigned cycles);
    return $sformatf(
        "line %h: %0d cycles from its last memory R beat (cycle %0d) to its first host R beat (cycle %0d), %0d counting other lines' beats, memory's first beat %0d cycles after its AR (cycle %0d)",
        sample.line,
        cycles,
        sample.mem_last,
        sample.host_first,
        sample.host_first - sample.mem_last,
        sample.mem_first - sample.mem_ar,
        sample.mem_ar
    );
  endfunction

  // The read rule on every line whose memory read met the premise. A line answered sooner
  // than the premise is counted and shown but not checked.
  task check_read_rule(read_rule_t samples[$], string label, int unsigned limit,
                       bit skip_other_lines);
    longint unsigned worst = 0;
    longint unsigned worst_under = 0;
    longint unsigned total = 0;
    longint unsigned answer_low = '1;
    longint unsigned answer_high = 0;
    int unsigned count = 0;
    int unsigned under = 0;
    int unsigned over = 0;
    read_rule_t worst_sample;
    foreach (samples[i]) begin
      read_rule_t sample = samples[i];
      longint unsigned answer = sample.mem_first - sample.mem_ar;
      longint unsigned cycles;
      if (sample.host_first < sample.mem_last) begin
        tb_error($sformatf("line %h reached the host before memory returned it", sample.line));
        continue;
      end
      cycles = sample.host_first - sample.mem_last - (skip_other_lines ? sample.other_beats : 0);
      if (answer < answer_low) answer_low = answer;
      if (answer > answer_high) answer_high = answer;
      if (answer < ReadRulePremise) begin
        under++;
        if (cycles > worst_under) worst_under = cycles;
        continue;
      end
      total += cycles;
      count++;
      if (cycles > worst) begin
        worst = cycles;
        worst_sample = sample;
      end
      if (cycles > limit && over++ < 20) tb_info(describe_read(sample, cycles));
    end
    if (count == 0) begin
      tb_error($sformatf("no read latency measured (%s)", label));
      return;
    end
    $display(
        "MEASURED test-top-%s %s read_latency_max %0d mean %0.1f cycles over %0d lines (limit %0d)",
        BuildName, label, worst, real'(total) / count, count, limit);
    $display(
        "MEASURED test-top-%s %s memory answers %0d to %0d cycles after AR, premise %0d, %0d lines under it with at most %0d cycles",
        BuildName, label, answer_low, answer_high, ReadRulePremise, under, worst_under);
    if (over != 0) begin
      tb_info({"worst ", describe_read(worst_sample, worst)});
      tb_miss("read_rule", $sformatf(
              "%0d lines over %0d cycles (%s), the worst %0d", over, limit, label, worst));
    end
  endtask

  // Latency from the last memory R beat of a line to its first host R beat, counting every
  // cycle between them
  task measure_latency(line_idx_t lines[$], string label, int unsigned limit);
    read_rule_t samples[$];
    foreach (lines[i]) begin
      read_rule_t sample;
      if (!env.host.first_r_cycle.exists(lines[i])) continue;
      if (read_rule_sample(lines[i], 0, env.host.first_r_cycle[lines[i]], sample)) begin
        samples.push_back(sample);
      end
    end
    check_read_rule(samples, label, limit, 1'b0);
  endtask

  task quiet_knobs();
    env.host.set_stalls(0, 0);
    env.mem.set_stalls(0, 0);
    env.mem.jitter  = 0;
    env.mem.reorder = 1'b0;
  endtask

  // One line at a time on cached counters
  task top_read_latency();
    bit ok;
    ime_tb_txn txn;
    line_idx_t lines[$];
    boot_pages(0, 4, ok);
    if (!ok) return;
    quiet_knobs();
    for (int i = 0; i < 64; i++) lines.push_back(line_idx_t'(4 * i));
    warm_lines(lines, 1'b0);
    lines.delete();
    for (int i = 0; i < 64; i++) lines.push_back(line_idx_t'(4 * i + 1));
    env.mem.record_reads = 1'b1;
    env.host.record_first_r = 1'b1;
    foreach (lines[i]) read_line(lines[i], txn);
    measure_latency(lines, "single", 16);
    env.check_invariants();
  endtask

  // Sequential reads of warm pages, lines a cycle in the middle of the stream
  task seq_read_stream(int unsigned pages, bit measure_latency_too);
    bit ok;
    line_idx_t lines[$];
    longint unsigned total;
    longint unsigned start_cycle = 0;
    longint unsigned end_cycle = 0;
    longint unsigned start_lines = 0;
    longint unsigned end_lines = 0;
    real rate;
    boot_pages(0, pages, ok);
    if (!ok) return;
    quiet_knobs();
    for (int unsigned p = 0; p < pages; p++) lines.push_back(line_idx_t'(64 * p));
    warm_lines(lines, 1'b0);

    total = 64 * pages;
    env.mem.record_reads = measure_latency_too;
    env.host.record_first_r = measure_latency_too;
    env.host.lines_read = 0;
    for (longint unsigned i = 0; i < total; i++) begin
      ime_tb_txn txn = new(
          1'b0, 8'(i), addr_t'(i << 6), BeatsPerLine - 1, SizeLog2, ime_pkg::AxiBurstIncr
      );
      env.host.read(txn);
    end
    while (env.host.lines_read < total / 10) @(posedge env.vif.clk);
    start_cycle = cycle;
    start_lines = env.host.lines_read;
    while (env.host.lines_read < total - total / 10) begin
      if (cycle - start_cycle > 40 * total) begin
        tb_abort("sequential read stream stalled");
        return;
      end
      @(posedge env.vif.clk);
    end
    end_cycle = cycle;
    end_lines = env.host.lines_read;
    env.wait_idle(100000, ok);
    rate = real'(end_lines - start_lines) / real'(end_cycle - start_cycle);
    $display("MEASURED test-top-%s seq_read %0.3f lines per cycle over %0d lines (limit %s)",
             BuildName, rate, end_lines - start_lines, BuildName == "large" ? "0.75" : "none");
    if (BuildName == "large" && rate < 0.75) begin
      tb_error($sformatf("sequential reads at %0.3f lines per cycle, limit 0.75", rate));
    end
    if (measure_latency_too) begin
      lines.delete();
      for (longint unsigned i = 0; i < total; i++) lines.push_back(line_idx_t'(i));
      measure_latency(lines, "saturated", 16);
    end
  endtask

  task top_perf_seq_read();
    seq_read_stream(BuildName == "large" ? 256 : 64, 1'b0);
    env.check_invariants();
  endtask

  task top_read_latency_saturated();
    seq_read_stream(BuildName == "large" ? 64 : 32, 1'b1);
    env.check_invariants();
  endtask

  // Memory read latency of the loaded cases, from the premise or +read_latency=LOW[:HIGH]
  function void read_latency_range(output int unsigned low, output int unsigned high);
    string text;
    low  = ReadRulePremise;
    high = ReadRulePremise + 10;
    if (!$value$plusargs("read_latency=%s", text)) return;
    if ($sscanf(text, "%d:%d", low, high) < 2) high = low;
    if (high < low) begin
      tb_error($sformatf("+read_latency=%s has its high end below its low end", text));
      high = low;
    end
  endfunction

  // Writes the 16 MiB load keeps in flight outside the warm pages, or +spread_in_flight=
  function int unsigned spread_in_flight();
    int unsigned count = Cfg.wr_outstanding / 4;
    void'($value$plusargs("spread_in_flight=%d", count));
    return count;
  endfunction

  function line_idx_t page_line(ref block_idx_t pages[$]);
    return line_idx_t'({pages[env.rng.below(pages.size())], 6'(env.rng.below(64))});
  endfunction

  function bit line_open(line_idx_t line, ref ime_tb_txn txns[$]);
    foreach (txns[i]) if (!txns[i].done && txns[i].run_line[0] == line) return 1'b1;
    return 1'b0;
  endfunction

  function bit id_open(logic [7:0] id);
    if (env.host.ar_current != null && env.host.ar_current.id == id) return 1'b1;
    foreach (env.host.ar_queue[i]) if (env.host.ar_queue[i].id == id) return 1'b1;
    foreach (env.host.reads[i]) if (env.host.reads[i].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function void drop_done(ref ime_tb_txn txns[$]);
    for (int i = txns.size() - 1; i >= 0; i--) if (txns[i].done) txns.delete(i);
  endfunction

  // A measured read counts only on a counter hit. Its counter block was cached at its AR if
  // the block's last read from memory came before the warm-up ended, or before the AR or AW
  // of another request to the page that was answered by then, because that request needed
  // the block filled. An eviction since then would have read the block again before the
  // measured read's data.
  function void take_measured(ref ime_tb_txn measured[$], ref read_rule_t samples[$],
                              ref ime_tb_txn page_requests[block_idx_t][$], ref int unsigned misses,
                              input longint unsigned warm_end, input bit allow_misses);
    for (int i = 0; i < measured.size(); i++) begin
      ime_tb_txn txn = measured[i];
      block_idx_t block;
      longint unsigned fetched = 0;
      read_rule_t sample;
      bit hit;
      if (!txn.done) continue;
      measured.delete(i--);
      if (!read_rule_sample(txn.run_line[0], txn.cycle_addr, txn.rcycle[0], sample)) begin
        tb_error($sformatf("%s: no memory read of its line after its AR", txn.describe()));
        continue;
      end
      block = block_idx_t'(txn.run_line[0] >> 6);
      if (env.mem.counter_read_log.exists(block)) begin
        foreach (env.mem.counter_read_log[block][k]) begin
          if (env.mem.counter_read_log[block][k] <= sample.mem_last) begin
            fetched = env.mem.counter_read_log[block][k];
          end
        end
      end
      hit = fetched < warm_end;
      foreach (page_requests[block][k]) begin
        ime_tb_txn other = page_requests[block][k];
        if (other != txn && other.done && other.cycle_addr > fetched &&
            other.cycle_done <= txn.cycle_addr) begin
          hit = 1'b1;
        end
      end
      if (hit) begin
        samples.push_back(sample);
        continue;
      end
      misses++;
      if (!allow_misses) begin
        tb_error($sformatf("%s: counter block %h was read from memory", txn.describe(), block));
      end
    end
  endfunction

  function int unsigned count_open(ref ime_tb_txn txns[$]);
    int unsigned count = 0;
    foreach (txns[i]) if (!txns[i].done) count++;
    return count;
  endfunction

  // Reads on warm counters, each on its own ID with RREADY high, among writes and reads of
  // the same pages on other IDs, at most six of these requests queued. Memory answers reads
  // within the premise and ten cycles more, and writes in 20 to 60 cycles. With spread set
  // the region is 16 MiB, and a second stream keeps a quarter of the write limit in
  // full-line writes to the other pages, so that counter misses and update chains keep the
  // CMAC work high. More of them in flight clog the write slots with fills and hash less.
  task read_latency_loaded(bit spread);
    localparam int unsigned Measured = 300;
    localparam int unsigned Queued = 6;
    int unsigned spread_limit = spread_in_flight();
    bit ok;
    bit stop = 1'b0;
    string label = spread ? "loaded_16mib" : "loaded";
    block_idx_t blocks[$];
    block_idx_t pages[$];
    bit chosen[block_idx_t];
    line_idx_t warm[$];
    ime_tb_txn measured[$];
    ime_tb_txn others[$];
    ime_tb_txn spread_open[$];
    ime_tb_txn page_requests[block_idx_t][$];
    read_rule_t samples[$];
    int unsigned issued = 0;
    int unsigned misses = 0;
    int unsigned writes = 0;
    int unsigned spread_writes = 0;
    int unsigned read_low;
    int unsigned read_high;
    logic [7:0] next_id = 8'd128;
    longint unsigned warm_end;
    longint unsigned start_cycle;
    longint unsigned meta_reads;

    env.region_log2 = spread ? 24 : 16;
    for (longint unsigned b = 0; b < (64'd1 << (env.region_log2 - 12)); b++) begin
      blocks.push_back(block_idx_t'(b));
    end
    void'(env.build_image(blocks));
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;

    // Memory and host knobs
    quiet_knobs();
    read_latency_range(read_low, read_high);
    env.mem.latency = read_low;
    env.mem.jitter = read_high - read_low;
    env.mem.write_range = 1'b1;
    env.mem.write_latency = 20;
    env.mem.write_jitter = 40;
    env.id_range = 128;

    // Eight warm pages
    while (pages.size() < 8) begin
      block_idx_t page = block_idx_t'(env.rng.below(blocks.size()));
      if (chosen.exists(page)) continue;
      chosen[page] = 1'b1;
      pages.push_back(page);
      warm.push_back(line_idx_t'({page, 6'(env.rng.below(64))}));
    end
    warm_lines(warm, 1'b0);
    warm_end = cycle;

    env.mem.record_reads = 1'b1;
    env.host.record_first_r = 1'b1;
    start_cycle = cycle;
    meta_reads = env.mem.meta_reads;
    perf_label = $sformatf("test-top-%s.read_latency_%s", BuildName, label);
    perf_on = 1'b1;
    fork
      // Measured reads, three other requests with each
      begin
        while (samples.size() < Measured && issued < 2 * Measured) begin
          line_idx_t line;
          ime_tb_txn txn;
          while (count_open(measured) + count_open(others) >= Queued) @(posedge env.vif.clk);
          take_measured(measured, samples, page_requests, misses, warm_end, spread);
          drop_done(others);
          if (samples.size() + measured.size() >= Measured) begin
            @(posedge env.vif.clk);
            continue;
          end
          line = page_line(pages);
          while (line_open(line, measured) || line_open(line, others)) line = page_line(pages);
          if (id_open(next_id)) tb_error($sformatf("a read on ID %0d is still open", next_id));
          txn = env.line_txn(1'b0, line);
          txn.id = next_id;
          next_id = next_id == 8'd255 ? 8'd128 : next_id + 8'd1;
          env.host.read(txn);
          measured.push_back(txn);
          page_requests[block_idx_t'(line>>6)].push_back(txn);
          issued++;

          repeat (3) begin
            bit write = env.rng.chance(50);
            while (count_open(measured) + count_open(others) >= Queued) @(posedge env.vif.clk);
            line = page_line(pages);
            while (line_open(line, measured)) line = page_line(pages);
            txn = env.line_txn(write, line);
            if (write) begin
              writes++;
              env.host.write(txn);
            end else begin
              env.host.read(txn);
            end
            others.push_back(txn);
            page_requests[block_idx_t'(line>>6)].push_back(txn);
          end
        end
        stop = 1'b1;
      end

      // Writes to the rest of the region
      while (spread && !stop) begin
        line_idx_t  line;
        block_idx_t page;
        drop_done(spread_open);
        if (spread_open.size() >= spread_limit) begin
          @(posedge env.vif.clk);
          continue;
        end
        line = line_idx_t'(env.rng.below(64'd1 << (env.region_log2 - 6)));
        page = block_idx_t'(line >> 6);
        if (chosen.exists(page)) continue;
        spread_open.push_back(env.line_txn(1'b1, line));
        env.host.write(spread_open[$]);
        spread_writes++;
      end
    join
    env.wait_idle(200000, ok);
    perf_on = 1'b0;
    if (!ok) return;
    take_measured(measured, samples, page_requests, misses, warm_end, spread);

    $display(
        "MEASURED test-top-%s %s load %0d measured reads of %0d issued (%0d counter misses), %0d writes to the warm pages, %0d to the others, %0d metadata reads, %0d cycles, reads answered in %0d to %0d cycles",
        BuildName, label, samples.size(), issued, misses, writes, spread_writes,
        env.mem.meta_reads - meta_reads, cycle - start_cycle, read_low, read_high);
    if (samples.size() < Measured) begin
      tb_error($sformatf("%0d of %0d measured reads were counter hits", samples.size(), Measured));
    end
    check_read_rule(samples, label, 16, 1'b1);
    env.check_invariants();
  endtask

  // Random full-line writes over a window of a region configured at the build maximum
  task random_write_figure(int unsigned window_log2, bit uniform, int unsigned writes, string label,
                           real limit);
    bit ok;
    block_idx_t blocks[$];
    line_idx_t targets[$];
    line_idx_t warm[$];
    longint unsigned start_cycle;
    longint unsigned start_lines;
    real rate;
    env.region_log2 = RegionLog2Max;
    if (uniform) begin
      for (int unsigned i = 0; i < writes; i++) begin
        line_idx_t line = line_idx_t'(env.rng.below(64'd1 << (RegionLog2Max - 6)));
        targets.push_back(line);
        blocks.push_back(block_idx_t'(line >> 6));
      end
    end else begin
      for (longint unsigned b = 0; b < (64'd1 << (window_log2 - 12)); b++) begin
        blocks.push_back(block_idx_t'(b));
      end
      for (int unsigned i = 0; i < writes; i++) begin
        targets.push_back(line_idx_t'(env.rng.below(64'd1 << (window_log2 - 6))));
      end
      // One read under every level-1 node of the window warms the tree caches
      for (longint unsigned n = 0; n < (64'd1 << (window_log2 - 15)); n++) begin
        warm.push_back(line_idx_t'((n << 9) + env.rng.below(512)));
      end
    end
    void'(env.build_image(blocks));
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;
    quiet_knobs();
    env.id_range = 256;
    warm_lines(warm, 1'b0);

    env.host.lines_written = 0;
    foreach (targets[i]) env.host.write(env.line_txn(1'b1, targets[i]));
    while (env.host.lines_written < writes / 10) @(posedge env.vif.clk);
    start_cycle = cycle;
    start_lines = env.host.lines_written;
    perf_label = $sformatf("test-top-%s.random_write_%s", BuildName, label);
    perf_on = 1'b1;
    while (env.host.lines_written < writes - writes / 10) begin
      if (cycle - start_cycle > 400 * writes) begin
        perf_on = 1'b0;
        tb_abort($sformatf("random writes stalled (%s)", label));
        return;
      end
      @(posedge env.vif.clk);
    end
    perf_on = 1'b0;
    rate = real'(env.host.lines_written - start_lines) / real'(cycle - start_cycle);
    $display(
        "MEASURED test-top-%s random_write_%s %0.4f lines per cycle over %0d writes (limit %s)",
        BuildName, label, rate, env.host.lines_written - start_lines, limit > 0.0 ? $sformatf
        ("%0.2f", limit) : "none");
    if (limit > 0.0 && rate < limit) begin
      tb_miss("write_rate", $sformatf(
              "random writes (%s) at %0.4f lines per cycle, limit %0.2f", label, rate, limit));
    end
    env.wait_idle(400000, ok);
    env.check_invariants();
  endtask

  task top_perf_random_write();
    int unsigned writes = BuildName == "large" ? 4096 : 1024;
    // Largest window whose nodes fit every level's cache: level-1 lines times 32 KiB
    int unsigned window_log2 = $clog2(Cfg.node_lines[0]) + 15;
    void'($value$plusargs("perf_writes=%d", writes));
    random_write_figure(window_log2, 1'b0, writes, $sformatf("%0dMiB", 1 << (window_log2 - 20)),
                        BuildName == "large" ? 0.07 : 0.0);
  endtask

  // The two figures reported beside the write target, each a case of its own so that the
  // three can run side by side
  task top_perf_random_write_other(bit uniform);
    int unsigned writes = BuildName == "large" ? 4096 : 1024;
    void'($value$plusargs("perf_writes=%d", writes));
    if (uniform) random_write_figure(RegionLog2Max, 1'b1, writes / 2, "uniform", 0.0);
    else random_write_figure(24, 1'b0, writes, "16MiB", 0.0);
  endtask

  // Blocks whose level-1 nodes share a cache set with the given node, under the usual
  // set index (node index modulo sets); they spread over counter sets other than its own
  function void l1_set_neighbours(block_idx_t block, int unsigned count, ref block_idx_t out[$]);
    longint unsigned l1_sets = Cfg.node_lines[0] / Cfg.node_ways[0];
    longint unsigned node = 64'(block) >> 3;
    for (int unsigned k = 1; k <= count; k++) begin
      longint unsigned other = node + k * l1_sets;
      int unsigned offset = (int'(block[2:0]) + 1 + int'(k % 7)) % 8;
      out.push_back(block_idx_t'((other << 3) + offset));
    end
  endfunction

  // Evict the level-1 node of a block while its counter block stays cached
  task evict_l1(block_idx_t block, ref block_idx_t neighbours[$]);
    line_idx_t lines[$];
    foreach (neighbours[i]) lines.push_back(line_idx_t'({neighbours[i], 6'(i % 64)}));
    warm_lines(lines, 1'b0);
  endtask

  function void build_blocks(block_idx_t blocks[$]);
    env.region_log2 = RegionLog2Max;
    void'(env.build_image(blocks));
    env.finish_image();
  endfunction

  // An update chain missing level 1, then a read miss under the same level-2 node
  task top_upd_then_veri_same_node();
    bit ok;
    block_idx_t target = 8 * 40 + 3;
    block_idx_t sibling = 8 * 41 + 5;
    block_idx_t neighbours[$];
    block_idx_t blocks[$];
    ime_tb_txn txn;
    l1_set_neighbours(target, 2 * Cfg.node_ways[0], neighbours);
    blocks = neighbours;
    blocks.push_back(target);
    blocks.push_back(sibling);
    build_blocks(blocks);
    env.boot_clean(ok);
    if (!ok) return;
    read_line(line_idx_t'({target, 6'd0}), txn);
    evict_l1(target, neighbours);
    env.host.write(env.line_txn(1'b1, {target, 6'd1}));
    env.host.read(env.line_txn(1'b0, {sibling, 6'd2}));
    env.wait_idle(50000, ok);
    env.check_invariants();
  endtask

  task top_upd_miss_only_l1();
    bit ok;
    block_idx_t target = 8 * 70 + 6;
    block_idx_t neighbours[$];
    block_idx_t blocks[$];
    ime_tb_txn txn;
    l1_set_neighbours(target, 2 * Cfg.node_ways[0], neighbours);
    blocks = neighbours;
    blocks.push_back(target);
    build_blocks(blocks);
    env.boot_clean(ok);
    if (!ok) return;
    read_line(line_idx_t'({target, 6'd0}), txn);
    evict_l1(target, neighbours);
    write_line(line_idx_t'({target, 6'd9}), txn);
    env.check_invariants();
  endtask

  // Writes to one block and one level-1 node while a read stream keeps AES busy
  task top_merge_one_block_aes_loaded();
    bit ok;
    boot_pages(0, 16, ok);
    if (!ok) return;
    env.id_range = 128;
    for (int i = 0; i < 400; i++) begin
      while (env.host.outstanding() >= 96) @(posedge env.vif.clk);
      env.host.read(env.line_txn(1'b0, line_idx_t'(512 + env.rng.below(512))));
      if (i % 2 == 0) begin
        line_idx_t line = env.rng.chance(
            50
        ) ? line_idx_t'(env.rng.below(
            64
        )) : line_idx_t'(env.rng.below(
            512
        ));
        env.host.write(env.line_txn(1'b1, line));
      end
    end
    env.wait_idle(200000, ok);
    env.check_invariants();
  endtask

  // N = 1, writes to two lines of one page, persists reordered, then a refetch
  task top_persist_reorder_n1();
    bit ok;
    block_idx_t blocks[$];
    line_idx_t lines[$];
    env.stop_loss = 1;
    for (int unsigned b = 0; b < 2 * Cfg.ctr_lines + 1; b++) blocks.push_back(block_idx_t'(b));
    build_blocks(blocks);
    env.boot_clean(ok);
    if (!ok) return;
    env.mem.jitter = 80;
    env.id_range   = 64;
    for (int i = 0; i < 40; i++) begin
      env.host.write(env.line_txn(1'b1, line_idx_t'(i % 2 == 0 ? 3 : 17)));
    end
    env.wait_idle(100000, ok);
    for (int unsigned b = 1; b <= 2 * Cfg.ctr_lines; b++) lines.push_back(line_idx_t'(64 * b));
    warm_lines(lines, 1'b0);
    lines.delete();
    lines.push_back(3);
    lines.push_back(17);
    warm_lines(lines, 1'b0);
    env.check_invariants();
  endtask

  // A slow read and then a write of the same line: the read returns the old data
  task top_read_then_write_slow_read();
    bit ok;
    ime_tb_txn read_txn;
    ime_tb_txn write_txn;
    line_t old_plain;
    line_idx_t line = 21;
    boot_pages(0, 2, ok);
    if (!ok) return;
    quiet_knobs();
    old_plain = env.model.current_plain(line);
    env.mem.extra_latency[mem_line_t'(line)] = 400;
    read_txn = env.line_txn(1'b0, line);
    read_txn.id = 1;
    env.host.read(read_txn);
    while (!read_txn.addr_done) @(posedge env.vif.clk);
    write_txn = env.line_txn(1'b1, line);
    write_txn.id = 2;
    env.host.write(write_txn);
    wait_txn(read_txn, 5000, ok);
    wait_txn(write_txn, 5000, ok);
    env.mem.extra_latency.delete();
    if (ok && !ime_tb_model::run_matches(read_txn, 0, old_plain)) begin
      tb_error("the read saw the write that arrived after it");
    end
    env.check_invariants();
  endtask

  // Writes to eight blocks under eight level-1 nodes that no access has fetched since the
  // boot, all under one level-2 node, so their chains fetch at level 1 and merge above it
  task top_merge_fetched_node(bit tamper);
    bit ok;
    block_idx_t blocks[$];
    block_idx_t base = 64 * 30;
    for (int i = 0; i < 8; i++) blocks.push_back(base + block_idx_t'(8 * i + i));
    build_blocks(blocks);
    env.boot_clean(ok);
    if (!ok) return;
    env.id_range = 64;
    quiet_knobs();
    if (tamper) begin
      tamper_node(1, blocks[2]);
      env.model.mode = ExpectEither;
      env.model.skip_limit = 8;
    end
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 8; i++) env.host.write(env.line_txn(1'b1, {blocks[i], 6'(round)}));
    end
    env.wait_idle(100000, ok);
    if (tamper) begin
      logic [31:0] info;
      env.read_reg(RegFaultInfo, info);
      if (info[3:0] != ime_pkg::FaultNode || info[7:4] != 1) begin
        tb_error($sformatf("tampered level-1 node gave FAULT_INFO %h", info));
      end
      expect_state(StateRunning, 1'b1, "after the node fault");
      check_lock_record(1'b0);
      return;
    end
    env.check_invariants();
  endtask

  // Chains on uncached level-1 nodes A, B, A back to back
  task top_merge_aba_release();
    bit ok;
    block_idx_t a = 8 * 100 + 1;
    block_idx_t b = 8 * 101 + 2;
    block_idx_t neighbours_a[$];
    block_idx_t neighbours_b[$];
    block_idx_t blocks[$];
    ime_tb_txn txn;
    l1_set_neighbours(a, 2 * Cfg.node_ways[0], neighbours_a);
    l1_set_neighbours(b, 2 * Cfg.node_ways[0], neighbours_b);
    blocks = neighbours_a;
    foreach (neighbours_b[i]) blocks.push_back(neighbours_b[i]);
    blocks.push_back(a);
    blocks.push_back(b);
    build_blocks(blocks);
    env.boot_clean(ok);
    if (!ok) return;
    read_line(line_idx_t'({a, 6'd0}), txn);
    read_line(line_idx_t'({b, 6'd0}), txn);
    for (int round = 0; round < 3; round++) begin
      evict_l1(a, neighbours_a);
      evict_l1(b, neighbours_b);
      env.host.write(env.line_txn(1'b1, {a, 6'(3 * round)}));
      env.host.write(env.line_txn(1'b1, {b, 6'(3 * round + 1)}));
      env.host.write(env.line_txn(1'b1, {a, 6'(3 * round + 2)}));
      env.wait_idle(50000, ok);
    end
    env.check_invariants();
  endtask

  // A read miss with a trusted end completes while older update chains are still open
  task top_early_counter_fill();
    bit ok;
    int unsigned writes = Cfg.node_ways[0] - 1;
    mem_line_t read_node = node_addr(1, 0);
    block_idx_t blocks[$];
    ime_tb_txn write_txns[$];
    ime_tb_txn read_txn;
    ime_tb_txn txn;
    logic [63:0] root_before;
    logic [63:0] root;
    longint unsigned read_done;
    longint unsigned root_moved = 0;
    for (int i = 0; i <= writes; i++) blocks.push_back(block_idx_t'(i << (3 * (TreeLevels - 2))));
    blocks.push_back(block_idx_t'(1));
    blocks.push_back(block_idx_t'(2));
    build_blocks(blocks);
    env.boot_clean(ok);
    if (!ok) return;
    quiet_knobs();
    read_line(line_idx_t'({block_idx_t'(1), 6'd0}), txn);
    env.read_root(root_before);

    // Only ways - 1 writes, each under a level-1 node of its own, so the read's level-1 node
    // stays cached whatever the set mapping and replacement. Waiting for every B puts each
    // write's increment, and so its update chain, ahead of the read's counter miss.
    env.id_range = 128;
    for (int i = 1; i <= writes; i++) begin
      txn = env.line_txn(1'b1, {blocks[i], 6'(i)});
      env.host.write(txn);
      write_txns.push_back(txn);
    end
    foreach (write_txns[i]) begin
      wait_txn(write_txns[i], 20000, ok);
      if (!ok) return;
    end
    env.read_root(root);
    if (root != root_before) tb_error("the root moved before the read miss was issued");

    // Read miss under the cached level-1 node
    env.mem.access_count.delete();
    env.mem.count_accesses = 1'b1;
    read_txn = env.line_txn(1'b0, {block_idx_t'(2), 6'd4});
    read_txn.id = 200;
    env.host.read(read_txn);
    while (!read_txn.done || root_moved == 0) begin
      env.read_root(root);
      if (root != root_before && root_moved == 0) root_moved = cycle;
      if (cycle - read_txn.cycle_queued > 20000) break;
    end
    env.mem.count_accesses = 1'b0;
    if (env.mem.access_count.exists(read_node)) begin
      tb_error("level-1 node 0 was fetched again, so the read miss did not end at level 1");
    end
    read_done = read_txn.cycle_done;
    tb_info($sformatf(
            "read issued at %0d, done at %0d, root moved at %0d",
            read_txn.cycle_queued,
            read_done,
            root_moved
            ));
    if (!read_txn.done) tb_error("read miss not answered");
    else if (root_moved != 0 && root_moved < read_done) begin
      tb_error("the read miss waited until the older update chains reached the root");
    end
    env.check_invariants();
  endtask

  // A minor overflow with reads and writes to the page in flight
  task top_overflow(bit partial);
    bit ok;
    block_idx_t blocks[$];
    line_idx_t line = 64 * 3 + 9;
    blocks.push_back(2);
    blocks.push_back(3);
    blocks.push_back(4);
    void'(env.build_image(blocks));
    env.image.first_ctr[3].minor[9]  = 7'(MinorMax - 1);
    env.image.first_ctr[3].minor[20] = 7'(MinorMax);
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;
    env.id_range = 32;
    for (int i = 0; i < 6; i++) begin
      env.host.write(env.line_txn(1'b1, line));
      for (int k = 0; k < 6; k++) begin
        line_idx_t other = line_idx_t'(64 * 3 + env.rng.below(64));
        if (env.rng.chance(50)) env.host.read(env.line_txn(1'b0, other));
        else if (partial && env.rng.chance(50))
          env.host.write(env.random_burst(1'b1, other, 1, 1'b1, 1'b1, 1'b0));
        else env.host.write(env.line_txn(1'b1, other));
      end
    end
    env.wait_idle(200000, ok);
    if (env.model.reenc_pages == 0) tb_error("no page was re-encrypted");
    env.check_invariants();
  endtask

  // Writes, memory copied, more writes, an unwarned reset, the copy put back
  task top_unwarned_reset_restore_locks();
    bit ok;
    ime_tb_mem_store copy;
    boot_pages(0, 8, ok);
    if (!ok) return;
    random_traffic(0, 512, 60, 80, 0, 16, ok);
    copy = env.store.copy();
    random_traffic(0, 512, 60, 80, 0, 16, ok);
    env.reset_engine();
    env.store.restore(copy);
    start_expect_open_lock("boot over a restored image");
  endtask

  // A node fault locks without a commit, so the next boot locks on the OPEN record
  task top_lock_node_fault_stays_open();
    bit ok;
    ime_tb_txn txn;
    ime_pkg::root_record_t newest;
    block_idx_t block = 200;
    boot_pages(0, 256, ok);
    if (!ok) return;
    random_traffic(0, 1024, 30, 100, 0, 16, ok);
    tamper_node(1, block);
    env.model.line_expect[{block, 6'd0}] = ime_pkg::AxiSlverr;
    read_line({block, 6'd0}, txn);
    env.expect_fault(ime_pkg::FaultNode, 1, 40'(block >> 3));
    env.wait_cycles(env.idle_cycles + 3000);
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecOpen) begin
      tb_error($sformatf(
               "record after a node fault is %s, expected OPEN", rec_state_name(newest.state)));
    end
    env.reset_engine();
    start_expect_open_lock("boot after a node fault");
  endtask

  // A tag flipped on the bus only: lock, CLOSED commit, reset, recovery passes
  task top_lock_transient_tag_recovers();
    bit ok;
    ime_tb_txn txn;
    ime_pkg::root_record_t newest;
    line_idx_t line = 130;
    env.region_log2 = 16;
    boot_pages(0, 16, ok);
    if (!ok) return;
    random_traffic(0, 1024, 40, 80, 0, 16, ok);
    read_line(line, txn);
    env.mem.flip_tag_once[mem_line_t'(line)] = 1'b1;
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.model.line_expect.delete();
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(line));
    env.wait_cycles(env.idle_cycles + 3000);
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecClosed || newest.root != env.model.fold()) begin
      tb_error($sformatf(
               "record after a data-tag lock: %s, expected CLOSED with root %h",
               ime_tb_nv::describe(
                   newest
               ),
               env.model.fold()
               ));
    end
    env.reset_engine();
    start_expect_running("boot after a transient tag fault", ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // Writes, idle commit, reset, recovery, read back
  task top_reset_quiet_then_boot();
    bit ok;
    env.region_log2 = 16;
    boot_pages(0, 16, ok);
    if (!ok) return;
    random_traffic(0, 1024, 80, 80, 20, 16, ok);
    env.wait_idle_commit(ok);
    if (!ok) return;
    env.reset_engine();
    start_expect_running("boot after a quiet reset", ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // Reset in mid-traffic, lock on OPEN, FORMAT while locked, reset, boot the new region
  task top_reset_midtraffic_then_format();
    bit ok;
    env.region_log2 = 16;
    boot_pages(0, 16, ok);
    if (!ok) return;
    for (int i = 0; i < 40; i++) env.host.write(env.random_burst(1'b1, 0, 1024, 1'b0));
    while (env.mem.data_writes == 0 && !env.host.idle()) @(posedge env.vif.clk);
    env.wait_cycles(env.rng.below(200));
    env.reset_engine();
    start_expect_open_lock("boot after a reset in mid-traffic");
    format_region(1'b1, ok);
    if (!ok) return;
    env.reset_engine();
    start_expect_running("boot of the formatted region", ok);
    if (!ok) return;
    random_traffic(0, 1024, 40, 60, 10, 16, ok);
    env.check_invariants();
  endtask

  // Format from blank slots, write, reset, format again under the same keys
  task top_format_twice_iv_unique();
    bit ok;
    engine_state_e state;
    logic [31:0] status;
    env.region_log2 = 16;
    env.reset_engine();
    env.start_engine(state, status, ok);
    if (!ok) return;
    if (state != StateStopped || !status[StatusNeedFormat]) begin
      tb_error($sformatf("boot on blank slots ended in %s with STATUS %h", state_name(state), status
               ));
      return;
    end
    format_region(1'b0, ok);
    if (!ok) return;
    random_traffic(0, 1024, 60, 80, 10, 16, ok);
    env.wait_idle_commit(ok);
    env.reset_engine();
    env.load_keys(ok);
    if (!ok) return;
    env.wait_status_bit(StatusKeysReady, 1'b1, 4000, ok);
    env.configure();
    format_region(1'b0, ok);
    if (!ok) return;
    random_traffic(0, 1024, 60, 80, 10, 16, ok);
    env.check_invariants();
  endtask

  // Orderly shutdown: metadata written back exactly, CLEAN record, clean boot
  task top_shutdown_clean();
    bit ok;
    logic [31:0] status;
    ime_pkg::root_record_t newest;
    longint unsigned start;
    boot_pages(0, 16, ok);
    if (!ok) return;
    random_traffic(0, 1024, 80, 80, 10, 16, ok);
    env.write_reg(RegCtrl, CtrlShutdown);
    start = cycle;
    while (!env.vif.drain_done && cycle - start < 60000) @(posedge env.vif.clk);
    env.read_reg(RegStatus, status);
    if (!env.vif.drain_done || status[3:0] != StateHalted) begin
      tb_error($sformatf("shutdown did not finish, STATUS %h", status));
      return;
    end
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecClean || newest.root != env.model.fold()) begin
      tb_error(
          $sformatf(
          "record after shutdown: %s, model root %h", ime_tb_nv::describe(newest), env.model.fold()
          ));
    end
    env.model.check_memory_counters(env.store, 1'b1);
    env.model.check_memory_nodes(env.store);
    env.reset_engine();
    start_expect_running("boot after shutdown", ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // An old line, tag and counter block put back between a shutdown and the next boot
  task top_replay_after_reboot();
    bit ok;
    ime_tb_txn txn;
    ime_tb_snapshot old = new();
    line_idx_t line = 300;
    longint unsigned start;
    boot_pages(0, 16, ok);
    if (!ok) return;
    old.take(env.store, mem_line_t'(line));
    old.take(env.store, node_addr(0, 64'(line >> 6)));
    write_line(line, txn);
    env.write_reg(RegCtrl, CtrlShutdown);
    start = cycle;
    while (!env.vif.drain_done && cycle - start < 60000) @(posedge env.vif.clk);
    if (!env.vif.drain_done) begin
      tb_error("shutdown did not finish");
      return;
    end
    env.reset_engine();
    old.restore(env.store);
    start_expect_running("boot after shutdown", ok);
    if (!ok) return;
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultCounter, 0, 40'(line >> 6));
  endtask

  // pf_warn_n in the format sweep: nothing committed, the next boot formats again
  task top_pf_during_format();
    bit ok;
    engine_state_e state;
    logic [31:0] status;
    ime_pkg::root_record_t newest;
    longint unsigned cycles;
    env.region_log2 = 16;
    env.reset_engine();
    env.start_engine(state, status, ok);
    if (!ok) return;
    env.mem.require_quiet = 1'b0;
    env.model.format_active = 1'b1;
    env.model.format_generation = 16'd1;
    env.write_reg(RegCtrl, CtrlFormat);
    env.wait_cycles(300 + env.rng.below(300));
    drain(cycles, ok);
    env.model.format_active = 1'b0;
    if (!ok) return;
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecFormatting) begin
      tb_error($sformatf("record after a drain in format: %s", ime_tb_nv::describe(newest)));
    end
    power_cycle();
    env.start_engine(state, status, ok);
    if (!ok) return;
    if (state != StateStopped || !status[StatusNeedFormat]) begin
      tb_error($sformatf("boot after an interrupted format: %s STATUS %h", state_name(state), status
               ));
      return;
    end
    format_region(1'b0, ok);
    if (!ok) return;
    random_traffic(0, 1024, 30, 60, 10, 16, ok);
    env.check_invariants();
  endtask

  // pf_warn_n in the recovery sweep: nothing committed, the next boot recovers again
  task top_pf_during_recovery();
    bit ok;
    logic [31:0] status;
    ime_pkg::root_record_t record_before;
    ime_pkg::root_record_t record_after;
    longint unsigned cycles;
    longint unsigned start;
    longint unsigned reads;
    env.region_log2 = 16;
    boot_pages(0, 16, ok);
    if (!ok) return;
    random_traffic(0, 1024, 80, 80, 0, 16, ok);
    env.wait_idle_commit(ok);
    env.reset_engine();
    void'(env.nv_store.newest(record_before));
    env.load_keys(ok);
    env.wait_status_bit(StatusKeysReady, 1'b1, 4000, ok);
    env.configure();
    env.mem.require_quiet = 1'b0;
    reads = env.mem.data_reads;
    env.write_reg(RegCtrl, CtrlStart);
    // Cut in once the sweep has read about one counter block's lines
    start = cycle;
    while (env.mem.data_reads < reads + 64 + env.rng.below(
        200
    ) && cycle - start < 100000) begin
      @(posedge env.vif.clk);
    end
    env.read_reg(RegStatus, status);
    if (status[3:0] != StateRecovering) begin
      tb_error($sformatf("expected RECOVERING, STATUS %h", status));
    end
    drain(cycles, ok);
    if (!ok) return;
    void'(env.nv_store.newest(record_after));
    if (record_after != record_before) tb_error("a drain in recovery committed a record");
    power_cycle();
    start_expect_running("boot after an interrupted recovery", ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // pf_warn_n after a data-tag lock: within the bound, CLOSED committed
  task top_pf_while_locked();
    bit ok;
    ime_tb_txn txn;
    ime_pkg::root_record_t newest;
    longint unsigned cycles;
    line_idx_t line = 40;
    env.region_log2 = 16;
    boot_pages(0, 16, ok);
    if (!ok) return;
    random_traffic(0, 1024, 40, 80, 0, 16, ok);
    env.store.flip_data_bit(mem_line_t'(line), 3);
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(line));
    drain(cycles, ok);
    if (!ok) return;
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecClosed || newest.root != env.model.fold()) begin
      tb_error($sformatf(
               "record after a drain while locked: %s, model root %h",
               ime_tb_nv::describe(
                   newest
               ),
               env.model.fold()
               ));
    end
  endtask

  // STOP_LOSS lowered and pf_warn_n at once: the record keeps an N recovery can use
  task top_pf_after_lower_n();
    bit ok;
    ime_pkg::root_record_t newest;
    longint unsigned cycles;
    env.region_log2 = 16;
    env.stop_loss   = 8;
    boot_pages(0, 16, ok);
    if (!ok) return;
    for (int i = 0; i < 120; i++)
      env.host.write(env.line_txn(1'b1, line_idx_t'(env.rng.below(128))));
    env.wait_idle(50000, ok);
    env.write_reg(RegStopLoss, 32'd1);
    drain(cycles, ok);
    if (!ok) return;
    void'(env.nv_store.newest(newest));
    env.model.stop_loss = newest.stop_loss;
    env.model.check_memory_counters(env.store, 1'b0);
    power_cycle();
    start_expect_running("boot after lowering N", ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // Power cut at points through a drain window, with a counter block exactly N-1 behind
  task top_pf_cut_recover();
    int unsigned cuts = 6;
    longint unsigned window = 0;
    void'($value$plusargs("cuts=%d", cuts));
    for (int unsigned cut = 0; cut < cuts; cut++) begin
      bit ok;
      int unsigned updates;
      ime_pkg::root_record_t newest;
      if (cut != 0) env.begin_test(env.rng.next64());
      env.region_log2 = 16;
      env.stop_loss   = 4;
      boot_pages(0, 16, ok);
      if (!ok) return;
      // Block 1 gets three updates after its last persist
      updates = 3 + 4 * int'(env.rng.below(3));
      for (int i = 0; i < updates; i++) begin
        ime_tb_txn txn;
        write_line(line_idx_t'(64 + i), txn);
      end
      for (int i = 0; i < 30; i++) begin
        env.host.write(env.line_txn(1'b1, line_idx_t'(128 + env.rng.below(512))));
      end
      env.wait_cycles(100);

      // The first run measures the window, the others cut inside it and just past it
      if (cut == 0) begin
        drain(window, ok);
        if (!ok) return;
      end else begin
        longint unsigned offset = (window + 4) * cut / (cuts - 1);
        pf_start();
        env.wait_cycles(offset);
        tb_info($sformatf("power cut %0d cycles into a drain of %0d", offset, window));
      end
      power_cycle();
      check_block_lag(1, env.stop_loss - 1);
      void'(env.nv_store.newest(newest));
      ime_tb_cover::hit($sformatf("pf_cut_%s", rec_state_name(newest.state)));
      if (newest.state == ime_pkg::RecClosed) begin
        start_expect_running("boot after the cut", ok);
        if (!ok) return;
        env.check_invariants();
      end else begin
        start_expect_open_lock("boot after a cut before the commit");
      end
    end
  endtask

  // Format and recovery of a 256 KiB region, timed from the command to the CLOSED commit
  task top_sweep_speed();
    bit ok;
    engine_state_e state;
    logic [31:0] status;
    longint unsigned start;
    longint unsigned lines;
    env.region_log2 = 18;
    lines = 64'd1 << (env.region_log2 - 6);
    env.reset_engine();
    env.start_engine(state, status, ok);
    if (!ok) return;
    start = cycle;
    format_region(1'b0, ok);
    if (!ok) return;
    $display("MEASURED top_sweep_speed format_lines_per_cycle %0.3f (%0d lines, %0d cycles)",
             real'(lines) / real'(env.nv_store.history_cycle[$] - start), lines,
             env.nv_store.history_cycle[$] - start);
    random_traffic(0, lines, 40, 80, 0, 16, ok);
    env.wait_idle_commit(ok);
    if (!ok) return;
    env.reset_engine();
    start = cycle;
    start_expect_running("boot of the written region", ok);
    if (!ok) return;
    $display("MEASURED top_sweep_speed recover_lines_per_cycle %0.3f (%0d lines, %0d cycles from reset, key load included)",
             real'(lines) / real'(env.nv_store.history_cycle[$] - start), lines,
             env.nv_store.history_cycle[$] - start);
    env.check_invariants();
  endtask

  // Updates of a block that its stored copy is behind
  function void check_block_lag(block_idx_t block, int unsigned expected);
    line_t value;
    tag_t user;
    ime_pkg::ctr_block_t stored;
    int unsigned lag = 0;
    void'(env.store.read(node_addr(0, 64'(block)), value, user));
    stored = ime_pkg::ctr_block_t'(value);
    for (int off = 0; off < 64; off++) lag += env.model.ctr[block].minor[off] - stored.minor[off];
    if (lag != expected) begin
      tb_error(
          $sformatf(
          "counter block %h in memory is %0d updates behind, expected %0d", block, lag, expected));
      for (int off = 0; off < 12; off++) begin
        tb_info($sformatf(
                "  minor %0d: model %0d memory %0d",
                off,
                env.model.ctr[block].minor[off],
                stored.minor[off]
                ));
      end
    end
  endfunction

  `include "ime_tb_tests_persist.svh"
  `include "ime_tb_tests_drain.svh"
  `include "ime_tb_tests_reset.svh"
  `include "ime_tb_tests_stress.svh"
  `include "ime_tb_tests_limits.svh"
  `include "ime_tb_tests_limit_rules.svh"
  `include "ime_tb_tests_regs.svh"
  `include "ime_tb_tests_drain_edges.svh"
  `include "ime_tb_tests_features.svh"
  `include "ime_tb_tests_records.svh"
  `include "ime_tb_tests_backlog.svh"
  `include "ime_tb_tests_allowance.svh"
  `include "ime_tb_tests_giveup.svh"
endclass
