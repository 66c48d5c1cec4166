// Root register, root buffer and the two-slot record commit, level H+1 of the tree

// Chains from level H end here. A trusted UPD with nothing buffered becomes the root at once,
// any other waits in the root buffer until its chain is released. Records go alternately to
// the two non-volatile slots: OPEN before the first increment after a commit, CLOSED after an
// idle time or once a lock's live chains have ended, and whatever format, recovery, drain or
// shutdown ask for. At start both slots are read and the newest valid record decides the boot.
module ime_root
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  ctl_t                               ctl_i,
    // Boot
    input  logic                               start_i,
    // Slot read ahead of a format
    input  logic                               read_slots_i,
    output logic                               boot_done_o,
    output logic                               boot_need_format_o,
    output logic                               boot_config_err_o,
    output logic                               boot_run_o,
    output logic                               boot_recover_o,
    output logic                               boot_open_fault_o,
    output root_record_t                       record_o,
    output logic                               slots_read_o,
    // Chains from level H
    input  logic                               chain_valid_i,
    input  chain_msg_t                         chain_i,
    output logic                               chain_ready_o,
    output logic                               expect_valid_o,
    output expect_rec_t                        expect_o,
    input  logic                               expect_ready_i,
    output logic                               end_valid_o,
    output end_rec_t                           end_o,
    input  logic                               end_ready_i,
    input  logic                               release_valid_i,
    input  release_t                           release_i,
    // Root register
    output logic         [     EntryWidth-1:0] root_o,
    input  logic                               root_load_i,
    input  logic         [     EntryWidth-1:0] root_value_i,
    // Commit rules
    input  logic                               running_i,
    input  logic                               lock_i,
    input  logic                               meta_fail_i,
    input  logic                               inc_pending_i,
    output logic                               writes_open_o,
    input  logic                               quiet_i,
    input  logic         [                3:0] stop_loss_bound_i,
    // Commits asked for by format, recovery, drain and shutdown
    input  logic                               commit_valid_i,
    input  rec_state_e                         commit_state_i,
    output logic                               commit_ready_o,
    // Record port
    output nv_req_t                            nv_req_o,
    input  nv_rsp_t                            nv_rsp_i,
    // Status
    output logic         [GenerationWidth-1:0] generation_o,
    output logic         [               31:0] record_seq_o,
    output logic                               busy_o,
    output logic                               fault_valid_o,
    output fault_t                             fault_o
);

  localparam int unsigned Entries = Cfg.spec_entries;
  localparam int unsigned EntryIdxWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam logic [LevelWidth-1:0] TopLevel = LevelWidth'(Cfg.tree_levels);
  localparam logic [LevelWidth-1:0] RootLevel = LevelWidth'(Cfg.tree_levels + 1);

  if ((1 << EntryIdxWidth) != Entries) begin : g_entries_check
    $error("ime_root needs a power-of-two root buffer");
  end

  typedef enum logic [2:0] {
    BootNeedFormat,
    BootConfigErr,
    BootRun,
    BootRecover,
    BootOpenFault
  } boot_outcome_e;

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StWait,
    StDecide,
    StCommit
  } state_e;

  function automatic logic record_valid(logic [31:0] magic, rec_state_e state);
    return (magic == RecordMagic) && (state inside {RecClean, RecClosed, RecOpen, RecFormatting});
  endfunction

  // Ahead in 32-bit serial order
  function automatic logic seq_newer(logic [31:0] a, logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[31];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Root register and root buffer
  // ---------------------------------------------------------------------------------------

  logic [   EntryWidth-1:0]                 root_q;
  logic [      Entries-1:0][  SeqWidth-1:0] buf_seq_q;
  logic [      Entries-1:0][EntryWidth-1:0] buf_root_q;
  logic [EntryIdxWidth-1:0]                 head_q;
  logic [   CountWidth-1:0]                 count_q;
  logic [   EntryWidth-1:0]                 newest_root_q;
  logic                                     root_changed_q;
  logic                                     root_write;
  logic [EntryIdxWidth-1:0]                 tail_idx;
  logic [EntryIdxWidth-1:0]                 last_idx;
  logic                                     buf_full;
  logic                                     take_chain;
  logic                                     chain_append;
  logic                                     chain_trusted_upd;
  logic [   CountWidth-1:0]                 pop_count;
  logic [   EntryWidth-1:0]                 pop_root;
  logic                                     expect_in_ready;
  logic                                     end_in_ready;
  logic                                     boot_root_load;
  logic [   EntryWidth-1:0]                 boot_root;

  // Only the region size and the idle time are used here
  logic                                     unused_ctl;
  assign unused_ctl = ^{ctl_i.meta_base, ctl_i.stop_loss};

  // The entry count is a power of two, so the ring index wraps by itself
  function automatic logic [EntryIdxWidth-1:0] ring(logic [EntryIdxWidth-1:0] base,
                                                    int unsigned offset);
    return EntryIdxWidth'(32'(base) + offset);
  endfunction

  assign tail_idx = ring(head_q, 32'(count_q));
  assign last_idx = ring(head_q, 32'(count_q) + Entries - 1);
  assign buf_full = (32'(count_q) == Entries);

  // An UPD needs a buffer entry unless it is trusted and nothing is buffered
  assign chain_trusted_upd = (chain_i.op == ChainUpd) && !chain_i.spec && (count_q == '0);
  assign chain_ready_o     = expect_in_ready && end_in_ready &&
                             !(chain_i.op == ChainUpd && !chain_trusted_upd && buf_full);
  assign take_chain = chain_valid_i && chain_ready_o;
  assign chain_append = take_chain && (chain_i.op == ChainUpd) && !chain_trusted_upd;

  // Expect and end records leave through one register each. A stage that holds a record the
  // verifier has not taken stops the next chain.
  logic                  expect_valid_q;
  logic [  SeqWidth-1:0] expect_seq_q;
  logic [EntryWidth-1:0] expect_entry_q;
  logic                  end_valid_q;
  logic [  SeqWidth-1:0] end_seq_q;
  logic                  end_trusted_q;

  assign expect_in_ready = !expect_valid_q || expect_ready_i;
  assign end_in_ready    = !end_valid_q || end_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
      end_valid_q    <= 1'b0;
    end else begin
      if (expect_in_ready) expect_valid_q <= take_chain && chain_i.child_fetched;
      if (end_in_ready) end_valid_q <= take_chain;
    end
  end

  // The expected entry is the root before this chain's update. Every chain that reaches the
  // root ends here, and a VERI is trusted only on the register.
  always_ff @(posedge clk_i) begin
    if (take_chain && chain_i.child_fetched) begin
      expect_seq_q   <= chain_i.seq;
      expect_entry_q <= newest_root_q;
    end
    if (take_chain) begin
      end_seq_q     <= chain_i.seq;
      end_trusted_q <= (chain_i.op == ChainVeri) && (count_q == '0);
    end
  end

  assign expect_valid_o = expect_valid_q;
  assign expect_o       = '{seq: expect_seq_q, level: TopLevel, entry: expect_entry_q};
  assign end_valid_o    = end_valid_q;
  assign end_o          = '{seq: end_seq_q, level: RootLevel, trusted: end_trusted_q};

  // A release pops every head entry of its chain or an older one. Each entry is ordered
  // against the release where it sits, and only the last popped root goes through a mux.
  logic [Entries-1:0] older;
  logic [Entries-1:0] releasable;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      older[e] = seq_le(buf_seq_q[e], release_i.seq);
    end
    for (int i = 0; i < Entries; i++) begin
      releasable[i] = (i < int'(count_q)) && older[ring(head_q, i)];
    end
    pop_count = '0;
    if (release_valid_i && !release_i.early) begin
      for (int i = 0; i < Entries; i++) begin
        if (releasable[i] && (32'(pop_count) == i)) pop_count = pop_count + 1'b1;
      end
    end
    pop_root = buf_root_q[ring(head_q, 32'(pop_count)+Entries-1)];
  end

  // The newest root, buffered or not, is kept beside the buffer for the expect records. Pops
  // leave it alone, because the last pop makes the register equal to it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q        <= '0;
      newest_root_q <= '0;
      head_q        <= '0;
      count_q       <= '0;
    end else if (root_load_i || boot_root_load) begin
      root_q        <= root_load_i ? root_value_i : boot_root;
      newest_root_q <= root_load_i ? root_value_i : boot_root;
      head_q        <= '0;
      count_q       <= '0;
    end else begin
      if (pop_count != '0) root_q <= pop_root;
      if (take_chain && chain_trusted_upd) root_q <= chain_i.entry;
      if (take_chain && chain_i.op == ChainUpd) newest_root_q <= chain_i.entry;
      head_q  <= ring(head_q, 32'(pop_count));
      count_q <= count_q + CountWidth'(chain_append) - pop_count;
    end
  end

  // The register has changed since the last commit when it was written after the record was
  // taken. A root loaded at boot is the record's own.
  assign root_write = root_load_i || (pop_count != '0) || (take_chain && chain_trusted_upd);

  // Entries are read only below the count, so they need no reset
  always_ff @(posedge clk_i) begin
    if (chain_append) begin
      buf_seq_q[tail_idx]  <= chain_i.seq;
      buf_root_q[tail_idx] <= chain_i.entry;
    end
  end

  assign root_o = root_q;

  // ---------------------------------------------------------------------------------------
  // Record port: boot reads and commits
  // ---------------------------------------------------------------------------------------

  // The newest record without its magic and reserved bits, which are implied once it is valid
  typedef struct packed {
    logic [31:0]                seq;
    logic [63:0]                root;
    rec_state_e                 state;
    logic [GenerationWidth-1:0] generation;
    logic [7:0]                 region_log2;
    logic [7:0]                 stop_loss;
  } newest_t;

  state_e                              state_q;
  logic                                read_slot_q;
  logic                                reread_q;
  logic                                boot_asked_q;
  logic                                slots_read_q;
  logic                                any_valid_q;
  logic                                last_slot_q;
  newest_t                             newest_q;
  logic                                first_valid_q;
  logic                                second_valid_q;
  logic          [               31:0] first_seq_q;
  root_record_t                        read_rec;
  logic                                read_valid;
  logic                                take_read;
  logic                                pick1;
  logic                                decide_reread;
  logic                                decide_any;
  logic                                valid0;
  logic                                valid1;
  logic          [GenerationWidth-1:0] generation_q;
  rec_state_e                          commit_state_q;
  root_record_t                        commit_rec;
  logic                                commit_slot;
  logic                                commit_external_q;
  logic                                nv_sent;
  logic          [               31:0] idle_count_q;
  logic                                idle_long;
  logic                                want_open;
  logic                                want_idle;
  logic                                want_external;
  logic                                commit_start;
  rec_state_e                          commit_state_next;
  boot_outcome_e                       outcome;
  boot_outcome_e                       boot_outcome_q;
  logic                                unused_read_rec;
  rec_state_e                          newest_state;

  // Only a valid record is kept, so the register stays at its reset value of zero until one
  // is read. The check on the read data is a compare with constants.
  assign read_rec = root_record_t'(nv_rsp_i.rdata);
  assign read_valid = record_valid(read_rec.magic, read_rec.state);
  assign take_read = (state_q == StWait) && nv_rsp_i.rvalid && read_valid;
  assign unused_read_rec = ^read_rec.zero;

  // Slot 0 is read first and a valid slot 1 overwrites it. When slot 0 turns out newer after
  // all it is read once more, so only one record is held.
  assign valid0 = first_valid_q;
  assign valid1 = second_valid_q;
  assign pick1 = !reread_q && valid1 && (!valid0 || seq_newer(newest_q.seq, first_seq_q));
  assign decide_reread = !reread_q && valid0 && valid1 && !pick1;
  assign decide_any = valid0 || valid1;
  assign newest_state = any_valid_q ? newest_q.state : RecInvalid;

  // Boot outcome of the newest valid record
  always_comb begin
    if (!valid0 && !valid1) outcome = BootNeedFormat;
    else if (newest_q.state == RecFormatting) outcome = BootNeedFormat;
    else if (newest_q.state == RecOpen) outcome = BootOpenFault;
    else if (newest_q.region_log2 != 8'(ctl_i.region_log2)) outcome = BootConfigErr;
    else if (newest_q.state == RecClean) outcome = BootRun;
    else outcome = BootRecover;
  end

  // Nothing live here or elsewhere, and for IDLE_CYCLES in a row
  logic settled;

  assign settled = quiet_i && !inc_pending_i && (count_q == '0) && !chain_valid_i &&
                   !expect_valid_o && !end_valid_o && (state_q == StIdle);
  assign idle_long = (idle_count_q >= ctl_i.idle_cycles);

  // Under lock no write starts again, so the CLOSED record goes out as soon as the live
  // chains and writes have ended instead of after the idle time
  assign want_external = commit_valid_i;
  assign want_open = running_i && !lock_i && inc_pending_i && (newest_state != RecOpen);
  assign want_idle     = running_i && !meta_fail_i && settled && (idle_long || lock_i) &&
                         ((newest_state == RecOpen) || root_changed_q);
  assign commit_start  = (state_q == StIdle) && slots_read_q &&
                         (want_external || want_open || want_idle);

  always_comb begin
    if (want_external) commit_state_next = commit_state_i;
    else if (want_open) commit_state_next = RecOpen;
    else commit_state_next = RecClosed;
  end

  // The record of a commit, written to the slot that does not hold the newest one
  always_comb begin
    commit_rec             = '0;
    commit_rec.magic       = RecordMagic;
    commit_rec.seq         = (any_valid_q ? newest_q.seq : '0) + 1'b1;
    commit_rec.root        = root_q;
    commit_rec.state       = commit_state_q;
    commit_rec.generation  = generation_q;
    commit_rec.region_log2 = 8'(ctl_i.region_log2);
    commit_rec.stop_loss   = 8'(stop_loss_bound_i);
  end

  assign commit_slot = any_valid_q ? !last_slot_q : 1'b0;

  // The request is held until the port takes it
  always_comb begin
    nv_req_o      = '0;
    nv_req_o.slot = read_slot_q;
    if (state_q == StRead) begin
      nv_req_o.valid = 1'b1;
      nv_req_o.write = 1'b0;
    end else if (state_q == StCommit) begin
      nv_req_o.valid = 1'b1;
      nv_req_o.write = 1'b1;
      nv_req_o.slot  = commit_slot;
      nv_req_o.data  = commit_rec;
    end
  end

  assign nv_sent = nv_req_o.valid && nv_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= StIdle;
      read_slot_q       <= 1'b0;
      reread_q          <= 1'b0;
      boot_asked_q      <= 1'b0;
      slots_read_q      <= 1'b0;
      any_valid_q       <= 1'b0;
      last_slot_q       <= 1'b1;
      first_valid_q     <= 1'b0;
      second_valid_q    <= 1'b0;
      generation_q      <= '0;
      commit_state_q    <= RecClosed;
      commit_external_q <= 1'b0;
      boot_done_o       <= 1'b0;
      boot_outcome_q    <= BootNeedFormat;
      fault_valid_o     <= 1'b0;
      fault_o           <= '0;
    end else begin
      boot_done_o   <= 1'b0;
      fault_valid_o <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (start_i || ((read_slots_i || commit_valid_i) && !slots_read_q)) begin
            state_q      <= StRead;
            read_slot_q  <= 1'b0;
            reread_q     <= 1'b0;
            boot_asked_q <= start_i;
          end else if (commit_start) begin
            state_q           <= StCommit;
            commit_state_q    <= commit_state_next;
            commit_external_q <= want_external;
          end
        end
        StRead: begin
          if (nv_sent) state_q <= StWait;
        end
        StWait: begin
          if (nv_rsp_i.rvalid) begin
            if (read_slot_q || reread_q) begin
              state_q        <= StDecide;
              second_valid_q <= read_valid;
            end else begin
              state_q       <= StRead;
              read_slot_q   <= 1'b1;
              first_valid_q <= read_valid;
            end
          end
        end
        StDecide: begin
          if (decide_reread) begin
            state_q     <= StRead;
            read_slot_q <= 1'b0;
            reread_q    <= 1'b1;
          end else begin
            state_q      <= StIdle;
            slots_read_q <= 1'b1;
            any_valid_q  <= decide_any;
            last_slot_q  <= pick1;
            generation_q <= decide_any ? newest_q.generation : '0;
            if (boot_asked_q) begin
              boot_done_o    <= 1'b1;
              boot_outcome_q <= outcome;
              if (outcome == BootOpenFault) begin
                fault_valid_o <= 1'b1;
                fault_o       <= '{kind: FaultOpenRecord, level: '0, index: '0};
              end
            end
          end
        end
        StCommit: begin
          if (nv_sent) begin
            state_q     <= StIdle;
            any_valid_q <= 1'b1;
            last_slot_q <= commit_slot;
          end
        end
        default: state_q <= StIdle;
      endcase

      // A format starts a new generation
      if (state_q == StIdle && commit_start && want_external && commit_state_i == RecFormatting) begin
        generation_q <= generation_q + 1'b1;
      end
    end
  end

  // The newest record, from a valid boot read or a commit as the port takes it. The seq of
  // slot 0 is kept for the choice once slot 1 has replaced it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q    <= '0;
      first_seq_q <= '0;
    end else begin
      if (take_read) begin
        newest_q <= '{
            seq: read_rec.seq,
            root: read_rec.root,
            state: read_rec.state,
            generation: read_rec.generation,
            region_log2: read_rec.region_log2,
            stop_loss: read_rec.stop_loss
        };
      end else if (state_q == StCommit && nv_sent) begin
        newest_q <= '{
            seq: commit_rec.seq,
            root: commit_rec.root,
            state: commit_rec.state,
            generation: commit_rec.generation,
            region_log2: commit_rec.region_log2,
            stop_loss: commit_rec.stop_loss
        };
      end
      if (state_q == StWait && nv_rsp_i.rvalid && !read_slot_q && !reread_q) begin
        first_seq_q <= read_rec.seq;
      end
    end
  end

  // The root of a clean or closed record is loaded at boot
  assign boot_root_load = (state_q == StDecide) && !decide_reread && boot_asked_q &&
                          (outcome == BootRun || outcome == BootRecover);
  assign boot_root = newest_q.root;

  assign commit_ready_o = (state_q == StCommit) && commit_external_q && nv_sent;

  // Idle time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= '0;
    end else if (!settled) begin
      idle_count_q <= '0;
    end else if (!idle_long) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_changed_q <= 1'b0;
    end else if (root_write) begin
      root_changed_q <= 1'b1;
    end else if (boot_root_load || (state_q == StCommit && nv_sent)) begin
      root_changed_q <= 1'b0;
    end
  end

  // Writes pass once the newest record is OPEN, and stop when a commit of another state starts
  assign writes_open_o = slots_read_q && (newest_state == RecOpen) &&
                         !(state_q == StCommit && commit_state_q != RecOpen);

  // Outcome flags, valid with boot_done_o
  assign boot_need_format_o = (boot_outcome_q == BootNeedFormat);
  assign boot_config_err_o = (boot_outcome_q == BootConfigErr);
  assign boot_run_o = (boot_outcome_q == BootRun);
  assign boot_recover_o = (boot_outcome_q == BootRecover);
  assign boot_open_fault_o = (boot_outcome_q == BootOpenFault);

  assign slots_read_o = slots_read_q;
  always_comb begin
    record_o             = '0;
    record_o.magic       = any_valid_q ? RecordMagic : '0;
    record_o.seq         = newest_q.seq;
    record_o.root        = newest_q.root;
    record_o.state       = newest_q.state;
    record_o.generation  = newest_q.generation;
    record_o.region_log2 = newest_q.region_log2;
    record_o.stop_loss   = newest_q.stop_loss;
  end
  assign generation_o = generation_q;
  assign record_seq_o = newest_q.seq;
  assign busy_o = (count_q != '0) || (state_q != StIdle) || expect_valid_o || end_valid_o;

`ifndef SYNTHESIS
  nv_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   nv_req_o.valid && !nv_rsp_i.ready |=> nv_req_o.valid && $stable(
      nv_req_o
  ))
  else $error("record port request changed before it was taken");

  one_read_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nv_rsp_i.rvalid |-> state_q == StWait)
  else $error("record read data without an outstanding read");

  buffer_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Entries)
  else $error("root buffer count out of range");

  buffer_in_chain_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_append && count_q != '0 |-> !seq_le(
      chain_i.seq, buf_seq_q[last_idx]
  ))
  else $error("root buffer append out of chain order");

  level_h_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chain_valid_i && chain_i.op == ChainVeri |-> chain_i.child_fetched)
  else $error("VERI chain at the root without a fetched child");

  chain_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chain_valid_i && !chain_ready_o |=> chain_valid_i && $stable(
      chain_i
  ))
  else $error("chain message changed before it was taken");

  commit_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_valid_i && !commit_ready_o |=> commit_valid_i && $stable(
      commit_state_i
  ))
  else $error("commit request changed before it was taken");

  open_before_increment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_open_o |-> newest_state == RecOpen)
  else $error("writes open without an OPEN record");
`endif

endmodule
