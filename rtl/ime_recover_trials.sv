// Trial decryption of recovery, in line order

// Each GHASH answer leaves a line's stored tag xor its GHASH, and the stored minor, in a ring
// row of the line's slot. The trials then ask for the tag masks of the minors from the stored
// one up to N ahead (never past the largest minor), one AES block each and back to back, with
// the slot and the trial number in the tag. Results return in request order, each lane
// compares its mask with the row of its slot from its own copy of the ring, and the lanes
// finish the lines in order, each with the minor of its first match or as a failure.
module ime_recover_trials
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
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Sweep control
    input  logic                                           start_i,
    input  logic                                           format_i,
    input  logic     [                                3:0] stop_loss_i,
    input  logic                                           halt_i,
    output logic                                           idle_o,
    output logic     [                     SlotIdxWidth:0] done_lines_o,
    output logic                                           fault_valid_o,
    output fault_t                                         fault_o,
    // Majors of the stored blocks
    input  logic     [     BlockSlots-1:0][MajorWidth-1:0] major_i,
    // GHASH answers in line order
    input  logic                                           ghash_rsp_valid_i,
    input  ghash_rsp_t                                     ghash_rsp_i,
    // Ring read for the writes of format
    input  logic                                           tag_read_i,
    input  logic     [                      SlotIdxWidth-1:0] tag_row_i,
    output logic     [                       TagWidth-1:0] tag_o,
    // Trials
    output logic                                           aes_valid_o,
    output aes_req_t                                       aes_req_o,
    input  logic                                           aes_ready_i,
    input  logic     [                          Pipes-1:0] aes_rsp_valid_i,
    input  aes_rsp_t [                          Pipes-1:0] aes_rsp_i,
    // Minors found, in line order, lane by lane
    output logic     [                          Pipes-1:0] found_valid_o,
    output logic     [          Pipes-1:0][MaxMinorWidth-1:0] found_minor_o
);

  localparam int unsigned TrialWidth = 4;
  localparam int unsigned RowWidth = TagWidth + MaxMinorWidth;
  localparam int unsigned OutWidth = 16;
  localparam logic [MaxMinorWidth-1:0] MinorMax = MaxMinorWidth'((1 << Cfg.minor_width) - 1);

  if (SlotIdxWidth + TrialWidth > AesTagWidth - 1) begin : g_tag_check
    $error("ime_recover_trials has more slots and trials than its tags can name");
  end

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [TrialWidth-1:0] trial_t;

  typedef struct packed {
    logic [TagWidth-1:0]      value;
    logic [MaxMinorWidth-1:0] minor;
  } row_t;

  // Trials after the first one for a stored minor, N or up to the largest minor
  function automatic trial_t last_trial(logic [MaxMinorWidth-1:0] stored, logic [3:0] n);
    logic [MaxMinorWidth:0] reach;
    reach = {1'b0, stored} + (MaxMinorWidth + 1)'(n);
    return (reach > {1'b0, MinorMax}) ? trial_t'(MinorMax - stored) : trial_t'(n);
  endfunction

  logic   format_q;
  logic   fault_q;
  count_t answer_q;
  count_t fetch_q;
  count_t trial_q;
  count_t done_q;

  // ---------------------------------------------------------------------------------------
  // Ring, one copy for the trials or format writes and one for each lane
  // ---------------------------------------------------------------------------------------

  row_t                  answer_row;
  logic                  seq_read_q;
  slot_t                 seq_row_q;
  row_t [Pipes:0]        ring_out;
  logic [Pipes:0]        ring_re;
  slot_t [Pipes:0]       ring_raddr;

  assign answer_row.value = ghash_rsp_i.tag_value;
  assign answer_row.minor = ghash_rsp_i.tag[GhashTagWidth-1-:MaxMinorWidth];

  always_comb begin
    ring_re[0]    = format_q ? tag_read_i : seq_read_q;
    ring_raddr[0] = format_q ? tag_row_i : seq_row_q;
    for (int p = 0; p < Pipes; p++) begin
      ring_re[p+1]    = 1'b1;
      ring_raddr[p+1] = aes_rsp_i[p].tag[TrialWidth+:SlotIdxWidth];
    end
  end

  for (genvar c = 0; c <= Pipes; c++) begin : g_ring
    ime_ram_1r1w #(
        .Depth(LineSlots),
        .Width(RowWidth)
    ) u_ring (
        .clk_i  (clk_i),
        .we_i   (ghash_rsp_valid_i),
        .waddr_i(answer_q[SlotIdxWidth-1:0]),
        .wdata_i(answer_row),
        .re_i   (ring_re[c]),
        .raddr_i(ring_raddr[c]),
        .rdata_o(ring_out[c])
    );
  end

  assign tag_o = ring_out[0].value;

  // ---------------------------------------------------------------------------------------
  // Trial requests
  // ---------------------------------------------------------------------------------------

  // The next line's row is read while the current line's trials go out. Its minor moves to
  // the current registers when the last trial of the current line is taken.
  logic                     next_valid_q;
  logic                     cur_valid_q;
  logic [MaxMinorWidth-1:0] cur_minor_q;
  trial_t                   cur_last_q;
  trial_t                   cur_trial_q;
  logic                     aes_hold_q;
  logic                     aes_fire;
  logic                     cur_done;
  logic                     cur_load;
  logic                     fetch;
  logic [OutWidth-1:0]      trials_out_q;

  assign aes_valid_o = cur_valid_q && (aes_hold_q || !(halt_i || fault_q));
  assign aes_fire    = aes_valid_o && aes_ready_i;
  assign cur_done    = aes_fire && (cur_trial_q == cur_last_q);
  assign cur_load    = next_valid_q && (!cur_valid_q || cur_done);
  assign fetch       = !format_q && !halt_i && !fault_q && (fetch_q != answer_q) &&
                       (!next_valid_q || cur_load) && !seq_read_q;

  always_comb begin
    iv_t trial_iv;
    trial_iv.line  = trial_q[LineIdxWidth-1:0];
    trial_iv.major = major_i[trial_q[6+:BlockSlotWidth]];
    trial_iv.minor = cur_minor_q + MaxMinorWidth'(cur_trial_q);
    aes_req_o      = '0;
    aes_req_o.kind = AesSingle;
    aes_req_o.key  = KeyData;
    aes_req_o.tag  = AesTagWidth'({trial_q[SlotIdxWidth-1:0], cur_trial_q});
    aes_req_o.msg  = CmacMsgWidth'({trial_iv, 32'd1});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_read_q   <= 1'b0;
      seq_row_q    <= '0;
      next_valid_q <= 1'b0;
      cur_valid_q  <= 1'b0;
      cur_minor_q  <= '0;
      cur_last_q   <= '0;
      cur_trial_q  <= '0;
      aes_hold_q   <= 1'b0;
      trials_out_q <= '0;
    end else if (start_i) begin
      seq_read_q   <= 1'b0;
      next_valid_q <= 1'b0;
      cur_valid_q  <= 1'b0;
      aes_hold_q   <= 1'b0;
    end else begin
      seq_read_q <= fetch;
      seq_row_q  <= fetch_q[SlotIdxWidth-1:0];
      if (seq_read_q) begin
        next_valid_q <= 1'b1;
      end else if (cur_load) begin
        next_valid_q <= 1'b0;
      end
      if (cur_load) begin
        cur_valid_q <= 1'b1;
        cur_minor_q <= ring_out[0].minor;
        cur_last_q  <= last_trial(ring_out[0].minor, stop_loss_i);
        cur_trial_q <= '0;
      end else if (cur_done || (cur_valid_q && !aes_valid_o)) begin
        cur_valid_q <= 1'b0;
      end else if (aes_fire) begin
        cur_trial_q <= cur_trial_q + 1'b1;
      end
      aes_hold_q   <= aes_valid_o && !aes_ready_i;
      trials_out_q <= trials_out_q + OutWidth'(aes_fire) -
                      OutWidth'($countones(aes_rsp_valid_i & {Pipes{!format_q}}));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Results, lane by lane in request order
  // ---------------------------------------------------------------------------------------

  logic [Pipes-1:0]                     res_valid_q;
  trial_t [Pipes-1:0]                   res_trial_q;
  logic [Pipes-1:0][TagWidth-1:0]       res_mask_q;
  logic                                 line_found_q;
  logic [MaxMinorWidth-1:0]             line_minor_q;
  logic [Pipes-1:0]                     ends;
  logic [Pipes-1:0]                     fails;
  logic                                 found_next;
  logic [MaxMinorWidth-1:0]             minor_next;
  logic [$clog2(Pipes+1)-1:0]           ends_count;
  logic [$clog2(Pipes+1)-1:0]           fail_at;
  logic                                 fail_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= '0;
    end else begin
      res_valid_q <= aes_rsp_valid_i & {Pipes{!format_q}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Pipes; p++) begin
      res_trial_q[p] <= aes_rsp_i[p].tag[TrialWidth-1:0];
      res_mask_q[p]  <= mac_entry(aes_rsp_i[p].block);
    end
  end

  always_comb begin
    logic found;
    logic [MaxMinorWidth-1:0] minor;
    found = line_found_q;
    minor = line_minor_q;
    ends = '0;
    fails = '0;
    found_minor_o = '0;
    ends_count = '0;
    fail_at = '0;
    fail_any = 1'b0;
    for (int p = 0; p < Pipes; p++) begin
      if (res_valid_q[p]) begin
        if (!found && res_mask_q[p] == ring_out[p+1].value) begin
          found = 1'b1;
          minor = ring_out[p+1].minor + MaxMinorWidth'(res_trial_q[p]);
        end
        if (res_trial_q[p] == last_trial(ring_out[p+1].minor, stop_loss_i)) begin
          ends[p] = 1'b1;
          fails[p] = !found;
          found_minor_o[p] = minor;
          if (!found && !fail_any) begin
            fail_any = 1'b1;
            fail_at = ends_count;
          end
          ends_count = ends_count + 1'b1;
          found = 1'b0;
        end
      end
    end
    found_next = found;
    minor_next = minor;
  end

  assign found_valid_o = ends & ~fails;
  assign done_lines_o  = done_q[SlotIdxWidth:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_q      <= 1'b0;
      fault_q       <= 1'b0;
      answer_q      <= '0;
      fetch_q       <= '0;
      trial_q       <= '0;
      done_q        <= '0;
      line_found_q  <= 1'b0;
      line_minor_q  <= '0;
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      fault_valid_o <= 1'b0;
      if (start_i) begin
        format_q     <= format_i;
        fault_q      <= 1'b0;
        answer_q     <= '0;
        fetch_q      <= '0;
        trial_q      <= '0;
        done_q       <= '0;
        line_found_q <= 1'b0;
      end else begin
        if (ghash_rsp_valid_i) answer_q <= answer_q + 1'b1;
        if (fetch) fetch_q <= fetch_q + 1'b1;
        if (cur_done) trial_q <= trial_q + 1'b1;
        done_q       <= done_q + count_t'(ends_count);
        line_found_q <= found_next;
        line_minor_q <= minor_next;
        if (fail_any && !fault_q) begin
          fault_q       <= 1'b1;
          fault_valid_o <= 1'b1;
          fault_o       <= '{
              kind: FaultRecovery,
              level: '0,
              index: LineIdxWidth'(done_q + count_t'(fail_at))
          };
        end
      end
    end
  end

  assign idle_o = !cur_valid_q && !aes_hold_q && (trials_out_q == '0) && (res_valid_q == '0);

  // Rows hold a stored tag and minor, the rest of a GHASH answer is not needed
  logic unused_rsp;
  assign unused_rsp = ^{ghash_rsp_i.match, ghash_rsp_i.tag[GhashTagWidth-MaxMinorWidth-1:0]};

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_valid_o && !aes_ready_i |=> aes_valid_o && $stable(
      aes_req_o
  ))
  else $error("ime_recover_trials trial changed before it was taken");

  // Results come back in request order, which is what lets the lanes finish lines in order
  int unsigned expected_q[$];

  always @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      expected_q.delete();
    end else begin
      if (aes_fire) expected_q.push_back(32'(aes_req_o.tag));
      for (int p = 0; p < Pipes; p++) begin
        if (aes_rsp_valid_i[p] && !format_q) begin
          if (expected_q.size() == 0 || expected_q[0] != 32'(aes_rsp_i[p].tag)) begin
            $error("ime_recover_trials trial result out of request order");
          end
          if (expected_q.size() != 0) void'(expected_q.pop_front());
        end
      end
    end
  end

  answers_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_rsp_valid_i && !format_q |->
                   ghash_rsp_i.tag[GhashTagWidth-MaxMinorWidth-1:0] ==
                   answer_q[GhashTagWidth-MaxMinorWidth-1:0])
  else $error("ime_recover_trials GHASH answer out of line order");
`endif

endmodule
