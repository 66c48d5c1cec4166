// Stands in for ime_root in its unit bench with the small build's netlist of the unit, so
// that the bench runs on the gates and the ASAP7 cell models

module ime_root
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  ctl_t                               ctl_i,
    input  logic                               start_i,
    output logic                               boot_done_o,
    output logic                               boot_need_format_o,
    output logic                               boot_config_err_o,
    output logic                               boot_run_o,
    output logic                               boot_recover_o,
    output logic                               boot_open_fault_o,
    output root_record_t                       record_o,
    output logic                               slots_read_o,
    input  logic                               chain_valid_i,
    input  chain_msg_t                         chain_i,
    output logic                               chain_ready_o,
    output logic                               expect_valid_o,
    output expect_rec_t                        expect_o,
    input  logic                               expect_ready_i,
    output logic                               end_valid_o,
    output end_rec_t                           end_o,
    input  logic                               end_ready_i,
    input  logic                               release_valid_i,
    input  release_t                           release_i,
    output logic         [     EntryWidth-1:0] root_o,
    input  logic                               root_load_i,
    input  logic         [     EntryWidth-1:0] root_value_i,
    input  logic                               running_i,
    input  logic                               lock_i,
    input  logic                               meta_fail_i,
    input  logic                               inc_pending_i,
    output logic                               writes_open_o,
    input  logic                               quiet_i,
    input  logic         [                3:0] stop_loss_bound_i,
    input  logic                               commit_valid_i,
    input  rec_state_e                         commit_state_i,
    output logic                               commit_ready_o,
    output nv_req_t                            nv_req_o,
    input  nv_rsp_t                            nv_rsp_i,
    output logic         [GenerationWidth-1:0] generation_o,
    output logic         [               31:0] record_seq_o,
    output logic                               busy_o,
    output logic                               fault_valid_o,
    output fault_t                             fault_o
);

  if (Cfg != CfgSmall) begin : g_cfg_check
    $error("the ime_root netlist is of the small build");
  end

  ime_root_syn u_netlist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctl_i             (ctl_i),
      .start_i           (start_i),
      .boot_done_o       (boot_done_o),
      .boot_need_format_o(boot_need_format_o),
      .boot_config_err_o (boot_config_err_o),
      .boot_run_o        (boot_run_o),
      .boot_recover_o    (boot_recover_o),
      .boot_open_fault_o (boot_open_fault_o),
      .record_o          (record_o),
      .slots_read_o      (slots_read_o),
      .chain_valid_i     (chain_valid_i),
      .chain_i           (chain_i),
      .chain_ready_o     (chain_ready_o),
      .expect_valid_o    (expect_valid_o),
      .expect_o          (expect_o),
      .expect_ready_i    (expect_ready_i),
      .end_valid_o       (end_valid_o),
      .end_o             (end_o),
      .end_ready_i       (end_ready_i),
      .release_valid_i   (release_valid_i),
      .release_i         (release_i),
      .root_o            (root_o),
      .root_load_i       (root_load_i),
      .root_value_i      (root_value_i),
      .running_i         (running_i),
      .lock_i            (lock_i),
      .meta_fail_i       (meta_fail_i),
      .inc_pending_i     (inc_pending_i),
      .writes_open_o     (writes_open_o),
      .quiet_i           (quiet_i),
      .stop_loss_bound_i (stop_loss_bound_i),
      .commit_valid_i    (commit_valid_i),
      .commit_state_i    (commit_state_i),
      .commit_ready_o    (commit_ready_o),
      .nv_req_o          (nv_req_o),
      .nv_rsp_i          (nv_rsp_i),
      .generation_o      (generation_o),
      .record_seq_o      (record_seq_o),
      .busy_o            (busy_o),
      .fault_valid_o     (fault_valid_o),
      .fault_o           (fault_o)
  );

endmodule
