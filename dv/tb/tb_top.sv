// Top-level testbench of Esbjerg-IME

module tb_top;
  import ime_tb_base_pkg::*;
  import ime_tb_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  ime_tb_if tb_if (.clk(clk));

  // Power-on reset falls just after time 0, so every flop sees an asserted reset before the
  // first clock edge, whatever random value the simulator gave it at start
  initial begin
    tb_if.rst_n = 1'b1;
    #1ps tb_if.rst_n = 1'b0;
  end

`ifdef IME_TB_SMALL
  `define IME_TB_DUT ime_top_small
`else
  `define IME_TB_DUT ime_top_large
`endif

  `IME_TB_DUT u_dut (
      .clk_i       (clk),
      .rst_ni      (tb_if.rst_n),
      .host_req_i  (tb_if.host_req),
      .host_rsp_o  (tb_if.host_rsp),
      .mem_req_o   (tb_if.mem_req),
      .mem_rsp_i   (tb_if.mem_rsp),
      .apb_req_i   (tb_if.apb_req),
      .apb_rsp_o   (tb_if.apb_rsp),
      .key_req_i   (tb_if.key_req),
      .key_ready_o (tb_if.key_ready),
      .nv_req_o    (tb_if.nv_req),
      .nv_rsp_i    (tb_if.nv_rsp),
      .pf_warn_ni  (tb_if.pf_warn_n),
      .drain_done_o(tb_if.drain_done),
      .irq_o       (tb_if.irq)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // The monitor probes signals inside the RTL, which a netlist does not have
`ifndef IME_TB_GATE
  ime_tb_perf u_perf ();
`endif

  ime_tb_env   env;
  ime_tb_tests tests;
  int unsigned passed;
  int unsigned failed;

  initial begin
    env   = new(tb_if);
    tests = new(env);
    ime_tb_env::declare_cover_points();
    env.start_agents();
  end

  // Run the named tests one after the other, each from reset with fresh models
  initial begin
    string list[$];
    string selected;
    string misses;
    string entries[$];
    logic [63:0] seed;

    seed   = 64'h1e5b_3e60;
    passed = 0;
    failed = 0;
    if ($test$plusargs("verbose")) verbose = 1'b1;
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("test=%s", selected) && selected != "all") begin
      split_list(selected, list);
    end else begin
      ime_tb_tests::names(list);
    end
    // An empty selection would pass with nothing run
    if (list.size() == 0) $fatal(1, "no test selected");
    if ($value$plusargs("misses=%s", misses)) split_list(misses, entries);
    foreach (entries[i]) listed_misses[entries[i]] = 1'b1;
    #1;

    foreach (list[i]) begin
      bit known;
      int unsigned missed;
      longint unsigned start;
      longint unsigned limit;
      current_test = list[i];
      test_errors = 0;
      test_abort = 1'b0;
      start = cycle;
      limit = tests.budget(list[i]);
      env.begin_test(seed ^ name_hash(list[i]));
      tb_info($sformatf("start on the %s build, budget %0d cycles", BuildName, limit));
      fork
        tests.run(list[i], known);
        begin
          while (!test_abort && cycle - start < limit) @(posedge clk);
          known = 1'b1;
          if (!test_abort) begin
            tb_error($sformatf("test did not finish within its budget of %0d cycles", limit));
          end
        end
      join_any
      disable fork;
      if (!known) tb_error("no such test");
      missed = tb_check_misses();
      tests.report_measured(list[i]);
      tb_info($sformatf(
              "%0d line writes and %0d re-encrypted lines matched, %0d read runs checked, %0d commits",
              env.model.writes_matched,
              env.model.reenc_lines,
              env.model.runs_checked,
              env.nv.writes
              ));
      if (test_errors == 0) begin
        string note;
        note = "";
        if (missed == 1) note = ", 1 known miss";
        if (missed > 1) note = $sformatf(", %0d known misses", missed);
        passed++;
        $display("PASS %s (%0d cycles%s)", list[i], cycle - start, note);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors, %0d cycles)", list[i], test_errors, cycle - start);
      end
      env.reset_engine();
    end

    current_test = "";
    ime_tb_cover::report();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d of %0d tests failed", failed, passed + failed);
    $finish;
  end

  // Cycle watchdog over the whole run
  initial begin
    longint unsigned limit;
    limit = 50_000_000;
    void'($value$plusargs("watchdog=%d", limit));
    while (cycle < limit) @(posedge clk);
    $display("FAIL %s (cycle watchdog)", current_test);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "cycle watchdog expired after %0d cycles", limit);
  end

  // A test's seed depends on its name. The models still draw in every cycle between tests,
  // so a test repeats its run only in a process of its own, as run_top.sh runs each one
  function automatic logic [63:0] name_hash(string name);
    logic [63:0] hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) hash = (hash ^ 64'(name[i])) * 64'h0000_0100_0000_01b3;
    return hash;
  endfunction

  function automatic void split_list(string text, ref string list[$]);
    string item = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == ",") begin
        if (item != "") list.push_back(item);
        item = "";
      end else begin
        item = {item, string'(text[i])};
      end
    end
    if (item != "") list.push_back(item);
  endfunction
endmodule
