// Increment properties of ime_ctr_cache seen at its ports, bound into the unit and
// top-level benches

// One watched line: a free constant in a proof, and the line of the first write after reset
// in simulation. Every write answer for it must belong to an accepted write, and a counter
// given to a write must be the last one given to a write of that line with the minor one up,
// or a later major with minor 1 after the page was re-encrypted. The last counter is
// forgotten when the line's counter block is fetched again, because a fetch brings in
// whatever memory holds and only the verifier judges it.
module ime_ctr_cache_props
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgSmall,
    localparam int unsigned PendingWidth = $clog2(Cfg.wr_outstanding + 1) + 1,
    localparam int unsigned WrSlots = Cfg.wr_outstanding,
    localparam int unsigned WrIndexWidth = $clog2(WrSlots)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           req_valid_i,
    input logic                           req_write_i,
    input logic       [ LineIdxWidth-1:0] req_line_i,
    input logic       [    SlotWidth-1:0] req_slot_i,
    input logic                           req_ready_o,
    input logic                           ctr_valid_o,
    input logic                           ctr_write_o,
    input logic       [ LineIdxWidth-1:0] ctr_line_o,
    input logic       [   MajorWidth-1:0] ctr_major_o,
    input logic       [MaxMinorWidth-1:0] ctr_minor_o,
    input logic                           ctr_refused_o,
    input logic                           ctr_ready_i,
    input logic                           meta_valid_o,
    input logic                           meta_write_o,
    input logic       [BlockIdxWidth-1:0] meta_index_o,
    input logic                           meta_ready_i,
    input logic                           write_answer_valid_o,
    input logic       [    SlotWidth-1:0] write_answer_slot_o
);

  localparam logic [MaxMinorWidth-1:0] MinorMax = MaxMinorWidth'((1 << Cfg.minor_width) - 1);

  typedef logic [LineIdxWidth-1:0] line_t;

  line_t watch;
  logic  watch_set;

  logic write_in;
  logic write_out;
  logic fetch_out;

`ifdef FORMAL
  // A register without reset or initial value that keeps its value is a free constant
  always_ff @(posedge clk_i) watch <= watch;
  assign watch_set = 1'b1;
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch     <= '0;
      watch_set <= 1'b0;
    end else if (!watch_set && req_valid_i && req_ready_o && req_write_i) begin
      watch     <= req_line_i;
      watch_set <= 1'b1;
    end
  end
`endif

  // The write that picks the watched line counts for it
  assign write_in = req_valid_i && req_ready_o && req_write_i &&
                    (watch_set ? req_line_i == watch : 1'b1);
  assign write_out = watch_set && ctr_valid_o && ctr_ready_i && ctr_write_o &&
                     ctr_line_o == watch;
  assign fetch_out = watch_set && meta_valid_o && meta_ready_i && !meta_write_o &&
                     meta_index_o == BlockIdxWidth'(watch >> PageOffsetWidth);

  logic [PendingWidth-1:0]  pending;
  logic                     known;
  logic [MajorWidth-1:0]    known_major;
  logic [MaxMinorWidth-1:0] known_minor;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending     <= '0;
      known       <= 1'b0;
      known_major <= '0;
      known_minor <= '0;
    end else begin
      pending <= pending + PendingWidth'(write_in) - PendingWidth'(write_out);
      if (write_out && !ctr_refused_o) begin
        known       <= 1'b1;
        known_major <= ctr_major_o;
        known_minor <= ctr_minor_o;
      end
      if (fetch_out) known <= 1'b0;
    end
  end

  // Writes waiting for their answer, by write slot. The host slave holds a slot until its
  // line is done, so each answer is the only one for its LineWrite.
  logic [WrSlots-1:0][PendingWidth-1:0] slot_waiting;
  logic                                 slot_in;

  assign slot_in = req_valid_i && req_ready_o && req_write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_waiting <= '0;
    end else begin
      for (int unsigned s = 0; s < WrSlots; s++) begin
        slot_waiting[s] <= slot_waiting[s] +
            PendingWidth'(slot_in && req_slot_i == SlotWidth'(s)) -
            PendingWidth'(write_answer_valid_o && write_answer_slot_o == SlotWidth'(s));
      end
    end
  end

  logic slot_answer_ok;

  assign slot_answer_ok = !write_answer_valid_o ||
                          (32'(write_answer_slot_o) < WrSlots &&
                           slot_waiting[write_answer_slot_o[WrIndexWidth-1:0]] != '0);

  logic answer_ok;
  logic increment_ok;

  assign answer_ok = !write_out || pending != '0 || write_in;
  assign increment_ok = !(write_out && !ctr_refused_o && known) ||
                        (ctr_major_o == known_major && known_minor != MinorMax &&
                         ctr_minor_o == known_minor + 1'b1) ||
                        (ctr_major_o > known_major && ctr_minor_o == MaxMinorWidth'(1));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      write_answered_once : assert (answer_ok);
      write_answer_waiting : assert (slot_answer_ok);
      minor_raised_once : assert (increment_ok);
      answer_reached : cover (write_out && !ctr_refused_o);
      increment_reached : cover (write_out && !ctr_refused_o && known);
    end
  end
`else
  write_answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_out |-> answer_ok)
  else $error("ime_ctr_cache_props counter for line %h given without a write waiting", watch);

  write_answer_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_answer_valid_o |-> slot_answer_ok)
  else $error("ime_ctr_cache_props write answer for slot %0d with no LineWrite waiting",
              write_answer_slot_o);

  minor_raised_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_out && !ctr_refused_o |->
                   increment_ok)
  else $error("ime_ctr_cache_props line %h got counter %h.%0d after %h.%0d", watch, ctr_major_o,
              ctr_minor_o, known_major, known_minor);
`endif

endmodule
