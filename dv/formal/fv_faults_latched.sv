// ime_csr at the formal size with free APB accesses, key requests, status and fault reports

module fv_faults_latched
  import ime_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned NumFaults = 4
) (
    input logic              clk_i,
    input apb_req_t          apb_req_i,
    input key_req_t          key_req_i,
    input logic       [ 3:0] state_i,
    input logic              data_key_loaded_i,
    input logic              tree_key_loaded_i,
    input logic              keys_ready_i,
    input logic              lock_i,
    input logic              drain_done_i,
    input logic              need_format_i,
    input logic       [63:0] root_i,
    input logic       [31:0] record_seq_i,
    input logic       [15:0] generation_i,
    input logic              config_err_i,
    input logic              cmd_refused_i,
    input fault_t            fault_0_i,
    input fault_t            fault_1_i,
    input fault_t            fault_2_i,
    input fault_t            fault_3_i
);

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  fault_t   faults [NumFaults];
  apb_rsp_t apb_rsp;
  key_req_t aes_key;
  ctl_t     ctl;
  logic     key_ready;
  logic     start;
  logic     format;
  logic     shutdown;
  logic     lock;
  logic     irq;

  assign faults[0] = fault_0_i;
  assign faults[1] = fault_1_i;
  assign faults[2] = fault_2_i;
  assign faults[3] = fault_3_i;

  ime_csr #(
      .Cfg      (Cfg),
      .NumFaults(NumFaults)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp),
      .key_req_i        (key_req_i),
      .key_ready_o      (key_ready),
      .aes_key_o        (aes_key),
      .ctl_o            (ctl),
      .start_o          (start),
      .format_o         (format),
      .shutdown_o       (shutdown),
      .state_i          (state_i),
      .data_key_loaded_i(data_key_loaded_i),
      .tree_key_loaded_i(tree_key_loaded_i),
      .keys_ready_i     (keys_ready_i),
      .lock_i           (lock_i),
      .drain_done_i     (drain_done_i),
      .need_format_i    (need_format_i),
      .root_i           (root_i),
      .record_seq_i     (record_seq_i),
      .generation_i     (generation_i),
      .config_err_i     (config_err_i),
      .cmd_refused_i    (cmd_refused_i),
      .fault_i          (faults),
      .lock_o           (lock),
      .irq_o            (irq)
  );

endmodule
