// Engine mode: start, boot outcome, run, drain and orderly shutdown

// The mode follows the register commands and the boot outcome from ime_root. A drain stops
// the host port, waits until every write that has its counter is in memory, every chain
// has ended and every accepted write burst has had its B taken, and then asks ime_root for a
// CLOSED record, unless a metadata check failed.
// Shutdown lets every chain end, flushes the caches and asks for a CLEAN one. A lock ends a
// shutdown as it ends a drain: the write-backs stop, and the CLOSED record is asked for unless
// a metadata check failed. Format commits a FORMATTING record, runs the sweep and commits
// CLOSED, and recovery runs the sweep and commits CLOSED. A power-fail warning during either
// halts the sweep and commits nothing. The top also raises meta_fail_i for a page that
// re-encryption gave up, which bars the drain's and the shutdown's records in the same way.
module ime_mode
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    localparam int unsigned LiveWidth = $clog2(Cfg.wr_outstanding + 1) + 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Register commands as ime_csr allowed them
    input  logic                             start_i,
    input  logic                             format_i,
    input  logic                             shutdown_i,
    output logic                             cmd_refused_o,
    // Boot outcome from ime_root
    output logic                             boot_start_o,
    input  logic                             boot_done_i,
    input  logic                             boot_need_format_i,
    input  logic                             boot_config_err_i,
    input  logic                             boot_run_i,
    input  logic                             boot_recover_i,
    input  logic       [GenerationWidth-1:0] generation_i,
    output logic                             read_slots_o,
    input  logic                             slots_read_i,
    // Format and recovery sweep
    output logic                             sweep_start_o,
    output logic                             sweep_format_o,
    output logic                             sweep_halt_o,
    input  logic                             sweep_done_i,
    input  logic                             sweep_ok_i,
    input  logic                             sweep_busy_i,
    input  logic                             mem_writes_idle_i,
    output logic                             root_load_o,
    // Live work
    input  logic                             lock_i,
    input  logic                             meta_fail_i,
    input  logic                             pf_warn_ni,
    input  logic                             write_ctr_i,
    input  logic                             write_done_i,
    output logic                             writes_live_o,
    input  logic                             quiet_i,
    input  logic                             host_writes_open_i,
    // Commit and flush requests
    output logic                             flush_o,
    input  logic                             ctr_flush_done_i,
    input  logic                             ctr_meta_idle_i,
    input  logic                             level_flush_busy_i,
    output logic                             commit_valid_o,
    output rec_state_e                       commit_state_o,
    input  logic                             commit_ready_i,
    // Status
    output logic       [                3:0] state_o,
    output logic                             running_o,
    output logic                             accept_o,
    output logic                             need_format_o,
    output logic                             config_err_o,
    output logic                             drain_done_o
);

  typedef enum logic [3:0] {
    ModeStopped    = 4'd0,
    ModeBooting    = 4'd1,
    ModeFormatting = 4'd2,
    ModeRecovering = 4'd3,
    ModeRunning    = 4'd4,
    ModeDraining   = 4'd5,
    ModeShutdown   = 4'd6,
    ModeHalted     = 4'd7
  } mode_e;

  typedef enum logic [2:0] {
    StepWait   = 3'd0,
    StepFlush  = 3'd1,
    StepCommit = 3'd2,
    StepSweep  = 3'd3,
    StepClose  = 3'd4,
    StepHalt   = 3'd5,
    StepRead   = 3'd6
  } step_e;

  mode_e                 mode_q;
  step_e                 step_q;
  logic                  need_format_q;
  logic                  config_err_q;
  logic                  drain_done_q;
  logic                  refused_q;
  logic  [LiveWidth-1:0] live_writes_q;
  logic                  writes_settled;
  logic                  writes_landed;
  logic                  write_backs_stopped;
  logic                  host_done;
  logic                  pf_warn;
  logic                  flush_sent_q;
  logic                  flush_seen_q;
  logic                  ctr_flushed_q;
  logic                  flushed;
  logic                  sweep_start_q;
  logic                  format_locked_q;
  logic                  pf_seen_q;
  logic                  sweep_halt_q;
  logic                  format_allowed;

  assign pf_warn = !pf_warn_ni;

  // Both caches take one flush pulse, the counter cache answers with a done pulse and the
  // levels hold busy from the cycle after the pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_sent_q  <= 1'b0;
      flush_seen_q  <= 1'b0;
      ctr_flushed_q <= 1'b0;
    end else if (mode_q != ModeShutdown) begin
      flush_sent_q  <= 1'b0;
      flush_seen_q  <= 1'b0;
      ctr_flushed_q <= 1'b0;
    end else begin
      if (flush_o) flush_sent_q <= 1'b1;
      flush_seen_q <= flush_sent_q;
      if (ctr_flush_done_i && flush_sent_q) ctr_flushed_q <= 1'b1;
    end
  end

  // A format while the generation is at its end would repeat IVs
  assign format_allowed = (generation_i != '1);

  assign flushed = flush_seen_q && ctr_flushed_q && !level_flush_busy_i;
  assign writes_settled = (live_writes_q == '0) && quiet_i;

  // After a lock the write-backs stop. A failed metadata check may leave chains that never
  // end, so the shutdown then waits only for the writes already made.
  assign write_backs_stopped = ctr_meta_idle_i && !level_flush_busy_i;
  assign writes_landed = (live_writes_q == '0) && mem_writes_idle_i && write_backs_stopped;

  // Every write burst the host port accepted has had its B taken. A write line still in
  // the host slave is outside live_writes_q and quiet_i, and it would reach the counter
  // cache after HALTED and wait there for good.
  assign host_done = !host_writes_open_i;

  // Writes that hold a counter and have not reached memory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_writes_q <= '0;
    end else begin
      live_writes_q <= live_writes_q + LiveWidth'(write_ctr_i) - LiveWidth'(write_done_i);
    end
  end

  // Mode and step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q          <= ModeStopped;
      step_q          <= StepWait;
      need_format_q   <= 1'b0;
      config_err_q    <= 1'b0;
      drain_done_q    <= 1'b0;
      refused_q       <= 1'b0;
      sweep_start_q   <= 1'b0;
      format_locked_q <= 1'b0;
      pf_seen_q       <= 1'b0;
    end else begin
      refused_q     <= 1'b0;
      config_err_q  <= 1'b0;
      sweep_start_q <= 1'b0;
      unique case (mode_q)
        ModeStopped: begin
          if (pf_warn) begin
            if (host_done) begin
              mode_q       <= ModeHalted;
              drain_done_q <= 1'b1;
            end
          end else if (start_i) begin
            mode_q        <= ModeBooting;
            need_format_q <= 1'b0;
          end else if (format_i && format_allowed) begin
            // The generation is known only once the slots are read, so a format right after
            // reset reads them first and checks the generation again
            mode_q          <= ModeFormatting;
            step_q          <= slots_read_i ? StepWait : StepRead;
            format_locked_q <= lock_i;
            pf_seen_q       <= 1'b0;
          end else if (start_i || format_i || shutdown_i) begin
            refused_q <= 1'b1;
          end
        end
        ModeBooting: begin
          if (boot_done_i) begin
            if (boot_run_i) begin
              mode_q <= ModeRunning;
            end else if (boot_recover_i) begin
              mode_q        <= ModeRecovering;
              step_q        <= StepSweep;
              sweep_start_q <= 1'b1;
              pf_seen_q     <= 1'b0;
            end else begin
              mode_q        <= ModeStopped;
              need_format_q <= boot_need_format_i;
              config_err_q  <= boot_config_err_i;
            end
          end
        end
        ModeRunning: begin
          if (pf_warn) begin
            mode_q <= ModeDraining;
            step_q <= StepWait;
          end else if (shutdown_i && !lock_i) begin
            mode_q <= ModeShutdown;
            step_q <= StepWait;
          end else if (format_i && lock_i && format_allowed) begin
            mode_q          <= ModeFormatting;
            step_q          <= StepWait;
            format_locked_q <= 1'b1;
            pf_seen_q       <= 1'b0;
          end else if (start_i || format_i || shutdown_i) begin
            refused_q <= 1'b1;
          end
        end
        ModeDraining: begin
          unique case (step_q)
            StepWait: begin
              // A failed check stops every release, so a chain behind a full speculative
              // buffer never ends. The drain then waits only for the writes holding a counter
              // and for the memory writes already issued.
              if (meta_fail_i) begin
                if ((live_writes_q == '0) && mem_writes_idle_i && host_done) begin
                  mode_q       <= ModeHalted;
                  drain_done_q <= 1'b1;
                end
              end else if (writes_settled && host_done) begin
                step_q <= StepCommit;
              end
            end
            StepCommit: begin
              if (commit_ready_i) begin
                mode_q       <= ModeHalted;
                drain_done_q <= 1'b1;
              end
            end
            default: step_q <= StepWait;
          endcase
        end
        ModeShutdown: begin
          if (pf_warn) begin
            mode_q <= ModeDraining;
            step_q <= StepWait;
          end else begin
            unique case (step_q)
              StepWait, StepFlush: begin
                if (meta_fail_i) begin
                  if (writes_landed && host_done) begin
                    mode_q       <= ModeHalted;
                    drain_done_q <= 1'b1;
                  end
                end else if (lock_i) begin
                  if (writes_settled && write_backs_stopped && host_done) step_q <= StepClose;
                end else if (step_q == StepWait) begin
                  if (writes_settled && host_done) step_q <= StepFlush;
                end else if (writes_settled && flushed) begin
                  step_q <= StepCommit;
                end
              end
              // A record already asked for is completed
              StepCommit, StepClose: begin
                if (commit_ready_i) begin
                  mode_q       <= ModeHalted;
                  drain_done_q <= 1'b1;
                end
              end
              default: step_q <= StepWait;
            endcase
          end
        end
        ModeRecovering, ModeFormatting: begin
          if (start_i || format_i || shutdown_i) refused_q <= 1'b1;
          if (pf_warn) pf_seen_q <= 1'b1;
          unique case (step_q)
            StepRead: begin
              if (pf_warn) begin
                step_q <= StepHalt;
              end else if (slots_read_i && format_allowed) begin
                step_q <= StepWait;
              end else if (slots_read_i) begin
                mode_q    <= ModeStopped;
                step_q    <= StepWait;
                refused_q <= 1'b1;
              end
            end
            StepWait: begin
              if (pf_warn) begin
                step_q <= StepHalt;
              end else if (writes_settled) begin
                step_q <= StepCommit;
              end
            end
            StepCommit: begin
              if (commit_ready_i) begin
                if (pf_warn || pf_seen_q) begin
                  step_q <= StepHalt;
                end else begin
                  step_q        <= StepSweep;
                  sweep_start_q <= 1'b1;
                end
              end
            end
            StepSweep: begin
              if (pf_warn || pf_seen_q) begin
                step_q <= StepHalt;
              end else if (sweep_done_i) begin
                if (sweep_ok_i) begin
                  step_q <= StepClose;
                end else begin
                  mode_q <= ModeStopped;
                  step_q <= StepWait;
                end
              end
            end
            StepClose: begin
              if (commit_ready_i) begin
                if (pf_warn || pf_seen_q) begin
                  step_q <= StepHalt;
                end else if (mode_q == ModeRecovering || !format_locked_q) begin
                  mode_q        <= ModeRunning;
                  need_format_q <= 1'b0;
                  step_q        <= StepWait;
                end else begin
                  mode_q        <= ModeStopped;
                  need_format_q <= 1'b0;
                  step_q        <= StepWait;
                end
              end
            end
            StepHalt: begin
              if (!sweep_busy_i && !sweep_start_q && mem_writes_idle_i && host_done) begin
                mode_q       <= ModeHalted;
                drain_done_q <= 1'b1;
                step_q       <= StepWait;
              end
            end
            default: step_q <= StepWait;
          endcase
        end
        ModeHalted: begin
          if (start_i || format_i || shutdown_i) refused_q <= 1'b1;
        end
        default: mode_q <= ModeStopped;
      endcase
    end
  end

  assign boot_start_o = (mode_q == ModeStopped) && start_i;
  assign read_slots_o = (mode_q == ModeFormatting) && (step_q == StepRead);
  assign flush_o = (mode_q == ModeShutdown) && (step_q == StepFlush) && !flush_sent_q &&
                   !lock_i && !meta_fail_i;
  assign commit_valid_o = ((mode_q == ModeDraining || mode_q == ModeShutdown ||
                            mode_q == ModeFormatting) && (step_q == StepCommit)) ||
                          ((mode_q == ModeFormatting || mode_q == ModeRecovering ||
                            mode_q == ModeShutdown) && (step_q == StepClose));
  assign commit_state_o = (mode_q == ModeShutdown && step_q == StepCommit) ? RecClean :
                          (mode_q == ModeFormatting && step_q == StepCommit) ? RecFormatting :
                          RecClosed;

  // The sweep halts a cycle after the warning, so that pf_warn_ni reaches no request port of
  // the sweep. The halt still comes before StepHalt looks at the sweep's busy flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_halt_q <= 1'b0;
    end else begin
      sweep_halt_q <= (mode_q inside {ModeFormatting, ModeRecovering}) &&
                      (pf_warn || pf_seen_q || step_q == StepHalt);
    end
  end

  // The sweep's root goes into the root register before the CLOSED commit
  assign sweep_start_o = sweep_start_q;
  assign sweep_format_o = (mode_q == ModeFormatting);
  assign sweep_halt_o = sweep_halt_q;
  assign root_load_o = (mode_q inside {ModeFormatting, ModeRecovering}) &&
                       (step_q == StepSweep) && sweep_done_i && sweep_ok_i && !pf_warn &&
                       !pf_seen_q;

  assign state_o = mode_q;
  assign running_o = (mode_q == ModeRunning);
  assign accept_o = pf_warn_ni && !(mode_q inside {ModeDraining, ModeShutdown, ModeHalted});
  assign need_format_o = need_format_q;
  assign config_err_o = config_err_q;
  assign drain_done_o = drain_done_q;
  assign writes_live_o = (live_writes_q != '0);
  assign cmd_refused_o = refused_q;

`ifndef SYNTHESIS
  live_writes_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_done_i && !write_ctr_i |-> live_writes_q != '0)
  else $error("ime_mode write completion without a live write");

  commit_only_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_valid_o |-> (mode_q inside {ModeDraining, ModeShutdown, ModeFormatting,
                                                      ModeRecovering}))
  else $error("ime_mode commit request outside drain, shutdown, format or recovery");

  format_generation_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $rose(commit_valid_o && commit_state_o == RecFormatting) |-> slots_read_i &&
                   format_allowed)
  else $error("ime_mode format commit at the last generation or before the slots were read");

  clean_only_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $rose(commit_valid_o && commit_state_o == RecClean) |->
                   $past(!lock_i && !meta_fail_i))
  else $error("ime_mode asked for a CLEAN record after a lock");

  sweep_start_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_start_o |-> (mode_q inside {ModeFormatting, ModeRecovering}))
  else $error("ime_mode sweep started outside format or recovery");

  halt_with_host_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(drain_done_q) |-> $past(host_done))
  else $error("ime_mode halted with a host write burst unanswered");

  drain_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_done_q |=> drain_done_q)
  else $error("ime_mode drain_done dropped before reset");
`endif

endmodule
