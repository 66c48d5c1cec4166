// Behavioural models of the ASAP7 flip-flops and latches, for Verilator, which takes no
// UDP tables. Each cell holds the value it stored, and a QN pin drives its inverse.

module DFFHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_ff @(posedge CLK) state <= D;

  assign QN = ~state;

endmodule

module DFFHQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_ff @(posedge CLK) state <= D;

  assign QN = ~state;

endmodule

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_ff @(posedge CLK) state <= D;

  assign QN = ~state;

endmodule

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_ff @(posedge CLK) state <= D;

  assign Q = state;

endmodule

module DFFLQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_ff @(negedge CLK) state <= D;

  assign QN = ~state;

endmodule

module DFFLQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_ff @(negedge CLK) state <= D;

  assign QN = ~state;

endmodule

module DFFLQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_ff @(negedge CLK) state <= D;

  assign QN = ~state;

endmodule

module DFFLQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_ff @(negedge CLK) state <= D;

  assign Q = state;

endmodule

module DHLx1_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_latch if (CLK) state <= D;

  assign Q = state;

endmodule

module DHLx2_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_latch if (CLK) state <= D;

  assign Q = state;

endmodule

module DHLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_latch if (CLK) state <= D;

  assign Q = state;

endmodule

module DLLx1_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_latch if (!CLK) state <= D;

  assign Q = state;

endmodule

module DLLx2_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_latch if (!CLK) state <= D;

  assign Q = state;

endmodule

module DLLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  logic state;

  always_latch if (!CLK) state <= D;

  assign Q = state;

endmodule

// Set wins while both are low, as in the cell's Liberty group
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  logic state;

  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      state <= 1'b1;
    end else if (!RESETN) begin
      state <= 1'b0;
    end else begin
      state <= D;
    end
  end

  assign QN = ~state;

endmodule
