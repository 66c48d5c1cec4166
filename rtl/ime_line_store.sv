// Line store of lines and pads, one row per line in flight

// A row holds a line (four blocks, its user bits and its error flag) and one or more sets of
// five pad blocks, each set the result of one Ctr5 job. Pad blocks from the AES lanes are
// registered and written in the next cycle, one RAM per set and counter index, so the blocks
// of one cycle never meet on a RAM and every pad RAM pin comes from a flop. With LineStage
// set, lines are registered the same way. One read returns the whole row a cycle after
// read_i, and the outputs hold until the next read.
module ime_line_store #(
    parameter int unsigned Rows = 64,
    parameter int unsigned PadSets = 2,
    parameter int unsigned Lanes = 4,
    parameter bit LineStage = 1'b0,
    localparam int unsigned RowWidth = $clog2(Rows),
    localparam int unsigned SetWidth = (PadSets > 1) ? $clog2(PadSets) : 1,
    localparam int unsigned BlockWidth = ime_pkg::BlockWidth,
    localparam int unsigned PadBlocks = 5,
    localparam int unsigned DataBlocks = 4
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // Pad blocks from the AES lanes, index is the counter value minus one
    input  logic [             Lanes-1:0]                                 pad_valid_i,
    input  logic [             Lanes-1:0][  SetWidth-1:0]                 pad_set_i,
    input  logic [             Lanes-1:0][  RowWidth-1:0]                 pad_row_i,
    input  logic [             Lanes-1:0][           2:0]                 pad_index_i,
    input  logic [             Lanes-1:0][BlockWidth-1:0]                 pad_block_i,
    // Last block of a pad job, at most one a set in a cycle
    output logic [           PadSets-1:0]                                 pad_done_o,
    output logic [           PadSets-1:0][  RowWidth-1:0]                 pad_done_row_o,
    // Line from memory
    input  logic                                                          line_valid_i,
    input  logic [          RowWidth-1:0]                                 line_row_i,
    input  logic [ime_pkg::LineWidth-1:0]                                 line_data_i,
    input  logic [ ime_pkg::TagWidth-1:0]                                 line_user_i,
    input  logic                                                          line_error_i,
    // Read of one row
    input  logic                                                          read_i,
    input  logic [          RowWidth-1:0]                                 read_row_i,
    output logic [        DataBlocks-1:0][BlockWidth-1:0]                 cipher_o,
    output logic [ ime_pkg::TagWidth-1:0]                                 user_o,
    output logic                                                          error_o,
    output logic [           PadSets-1:0][ PadBlocks-1:0][BlockWidth-1:0] pad_o
);

  localparam int unsigned PadRams = PadSets * PadBlocks;
  localparam int unsigned HeadWidth = BlockWidth + ime_pkg::TagWidth + 1;

  // Lane to pad RAM. Data and row come from the last lane that matches, lane 0 otherwise,
  // because a zero default would gate every data bit. With one lane every RAM shares one
  // data and row register.
  logic [PadRams-1:0]                 pad_we;
  logic [PadRams-1:0][  RowWidth-1:0] pad_waddr;
  logic [PadRams-1:0][BlockWidth-1:0] pad_wdata;
  logic [PadRams-1:0]                 pad_we_q;
  logic [PadRams-1:0][  RowWidth-1:0] pad_waddr_q;
  logic [PadRams-1:0][BlockWidth-1:0] pad_wdata_q;

  always_comb begin
    for (int unsigned r = 0; r < PadRams; r++) begin
      pad_we[r]    = 1'b0;
      pad_waddr[r] = pad_row_i[0];
      pad_wdata[r] = pad_block_i[0];
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (pad_valid_i[l] && (32'(pad_set_i[l]) * PadBlocks + 32'(pad_index_i[l]) == r)) begin
          pad_we[r]    = 1'b1;
          pad_waddr[r] = pad_row_i[l];
          pad_wdata[r] = pad_block_i[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_we_q <= '0;
    end else begin
      pad_we_q <= pad_we;
    end
  end

  if (Lanes == 1) begin : g_pad_shared
    logic [  RowWidth-1:0] waddr_q;
    logic [BlockWidth-1:0] wdata_q;

    always_ff @(posedge clk_i) begin
      waddr_q <= pad_row_i[0];
      wdata_q <= pad_block_i[0];
    end

    for (genvar r = 0; r < PadRams; r++) begin : g_ram
      assign pad_waddr_q[r] = waddr_q;
      assign pad_wdata_q[r] = wdata_q;
    end

    logic [PadRams-1:0][  RowWidth-1:0] unused_waddr;
    logic [PadRams-1:0][BlockWidth-1:0] unused_wdata;

    assign unused_waddr = pad_waddr;
    assign unused_wdata = pad_wdata;
  end else begin : g_pad_each
    always_ff @(posedge clk_i) begin
      pad_waddr_q <= pad_waddr;
      pad_wdata_q <= pad_wdata;
    end
  end

  for (genvar r = 0; r < PadRams; r++) begin : g_pad
    ime_ram_1r1w #(
        .Depth(Rows),
        .Width(BlockWidth)
    ) u_pad (
        .clk_i  (clk_i),
        .we_i   (pad_we_q[r]),
        .waddr_i(pad_waddr_q[r]),
        .wdata_i(pad_wdata_q[r]),
        .re_i   (read_i),
        .raddr_i(read_row_i),
        .rdata_o(pad_o[r/PadBlocks][r%PadBlocks])
    );
  end

  // Jobs end with their last counter block, which ime_aes issues last
  always_comb begin
    for (int unsigned s = 0; s < PadSets; s++) begin
      pad_done_o[s]     = pad_we_q[s*PadBlocks+PadBlocks-1];
      pad_done_row_o[s] = pad_waddr_q[s*PadBlocks+PadBlocks-1];
    end
  end

  // A line is written in the cycle it arrives, or a cycle later from registers, which the
  // read side cannot afford because it reads an arriving line in the next cycle
  logic                          line_we;
  logic [          RowWidth-1:0] line_waddr;
  logic [ime_pkg::LineWidth-1:0] line_wdata;
  logic [ ime_pkg::TagWidth-1:0] line_wuser;
  logic                          line_werror;

  if (LineStage) begin : g_line_stage
    logic                          we_q;
    logic [          RowWidth-1:0] waddr_q;
    logic [ime_pkg::LineWidth-1:0] wdata_q;
    logic [ ime_pkg::TagWidth-1:0] wuser_q;
    logic                          werror_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        we_q <= 1'b0;
      end else begin
        we_q <= line_valid_i;
      end
    end

    // Loaded every cycle, the registered enable picks the line
    always_ff @(posedge clk_i) begin
      waddr_q  <= line_row_i;
      wdata_q  <= line_data_i;
      wuser_q  <= line_user_i;
      werror_q <= line_error_i;
    end

    assign line_we     = we_q;
    assign line_waddr  = waddr_q;
    assign line_wdata  = wdata_q;
    assign line_wuser  = wuser_q;
    assign line_werror = werror_q;

