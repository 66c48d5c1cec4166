// Stop-loss interval of the counter cache and sweeps that persist every dirty line

// A raised N applies at once, and so does the bound reported for the record. A lowered N
// applies to increments at once, but the bound keeps the old N until a sweep has visited
// every line and persisted the dirty ones. The same sweep serves a flush request.
module ime_ctr_cache_sweep #(
    parameter int unsigned Lines = 2048,
    parameter int unsigned Ways = 8,
    localparam int unsigned SetIdxWidth = ((Lines / Ways) > 1) ? $clog2(Lines / Ways) : 1,
    localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   init_i,
    input  logic [            3:0] stop_loss_i,
    input  logic                   flush_i,
    input  logic                   stop_i,
    input  logic                   take_i,
    input  logic                   in_flight_i,
    output logic [            3:0] n_o,
    output logic [            3:0] bound_o,
    output logic                   want_o,
    output logic                   turn_o,
    output logic [SetIdxWidth-1:0] set_o,
    output logic [WayIdxWidth-1:0] way_o,
    output logic                   active_o,
    output logic                   flush_done_o
);

  localparam int unsigned PtrWidth = $clog2(Lines + 1);

  logic [         3:0] n_q;
  logic [         3:0] n_next;
  logic [         3:0] bound_q;
  logic                active_q;
  logic [PtrWidth-1:0] ptr_q;
  logic                issued;
  logic                turn_q;
  logic                restart;
  logic                flush_q;

  // Values outside 1 to 8 never come from the register block, they are clamped all the same
  always_comb begin
    if (stop_loss_i == 4'd0) n_next = 4'd1;
    else if (stop_loss_i > 4'd8) n_next = 4'd8;
    else n_next = stop_loss_i;
  end

  assign restart = !init_i && ((n_next < n_q) || flush_i);
  assign issued  = (32'(ptr_q) == Lines);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_q          <= 4'd8;
      bound_q      <= 4'd8;
      active_q     <= 1'b0;
      ptr_q        <= '0;
      turn_q       <= 1'b0;
      flush_q      <= 1'b0;
      flush_done_o <= 1'b0;
    end else if (init_i) begin
      // The cache is empty, the interval applies at once
      n_q     <= n_next;
      bound_q <= n_next;
    end else begin
      n_q          <= n_next;
      flush_done_o <= 1'b0;
      if (n_next > bound_q) bound_q <= n_next;
      if (want_o) turn_q <= !turn_q;
      if (take_i) ptr_q <= ptr_q + 1'b1;
      if (active_q && issued && !in_flight_i) begin
        active_q     <= 1'b0;
        bound_q      <= (n_next > n_q) ? n_next : n_q;
        flush_done_o <= flush_q;
        flush_q      <= 1'b0;
      end
      if (restart) begin
        active_q <= 1'b1;
        ptr_q    <= '0;
        if (flush_i) flush_q <= 1'b1;
      end
      // A drain or a lock drops the sweep for good, recovery makes up for the lines it has not
      // reached
      if (stop_i) begin
        active_q <= 1'b0;
        flush_q  <= 1'b0;
      end
    end
  end

  assign n_o      = n_q;
  assign bound_o  = bound_q;
  assign want_o   = !init_i && active_q && !issued;
  assign turn_o   = turn_q;
  // Sets first, so steps that follow each other are in different sets and never wait for
  // one another at the cache's entry
  assign set_o    = ((Lines / Ways) > 1) ? SetIdxWidth'(ptr_q) : '0;
  assign way_o    = WayIdxWidth'(ptr_q >> $clog2(Lines / Ways));
  assign active_o = active_q;

`ifndef SYNTHESIS
  take_only_when_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> want_o)
  else $error("sweep step taken while no sweep runs");

  want_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) want_o |-> active_q && 32'(ptr_q) < Lines)
  else $error("sweep step offered outside a sweep");

  flush_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done_o |=> !flush_done_o)
  else $error("flush done held for more than a cycle");

  bound_covers_interval :
  assert property (@(posedge clk_i) disable iff (!rst_ni || init_i) bound_q >= n_q)
  else $error("stop-loss bound below the interval in use");
`endif

endmodule
