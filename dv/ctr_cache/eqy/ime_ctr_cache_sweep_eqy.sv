// Proof top for mutants of the counter cache sweep, each output as the parent reads it

// It starts from reset, steps are taken only while wanted, as in the counter cache, and the
// sweep position counts only in the cycles where the parent uses it. A changed reset value
// of a register that is reloaded before its first use then compares equal.
module ime_ctr_cache_sweep_eqy #(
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

  logic [SetIdxWidth-1:0] set;
  logic [WayIdxWidth-1:0] way;

  // Reset in the first cycle, the start flag belongs to the proof and not to the design
  logic first = 1'b1;

  always_ff @(posedge clk_i) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_ni);
  end

  // The counter cache takes a step only while one is wanted
  always_comb begin
    if (rst_ni) assume (!take_i || want_o);
  end

  ime_ctr_cache_sweep #(
      .Lines(Lines),
      .Ways (Ways)
  ) u_sweep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (init_i),
      .stop_loss_i (stop_loss_i),
      .flush_i     (flush_i),
      .stop_i      (stop_i),
      .take_i      (take_i),
      .in_flight_i (in_flight_i),
      .n_o         (n_o),
      .bound_o     (bound_o),
      .want_o      (want_o),
      .turn_o      (turn_o),
      .set_o       (set),
      .way_o       (way),
      .active_o    (active_o),
      .flush_done_o(flush_done_o)
  );

  // The counter cache reads the position only when it takes a sweep step, which needs want_o
  assign set_o = want_o ? set : '0;
  assign way_o = want_o ? way : '0;

endmodule