`ifndef SYNTHESIS
    // A registered line lands a cycle late, and its row must not be read in that cycle
    line_stage_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     read_i && we_q |-> read_row_i != waddr_q)
    else $error("ime_line_store row read in the cycle its registered line is written");
`endif
  end else begin : g_line_direct
    assign line_we     = line_valid_i;
    assign line_waddr  = line_row_i;
    assign line_wdata  = line_data_i;
    assign line_wuser  = line_user_i;
    assign line_werror = line_error_i;
  end

  // Cipher blocks, the first with the user bits and the error flag
  logic [HeadWidth-1:0] head;

  ime_ram_1r1w #(
      .Depth(Rows),
      .Width(HeadWidth)
  ) u_head (
      .clk_i  (clk_i),
      .we_i   (line_we),
      .waddr_i(line_waddr),
      .wdata_i({line_werror, line_wuser, ime_pkg::line_block(line_wdata, 0)}),
      .re_i   (read_i),
      .raddr_i(read_row_i),
      .rdata_o(head)
  );

  assign {error_o, user_o, cipher_o[0]} = head;

  for (genvar b = 1; b < DataBlocks; b++) begin : g_cipher
    ime_ram_1r1w #(
        .Depth(Rows),
        .Width(BlockWidth)
    ) u_cipher (
        .clk_i  (clk_i),
        .we_i   (line_we),
        .waddr_i(line_waddr),
        .wdata_i(ime_pkg::line_block(line_wdata, b)),
        .re_i   (read_i),
        .raddr_i(read_row_i),
        .rdata_o(cipher_o[b])
    );
  end

`ifndef SYNTHESIS
  logic pad_clash;

  always_comb begin
    pad_clash = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned m = l + 1; m < Lanes; m++) begin
        if (pad_valid_i[l] && pad_valid_i[m] && pad_set_i[l] == pad_set_i[m] &&
            pad_index_i[l] == pad_index_i[m])
          pad_clash = 1'b1;
      end
    end
  end

  // Two blocks of one set and index in a cycle would overwrite each other
  pad_ram_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pad_clash)
  else $error("ime_line_store two pad blocks for one RAM in a cycle");

  pad_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pad_valid_i != '0) |-> (pad_we != '0))
  else $error("ime_line_store pad block outside its sets");
`endif

endmodule
