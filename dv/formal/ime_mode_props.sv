// Drain and shutdown properties of ime_mode, seen at its ports, bound into the top-level
// bench and proved by fv_drain_bound

// The drain's own share of the bound starts once the drain has nothing left to wait for: no
// write holds a counter without its memory B, quiet_i reports every chain ended, and the host
// has taken every B. From there ime_mode may spend the commit and two cycles. CommitWait is
// the longest the record commit may take, which the proof assumes of ime_root.
module ime_mode_props
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter int unsigned CommitWait = 64,
    localparam int unsigned LiveWidth = $clog2(Cfg.wr_outstanding + 1) + 1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       pf_warn_ni,
    input logic       write_ctr_i,
    input logic       write_done_i,
    input logic       quiet_i,
    input logic       host_writes_open_i,
    input logic       lock_i,
    input logic       meta_fail_i,
    input logic       commit_valid_o,
    input rec_state_e commit_state_o,
    input logic       commit_ready_i,
    input logic [3:0] state_o,
    input logic       drain_done_o
);

  localparam logic [3:0] ModeRunning = 4'd4;
  localparam logic [3:0] ModeDraining = 4'd5;
  localparam logic [3:0] ModeShutdown = 4'd6;
  localparam logic [3:0] ModeHalted = 4'd7;
  localparam int unsigned WaitWidth = $clog2(CommitWait + 4) + 1;

  // Writes that hold a counter and have no memory B yet
  logic [LiveWidth-1:0] live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live <= '0;
    end else begin
      live <= live + LiveWidth'(write_ctr_i) - LiveWidth'(write_done_i);
    end
  end

  logic draining;
  logic settled;

  assign draining = (state_o == ModeDraining);
  assign settled = (live == '0) && quiet_i && !host_writes_open_i;

  // Cycles of the drain since it settled
  logic [WaitWidth-1:0] wait_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles <= '0;
    end else if (draining && settled && wait_cycles != '1) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  logic halted_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_seen <= 1'b0;
    end else if (drain_done_o) begin
      halted_seen <= 1'b1;
    end
  end

  // Environment of the drain: no write takes a counter once the drain has settled, and the
  // record commit answers within CommitWait. Chains may come alive again, and ime_root is
  // busy during the commit, but cycles that are not settled do not count.
  logic [WaitWidth-1:0] commit_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_cycles <= '0;
    end else if (commit_valid_o && !commit_ready_i) begin
      commit_cycles <= commit_cycles + 1'b1;
    end else begin
      commit_cycles <= '0;
    end
  end

  logic settled_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_last <= 1'b0;
    end else begin
      settled_last <= draining && settled;
    end
  end

  // A lock or a metadata failure seen in a shutdown before any record was asked for. The
  // shutdown then asks for no CLEAN record, and after a metadata failure for none at all.
  logic shutdown_locked;
  logic shutdown_meta_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shutdown_locked      <= 1'b0;
      shutdown_meta_failed <= 1'b0;
    end else if (state_o == ModeShutdown && !commit_valid_o) begin
      if (lock_i || meta_fail_i) shutdown_locked <= 1'b1;
      if (meta_fail_i) shutdown_meta_failed <= 1'b1;
    end
  end

  // A metadata failure or a given-up page seen in RUNNING or in a drain before its record
  // was asked for. The drain then asks for no record.
  logic drain_meta_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_meta_failed <= 1'b0;
    end else if ((state_o == ModeRunning || draining) && !commit_valid_o && meta_fail_i) begin
      drain_meta_failed <= 1'b1;
    end
  end

  logic clean_ok;
  logic record_ok;
  logic drain_record_ok;

  assign clean_ok  = !(shutdown_locked && commit_valid_o && commit_state_o == RecClean);
  assign record_ok = !(shutdown_meta_failed && commit_valid_o);
  assign drain_record_ok = !(drain_meta_failed && draining && commit_valid_o);

  logic counter_ok;
  logic commit_answered;

  assign counter_ok = !(settled_last && draining && write_ctr_i);
  assign commit_answered = !commit_valid_o || commit_ready_i ||
                           32'(commit_cycles) < CommitWait - 1;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (commit_answered);
      assume (counter_ok);
      assume (!(write_done_i && !write_ctr_i && live == '0));
    end
  end

  always_comb begin
    if (rst_ni) begin
      drain_bound : assert (32'(wait_cycles) <= CommitWait + 2);
      drain_done_latched : assert (!halted_seen || (drain_done_o && state_o == ModeHalted));
    end
  end

  // A warning in RUNNING or SHUTTING_DOWN starts the drain in the next cycle
  logic warned_running;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warned_running <= 1'b0;
    end else begin
      warned_running <= !pf_warn_ni && (state_o == ModeRunning || state_o == ModeShutdown);
    end
  end

  always_comb begin
    if (rst_ni) begin
      drain_starts : assert (!warned_running || draining);
      drain_reached : cover (settled_last && drain_done_o);
    end
  end

  // The top latches both flags until reset
  logic lock_seen;
  logic meta_fail_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_seen      <= 1'b0;
      meta_fail_seen <= 1'b0;
    end else begin
      if (lock_i) lock_seen <= 1'b1;
      if (meta_fail_i) meta_fail_seen <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!lock_seen || lock_i);
      assume (!meta_fail_seen || meta_fail_i);
      shutdown_no_clean_after_lock : assert (clean_ok);
      shutdown_no_record_after_meta_failure : assert (record_ok);
      shutdown_meta_failure_halts : cover (shutdown_meta_failed && drain_done_o);
      drain_no_record_after_meta_failure : assert (drain_record_ok);
      drain_meta_failure_halts : cover (drain_meta_failed && settled_last && drain_done_o);
      shutdown_lock_closes : cover (shutdown_locked && !shutdown_meta_failed && drain_done_o &&
                                    !draining);
    end
  end
`else
  no_counter_after_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counter_ok)
  else $error("ime_mode_props a write took a counter after the drain settled");

  drain_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pf_warn_ni && (state_o == ModeRunning || state_o == ModeShutdown) |=>
                   draining)
  else $error("ime_mode_props drain did not start after the warning");

  drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_cycles) <= CommitWait + 2)
  else $error("ime_mode_props drain still running %0d cycles after it settled", wait_cycles);

  commit_answered_in_time :
  assume property (@(posedge clk_i) disable iff (!rst_ni) commit_answered)
  else $error("ime_mode_props record commit not answered within %0d cycles", CommitWait);

  drain_done_latched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   halted_seen |-> drain_done_o && state_o == ModeHalted)
  else $error("ime_mode_props drain_done or HALTED dropped before reset");

  shutdown_no_clean_after_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clean_ok)
  else $error("ime_mode_props CLEAN record asked for after a lock in the shutdown");

  shutdown_no_record_after_meta_failure :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_ok)
  else $error("ime_mode_props record asked for after a metadata failure in the shutdown");

  drain_no_record_after_meta_failure :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_record_ok)
  else $error("ime_mode_props record asked for after a metadata failure or a give-up in a drain");
`endif

endmodule
