// ime_mode at the formal size with free commands, boot outcomes and live-work inputs

module fv_drain_bound
  import ime_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal
) (
    input logic                       clk_i,
    input logic                       start_i,
    input logic                       format_i,
    input logic                       shutdown_i,
    input logic                       boot_done_i,
    input logic                       boot_need_format_i,
    input logic                       boot_config_err_i,
    input logic                       boot_run_i,
    input logic                       boot_recover_i,
    input logic [GenerationWidth-1:0] generation_i,
    input logic                       sweep_done_i,
    input logic                       sweep_ok_i,
    input logic                       sweep_busy_i,
    input logic                       mem_writes_idle_i,
    input logic                       lock_i,
    input logic                       meta_fail_i,
    input logic                       pf_warn_ni,
    input logic                       write_ctr_i,
    input logic                       write_done_i,
    input logic                       quiet_i,
    input logic                       host_writes_open_i,
    input logic                       ctr_flush_done_i,
    input logic                       ctr_meta_idle_i,
    input logic                       level_flush_busy_i,
    input logic                       commit_ready_i
);

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic       cmd_refused;
  logic       boot_start;
  logic       sweep_start;
  logic       sweep_format;
  logic       sweep_halt;
  logic       root_load;
  logic       flush;
  logic       commit_valid;
  rec_state_e commit_state;
  logic [3:0] state;
  logic       running;
  logic       accept;
  logic       need_format;
  logic       config_err;
  logic       drain_done;

  ime_mode #(
      .Cfg(Cfg)
  ) u_mode (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .format_i          (format_i),
      .shutdown_i        (shutdown_i),
      .cmd_refused_o     (cmd_refused),
      .boot_start_o      (boot_start),
      .boot_done_i       (boot_done_i),
      .boot_need_format_i(boot_need_format_i),
      .boot_config_err_i (boot_config_err_i),
      .boot_run_i        (boot_run_i),
      .boot_recover_i    (boot_recover_i),
      .generation_i      (generation_i),
      .read_slots_o      (),
      .slots_read_i      (1'b1),
      .sweep_start_o     (sweep_start),
      .sweep_format_o    (sweep_format),
      .sweep_halt_o      (sweep_halt),
      .sweep_done_i      (sweep_done_i),
      .sweep_ok_i        (sweep_ok_i),
      .sweep_busy_i      (sweep_busy_i),
      .mem_writes_idle_i (mem_writes_idle_i),
      .root_load_o       (root_load),
      .lock_i            (lock_i),
      .meta_fail_i       (meta_fail_i),
      .pf_warn_ni        (pf_warn_ni),
      .write_ctr_i       (write_ctr_i),
      .write_done_i      (write_done_i),
      .writes_live_o     (),
      .quiet_i           (quiet_i),
      .host_writes_open_i(host_writes_open_i),
      .flush_o           (flush),
      .ctr_flush_done_i  (ctr_flush_done_i),
      .ctr_meta_idle_i   (ctr_meta_idle_i),
      .level_flush_busy_i(level_flush_busy_i),
      .commit_valid_o    (commit_valid),
      .commit_state_o    (commit_state),
      .commit_ready_i    (commit_ready_i),
      .state_o           (state),
      .running_o         (running),
      .accept_o          (accept),
      .need_format_o     (need_format),
      .config_err_o      (config_err),
      .drain_done_o      (drain_done)
  );

  // The top's quiet includes the memory master's idle, which includes its writes' idle
  always_comb begin
    if (rst_ni) begin
      assume (!quiet_i || mem_writes_idle_i);
    end
  end

  // ime_root answers a drain commit within the record port's 16 cycles and its own few
  ime_mode_props #(
      .Cfg       (Cfg),
      .CommitWait(24)
  ) u_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pf_warn_ni        (pf_warn_ni),
      .write_ctr_i       (write_ctr_i),
      .write_done_i      (write_done_i),
      .quiet_i           (quiet_i),
      .host_writes_open_i(host_writes_open_i),
      .lock_i            (lock_i),
      .meta_fail_i       (meta_fail_i),
      .commit_valid_o    (commit_valid),
      .commit_state_o    (commit_state),
      .commit_ready_i    (commit_ready_i),
      .state_o           (state),
      .drain_done_o      (drain_done)
  );

endmodule
