// Hash jobs of the counter cache and their results

// UPD jobs come from the pipeline as a slot, a block and the data row of the incremented
// block. VERI jobs come from MSHRs, whose fetched blocks sit in the fetch store. The two take
// turns at one request register, which is loaded from the store two cycles after its read is
// granted. The entry holds back writes to a set with a queued UPD job, so the row still holds
// the version of that job's increment when it is read. A VERI result becomes a check record
// for the verifier, an UPD result the entry of its chain.
module ime_ctr_cache_hash
  import ime_pkg::*;
#(
    parameter int unsigned SlotIdxWidth = 7,
    parameter int unsigned MshrIdxWidth = 4,
    parameter int unsigned Mshrs = 16,
    parameter int unsigned JobDepth = 6,
    parameter int unsigned LineAddrWidth = 11
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // UPD jobs from the fourth pipeline stage
    input  logic                                                   upd_push_i,
    input  logic       [      SlotIdxWidth-1:0]                    upd_slot_i,
    input  logic       [     BlockIdxWidth-1:0]                    upd_block_i,
    input  logic       [     LineAddrWidth-1:0]                    upd_row_i,
    output logic       [$clog2(JobDepth+1)-1:0]                    upd_count_o,
    output logic       [          JobDepth-1:0]                    job_valid_o,
    output logic       [          JobDepth-1:0][LineAddrWidth-1:0] job_row_o,
    // VERI jobs from the MSHRs
    input  logic                                                   veri_valid_i,
    input  logic       [      MshrIdxWidth-1:0]                    veri_idx_i,
    input  logic       [     BlockIdxWidth-1:0]                    veri_block_i,
    output logic                                                   veri_take_o,
    // Store reads
    output logic                                                   data_want_o,
    output logic       [     LineAddrWidth-1:0]                    data_row_o,
    input  logic                                                   data_grant_i,
    input  logic       [         LineWidth-1:0]                    data_rdata_i,
    output logic                                                   fetch_want_o,
    output logic       [      MshrIdxWidth-1:0]                    fetch_idx_o,
    input  logic                                                   fetch_grant_i,
    input  logic       [         LineWidth-1:0]                    fetch_rdata_i,
    // Hash port
    output logic                                                   hash_valid_o,
    output aes_req_t                                               hash_req_o,
    input  logic                                                   hash_ready_i,
    input  logic                                                   hash_rsp_valid_i,
    input  aes_rsp_t                                               hash_rsp_i,
    // Results
    output logic                                                   upd_done_o,
    output logic       [      SlotIdxWidth-1:0]                    upd_done_slot_o,
    output logic       [        EntryWidth-1:0]                    upd_done_entry_o,
    output logic                                                   veri_done_o,
    output logic       [      MshrIdxWidth-1:0]                    veri_done_idx_o,
    // Check records, their sequence number and block read from the MSHR by index
    output logic       [      MshrIdxWidth-1:0]                    check_idx_o,
    input  logic       [          SeqWidth-1:0]                    check_seq_i,
    input  logic       [     BlockIdxWidth-1:0]                    check_block_i,
    output logic                                                   check_valid_o,
    output check_rec_t                                             check_o,
    input  logic                                                   check_ready_i,
    output logic                                                   idle_o
);

  localparam logic TagVeri = 1'b1;
  localparam logic TagUpd = 1'b0;
  localparam int unsigned JobIdxWidth = (JobDepth > 1) ? $clog2(JobDepth) : 1;
  localparam int unsigned CountWidth = $clog2(JobDepth + 1);
  localparam logic [JobIdxWidth-1:0] LastJob = JobIdxWidth'(JobDepth - 1);

  // A check record waits as its MSHR and hash. The MSHR keeps its block and sequence number
  // until it is freed, which takes a fill after the chain has passed, or a lock, under which
  // no MSHR is allocated again.
  typedef struct packed {
    logic [MshrIdxWidth-1:0] idx;
    logic [EntryWidth-1:0]   hash;
  } check_wait_t;

  // UPD job queue, its rows visible to the entry
  logic        [       JobDepth-1:0]                    job_valid_q;
  logic        [       JobDepth-1:0][ SlotIdxWidth-1:0] job_slot_q;
  logic        [       JobDepth-1:0][BlockIdxWidth-1:0] job_block_q;
  logic        [       JobDepth-1:0][LineAddrWidth-1:0] job_row_q;
  logic        [    JobIdxWidth-1:0]                    job_head_q;
  logic        [    JobIdxWidth-1:0]                    job_tail_q;
  logic        [     CountWidth-1:0]                    job_count_q;
  logic                                                 job_pop;

  // Loader and request register
  logic                                                 load_free;
  logic                                                 pick_veri;
  logic                                                 veri_turn_q;
  logic        [                1:0]                    load_stage_q;
  logic                                                 load_veri_q;
  logic        [    AesTagWidth-1:0]                    load_tag_q;
  logic        [  BlockIdxWidth-1:0]                    load_block_q;
  logic                                                 req_valid_q;
  aes_req_t                                             req_q;
  logic        [      LineWidth-1:0]                    load_data;
  check_wait_t                                          check_in;
  check_wait_t                                          check_head;
  logic                                                 check_in_ready;
  logic        [$clog2(Mshrs+1)-1:0]                    unused_check_count;
  logic        [                2:0]                    unused_rsp_index;

  assign job_pop = data_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= '0;
      job_head_q  <= '0;
      job_tail_q  <= '0;
      job_count_q <= '0;
    end else begin
      if (job_pop) begin
        job_valid_q[job_head_q] <= 1'b0;
        job_head_q <= (job_head_q == LastJob) ? '0 : job_head_q + 1'b1;
      end
      if (upd_push_i) begin
        job_valid_q[job_tail_q] <= 1'b1;
        job_tail_q <= (job_tail_q == LastJob) ? '0 : job_tail_q + 1'b1;
      end
      job_count_q <= job_count_q + CountWidth'(upd_push_i) - CountWidth'(job_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_push_i) begin
      job_slot_q[job_tail_q]  <= upd_slot_i;
      job_block_q[job_tail_q] <= upd_block_i;
      job_row_q[job_tail_q]   <= upd_row_i;
    end
  end

  assign upd_count_o = job_count_q;
  assign job_valid_o = job_valid_q;
  assign job_row_o   = job_row_q;

  // One load at a time, VERI and UPD alternate. A load may start in the cycle the register is
  // taken, because nothing else loads the register until that load lands.
  assign load_free    = (!req_valid_q || hash_ready_i) && (load_stage_q == '0);
  assign pick_veri    = veri_valid_i && (veri_turn_q || job_count_q == '0);
  assign fetch_want_o = load_free && pick_veri;
  assign fetch_idx_o  = veri_idx_i;
  assign data_want_o  = load_free && !pick_veri && (job_count_q != '0);
  assign data_row_o   = job_row_q[job_head_q];
  assign veri_take_o  = fetch_grant_i;

  // The store answers two cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_stage_q <= '0;
      load_veri_q  <= 1'b0;
      veri_turn_q  <= 1'b0;
    end else begin
      load_stage_q <= {load_stage_q[0], fetch_grant_i || data_grant_i};
      if (fetch_grant_i) begin
        load_veri_q <= 1'b1;
        veri_turn_q <= 1'b0;
      end else if (data_grant_i) begin
        load_veri_q <= 1'b0;
        veri_turn_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_grant_i) begin
      load_tag_q   <= {TagVeri, (AesTagWidth - 1)'(veri_idx_i)};
      load_block_q <= veri_block_i;
    end else if (data_grant_i) begin
      load_tag_q   <= {TagUpd, (AesTagWidth - 1)'(job_slot_q[job_head_q])};
      load_block_q <= job_block_q[job_head_q];
    end
  end

  assign load_data = load_veri_q ? fetch_rdata_i : data_rdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (load_stage_q[1]) begin
      req_valid_q <= 1'b1;
    end else if (hash_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_stage_q[1]) begin
      req_q.kind <= AesCmac;
      req_q.key  <= KeyTree;
      req_q.tag  <= load_tag_q;
      req_q.msg  <= {cmac_header_t'{level: '0, zero: '0, index: 64'(load_block_q)}, load_data};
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

  assign check_in.idx     = veri_done_idx_o;
  assign check_in.hash    = mac_entry(hash_rsp_i.block);

  // One record per MSHR at most, so the queue never refuses one
  ime_fifo #(
      .T    (check_wait_t),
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
      .out_data_o (check_head),
      .count_o    (unused_check_count)
  );

  assign check_idx_o = check_head.idx;
  assign check_o.seq = check_seq_i;
  assign check_o.level = '0;
  assign check_o.index = check_block_i;
  assign check_o.hash = check_head.hash;

  assign idle_o = !req_valid_q && (load_stage_q == '0) && (job_count_q == '0) && !check_valid_o;

`ifndef SYNTHESIS
  job_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_push_i |-> 32'(job_count_q) < JobDepth || job_pop)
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

  grants_when_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!fetch_grant_i || fetch_want_o) && (!data_grant_i || data_want_o))
  else $error("store read granted to the hash loader without a request");

  one_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fetch_grant_i && data_grant_i))
  else $error("two hash loads granted in one cycle");

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_valid_o && !hash_ready_i |=> hash_valid_o && $stable(
      hash_req_o
  ))
  else $error("hash request changed before it was taken");
`endif

endmodule
