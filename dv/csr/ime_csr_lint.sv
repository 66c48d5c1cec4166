// Lint and elaboration top for ime_csr in a shipped build

module ime_csr_lint #(
    parameter bit Small = 1'b0,
    parameter int unsigned NumFaults = 6,
    localparam ime_pkg::ime_cfg_t Cfg = Small ? ime_pkg::CfgSmall : ime_pkg::CfgLarge
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  ime_pkg::apb_req_t        apb_req_i,
    output ime_pkg::apb_rsp_t        apb_rsp_o,
    input  ime_pkg::key_req_t        key_req_i,
    output logic                     key_ready_o,
    output ime_pkg::key_req_t        aes_key_o,
    output ime_pkg::ctl_t            ctl_o,
    output logic                     start_o,
    output logic                     format_o,
    output logic                     shutdown_o,
    input  logic              [ 3:0] state_i,
    input  logic                     data_key_loaded_i,
    input  logic                     tree_key_loaded_i,
    input  logic                     keys_ready_i,
    input  logic                     lock_i,
    input  logic                     drain_done_i,
    input  logic                     need_format_i,
    input  logic                     config_err_i,
    input  logic                     cmd_refused_i,
    input  logic              [63:0] root_i,
    input  logic              [31:0] record_seq_i,
    input  logic              [15:0] generation_i,
    input  ime_pkg::fault_t          fault_i          [NumFaults],
    output logic                     lock_o,
    output logic                     irq_o
);

  ime_csr #(
      .Cfg      (Cfg),
      .apb_req_t(ime_pkg::apb_req_t),
      .apb_rsp_t(ime_pkg::apb_rsp_t),
      .NumFaults(NumFaults)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .key_req_i        (key_req_i),
      .key_ready_o      (key_ready_o),
      .aes_key_o        (aes_key_o),
      .ctl_o            (ctl_o),
      .start_o          (start_o),
      .format_o         (format_o),
      .shutdown_o       (shutdown_o),
      .state_i          (state_i),
      .data_key_loaded_i(data_key_loaded_i),
      .tree_key_loaded_i(tree_key_loaded_i),
      .keys_ready_i     (keys_ready_i),
      .lock_i           (lock_i),
      .drain_done_i     (drain_done_i),
      .need_format_i    (need_format_i),
      .config_err_i     (config_err_i),
      .cmd_refused_i    (cmd_refused_i),
      .root_i           (root_i),
      .record_seq_i     (record_seq_i),
      .generation_i     (generation_i),
      .fault_i          (fault_i),
      .lock_o           (lock_o),
      .irq_o            (irq_o)
  );

endmodule
