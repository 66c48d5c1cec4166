// Hash jobs of the counter cache and their results

// UPD jobs come from the pipeline with the block after its increment, VERI jobs from MSHRs
// with the fetched block, and the two take turns at the hash port. A VERI result becomes a
// check record for the verifier, an UPD result the entry of its chain.
module ime_ctr_cache_hash
  import ime_pkg::*;
#(
    parameter int unsigned SlotIdxWidth = 7,
    parameter int unsigned MshrIdxWidth = 4,
    parameter int unsigned Mshrs = 16,
    parameter int unsigned JobDepth = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // UPD jobs from the third pipeline stage
    input  logic                                upd_push_i,
    input  logic       [      SlotIdxWidth-1:0] upd_slot_i,
    input  logic       [     BlockIdxWidth-1:0] upd_block_i,
    input  logic       [         LineWidth-1:0] upd_data_i,
    output logic       [$clog2(JobDepth+1)-1:0] upd_count_o,
    // VERI jobs from the MSHRs
    input  logic                                veri_valid_i,
    input  logic       [      MshrIdxWidth-1:0] veri_idx_i,
    input  logic       [     BlockIdxWidth-1:0] veri_block_i,
    input  logic       [         LineWidth-1:0] veri_data_i,
    output logic                                veri_take_o,
    // Hash port
    output logic                                hash_valid_o,
    output aes_req_t                            hash_req_o,
    input  logic                                hash_ready_i,
    input  logic                                hash_rsp_valid_i,
    input  aes_rsp_t                            hash_rsp_i,
    // Results
    output logic                                upd_done_o,
    output logic       [      SlotIdxWidth-1:0] upd_done_slot_o,
    output logic       [        EntryWidth-1:0] upd_done_entry_o,
    output logic                                veri_done_o,
    output logic       [      MshrIdxWidth-1:0] veri_done_idx_o,
    input  logic       [          SeqWidth-1:0] veri_done_seq_i,
    input  logic       [     BlockIdxWidth-1:0] veri_done_block_i,
    // Check records
    output logic                                check_valid_o,
    output check_rec_t                          check_o,
    input  logic                                check_ready_i,
    output logic                                idle_o
);

  localparam logic TagVeri = 1'b1;
  localparam logic TagUpd = 1'b0;

  typedef struct packed {
    logic [SlotIdxWidth-1:0]  slot;
    logic [BlockIdxWidth-1:0] block;
    logic [LineWidth-1:0]     data;
  } job_t;

  job_t                             job_in;
  logic                             job_in_ready;
  logic                             job_valid;
  job_t                             job;
  logic                             job_pop;
  logic                             req_valid_q;
  aes_req_t                         req_q;
  logic                             load;
  logic                             veri_turn_q;
  logic                             pick_veri;
  check_rec_t                       check_in;
  logic                             check_in_ready;
  logic       [$clog2(Mshrs+1)-1:0] unused_check_count;
  logic       [                2:0] unused_rsp_index;

  assign job_in.slot  = upd_slot_i;
  assign job_in.block = upd_block_i;
  assign job_in.data  = upd_data_i;

  ime_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (upd_push_i),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    (upd_count_o)
  );

  // The request waits in a register until the port takes it
  assign load        = !req_valid_q || hash_ready_i;
  assign pick_veri   = veri_valid_i && (veri_turn_q || !job_valid);
  assign veri_take_o = load && pick_veri;
  assign job_pop     = load && !pick_veri && job_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      veri_turn_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= veri_take_o || job_pop;
      req_q.kind  <= AesCmac;
      req_q.key   <= KeyTree;
      if (veri_take_o) begin
        veri_turn_q <= 1'b0;
        req_q.tag   <= {TagVeri, (AesTagWidth - 1)'(veri_idx_i)};
        req_q.msg   <= {cmac_header_t'{level: '0, zero: '0, index: 64'(veri_block_i)}, veri_data_i};
      end else if (job_pop) begin
        veri_turn_q <= 1'b1;
        req_q.tag   <= {TagUpd, (AesTagWidth - 1)'(job.slot)};
        req_q.msg   <= {cmac_header_t'{level: '0, zero: '0, index: 64'(job.block)}, job.data};
      end
    end
  end

  assign hash_valid_o     = req_valid_q;
  assign hash_req_o       = req_q;

  // Results by tag
  assign unused_rsp_index = hash_rsp_i.index;
  assign upd_done_o       = hash_rsp_valid_i && (hash_rsp_i.tag[AesTagWidth-1] == TagUpd);
  assign upd_done_slot_o  = SlotIdxWidth'(hash_rsp_i.tag);
  assign upd_done_entry_o = mac_entry(hash_rsp_i.block);
  assign veri_done_o      = hash_rsp_valid_i && (hash_rsp_i.tag[AesTagWidth-1] == TagVeri);
  assign veri_done_idx_o  = MshrIdxWidth'(hash_rsp_i.tag);

  assign check_in.seq     = veri_done_seq_i;
  assign check_in.level   = '0;
  assign check_in.index   = veri_done_block_i;
  assign check_in.hash    = mac_entry(hash_rsp_i.block);

  // One record per MSHR at most, so the queue never refuses one
  ime_fifo #(
      .T    (check_rec_t),
      .Depth(Mshrs)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (veri_done_o),
      .in_ready_o (check_in_ready),
      .in_data_i  (check_in),
      .out_valid_o(check_valid_o),
      .out_ready_i(check_ready_i),
      .out_data_o (check_o),
      .count_o    (unused_check_count)
  );

  assign idle_o = !req_valid_q && !job_valid && !check_valid_o;

`ifndef SYNTHESIS
  job_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_push_i |-> job_in_ready)
  else $error("hash job queue overflow");

  check_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) veri_done_o |-> check_in_ready)
  else $error("check record queue overflow");

  result_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_rsp_valid_i |-> hash_rsp_i.kind == AesCmac)
  else $error("hash port result is not a CMAC");

  check_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check_valid_o && !check_ready_i |=> check_valid_o && $stable(
      check_o
  ))
  else $error("check record changed before it was taken");

  veri_take_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) veri_take_o |-> veri_valid_i)
  else $error("VERI hash job taken that was not offered");

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_valid_o && !hash_ready_i |=> hash_valid_o && $stable(
      hash_req_o
  ))
  else $error("hash request changed before it was taken");
`endif

endmodule
