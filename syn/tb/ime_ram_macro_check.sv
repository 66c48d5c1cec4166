// Random traffic against one RAM wrapper instance, checked against an array model

module ime_ram_macro_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter bit TwoPort = 1'b0,
    parameter int unsigned Cycles = 4000,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  localparam int unsigned Words = (Width + 31) / 32;
  localparam int unsigned ReportLimit = 5;

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;

  logic [    Width-1:0] model_mem      [Depth];
  logic [    Width-1:0] expected;
  logic                 expected_valid;

  if (TwoPort) begin : g_two
    ime_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk_i),
        .we_i   (we),
        .waddr_i(addr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end else begin : g_one
    ime_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int i = 0; i < Words; i++) word = (word << 32) | Width'($urandom());
    return word;
  endfunction

  // Half the accesses go to a few hot words, so reads meet writes and row edges often
  function automatic logic [AddrWidth-1:0] random_addr();
    int unsigned pick;
    pick = $urandom_range(7);
    case (pick)
      0: return '0;
      1: return AddrWidth'(Depth - 1);
      2: return AddrWidth'(Depth / 2);
      3: return AddrWidth'(($urandom() % 4));
      default: return AddrWidth'($urandom() % Depth);
    endcase
  endfunction

  // Array model of the wrapper, a same-edge read sees the old word
  always @(posedge clk_i) begin
    if (TwoPort) begin
      if (we) model_mem[addr] <= wdata;
      if (re) begin
        expected <= model_mem[raddr];
        expected_valid <= 1'b1;
      end
    end else if (req) begin
      if (we) begin
        model_mem[addr] <= wdata;
      end else begin
        expected <= model_mem[addr];
        expected_valid <= 1'b1;
      end
    end
  end

  // Drive and check on the falling edge
  initial begin
    expected_valid = 1'b0;
    passed_o = 0;
    failed_o = 0;
    done_o = 1'b0;
    req = 1'b0;
    we = 1'b0;
    re = 1'b0;
    addr = '0;
    raddr = '0;
    wdata = '0;

    // Fill every word first so no read returns X
    for (int unsigned a = 0; a < Depth; a++) begin
      @(negedge clk_i);
      req = 1'b1;
      we = 1'b1;
      re = 1'b0;
      addr = AddrWidth'(a);
      wdata = random_word();
    end

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (expected_valid) begin
        if (rdata === expected) begin
          passed_o++;
        end else begin
          failed_o++;
          if (failed_o <= ReportLimit) begin
            $display("FAIL %0dx%0d %s cycle %0d: read %h, expected %h", Depth, Width,
                     TwoPort ? "1r1w" : "1p", cycle, rdata, expected);
          end
        end
      end
      req   = ($urandom_range(3) != 0);
      we    = ($urandom_range(1) != 0);
      re    = ($urandom_range(3) != 0);
      addr  = random_addr();
      raddr = ($urandom_range(3) == 0) ? addr : random_addr();
      wdata = random_word();
    end

    @(negedge clk_i);
    req = 1'b0;
    we = 1'b0;
    re = 1'b0;
    done_o = 1'b1;
  end

endmodule
