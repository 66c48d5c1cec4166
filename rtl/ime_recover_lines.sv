// Line sweep of format and recovery, counter blocks in order through a ring of block slots

// Each block slot walks the 64 lines of one counter block, and its lines take slots from a
// shared pool so that many reads, pads, GHASH jobs and trials are in flight at once. Format
// encrypts zeros with one Ctr5 job a line and writes the line. Recovery reads the stored
// block and its lines, hashes each line once and tries minors upward from the stored one,
// one tag mask a trial, then hands the found block on in block order.
module ime_recover_lines
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter int unsigned LineSlots = (Cfg.aes_pipes > 1) ? 64 : 32,
    parameter int unsigned BlockSlots = (Cfg.aes_pipes > 1) ? Cfg.aes_pipes : 2,
    localparam int unsigned Pipes = Cfg.aes_pipes
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Sweep control
    input  logic                               start_i,
    input  logic                               format_i,
    input  logic         [                5:0] region_log2_i,
    input  logic         [GenerationWidth-1:0] generation_i,
    input  logic         [                3:0] stop_loss_i,
    input  logic                               halt_i,
    output logic                               done_o,
    output logic                               busy_o,
    output logic                               fault_valid_o,
    output fault_t                             fault_o,
    // Recovered counter blocks, in block order
    output logic                               block_valid_o,
    output logic         [  BlockIdxWidth-1:0] block_index_o,
    output logic         [      LineWidth-1:0] block_data_o,
    input  logic                               block_ready_i,
    // AES, tags below 2^(AesTagWidth-1)
    output logic                               aes_valid_o,
    output aes_req_t                           aes_req_o,
    input  logic                               aes_ready_i,
    input  logic         [          Pipes-1:0] aes_rsp_valid_i,
    input  aes_rsp_t     [          Pipes-1:0] aes_rsp_i,
    // GHASH
    output logic                               ghash_valid_o,
    output ghash_req_t                         ghash_req_o,
    input  logic                               ghash_ready_i,
    input  logic                               ghash_rsp_valid_i,
    input  ghash_rsp_t                         ghash_rsp_i,
    // Data lines
    output logic                               data_rd_valid_o,
    output data_rd_req_t                       data_rd_req_o,
    input  logic                               data_rd_ready_i,
    input  logic                               data_rd_rsp_valid_i,
    input  data_rd_rsp_t                       data_rd_rsp_i,
    output logic                               data_wr_valid_o,
    output data_wr_req_t                       data_wr_req_o,
    input  logic                               data_wr_ready_i,
    input  logic                               data_wr_rsp_valid_i,
    input  data_wr_rsp_t                       data_wr_rsp_i,
    // Counter block reads
    output logic                               meta_valid_o,
    output meta_req_t                          meta_req_o,
    input  logic                               meta_ready_i,
    input  logic                               meta_rsp_valid_i,
    input  meta_rsp_t                          meta_rsp_i
);

  localparam int unsigned SlotIdxWidth = $clog2(LineSlots);
  localparam int unsigned BlockSlotWidth = (BlockSlots > 1) ? $clog2(BlockSlots) : 1;
  localparam int unsigned Banks = 5;
  localparam int unsigned MaskBank = 4;
  localparam int unsigned CountWidth = $clog2(LinesPerPage + 1);
  localparam int unsigned PadCountWidth = 3;
  localparam logic [PadCountWidth-1:0] PadBlocks = PadCountWidth'(5);
  localparam logic [MaxMinorWidth-1:0] MinorMax = MaxMinorWidth'((1 << Cfg.minor_width) - 1);
  localparam logic [CountWidth-1:0] PageLines = CountWidth'(LinesPerPage);

  if (LineSlots > (1 << MemTagWidth) || LineSlots > (1 << (AesTagWidth - 1))) begin : g_tag_check
    $error("ime_recover_lines has more line slots than its tags can name");
  end

  typedef enum logic [3:0] {
    SlotFree,
    SlotRead,
    SlotPads,
    SlotHashReady,
    SlotHash,
    SlotTrialReady,
    SlotTrial,
    SlotWriteReady,
    SlotWrite
  } slot_state_e;

  typedef enum logic [1:0] {
    BlockIdle,
    BlockFetch,
    BlockLines
  } block_state_e;

  // Block whose first 64 bits, read as a MAC entry, are the given tag
  function automatic logic [BlockWidth-1:0] entry_block(logic [TagWidth-1:0] entry);
    logic [BlockWidth-1:0] block;
    block = '0;
    for (int i = 0; i < 8; i++) block[BlockWidth-1-8*i-:8] = entry[8*i+:8];
    return block;
  endfunction

  function automatic logic [BlockSlotWidth-1:0] next_ring(logic [BlockSlotWidth-1:0] ptr);
    return (32'(ptr) == BlockSlots - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sweep state
  // ---------------------------------------------------------------------------------------

  logic                                                   active_q;
  logic                                                   format_q;
  logic                                                   halted_q;
  logic         [ BlockIdxWidth-1:0]                      next_block_q;
  logic         [ BlockIdxWidth-1:0]                      block_count;
  logic         [    MajorWidth-1:0]                      format_major;
  logic                                                   halt;
  logic                                                   fault_q;

  block_state_e [    BlockSlots-1:0]                      bs_state_q;
  logic         [    BlockSlots-1:0]                      bs_sent_q;
  logic         [    BlockSlots-1:0][  BlockIdxWidth-1:0] bs_index_q;
  ctr_block_t   [    BlockSlots-1:0]                      bs_ctr_q;
  logic         [    BlockSlots-1:0][     CountWidth-1:0] bs_issued_q;
  logic         [    BlockSlots-1:0][     CountWidth-1:0] bs_finished_q;
  logic         [BlockSlotWidth-1:0]                      alloc_ptr_q;
  logic         [BlockSlotWidth-1:0]                      retire_ptr_q;

  slot_state_e  [     LineSlots-1:0]                      slot_state_q;
  slot_state_e  [     LineSlots-1:0]                      slot_state_d;
  logic         [     LineSlots-1:0][ BlockSlotWidth-1:0] slot_block_q;
  logic         [     LineSlots-1:0][PageOffsetWidth-1:0] slot_offset_q;
  logic         [     LineSlots-1:0][  MaxMinorWidth-1:0] slot_minor_q;
  logic         [     LineSlots-1:0][  MaxMinorWidth-1:0] slot_last_q;
  logic         [     LineSlots-1:0][  PadCountWidth-1:0] slot_pads_q;
  logic         [     LineSlots-1:0][  PadCountWidth-1:0] slot_pads_d;
  logic         [     LineSlots-1:0][       TagWidth-1:0] slot_value_q;

  assign block_count  = BlockIdxWidth'(1) << (region_log2_i - 6'd12);
  assign format_major = {generation_i, 33'd0};
  assign halt         = halt_i || fault_q || halted_q || !active_q;

  function automatic logic [LineIdxWidth-1:0] slot_line(int unsigned s);
    return {bs_index_q[slot_block_q[s]], slot_offset_q[s]};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Picks
  // ---------------------------------------------------------------------------------------

  logic                      free_any;
  logic [  SlotIdxWidth-1:0] free_idx;
  logic                      trial_any;
  logic [  SlotIdxWidth-1:0] trial_idx;
  logic                      hash_any;
  logic [  SlotIdxWidth-1:0] hash_idx;
  logic                      write_any;
  logic [  SlotIdxWidth-1:0] write_idx;
  logic                      waiting_any;
  logic                      issue_any;
  logic [BlockSlotWidth-1:0] issue_block;
  logic                      fetch_any;
  logic [BlockSlotWidth-1:0] fetch_block;
  logic                      fetch_owed;

  always_comb begin
    free_any    = 1'b0;
    free_idx    = '0;
    trial_any   = 1'b0;
    trial_idx   = '0;
    hash_any    = 1'b0;
    hash_idx    = '0;
    write_any   = 1'b0;
    write_idx   = '0;
    waiting_any = 1'b0;
    for (int s = LineSlots - 1; s >= 0; s--) begin
      if (slot_state_q[s] == SlotFree) begin
        free_any = 1'b1;
        free_idx = SlotIdxWidth'(s);
      end
      if (slot_state_q[s] == SlotTrialReady) begin
        trial_any = 1'b1;
        trial_idx = SlotIdxWidth'(s);
      end
      if (slot_state_q[s] == SlotHashReady) begin
        hash_any = 1'b1;
        hash_idx = SlotIdxWidth'(s);
      end
      if (slot_state_q[s] == SlotWriteReady) begin
        write_any = 1'b1;
        write_idx = SlotIdxWidth'(s);
      end
      if (slot_state_q[s] inside {SlotRead, SlotPads, SlotHash, SlotTrial, SlotWrite}) begin
        waiting_any = 1'b1;
      end
    end
  end

  // Oldest block slot with lines left, and the oldest one whose block is still to be read
  always_comb begin
    logic [BlockSlotWidth-1:0] b;
    issue_any   = 1'b0;
    issue_block = '0;
    fetch_any   = 1'b0;
    fetch_block = '0;
    fetch_owed  = 1'b0;
    b           = retire_ptr_q;
    for (int i = 0; i < BlockSlots; i++) begin
      if (!issue_any && bs_state_q[b] == BlockLines && bs_issued_q[b] != PageLines) begin
        issue_any   = 1'b1;
        issue_block = b;
      end
      if (!fetch_any && bs_state_q[b] == BlockFetch && !bs_sent_q[b]) begin
        fetch_any   = 1'b1;
        fetch_block = b;
      end
      b = next_ring(b);
    end
    for (int i = 0; i < BlockSlots; i++) begin
      if (bs_state_q[i] == BlockFetch && bs_sent_q[i]) fetch_owed = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request registers, each held until taken
  // ---------------------------------------------------------------------------------------

  logic                      meta_q_valid;
  logic [BlockSlotWidth-1:0] meta_q_block;
  logic                      rd_q_valid;
  logic [  SlotIdxWidth-1:0] rd_q_slot;
  logic                      aes_q_valid;
  logic [  SlotIdxWidth-1:0] aes_q_slot;
  logic                      ram_q_valid;
  logic                      ram_q_write;
  logic [  SlotIdxWidth-1:0] ram_q_slot;

  logic                      meta_fire;
  logic                      rd_fire;
  logic                      aes_fire;
  logic                      ghash_fire;
  logic                      wr_fire;
  logic                      load_fetch;
  logic                      load_line;
  logic                      load_trial;
  logic                      load_ram;
  logic                      load_ram_write;
  logic [  SlotIdxWidth-1:0] load_ram_slot;
  logic                      ram_free;

  assign meta_fire = meta_valid_o && meta_ready_i;
  assign rd_fire = data_rd_valid_o && data_rd_ready_i;
  assign aes_fire = aes_valid_o && aes_ready_i;
  assign ghash_fire = ghash_valid_o && ghash_ready_i;
  assign wr_fire = data_wr_valid_o && data_wr_ready_i;

  assign load_fetch = !halt && !format_q && fetch_any && (!meta_q_valid || meta_fire);
  assign load_line = !halt && issue_any && free_any &&
                     (format_q ? (!aes_q_valid || aes_fire) : (!rd_q_valid || rd_fire));
  assign load_trial = !halt && !format_q && trial_any && (!aes_q_valid || aes_fire);

  // The RAM output is the held request, so a new read waits until the last one is taken
  assign ram_free = !ram_q_valid || ghash_fire || wr_fire;
  assign load_ram = !halt && ram_free && (write_any || hash_any);
  assign load_ram_write = write_any;
  assign load_ram_slot = write_any ? write_idx : hash_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q_valid <= 1'b0;
      meta_q_block <= '0;
      rd_q_valid   <= 1'b0;
      rd_q_slot    <= '0;
      aes_q_valid  <= 1'b0;
      aes_q_slot   <= '0;
      ram_q_valid  <= 1'b0;
      ram_q_write  <= 1'b0;
      ram_q_slot   <= '0;
    end else begin
      if (load_fetch) begin
        meta_q_valid <= 1'b1;
        meta_q_block <= fetch_block;
      end else if (meta_fire) begin
        meta_q_valid <= 1'b0;
      end

      if (load_line && !format_q) begin
        rd_q_valid <= 1'b1;
        rd_q_slot  <= free_idx;
      end else if (rd_fire) begin
        rd_q_valid <= 1'b0;
      end

      if (load_line && format_q) begin
        aes_q_valid <= 1'b1;
        aes_q_slot  <= free_idx;
      end else if (load_trial) begin
        aes_q_valid <= 1'b1;
        aes_q_slot  <= trial_idx;
      end else if (aes_fire) begin
        aes_q_valid <= 1'b0;
      end

      if (load_ram) begin
        ram_q_valid <= 1'b1;
        ram_q_write <= load_ram_write;
        ram_q_slot  <= load_ram_slot;
      end else if (ghash_fire || wr_fire) begin
        ram_q_valid <= 1'b0;
      end
    end
  end

  // Counter block read
  always_comb begin
    meta_req_o       = '0;
    meta_req_o.write = 1'b0;
    meta_req_o.tag   = MemTagWidth'(meta_q_block);
    meta_req_o.level = '0;
    meta_req_o.index = bs_index_q[meta_q_block];
  end
  assign meta_valid_o = meta_q_valid;

  // Line read
  assign data_rd_valid_o    = rd_q_valid;
  assign data_rd_req_o.tag  = MemTagWidth'(rd_q_slot);
  assign data_rd_req_o.line = slot_line(32'(rd_q_slot));

  // Ctr5 pads for a format line, or one trial tag mask for a recovered line
  always_comb begin
    iv_t line_iv;
    line_iv.line = slot_line(32'(aes_q_slot));
    if (format_q) begin
      line_iv.major = format_major;
      line_iv.minor = '0;
    end else begin
      line_iv.major = bs_ctr_q[slot_block_q[aes_q_slot]].major;
      line_iv.minor = slot_minor_q[aes_q_slot];
    end
    aes_req_o      = '0;
    aes_req_o.kind = format_q ? AesCtr5 : AesSingle;
    aes_req_o.key  = KeyData;
    aes_req_o.tag  = AesTagWidth'(aes_q_slot);
    aes_req_o.msg  = format_q ? CmacMsgWidth'(line_iv) : CmacMsgWidth'({line_iv, 32'd1});
  end
  assign aes_valid_o = aes_q_valid;

  // ---------------------------------------------------------------------------------------
  // Line store: four cipher blocks and the mask or stored tag
  // ---------------------------------------------------------------------------------------

  logic [Banks-1:0]                   bank_we;
  logic [Banks-1:0][SlotIdxWidth-1:0] bank_waddr;
  logic [Banks-1:0][  BlockWidth-1:0] bank_wdata;
  logic [Banks-1:0][  BlockWidth-1:0] bank_rdata;
  logic [Pipes-1:0]                   lane_pad;
  logic [Pipes-1:0]                   lane_trial;
  logic [Pipes-1:0]                   lane_match;
  logic [Pipes-1:0][   SlotIdxWidth-1:0] lane_slot;
  logic [Pipes-1:0]                   lane_found;
  logic [Pipes-1:0][ BlockSlotWidth-1:0] lane_block;
  logic [Pipes-1:0][PageOffsetWidth-1:0] lane_offset;
  logic [Pipes-1:0][  MaxMinorWidth-1:0] lane_minor;

  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      lane_slot[p] = SlotIdxWidth'(aes_rsp_i[p].tag);
      lane_pad[p] = aes_rsp_valid_i[p] && format_q;
      lane_trial[p] = aes_rsp_valid_i[p] && !format_q;
      lane_match[p] = (mac_entry(aes_rsp_i[p].block) == slot_value_q[lane_slot[p]]);
      lane_found[p] = lane_trial[p] && lane_match[p] && slot_state_q[lane_slot[p]] == SlotTrial;
      lane_block[p] = slot_block_q[lane_slot[p]];
      lane_offset[p] = slot_offset_q[lane_slot[p]];
      lane_minor[p] = slot_minor_q[lane_slot[p]];
    end
  end

  // Pad J1 is the tag mask, J2 to J5 are the cipher blocks of a zero line
  always_comb begin
    int unsigned bank;
    bank       = 0;
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    if (data_rd_rsp_valid_i) begin
      for (int b = 0; b < 4; b++) begin
        bank_we[b]    = 1'b1;
        bank_waddr[b] = SlotIdxWidth'(data_rd_rsp_i.tag);
        bank_wdata[b] = line_block(data_rd_rsp_i.data, b);
      end
      bank_we[MaskBank]    = 1'b1;
      bank_waddr[MaskBank] = SlotIdxWidth'(data_rd_rsp_i.tag);
      bank_wdata[MaskBank] = entry_block(data_rd_rsp_i.user);
    end
    for (int p = 0; p < Pipes; p++) begin
      if (lane_pad[p]) begin
        bank = (aes_rsp_i[p].index == '0) ? MaskBank : 32'(aes_rsp_i[p].index) - 1;
        bank_we[bank]    = 1'b1;
        bank_waddr[bank] = SlotIdxWidth'(aes_rsp_i[p].tag);
        bank_wdata[bank] = aes_rsp_i[p].block;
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
        .re_i   (load_ram),
        .raddr_i(load_ram_slot),
        .rdata_o(bank_rdata[b])
    );
  end

  // GHASH of the stored line with the stored tag as mask, or of the pads with J1
  always_comb begin
    ghash_req_o          = '0;
    ghash_req_o.tag      = GhashTagWidth'(ram_q_slot);
    ghash_req_o.cipher   = {bank_rdata[3], bank_rdata[2], bank_rdata[1], bank_rdata[0]};
    ghash_req_o.mask     = bank_rdata[MaskBank];
    ghash_req_o.check    = 1'b0;
    ghash_req_o.expected = '0;
  end
  assign ghash_valid_o = ram_q_valid && !ram_q_write;

  assign data_wr_valid_o = ram_q_valid && ram_q_write;
  assign data_wr_req_o.tag = MemTagWidth'(ram_q_slot);
  assign data_wr_req_o.line = slot_line(32'(ram_q_slot));
  assign data_wr_req_o.data = blocks_line(
      {bank_rdata[3], bank_rdata[2], bank_rdata[1], bank_rdata[0]}
  );
  assign data_wr_req_o.user = slot_value_q[ram_q_slot];

  // ---------------------------------------------------------------------------------------
  // Line slots
  // ---------------------------------------------------------------------------------------

  logic [    LineSlots-1:0]                 missed;
  logic [    LineSlots-1:0]                 line_fail;
  logic [    LineSlots-1:0]                 write_error;
  logic [ SlotIdxWidth-1:0]                 write_slot;
  logic                                     write_finished;
  logic [   BlockSlots-1:0][CountWidth-1:0] finished_count;
  logic [MaxMinorWidth-1:0]                 issue_stored;
  logic [MaxMinorWidth-1:0]                 issue_last;
  logic [  MaxMinorWidth:0]                 issue_reach;

  // Trials run from the stored minor up to N ahead, never past the largest minor
  assign issue_stored = bs_ctr_q[issue_block].minor[bs_issued_q[issue_block][PageOffsetWidth-1:0]];
  assign issue_reach = {1'b0, issue_stored} + (MaxMinorWidth + 1)'(stop_loss_i);
  assign issue_last = (issue_reach > {1'b0, MinorMax}) ? MinorMax : issue_reach[MaxMinorWidth-1:0];

  always_comb begin
    slot_state_d = slot_state_q;
    missed       = '0;
    line_fail    = '0;
    write_error  = '0;
    for (int s = 0; s < LineSlots; s++) begin
      logic [PadCountWidth-1:0] pads;
      logic                     trial_back;
      logic                     trial_hit;
      pads       = slot_pads_q[s];
      trial_back = 1'b0;
      trial_hit  = 1'b0;

      // A Ctr5 job can return several pads of one line in one cycle
      for (int p = 0; p < Pipes; p++) begin
        if (lane_pad[p] && SlotIdxWidth'(aes_rsp_i[p].tag) == SlotIdxWidth'(s)) pads = pads + 1'b1;
        if (lane_trial[p] && SlotIdxWidth'(aes_rsp_i[p].tag) == SlotIdxWidth'(s)) begin
          trial_back = 1'b1;
          trial_hit  = lane_match[p];
        end
      end
      slot_pads_d[s] = pads;

      unique case (slot_state_q[s])
        SlotRead: begin
          if (data_rd_rsp_valid_i && SlotIdxWidth'(data_rd_rsp_i.tag) == SlotIdxWidth'(s)) begin
            if (data_rd_rsp_i.error) begin
              line_fail[s]    = 1'b1;
              slot_state_d[s] = SlotFree;
            end else begin
              slot_state_d[s] = SlotHashReady;
            end
          end
        end
        SlotPads: begin
          if (pads == PadBlocks) slot_state_d[s] = SlotHashReady;
        end
        SlotHash: begin
          if (ghash_rsp_valid_i && SlotIdxWidth'(ghash_rsp_i.tag) == SlotIdxWidth'(s)) begin
            slot_state_d[s] = format_q ? SlotWriteReady : SlotTrialReady;
          end
        end
        SlotTrial: begin
          if (trial_back) begin
            if (trial_hit) begin
              slot_state_d[s] = SlotFree;
            end else if (slot_minor_q[s] != slot_last_q[s]) begin
              missed[s]       = 1'b1;
              slot_state_d[s] = SlotTrialReady;
            end else begin
              line_fail[s]    = 1'b1;
              slot_state_d[s] = SlotFree;
            end
          end
        end
        SlotWrite: begin
          if (data_wr_rsp_valid_i && SlotIdxWidth'(data_wr_rsp_i.tag) == SlotIdxWidth'(s)) begin
            write_error[s]  = data_wr_rsp_i.error;
            slot_state_d[s] = SlotFree;
          end
        end
        default: ;
      endcase

      if (load_line && free_idx == SlotIdxWidth'(s)) begin
        slot_state_d[s] = format_q ? SlotPads : SlotRead;
      end
      if (load_trial && trial_idx == SlotIdxWidth'(s)) slot_state_d[s] = SlotTrial;
      if (load_ram && load_ram_slot == SlotIdxWidth'(s)) begin
        slot_state_d[s] = load_ram_write ? SlotWrite : SlotHash;
      end
    end

  end

  // Lines finish by a found trial on a lane or by one write response a cycle
  assign write_slot = SlotIdxWidth'(data_wr_rsp_i.tag);
  assign write_finished = data_wr_rsp_valid_i && slot_state_q[write_slot] == SlotWrite;

  always_comb begin
    for (int b = 0; b < BlockSlots; b++) begin
      finished_count[b] = CountWidth'(write_finished &&
                                      slot_block_q[write_slot] == BlockSlotWidth'(b));
      for (int p = 0; p < Pipes; p++) begin
        finished_count[b] = finished_count[b] +
                            CountWidth'(lane_found[p] && lane_block[p] == BlockSlotWidth'(b));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q  <= {LineSlots{SlotFree}};
      slot_block_q  <= '0;
      slot_offset_q <= '0;
      slot_minor_q  <= '0;
      slot_last_q   <= '0;
      slot_pads_q   <= '0;
    end else if (start_i) begin
      // A sweep ends only with no response owed, so every slot left over can be dropped
      slot_state_q <= {LineSlots{SlotFree}};
    end else begin
      slot_state_q <= slot_state_d;
      for (int s = 0; s < LineSlots; s++) begin
        if (load_line && free_idx == SlotIdxWidth'(s)) begin
          slot_block_q[s]  <= issue_block;
          slot_offset_q[s] <= bs_issued_q[issue_block][PageOffsetWidth-1:0];
          slot_minor_q[s]  <= format_q ? '0 : issue_stored;
          slot_last_q[s]   <= format_q ? '0 : issue_last;
          slot_pads_q[s]   <= '0;
        end else begin
          slot_pads_q[s] <= slot_pads_d[s];
          if (missed[s]) slot_minor_q[s] <= slot_minor_q[s] + 1'b1;
        end
      end
    end
  end

  // Tags are compared here, so the GHASH match flag is not needed
  logic unused_match;
  assign unused_match = ghash_rsp_i.match;

  // Tag of a format line, or the line's GHASH folded with its stored tag
  always_ff @(posedge clk_i) begin
    if (ghash_rsp_valid_i) slot_value_q[SlotIdxWidth'(ghash_rsp_i.tag)] <= ghash_rsp_i.tag_value;
  end

  // ---------------------------------------------------------------------------------------
  // Block slots
  // ---------------------------------------------------------------------------------------

  logic alloc;
  logic retire;
  logic retire_ready;

  assign alloc = active_q && !halt && (bs_state_q[alloc_ptr_q] == BlockIdle) &&
                 (next_block_q != block_count);
  assign retire_ready = (bs_state_q[retire_ptr_q] == BlockLines) &&
                        (bs_issued_q[retire_ptr_q] == PageLines) &&
                        (bs_finished_q[retire_ptr_q] == PageLines);
  assign retire = retire_ready && (format_q || block_ready_i);

  assign block_valid_o = retire_ready && !format_q && !halt;
  assign block_index_o = bs_index_q[retire_ptr_q];
  assign block_data_o = LineWidth'(bs_ctr_q[retire_ptr_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bs_state_q    <= {BlockSlots{BlockIdle}};
      bs_sent_q     <= '0;
      bs_index_q    <= '0;
      bs_ctr_q      <= '0;
      bs_issued_q   <= '0;
      bs_finished_q <= '0;
      alloc_ptr_q   <= '0;
      retire_ptr_q  <= '0;
    end else if (start_i) begin
      bs_state_q   <= {BlockSlots{BlockIdle}};
      bs_sent_q    <= '0;
      alloc_ptr_q  <= '0;
      retire_ptr_q <= '0;
    end else begin
      if (alloc) begin
        bs_state_q[alloc_ptr_q]    <= format_q ? BlockLines : BlockFetch;
        bs_sent_q[alloc_ptr_q]     <= 1'b0;
        bs_index_q[alloc_ptr_q]    <= next_block_q;
        bs_issued_q[alloc_ptr_q]   <= '0;
        bs_finished_q[alloc_ptr_q] <= '0;
        alloc_ptr_q                <= next_ring(alloc_ptr_q);
      end

      if (load_fetch) bs_sent_q[fetch_block] <= 1'b1;
      if (meta_rsp_valid_i && !meta_rsp_i.write) begin
        bs_ctr_q[BlockSlotWidth'(meta_rsp_i.tag)]   <= ctr_block_t'(meta_rsp_i.data);
        bs_state_q[BlockSlotWidth'(meta_rsp_i.tag)] <= BlockLines;
      end

      if (load_line) bs_issued_q[issue_block] <= bs_issued_q[issue_block] + 1'b1;

      for (int b = 0; b < BlockSlots; b++) begin
        if (!(alloc && alloc_ptr_q == BlockSlotWidth'(b))) begin
          bs_finished_q[b] <= bs_finished_q[b] + finished_count[b];
        end
      end

      // Found minors go into the block in place from their lanes, the major stays as stored
      for (int b = 0; b < BlockSlots; b++) begin
        for (int i = 0; i < LinesPerPage; i++) begin
          for (int p = 0; p < Pipes; p++) begin
            if (lane_found[p] && lane_block[p] == BlockSlotWidth'(b) &&
                lane_offset[p] == PageOffsetWidth'(i)) begin
              bs_ctr_q[b].minor[i] <= lane_minor[p];
            end
          end
        end
      end

      if (retire) begin
        bs_state_q[retire_ptr_q] <= BlockIdle;
        retire_ptr_q             <= next_ring(retire_ptr_q);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Progress, faults and the end of the sweep
  // ---------------------------------------------------------------------------------------

  logic all_retired;
  logic fail_any;
  logic [SlotIdxWidth-1:0] fail_idx;
  logic error_any;
  logic [SlotIdxWidth-1:0] error_idx;
  logic fetch_error;

  always_comb begin
    all_retired = 1'b1;
    for (int b = 0; b < BlockSlots; b++) begin
      if (bs_state_q[b] != BlockIdle) all_retired = 1'b0;
    end
    fail_any  = 1'b0;
    fail_idx  = '0;
    error_any = 1'b0;
    error_idx = '0;
    for (int s = LineSlots - 1; s >= 0; s--) begin
      if (line_fail[s]) begin
        fail_any = 1'b1;
        fail_idx = SlotIdxWidth'(s);
      end
      if (write_error[s]) begin
        error_any = 1'b1;
        error_idx = SlotIdxWidth'(s);
      end
    end
  end

  assign fetch_error = meta_rsp_valid_i && !meta_rsp_i.write && meta_rsp_i.error;

  assign busy_o = meta_q_valid || rd_q_valid || aes_q_valid || ram_q_valid || waiting_any ||
                  fetch_owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      format_q      <= 1'b0;
      halted_q      <= 1'b0;
      next_block_q  <= '0;
      fault_q       <= 1'b0;
      done_o        <= 1'b0;
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      done_o        <= 1'b0;
      fault_valid_o <= 1'b0;
      if (start_i) begin
        active_q     <= 1'b1;
        format_q     <= format_i;
        halted_q     <= 1'b0;
        next_block_q <= '0;
        fault_q      <= 1'b0;
      end else if (active_q) begin
        if (alloc) next_block_q <= next_block_q + 1'b1;
        if (halt_i) halted_q <= 1'b1;

        // A failed line or block read ends the sweep, a format write error is only reported
        if (!fault_q && fetch_error) begin
          fault_q <= 1'b1;
          fault_valid_o <= 1'b1;
          fault_o <= '{
              kind: FaultCounter,
              level: '0,
              index: LineIdxWidth'(bs_index_q[BlockSlotWidth'(meta_rsp_i.tag)])
          };
        end else if (!fault_q && fail_any) begin
          fault_q       <= 1'b1;
          fault_valid_o <= 1'b1;
          fault_o       <= '{kind: FaultRecovery, level: '0, index: slot_line(32'(fail_idx))};
        end else if (error_any) begin
          fault_valid_o <= 1'b1;
          fault_o       <= '{kind: FaultMemError, level: '0, index: slot_line(32'(error_idx))};
        end

        if (!busy_o && (halt_i || fault_q || halted_q ||
                        (all_retired && next_block_q == block_count))) begin
          active_q <= 1'b0;
          done_o   <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_valid_o && !aes_ready_i |=> aes_valid_o && $stable(
      aes_req_o
  ))
  else $error("ime_recover_lines AES request changed before it was taken");

  read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_rd_valid_o && !data_rd_ready_i |=> data_rd_valid_o && $stable(
      data_rd_req_o
  ))
  else $error("ime_recover_lines line read changed before it was taken");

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

  // Ctr5 jobs return in counter order, so two pads of one index never land in one cycle
  for (genvar p = 0; p < Pipes; p++) begin : g_lane_check
    for (genvar q = p + 1; q < Pipes; q++) begin : g_other
      one_pad_per_bank :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       lane_pad[p] && lane_pad[q] |-> aes_rsp_i[p].index != aes_rsp_i[q].index)
      else $error("ime_recover_lines two pads of one index in a cycle");
    end
  end

  responses_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_rd_rsp_valid_i |-> slot_state_q[SlotIdxWidth'(data_rd_rsp_i.tag)] == SlotRead)
  else $error("ime_recover_lines line data for a slot that did not read");

  blocks_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_block_q <= block_count)
  else $error("ime_recover_lines swept past the region");
`endif

endmodule
