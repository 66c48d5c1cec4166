// Line side of format and recovery: reads, pads, GHASH and format writes, in line order

// Lines take ring slots in line order, slot = line mod LineSlots. In recovery a line is read
// into the line banks, and once its data is in and its counter block is stored, its GHASH
// goes out with the stored tag as the mask and the line's stored minor in the request tag.
// In format a line takes one Ctr5 job, its pads fill the banks, its GHASH gives its tag, and
// the line is written with the tag that the trial ring keeps for it. A slot is free again
// when the trial side has finished its line (recovery) or its write has been taken (format).
module ime_recover_lines
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter int unsigned LineSlots = 32,
    parameter int unsigned BlockSlots = 2,
    localparam int unsigned Pipes = Cfg.aes_pipes,
    localparam int unsigned SlotIdxWidth = $clog2(LineSlots),
    localparam int unsigned BlockSlotWidth = $clog2(BlockSlots),
    localparam int unsigned CountWidth = LineIdxWidth + 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Sweep control
    input  logic                                            start_i,
    input  logic                                            format_i,
    input  logic         [                             5:0] region_log2_i,
    input  logic         [             GenerationWidth-1:0] generation_i,
    input  logic                                            halt_i,
    output logic                                            finished_o,
    output logic                                            idle_o,
    output logic                                            fault_valid_o,
    output fault_t                                          fault_o,
    // Lines the trial side has finished, in recovery
    input  logic         [                  SlotIdxWidth:0] trials_done_i,
    // Stored counter blocks and their minors, read through the tree's node store
    input  logic         [                  BlockSlots-1:0] slot_stored_i,
    output logic                                            minor_want_o,
    output logic         [              BlockSlotWidth-1:0] minor_slot_o,
    input  logic                                            minor_take_i,
    output logic                                            minor_hold_o,
    input  logic         [LinesPerPage-1:0][MaxMinorWidth-1:0] stored_minor_i,
    // Tag of a format line, from the trial ring
    output logic                                            tag_read_o,
    output logic         [                   SlotIdxWidth-1:0] tag_row_o,
    input  logic         [                    TagWidth-1:0] tag_i,
    // Format pads
    output logic                                            aes_valid_o,
    output aes_req_t                                        aes_req_o,
    input  logic                                            aes_ready_i,
    input  logic         [                       Pipes-1:0] aes_rsp_valid_i,
    input  aes_rsp_t     [                       Pipes-1:0] aes_rsp_i,
    // GHASH
    output logic                                            ghash_valid_o,
    output ghash_req_t                                      ghash_req_o,
    input  logic                                            ghash_ready_i,
    input  logic                                            ghash_rsp_valid_i,
    // Data lines, the line data straight into the banks and the answer a cycle later
    output logic                                            data_rd_valid_o,
    output data_rd_req_t                                    data_rd_req_o,
    input  logic                                            data_rd_ready_i,
    input  logic                                            data_rd_rsp_valid_i,
    input  data_rd_rsp_t                                    data_rd_rsp_i,
    input  logic                                            read_done_i,
    input  logic         [                SlotIdxWidth-1:0] read_done_tag_i,
    output logic                                            data_wr_valid_o,
    output data_wr_req_t                                    data_wr_req_o,
    input  logic                                            data_wr_ready_i,
    input  logic                                            write_done_i,
    input  logic         [                SlotIdxWidth-1:0] write_done_tag_i,
    input  logic                                            write_done_error_i
);

  localparam int unsigned Banks = 5;
  localparam int unsigned MaskBank = 4;
  localparam int unsigned OutWidth = SlotIdxWidth + 1;
  localparam logic [OutWidth-1:0] Slots = OutWidth'(LineSlots);

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;

  // The stored tag in the top half of the mask bank, the read error in its lowest bit
  function automatic logic [BlockWidth-1:0] mask_row(logic [TagWidth-1:0] user, logic error);
    logic [BlockWidth-1:0] row;
    row = '0;
    for (int i = 0; i < 8; i++) row[BlockWidth-1-8*i-:8] = user[8*i+:8];
    row[0] = error;
    return row;
  endfunction

  logic   active_q;
  logic   format_q;
  logic   fault_q;
  logic   halt;
  count_t total;
  count_t issue_q;
  count_t hash_q;
  count_t write_q;
  count_t answer_q;
  logic [OutWidth-1:0] free_line;
  logic   room;

  assign total     = count_t'(1) << (region_log2_i - 6'd6);
  assign halt      = halt_i || fault_q || !active_q;
  assign free_line = format_q ? OutWidth'(write_q) : OutWidth'(trials_done_i);
  assign room      = (OutWidth'(issue_q) - free_line) != Slots;

  // ---------------------------------------------------------------------------------------
  // Line reads and format pads, in line order
  // ---------------------------------------------------------------------------------------

  logic   issue_can;
  logic   rd_hold_q;
  logic   aes_hold_q;
  logic   rd_fire;
  logic   aes_fire;
  logic   [OutWidth-1:0] reads_out_q;
  logic   [OutWidth-1:0] pads_out_q;

  assign issue_can = !halt && (issue_q != total) && room;
  assign data_rd_valid_o = rd_hold_q || (issue_can && !format_q);
  assign aes_valid_o = aes_hold_q || (issue_can && format_q);
  assign rd_fire = data_rd_valid_o && data_rd_ready_i;
  assign aes_fire = aes_valid_o && aes_ready_i;

  assign data_rd_req_o.tag  = MemTagWidth'(SlotIdxWidth'(issue_q));
  assign data_rd_req_o.line = issue_q[LineIdxWidth-1:0];

  always_comb begin
    iv_t line_iv;
    line_iv.line   = issue_q[LineIdxWidth-1:0];
    line_iv.major  = {generation_i, 33'd0};
    line_iv.minor  = '0;
    aes_req_o      = '0;
    aes_req_o.kind = AesCtr5;
    aes_req_o.key  = KeyData;
    aes_req_o.tag  = AesTagWidth'(SlotIdxWidth'(issue_q));
    aes_req_o.msg  = CmacMsgWidth'(line_iv);
  end

  // A Ctr5 job ends with its fifth block
  logic [Pipes-1:0] pads_last;

  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      pads_last[p] = aes_rsp_valid_i[p] && format_q && (aes_rsp_i[p].index == 3'd4);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hold_q   <= 1'b0;
      aes_hold_q  <= 1'b0;
      reads_out_q <= '0;
      pads_out_q  <= '0;
    end else begin
      rd_hold_q   <= data_rd_valid_o && !data_rd_ready_i;
      aes_hold_q  <= aes_valid_o && !aes_ready_i;
      reads_out_q <= reads_out_q + OutWidth'(rd_fire) - OutWidth'(read_done_i);
      pads_out_q  <= pads_out_q + OutWidth'(aes_fire) - OutWidth'($countones(pads_last));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Line banks: four cipher blocks and the mask
  // ---------------------------------------------------------------------------------------

  // In recovery a bank holds the line from memory and the stored tag, in format the pads J2
  // to J5 and the tag mask J1 of a zero line
  logic  [Banks-1:0]                 bank_we;
  slot_t [Banks-1:0]                 bank_waddr;
  logic  [Banks-1:0][BlockWidth-1:0] bank_wdata;
  logic  [Banks-1:0][BlockWidth-1:0] bank_rdata;
  logic                              bank_read_q;
  logic                              bank_write_q;
  slot_t                             bank_row_q;

  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    if (format_q) begin
      for (int p = 0; p < Pipes; p++) begin
        if (aes_rsp_valid_i[p]) begin
          for (int b = 0; b < Banks; b++) begin
            if (32'(aes_rsp_i[p].index) == ((b == MaskBank) ? 0 : b + 1)) begin
              bank_we[b]    = 1'b1;
              bank_waddr[b] = slot_t'(aes_rsp_i[p].tag);
              bank_wdata[b] = aes_rsp_i[p].block;
            end
          end
        end
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        bank_we[b]    = data_rd_rsp_valid_i;
        bank_waddr[b] = slot_t'(data_rd_rsp_i.tag);
        bank_wdata[b] = (b == MaskBank) ? mask_row(data_rd_rsp_i.user, data_rd_rsp_i.error) :
                                          line_block(data_rd_rsp_i.data, b);
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    ime_ram_1r1w #(
        .Depth(LineSlots),
        .Width(BlockWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (bank_read_q),
        .raddr_i(bank_row_q),
        .rdata_o(bank_rdata[b])
    );
  end

  // Lines whose data or pads are in
  logic [LineSlots-1:0] arrived_q;
  logic [LineSlots-1:0] arrived_set;

  always_comb begin
    arrived_set = '0;
    if (read_done_i) arrived_set[slot_t'(read_done_tag_i)] = 1'b1;
    for (int p = 0; p < Pipes; p++) begin
      if (pads_last[p]) arrived_set[slot_t'(aes_rsp_i[p].tag)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bank reads, in line order: GHASH of each line, then in format its write
  // ---------------------------------------------------------------------------------------

  // The banks are read from registers into an empty output stage, which holds until its
  // request is taken. A format write goes ahead of a GHASH, so that slots come free.
  logic                          out_valid_q;
  logic                          out_write_q;
  logic [LineIdxWidth-1:0]       out_line_q;
  logic                          out_leave;
  logic                          out_error;
  logic                          port_free;
  logic                          hash_ready;
  logic                          hash_take;
  logic                          write_take;
  logic                          ghash_fire;
  logic                          wr_fire;
  logic [OutWidth-1:0]           ghash_out_q;
  logic [OutWidth-1:0]           writes_out_q;
  logic [BlockSlotWidth-1:0]     hash_block;

  assign hash_block = hash_q[6+:BlockSlotWidth];
  assign port_free  = !bank_read_q && (!out_valid_q || out_leave);
  assign write_take = format_q && !halt && port_free && (write_q != answer_q) &&
                      (writes_out_q != Slots - 1'b1);
  assign hash_ready = !halt && port_free && !write_take && (hash_q != issue_q) &&
                      arrived_q[SlotIdxWidth'(hash_q)] && (format_q || slot_stored_i[hash_block]);
  assign hash_take  = hash_ready && (format_q || minor_take_i);

  assign minor_want_o = hash_ready && !format_q;
  assign minor_slot_o = hash_block;
  assign minor_hold_o = !format_q && ((bank_read_q && !bank_write_q) || (out_valid_q && !out_leave));

  // Recovery GHASH carries the stored tag as its mask and the stored minor in its tag
  assign out_error = !format_q && !out_write_q && bank_rdata[MaskBank][0];

  always_comb begin
    ghash_req_o        = '0;
    ghash_req_o.cipher = {bank_rdata[3], bank_rdata[2], bank_rdata[1], bank_rdata[0]};
    if (format_q) begin
      ghash_req_o.tag  = GhashTagWidth'(SlotIdxWidth'(out_line_q));
      ghash_req_o.mask = bank_rdata[MaskBank];
    end else begin
      ghash_req_o.tag = GhashTagWidth'({stored_minor_i[out_line_q[PageOffsetWidth-1:0]],
                                        out_line_q[GhashTagWidth-MaxMinorWidth-1:0]});
      ghash_req_o.mask = {bank_rdata[MaskBank][BlockWidth-1-:TagWidth], TagWidth'(0)};
    end
  end

  assign ghash_valid_o = out_valid_q && !out_write_q && !out_error;
  assign ghash_fire = ghash_valid_o && ghash_ready_i;

  assign data_wr_valid_o = out_valid_q && out_write_q;
  assign data_wr_req_o.tag = MemTagWidth'(SlotIdxWidth'(out_line_q));
  assign data_wr_req_o.line = out_line_q;
  assign data_wr_req_o.data = blocks_line(
      {bank_rdata[3], bank_rdata[2], bank_rdata[1], bank_rdata[0]}
  );
  assign data_wr_req_o.user = tag_i;
  assign wr_fire = data_wr_valid_o && data_wr_ready_i;

  assign out_leave  = out_error || ghash_fire || wr_fire;
  assign tag_read_o = bank_read_q && bank_write_q;
  assign tag_row_o  = bank_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_read_q  <= 1'b0;
      bank_write_q <= 1'b0;
      bank_row_q   <= '0;
      out_valid_q  <= 1'b0;
      out_write_q  <= 1'b0;
      out_line_q   <= '0;
      arrived_q    <= '0;
      ghash_out_q  <= '0;
      writes_out_q <= '0;
    end else begin
      bank_read_q  <= hash_take || write_take;
      bank_write_q <= write_take;
      bank_row_q   <= write_take ? SlotIdxWidth'(write_q) : SlotIdxWidth'(hash_q);
      if (hash_take || write_take) begin
        out_line_q <= write_take ? write_q[LineIdxWidth-1:0] : hash_q[LineIdxWidth-1:0];
      end
      if (bank_read_q) begin
        out_valid_q <= 1'b1;
        out_write_q <= bank_write_q;
      end else if (out_leave) begin
        out_valid_q <= 1'b0;
      end
      arrived_q    <= (arrived_q | arrived_set) &
                      ~(hash_take ? (LineSlots'(1) << SlotIdxWidth'(hash_q)) : '0);
      ghash_out_q  <= ghash_out_q + OutWidth'(ghash_fire) - OutWidth'(ghash_rsp_valid_i);
      writes_out_q <= writes_out_q + OutWidth'(wr_fire) - OutWidth'(write_done_i);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Progress and faults
  // ---------------------------------------------------------------------------------------

  // Writes in flight are all among the last LineSlots lines taken, so a B names its line by
  // its slot's distance behind the next write
  logic [LineIdxWidth-1:0] error_line;

  assign error_line = write_q[LineIdxWidth-1:0] - 1'b1 -
                      LineIdxWidth'(slot_t'(SlotIdxWidth'(write_q) - 1'b1 - slot_t'(write_done_tag_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      format_q      <= 1'b0;
      fault_q       <= 1'b0;
      issue_q       <= '0;
      hash_q        <= '0;
      write_q       <= '0;
      answer_q      <= '0;
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      fault_valid_o <= 1'b0;
      if (start_i) begin
        active_q <= 1'b1;
        format_q <= format_i;
        fault_q  <= 1'b0;
        issue_q  <= '0;
        hash_q   <= '0;
        write_q  <= '0;
        answer_q <= '0;
      end else begin
        if (rd_fire || aes_fire) issue_q <= issue_q + 1'b1;
        if (hash_take) hash_q <= hash_q + 1'b1;
        if (write_take) write_q <= write_q + 1'b1;
        if (ghash_rsp_valid_i) answer_q <= answer_q + 1'b1;

        // A line read with an error ends recovery, a format write error is only reported
        if (out_valid_q && out_error && !fault_q) begin
          fault_q       <= 1'b1;
          fault_valid_o <= 1'b1;
          fault_o       <= '{kind: FaultRecovery, level: '0, index: out_line_q};
        end else if (write_done_i && write_done_error_i) begin
          fault_valid_o <= 1'b1;
          fault_o       <= '{kind: FaultMemError, level: '0, index: error_line};
        end
        if (idle_o && (halt_i || fault_q || finished_o)) active_q <= 1'b0;
      end
    end
  end

  assign idle_o = !rd_hold_q && !aes_hold_q && (reads_out_q == '0) && (pads_out_q == '0) &&
                  !bank_read_q && !out_valid_q && (ghash_out_q == '0) && (writes_out_q == '0);
  assign finished_o = format_q ? (write_q == total) : (hash_q == total);

`ifndef SYNTHESIS
  read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_rd_valid_o && !data_rd_ready_i |=> data_rd_valid_o && $stable(
      data_rd_req_o
  ))
  else $error("ime_recover_lines line read changed before it was taken");

  pads_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_valid_o && !aes_ready_i |=> aes_valid_o && $stable(
      aes_req_o
  ))
  else $error("ime_recover_lines pad request changed before it was taken");

  ghash_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_valid_o && !ghash_ready_i |=> ghash_valid_o && $stable(
      ghash_req_o
  ))
  else $error("ime_recover_lines GHASH request changed before it was taken");

  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_wr_valid_o && !data_wr_ready_i |=> data_wr_valid_o && $stable(
      data_wr_req_o
  ))
  else $error("ime_recover_lines line write changed before it was taken");

  answers_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_done_i |-> !arrived_q[slot_t'(read_done_tag_i)])
  else $error("ime_recover_lines line data for a slot that already has it");

  ring_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (OutWidth'(issue_q) - free_line) <= Slots)
  else $error("ime_recover_lines ring holds more lines than slots");

  lines_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_q <= total)
  else $error("ime_recover_lines swept past the region");
`endif

endmodule
