// Check counts, clock and reset of a unit bench that counts every check

int passed = 0;
int failed = 0;

function automatic void check(bit ok, string what);
  if (ok) begin
    passed++;
  end else begin
    failed++;
    if (failed < 40) $display("FAIL %s", what);
  end
endfunction

logic clk = 1'b0;
logic rst_n = 1'b1;
int   cycle = 0;

always #1 clk = ~clk;

// Reset falls at the start so every stand-in leaves time zero in reset
initial #0.1 rst_n = 1'b0;

always @(posedge clk) cycle <= cycle + 1;
