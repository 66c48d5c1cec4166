// Tag, data and fetch stores of the counter cache

// Every store pin is driven from a register that is set one cycle ahead. The tag store has one
// RAM per way, so a change writes one way only, and every group of four ways has its own pin
// registers. The data store is cut into banks of 256 rows
// (16 macros each), and every bank has its own address and enable registers. Fetched blocks
// land in the fetch store by MSHR and are copied into the data store by the fill. The data and
// fetch read ports serve the pipeline first and the side readers (hash and write-back loaders)
// in the cycles the pipeline leaves free.
module ime_ctr_cache_store
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter type way_state_t = logic,
    localparam int unsigned Lines = Cfg.ctr_lines,
    localparam int unsigned Ways = Cfg.ctr_ways,
    localparam int unsigned Sets = Lines / Ways,
    localparam int unsigned Mshrs = Cfg.ctr_mshrs,
    localparam int unsigned SetIdxWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned LineAddrWidth = $clog2(Lines),
    localparam int unsigned MshrIdxWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Tag reads of the first stage, decided at the entry, writes decided by the fourth
    input  logic                                              tag_re_i,
    input  logic       [  SetIdxWidth-1:0]                    tag_raddr_i,
    output way_state_t [         Ways-1:0]                    tag_rdata_o,
    input  logic       [         Ways-1:0]                    tag_we_i,
    input  logic       [  SetIdxWidth-1:0]                    tag_waddr_i,
    input  way_state_t                                        tag_wdata_i,
    // Data reads: the pipeline's second stage, then the side readers
    input  logic                                              pipe_read_i,
    input  logic       [LineAddrWidth-1:0]                    pipe_row_i,
    input  logic       [              1:0]                    side_want_i,
    input  logic       [              1:0][LineAddrWidth-1:0] side_row_i,
    output logic       [              1:0]                    side_grant_o,
    output logic                                              side_starved_o,
    output logic       [    LineWidth-1:0]                    data_rdata_o,
    // Data writes decided by the fourth stage
    input  logic                                              data_we_i,
    input  logic       [LineAddrWidth-1:0]                    data_waddr_i,
    input  logic       [    LineWidth-1:0]                    data_wdata_i,
    // Fetched blocks, written as the memory master delivers them
    input  logic                                              fetch_we_i,
    input  logic       [ MshrIdxWidth-1:0]                    fetch_waddr_i,
    input  logic       [    LineWidth-1:0]                    fetch_wdata_i,
    // Fetch reads: the fill in the second stage, then the VERI hash loader
    input  logic                                              pipe_fetch_read_i,
    input  logic       [ MshrIdxWidth-1:0]                    pipe_fetch_idx_i,
    input  logic                                              veri_want_i,
    input  logic       [ MshrIdxWidth-1:0]                    veri_idx_i,
    output logic                                              veri_grant_o,
    output logic       [    LineWidth-1:0]                    fetch_rdata_o
);

  localparam int unsigned BankRows = (Lines > 256) ? 256 : Lines;
  localparam int unsigned Banks = Lines / BankRows;
  localparam int unsigned BankAddrWidth = $clog2(BankRows);
  localparam int unsigned BankIdxWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned FetchRows = (Mshrs < 16) ? 16 : Mshrs;
  localparam int unsigned FetchAddrWidth = $clog2(FetchRows);

  if (Banks * BankRows != Lines) begin : g_bank_check
    $error("ime_ctr_cache_store needs a line count that is a whole number of banks");
  end

  // The bank is the top of the row address
  function automatic logic [BankIdxWidth-1:0] bank_of(logic [LineAddrWidth-1:0] row);
    return (Banks > 1) ? BankIdxWidth'(row >> BankAddrWidth) : '0;
  endfunction

  // Tag store, one RAM a way, and pin registers for each group of ways. The copies are kept
  // apart in synthesis, because merged they would drive the macros of every way.
  localparam int unsigned GroupWays = (Ways < 4) ? Ways : 4;
  localparam int unsigned TagGroups = Ways / GroupWays;

  if (TagGroups * GroupWays != Ways) begin : g_group_check
    $error("ime_ctr_cache_store needs a way count that is a whole number of groups");
  end

  for (genvar g = 0; g < TagGroups; g++) begin : g_tag_group
    logic                         re_q;
    logic       [SetIdxWidth-1:0] raddr_q;
    logic       [  GroupWays-1:0] we_q;
    logic       [SetIdxWidth-1:0] waddr_q;
    way_state_t                   wdata_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        re_q    <= 1'b0;
        raddr_q <= '0;
        we_q    <= '0;
        waddr_q <= '0;
        wdata_q <= '0;
      end else begin
        re_q <= tag_re_i;
        if (tag_re_i) raddr_q <= tag_raddr_i;
        we_q <= tag_we_i[g*GroupWays+:GroupWays];
        if (tag_we_i != '0) begin
          waddr_q <= tag_waddr_i;
          wdata_q <= tag_wdata_i;
        end
      end
    end

    for (genvar w = 0; w < GroupWays; w++) begin : g_way
      ime_ram_1r1w #(
          .Depth(Sets),
          .Width($bits(way_state_t))
      ) u_tags (
          .clk_i  (clk_i),
          .we_i   (we_q[w]),
          .waddr_i(waddr_q),
          .wdata_i(wdata_q),
          .re_i   (re_q),
          .raddr_i(raddr_q),
          .rdata_o(tag_rdata_o[g*GroupWays+w])
      );
    end
  end

  // Data read port, the side readers take turns
  logic                     side_turn_q;
  logic                     side_pick;
  logic                     read_any;
  logic [LineAddrWidth-1:0] read_row;

  always_comb begin
    side_grant_o = '0;
    side_pick    = side_want_i[1] && (side_turn_q || !side_want_i[0]);
    if (!pipe_read_i && side_want_i != '0) side_grant_o[side_pick] = 1'b1;
  end

  assign read_any = pipe_read_i || (side_want_i != '0);
  assign read_row = pipe_read_i ? pipe_row_i : side_row_i[side_pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_turn_q    <= 1'b0;
      side_starved_o <= 1'b0;
    end else begin
      if (side_grant_o != '0) side_turn_q <= !side_pick;
      side_starved_o <= pipe_read_i && (side_want_i != '0);
    end
  end

  // Data store banks, each with its own pin registers. An address register loads only for its
  // own bank, so synthesis cannot merge the eight into one that drives 128 macros.
  logic [   LineWidth-1:0]                wdata_q;
  logic [       Banks-1:0][LineWidth-1:0] bank_rdata;
  logic [BankIdxWidth-1:0]                read_bank_q;
  logic [BankIdxWidth-1:0]                out_bank_q;

  // Loaded every cycle, the write enables say when it counts
  always_ff @(posedge clk_i) begin
    wdata_q <= data_wdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
      out_bank_q  <= '0;
    end else begin
      if (read_any) read_bank_q <= bank_of(read_row);
      out_bank_q <= read_bank_q;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic                     re_q;
    logic                     we_q;
    logic [BankAddrWidth-1:0] raddr_q;
    logic [BankAddrWidth-1:0] waddr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        re_q    <= 1'b0;
        we_q    <= 1'b0;
        raddr_q <= '0;
        waddr_q <= '0;
      end else begin
        re_q <= read_any && (bank_of(read_row) == BankIdxWidth'(b));
        we_q <= data_we_i && (bank_of(data_waddr_i) == BankIdxWidth'(b));
        if (read_any && bank_of(read_row) == BankIdxWidth'(b)) begin
          raddr_q <= BankAddrWidth'(read_row);
        end
        if (data_we_i && bank_of(data_waddr_i) == BankIdxWidth'(b)) begin
          waddr_q <= BankAddrWidth'(data_waddr_i);
        end
      end
    end

    ime_ram_1r1w #(
        .Depth(BankRows),
        .Width(LineWidth)
    ) u_data (
        .clk_i  (clk_i),
        .we_i   (we_q),
        .waddr_i(waddr_q),
        .wdata_i(wdata_q),
        .re_i   (re_q),
        .raddr_i(raddr_q),
        .rdata_o(bank_rdata[b])
    );
  end

  assign data_rdata_o = bank_rdata[out_bank_q];

  // Fetch store. The memory master drives the write pins from its response registers.
  logic                    fetch_re_q;
  logic [MshrIdxWidth-1:0] fetch_raddr_q;

  assign veri_grant_o = veri_want_i && !pipe_fetch_read_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_re_q    <= 1'b0;
      fetch_raddr_q <= '0;
    end else begin
      fetch_re_q <= pipe_fetch_read_i || veri_want_i;
      if (pipe_fetch_read_i) fetch_raddr_q <= pipe_fetch_idx_i;
      else if (veri_want_i) fetch_raddr_q <= veri_idx_i;
    end
  end

  // The store gets at least 16 rows, so the wrapper maps it to macros like the large build's.
  // Four rows of flops with their read mux would cost about 13,000 cells on the small build.
  ime_ram_1r1w #(
      .Depth(FetchRows),
      .Width(LineWidth)
  ) u_fetch (
      .clk_i  (clk_i),
      .we_i   (fetch_we_i),
      .waddr_i(FetchAddrWidth'(fetch_waddr_i)),
      .wdata_i(fetch_wdata_i),
      .re_i   (fetch_re_q),
      .raddr_i(FetchAddrWidth'(fetch_raddr_q)),
      .rdata_o(fetch_rdata_o)
  );

`ifndef SYNTHESIS
  one_side_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(side_grant_o))
  else $error("two side readers granted the data port");

  grant_when_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (side_grant_o & ~side_want_i) == '0)
  else $error("data port granted to a side reader that did not ask");

  pipeline_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_read_i |-> side_grant_o == '0)
  else $error("side reader granted over the pipeline");

  one_tag_write_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tag_we_i) || tag_we_i == '1)
  else $error("tag write of several ways but not a whole set");
`endif

endmodule
