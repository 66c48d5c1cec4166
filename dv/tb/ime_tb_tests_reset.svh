// Reset cases, included in ime_tb_tests

  function longint unsigned reset_budget(string name);
    case (name)
      "top_reset_ports_first_cycle": return 40_000;
      "top_reset_during_reenc", "top_reset_during_format", "top_reset_during_recovery",
      "top_reset_during_shutdown":
      return 160_000;
      default: return 0;
    endcase
  endfunction

  // Reset falls in mid-traffic with a read offered on the host port, an APB access in its
  // access phase and a key offered, and none of them may be taken in reset. A write, an APB
  // read and a key then start in the first cycle after the synchronized reset ends. AWREADY
  // and ARREADY rise on the next edge, so the held read and the new write are taken one
  // cycle later and answered like any request in STOPPED. The write's W beat waits for its
  // AW, because W beats are taken only for accepted bursts.
  task top_reset_ports_first_cycle();
    bit ok;
    bit taken;
    logic [31:0] status;
    logic [31:0] keys_status;
    ime_tb_txn held_read;
    ime_tb_txn first_write;
    longint unsigned ready_cycle = 0;
    boot_pages(0, 8, ok);
    if (!ok) return;
    for (int i = 0; i < 60; i++) begin
      if (env.rng.chance(60)) env.host.write(env.random_burst(1'b1, 0, 512, env.rng.chance(20)));
      else env.host.read(env.random_burst(1'b0, 0, 512, 1'b0));
    end
    while (env.mem.data_writes == 0 && !env.host.idle()) @(posedge env.vif.clk);
    env.wait_cycles(env.rng.below(200));
    ime_tb_cover::hit("reset_with_traffic", env.host.outstanding() != 0);

    // Reset with a request on every input port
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
    env.host.offer_in_reset = 1'b1;
    held_read = env.line_txn(1'b0, 5);
    env.host.read(held_read);
    env.vif.apb_req = '0;
    env.vif.apb_req.psel = 1'b1;
    env.vif.apb_req.penable = 1'b1;
    env.vif.apb_req.paddr = RegStatus;
    env.vif.key_req.valid = 1'b1;
    env.vif.key_req.sel = ime_pkg::KeyData;
    env.vif.key_req.key = env.data_key;
    env.wait_cycles(8);

    // The APB master and the key source leave reset with the engine, idle
    @(negedge env.vif.clk);
    env.vif.apb_req = '0;
    env.vif.key_req = '0;
    @(posedge env.vif.clk);
    #2;
    env.vif.rst_n = 1'b1;
    env.host.offer_in_reset = 1'b0;

    // First cycle after the synchronized reset ends on the second edge
    repeat (2) @(posedge env.vif.clk);
    #2;
    first_write = env.line_txn(1'b1, 6);
    env.host.write(first_write);
    fork
      env.read_reg(RegStatus, status);
      env.keys.load(ime_pkg::KeyData, env.data_key, 64, taken);
      begin
        @(posedge env.vif.clk);
        @(negedge env.vif.clk);
        #1;
        ready_cycle = cycle;
        if (!(env.vif.host_rsp.aw_ready && env.vif.host_rsp.ar_ready)) begin
          tb_error($sformatf(
                   "host readies AW %0d AR %0d after the first edge out of reset",
                   env.vif.host_rsp.aw_ready,
                   env.vif.host_rsp.ar_ready
                   ));
        end
      end
    join

    wait_txn(held_read, 2000, ok);
    if (!ok) return;
    wait_txn(first_write, 2000, ok);
    if (!ok) return;
    if (held_read.cycle_addr != ready_cycle) begin
      tb_error($sformatf(
               "read held through reset taken %0d cycles after the host readies should rise",
               held_read.cycle_addr - ready_cycle
               ));
    end
    if (first_write.cycle_addr != ready_cycle) begin
      tb_error($sformatf(
               "write offered in the first cycle after reset taken %0d cycles late",
               first_write.cycle_addr - ready_cycle
               ));
    end
    if (status[3:0] != StateStopped || status[StatusLocked] || status[StatusDrainDone]) begin
      tb_error($sformatf("STATUS read in the first cycle after reset is %h", status));
    end
    if (!taken) tb_error("key offered in the first cycle after reset not taken");
    env.wait_status_bit(StatusDataKey, 1'b1, 4000, ok);
    if (!ok) begin
      env.read_reg(RegStatus, keys_status);
      tb_error($sformatf(
               "STATUS %h, DATA_KEY_LOADED still clear 4,000 cycles after the key was taken",
               keys_status
               ));
    end
    env.host.set_stalls(10, 10);
    env.model.mode = ExpectOkay;
    start_expect_open_lock("boot after a reset with every port busy");
  endtask

  // Reset without warning while a page is re-encrypted under traffic. The record is OPEN,
  // so the boot locks, and a format brings the region back
  task top_reset_during_reenc();
    bit ok;
    block_idx_t blocks[$] = '{2, 3, 4};
    block_idx_t hot[$] = '{3};
    env.region_log2 = 16;
    near_limit_pages(blocks, hot, 9);
    env.boot_clean(ok);
    if (!ok) return;
    watch_one_page();
    env.id_range = 32;
    env.host.write(env.line_txn(1'b1, 64 * 3 + 9));
    for (int k = 0; k < 24; k++) begin
      line_idx_t other = line_idx_t'(64 * (2 + env.rng.below(3)) + env.rng.below(64));
      if (env.rng.chance(50)) env.host.read(env.line_txn(1'b0, other));
      else env.host.write(env.line_txn(1'b1, other));
    end
    wait_reenc_lines(1 + env.rng.below(48), 20000, ok);
    if (!ok) return;
    ime_tb_cover::hit("reset_with_traffic", env.host.outstanding() != 0);
    env.reset_engine();
    start_expect_open_lock("boot after a reset during re-encryption");
    format_region(1'b1, ok);
    if (!ok) return;
    env.reset_engine();
    start_expect_running("boot of the region formatted after the lock", ok);
    if (!ok) return;
    random_traffic(0, 1024, 40, 60, 10, 16, ok);
    env.check_invariants();
  endtask

  // Reset without warning in the format sweep. The FORMATTING record stays, the next boot
  // needs a format, and the next format takes the following generation
  task top_reset_during_format();
    bit ok;
    engine_state_e state;
    logic [31:0] status;
    ime_pkg::root_record_t newest;
    env.region_log2 = 16;
    env.reset_engine();
    env.start_engine(state, status, ok);
    if (!ok) return;
    env.mem.require_quiet = 1'b0;
    env.model.format_active = 1'b1;
    env.model.format_generation = 16'd1;
    env.write_reg(RegCtrl, CtrlFormat);
    env.wait_cycles(300 + env.rng.below(600));
    env.read_reg(RegStatus, status);
    if (status[3:0] != StateFormatting) begin
      tb_error($sformatf("expected FORMATTING before the reset, STATUS %h", status));
    end
    ime_tb_cover::hit("reset_with_traffic", !env.mem.idle());
    env.reset_engine();
    env.model.format_active = 1'b0;
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecFormatting) begin
      tb_error($sformatf("record after a reset in format: %s", ime_tb_nv::describe(newest)));
    end
    env.start_engine(state, status, ok);
    if (!ok) return;
    if (state != StateStopped || !status[StatusNeedFormat]) begin
      tb_error($sformatf("boot after a reset in format: %s STATUS %h", state_name(state), status));
      return;
    end
    format_region(1'b0, ok);
    if (!ok) return;
    random_traffic(0, 1024, 30, 60, 10, 16, ok);
    env.check_invariants();
  endtask

  // Reset without warning in the recovery sweep. Nothing is committed, and the next boot
  // recovers from the same record
  task top_reset_during_recovery();
    bit ok;
    logic [31:0] status;
    ime_pkg::root_record_t record_before;
    ime_pkg::root_record_t record_after;
    longint unsigned start;
    longint unsigned reads;
    env.region_log2 = 16;
    boot_pages(0, 16, ok);
    if (!ok) return;
    random_traffic(0, 1024, 80, 80, 0, 16, ok);
    env.wait_idle_commit(ok);
    if (!ok) return;
    env.reset_engine();
    void'(env.nv_store.newest(record_before));
    env.load_keys(ok);
    if (!ok) return;
    env.wait_status_bit(StatusKeysReady, 1'b1, 4000, ok);
    env.configure();
    env.mem.require_quiet = 1'b0;
    reads = env.mem.data_reads;
    env.write_reg(RegCtrl, CtrlStart);
    start = cycle;
    while (env.mem.data_reads < reads + 64 + env.rng.below(
        400
    ) && cycle - start < 100000) begin
      @(posedge env.vif.clk);
    end
    env.read_reg(RegStatus, status);
    if (status[3:0] != StateRecovering) begin
      tb_error($sformatf("expected RECOVERING before the reset, STATUS %h", status));
    end
    ime_tb_cover::hit("reset_with_traffic", !env.mem.idle());
    env.reset_engine();
    void'(env.nv_store.newest(record_after));
    if (record_after != record_before) tb_error("a reset in recovery left a new record");
    start_expect_running("boot after a reset in recovery", ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // Reset without warning while a shutdown writes back. The newest record is still the
  // CLOSED one of the idle commit before the shutdown, so the boot recovers
  task top_reset_during_shutdown();
    bit ok;
    longint unsigned start;
    longint unsigned meta_before;
    int unsigned commits;
    logic [31:0] status;
    ime_pkg::root_record_t newest;
    env.region_log2 = 16;
    env.stop_loss = 8;
    boot_pages(0, 16, ok);
    if (!ok) return;
    env.id_range = 32;
    random_traffic(0, 1024, 120, 90, 10, 16, ok);
    if (!ok) return;
    env.wait_idle_commit(ok);
    if (!ok) return;

    commits = env.nv_store.history.size();
    meta_before = env.mem.meta_writes;
    env.write_reg(RegCtrl, CtrlShutdown);
    start = cycle;
    while (env.mem.meta_writes < meta_before + 1 + env.rng.below(
        4
    ) && !env.vif.drain_done && cycle - start < 50_000) begin
      @(posedge env.vif.clk);
    end
    env.read_reg(RegStatus, status);
    if (status[3:0] != StateShuttingDown) begin
      tb_abort($sformatf("shutdown not in progress before the reset, STATUS %h, %0d write-backs",
                         status, env.mem.meta_writes - meta_before));
      return;
    end
    ime_tb_cover::hit("reset_with_traffic", !env.mem.idle());
    env.reset_engine();
    for (int i = commits; i < env.nv_store.history.size(); i++) begin
      tb_error($sformatf("record committed during the shutdown before the reset: %s",
                         ime_tb_nv::describe(env.nv_store.history[i])));
    end
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecClosed || newest.root != env.model.fold()) begin
      tb_error($sformatf("record after a reset in shutdown: %s, model root %h",
                         ime_tb_nv::describe(newest), env.model.fold()));
    end
    start_expect_running("boot after a reset in shutdown", ok);
    if (!ok) return;
    env.check_invariants();
  endtask
