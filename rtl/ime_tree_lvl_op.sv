// Central operation of a tree level: one of pop, check load, job submit, flush step or intake

// An operation that reads the node store finishes two cycles later, and none starts while
// one is finishing. The intake decision settles last, so it only picks between the other
// operations' outcome and OpIntake at the very end. An intake is only chosen when early_op
// is OpNone, so every other operation is taken from early_op, which keeps the intake's
// decision off their paths.
module ime_tree_lvl_op
  import ime_tree_lvl_pkg::*;
(
    input  logic finish_busy_i,
    input  logic pop_ready_i,
    input  logic check_found_i,
    input  logic submit_found_i,
    input  logic flush_ready_i,
    input  logic hash_pending_i,
    input  logic write_busy_i,
    input  logic fill_held_i,
    input  logic intake_valid_i,
    input  logic intake_stall_i,
    input  logic intake_writes_i,
    output op_e  early_op_o,
    output op_e  op_o,
    output logic intake_go_o
);

  logic pop_go;
  logic check_go;
  logic submit_go;

  // A pop waits for a free write-back register whether or not it will need it, because its
  // victim is only known at the end of this cycle. No operation that writes the store starts
  // while a fetched node waits for the store's write port.
  assign pop_go    = pop_ready_i && !write_busy_i && !fill_held_i;
  assign check_go  = check_found_i && !hash_pending_i && !fill_held_i;
  assign submit_go = submit_found_i && !hash_pending_i;

  always_comb begin
    early_op_o = OpNone;
    if (!finish_busy_i) begin
      if (pop_go) begin
        early_op_o = OpPop;
      end else if (check_go) begin
        early_op_o = OpCheck;
      end else if (submit_go) begin
        early_op_o = OpSubmit;
      end else if (flush_ready_i) begin
        early_op_o = OpFlush;
      end
    end
    intake_go_o = !finish_busy_i && !pop_go && !check_go && !submit_go && !flush_ready_i &&
                  intake_valid_i && !intake_stall_i && !(intake_writes_i && fill_held_i);
    op_o = intake_go_o ? OpIntake : early_op_o;
  end

endmodule
