// Behavioural model of the ASAP7 integrated clock gate, for Verilator, which takes no UDP
// tables. The enable or the scan enable is latched while CLK is low.

module ICGx1_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic state;

  always_latch if (!CLK) state = ENA || SE;

  assign GCLK = CLK && state;

endmodule
