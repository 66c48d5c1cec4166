// Job window between the arbiter and the AES pipelines

// Granted jobs wait in a short queue, and the Window oldest are dispatched each cycle onto the
// pipelines that no returning CMAC pass has taken. Each free pipeline goes to the oldest job
// that can use it, and a Ctr5 job takes its blocks in counter order, so five-block jobs and
// one-block CMAC first passes pack the pipelines between them. A CMAC job runs only on the
// pipeline that holds its slot.
module ime_aes_issue #(
    parameter int unsigned Pipes = 4,
    parameter int unsigned Window = 4,
    parameter type job_t = logic,
    localparam int unsigned Depth = Window + 1,
    localparam int unsigned IndexWidth = 3,
    localparam int unsigned SourceWidth = $clog2(Depth)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             push_i,
    input  job_t                             push_job_i,
    input  logic                             pending_i,
    output logic                             ready_o,
    output logic                             room_next_o,
    input  logic [Pipes-1:0]                 avail_i,
    output logic [Pipes-1:0]                 issue_valid_o,
    output job_t                             issue_job_o  [Pipes],
    output logic [Pipes-1:0][IndexWidth-1:0] issue_index_o,
    output logic [      1:0]                 key_pending_o
);

  localparam logic [IndexWidth-1:0] Ctr5Blocks = IndexWidth'(5);

  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] valid_d;
  job_t job_q[Depth];
  job_t job_d[Depth];
  logic [Depth-1:0][IndexWidth-1:0] next_q;
  logic [Depth-1:0][IndexWidth-1:0] next_d;

  logic [Window-1:0][IndexWidth-1:0] left;
  logic [Window-1:0] pinned;
  logic [Window-1:0] allowed;
  logic [Depth-1:0][IndexWidth-1:0] taken;
  logic [Depth-1:0] finished;
  logic [Pipes-1:0][SourceWidth-1:0] source;

  function automatic logic [IndexWidth-1:0] job_blocks(ime_pkg::aes_kind_e kind);
    return (kind == ime_pkg::AesCtr5) ? Ctr5Blocks : IndexWidth'(1);
  endfunction

  assign ready_o = !valid_q[Depth-1];

  // Room for a push in the next cycle, whatever this cycle pushes. pending_i stands for a push
  // that may come this cycle, and a job that finishes this cycle makes room for it.
  assign room_next_o = !valid_q[Depth-2] || (finished != '0) || (!valid_q[Depth-1] && !pending_i);

  // Two CMAC jobs of one port started together would finish together on a port that
  // returns one result a cycle, so a younger one waits until the older one has started.
  always_comb begin
    for (int w = 0; w < Window; w++) begin
      left[w]    = valid_q[w] ? (job_blocks(job_q[w].kind) - next_q[w]) : '0;
      pinned[w]  = (job_q[w].kind == ime_pkg::AesCmac);
      allowed[w] = 1'b1;
      for (int v = 0; v < w; v++) begin
        if (pinned[w] && valid_q[v] && pinned[v] && job_q[v].cls == job_q[w].cls
            && job_q[v].port == job_q[w].port) begin
          allowed[w] = 1'b0;
        end
      end
    end
  end

  // Dispatch
  always_comb begin
    logic claimed;
    taken = '0;
    issue_valid_o = '0;
    issue_index_o = '0;
    source = '0;
    for (int p = 0; p < Pipes; p++) begin
      claimed = 1'b0;
      for (int w = 0; w < Window; w++) begin
        if (!claimed && avail_i[p] && allowed[w] && taken[w] < left[w]
            && (!pinned[w] || 32'(job_q[w].pipe) == p)) begin
          claimed = 1'b1;
          issue_valid_o[p] = 1'b1;
          issue_index_o[p] = next_q[w] + taken[w];
          source[p] = SourceWidth'(w);
          taken[w] = taken[w] + 1'b1;
        end
      end
    end
    finished = '0;
    for (int w = 0; w < Window; w++) begin
      finished[w] = valid_q[w] && (taken[w] == left[w]);
    end
  end

  for (genvar p = 0; p < Pipes; p++) begin : g_issue
    assign issue_job_o[p] = job_q[source[p]];
  end

  // Drop finished jobs, keep the order of the rest and append the new one
  always_comb begin
    int unsigned fill;
    fill = 0;
    valid_d = '0;
    next_d = '0;
    for (int i = 0; i < Depth; i++) begin
      job_d[i] = job_q[i];
    end
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i] && !finished[i]) begin
        job_d[fill]   = job_q[i];
        next_d[fill]  = next_q[i] + taken[i];
        valid_d[fill] = 1'b1;
        fill++;
      end
    end
    if (push_i && fill < Depth) begin
      job_d[fill]   = push_job_i;
      next_d[fill]  = '0;
      valid_d[fill] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      next_q  <= '0;
    end else begin
      valid_q <= valid_d;
      next_q  <= next_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      job_q[i] <= job_d[i];
    end
  end

  always_comb begin
    key_pending_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i]) key_pending_o[job_q[i].key] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  room_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_next_o |=> ready_o || !pending_i)
  else $error("ime_aes_issue promised room that is not there");

  push_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> ready_o)
  else $error("ime_aes_issue job pushed into a full window");

  issue_only_to_free_pipes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_valid_o & ~avail_i) == '0)
  else $error("ime_aes_issue block sent to a pipeline taken by a CMAC pass");

  queue_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((valid_q + 1'b1) & valid_q) == '0)
  else $error("ime_aes_issue queue has a hole");

  head_progresses_in_counter_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[0] |-> (next_q[0] < job_blocks(
      job_q[0].kind
  )))
  else $error("ime_aes_issue finished job left in the queue");
`endif

endmodule
