// ime_aes unit testbench

module tb_ime_aes;
  import ime_pkg::*;

  parameter bit Small = 1'b0;

  localparam ime_cfg_t Cfg = Small ? CfgSmall : CfgLarge;
  localparam int unsigned Pipes = Cfg.aes_pipes;
  localparam int unsigned NumHashPorts = Cfg.tree_levels + 1;
  localparam int unsigned PadPorts = 4;
  localparam int unsigned NumPorts = PadPorts + NumHashPorts;
  localparam int unsigned VecCount = 64;
  localparam int unsigned KeySets = 2;
  localparam int unsigned NumKeys = 2;
  localparam int unsigned TagSpace = 1 << AesTagWidth;
  localparam int unsigned ClassWeight[AesClasses] = '{6, 3, 3, 1, 2};
  localparam int unsigned WeightSum = 15;
  localparam longint WatchdogCycles = 300000;
  localparam int unsigned MaxMessages = 20;
  localparam int unsigned Rounds = 14;

  // A page is 64 lines of two five-block jobs. The drain bound gives it 1,024 cycles (large)
  // or 1,536 (small), of which the first read and the last write with its B take up to 128
  // cycles each at the memory and about 32 more in the engine. The page's AES work must fit
  // in the rest while every class asks.
  localparam int unsigned PageJobs = 128;
  localparam int unsigned PageAllowance = Small ? 1536 : 1024;
  localparam int unsigned PageAesBudget = PageAllowance - 2 * 128 - 32;

  // Port numbers in this bench, hash port h is HashPort0 + h
  localparam int PortRead = 0;
  localparam int PortWrite = 1;
  localparam int PortReenc = 2;
  localparam int PortRecover = 3;
  localparam int HashPort0 = 4;

  // A pass of a CMAC job takes 15 cycles, so a slot turns over about every 5 * 15 + 2 cycles
  localparam int unsigned PassCycles = 15;
  localparam int unsigned CmacCycles = 5 * PassCycles + 2;
  localparam int unsigned SlotsPerPipe = Cfg.cmac_slots / Cfg.aes_pipes;

  // Worst case cycles between two grants: a five-block job on pipelines of which CMAC passes
  // hold at most SlotsPerPipe of every 15 cycles, plus one pinned CMAC head waiting a pass.
  // With a slot for every stage the passes can fill a pipeline, but each job ends within five
  // passes, so at least a fifth of the stages comes free every pass.
  localparam int unsigned FreeSlotsPerPass =
      (SlotsPerPipe + PassCycles / 5 > PassCycles) ? PassCycles / 5 : PassCycles - SlotsPerPipe;
  localparam int unsigned CyclesPerGrant =
      (5 * PassCycles + Pipes * FreeSlotsPerPass - 1) / (Pipes * FreeSlotsPerPass) + PassCycles;
  localparam longint StarveBound = NumHashPorts * WeightSum * CyclesPerGrant;

  typedef struct packed {
    aes_kind_e  kind;
    key_sel_e   role;
    logic       set;
    logic [5:0] vec;
  } spec_t;

  typedef struct packed {
    aes_kind_e         kind;
    logic [4:0]        need;
    logic [4:0][127:0] expect_block;
    logic [63:0]       seq;
    logic [63:0]       accept_cycle;
  } entry_t;

  logic clk;
  logic rst_ni;
  logic draining;

  // DUT ports
  logic key_valid;
  key_sel_e key_sel;
  logic [KeyWidth-1:0] key;
  logic data_key_loaded;
  logic tree_key_loaded;
  logic keys_ready;
  logic h_valid;
  logic [BlockWidth-1:0] h_value;
  logic [NumPorts-1:0] port_valid;
  aes_req_t [NumPorts-1:0] port_req;
  logic [NumPorts-1:0] port_ready;
  logic [PadPorts-1:0][Pipes-1:0] lane_valid;
  aes_rsp_t [PadPorts-1:0][Pipes-1:0] lane_rsp;
  logic [NumHashPorts-1:0] hash_rsp_valid;
  aes_rsp_t [NumHashPorts-1:0] hash_rsp;

  // Vectors from the Python reference, [key set][key role][case]
  logic [255:0] vec_key[KeySets][NumKeys];
  logic [127:0] vec_zero[KeySets][NumKeys];
  logic [127:0] vec_block[KeySets][NumKeys][VecCount];
  logic [127:0] vec_cipher[KeySets][NumKeys][VecCount];
  logic [95:0] vec_iv[KeySets][NumKeys][VecCount];
  logic [127:0] vec_ctr[KeySets][NumKeys][VecCount][5];
  logic [639:0] vec_msg[KeySets][NumKeys][VecCount];
  logic [127:0] vec_mac[KeySets][NumKeys][VecCount];
  logic [Rounds:0][127:0] vec_rounds[KeySets][NumKeys];

  // Bench state
  spec_t port_q[NumPorts][$];
  logic [NumPorts-1:0] port_enable;
  logic [NumPorts-1:0] head_live;
  logic [AesTagWidth-1:0] head_tag[NumPorts];
  longint head_since[NumPorts];
  logic [AesTagWidth-1:0] next_tag[NumPorts];
  entry_t scoreboard[int];
  int unsigned key_set_now[NumKeys];
  int unsigned key_set_driven;
  longint cycle;
  longint accept_seq;
  longint done_max_seq;
  int unsigned inversions;
  int last_done_port;
  int unsigned passed;
  int unsigned failed;
  int unsigned messages;
  int unsigned h_pulses;
  int unsigned key_window_cycles;

  // Measurements
  logic measuring;
  longint measure_cycles;
  longint grants[NumPorts];
  longint blocks_accepted;
  longint pipe_busy[Pipes];
  longint pipe_busy_waiting[Pipes];
  longint waiting_cycles;
  longint max_wait[NumPorts];
  longint first_accept;
  longint latency_min[3];
  longint latency_max[3];
  longint last_accept;
  longint reenc_done_cycle;
  longint grants_while_reenc[NumPorts];
  longint ready_checks;

  // Ready and request of every port just after a rising edge, before the bench drives
  logic [NumPorts-1:0] ready_after_edge;
  aes_req_t [NumPorts-1:0] req_after_edge;

  string vec_dir;

  // S-box under test on its own, against a model built from the definition
  logic [15:0][7:0] sbox_in;
  logic [15:0][7:0] sbox_out;

  ime_aes_sbox #(
      .Bytes(16)
  ) u_sbox_check (
      .data_i(sbox_in),
      .data_o(sbox_out)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  ime_aes #(
      .Cfg         (Cfg),
      .NumHashPorts(NumHashPorts),
      .req_t       (aes_req_t),
      .rsp_t       (aes_rsp_t),
      .ClassWeight (ClassWeight)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .drain_i            (draining),
      .key_valid_i        (key_valid),
      .key_sel_i          (key_sel),
      .key_i              (key),
      .data_key_loaded_o  (data_key_loaded),
      .tree_key_loaded_o  (tree_key_loaded),
      .keys_ready_o       (keys_ready),
      .h_valid_o          (h_valid),
      .h_o                (h_value),
      .rd_pad_valid_i     (port_valid[PortRead]),
      .rd_pad_req_i       (port_req[PortRead]),
      .rd_pad_ready_o     (port_ready[PortRead]),
      .rd_pad_rsp_valid_o (lane_valid[PortRead]),
      .rd_pad_rsp_o       (lane_rsp[PortRead]),
      .wr_pad_valid_i     (port_valid[PortWrite]),
      .wr_pad_req_i       (port_req[PortWrite]),
      .wr_pad_ready_o     (port_ready[PortWrite]),
      .wr_pad_rsp_valid_o (lane_valid[PortWrite]),
      .wr_pad_rsp_o       (lane_rsp[PortWrite]),
      .reenc_valid_i      (port_valid[PortReenc]),
      .reenc_req_i        (port_req[PortReenc]),
      .reenc_ready_o      (port_ready[PortReenc]),
      .reenc_rsp_valid_o  (lane_valid[PortReenc]),
      .reenc_rsp_o        (lane_rsp[PortReenc]),
      .recover_valid_i    (port_valid[PortRecover]),
      .recover_req_i      (port_req[PortRecover]),
      .recover_ready_o    (port_ready[PortRecover]),
      .recover_rsp_valid_o(lane_valid[PortRecover]),
      .recover_rsp_o      (lane_rsp[PortRecover]),
      .hash_valid_i       (port_valid[NumPorts-1:HashPort0]),
      .hash_req_i         (port_req[NumPorts-1:HashPort0]),
      .hash_ready_o       (port_ready[NumPorts-1:HashPort0]),
      .hash_rsp_valid_o   (hash_rsp_valid),
      .hash_rsp_o         (hash_rsp)
  );

  // Checks and reporting
  function automatic void fail(string text);
    failed++;
    if (messages < MaxMessages) $display("FAIL cycle %0d: %s", cycle, text);
    messages++;
  endfunction

  function automatic void check(logic condition, string text);
    if (condition) passed++;
    else fail(text);
  endfunction

  // Vector files
  function automatic void require_file(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL missing vector file %s", path);
      $fatal(1, "vector files missing");
    end
    $fclose(fd);
  endfunction

  task automatic load_vectors();
    string role_name[NumKeys] = '{"data", "tree"};
    logic [255:0] tmp256[VecCount];
    logic [127:0] tmp128[VecCount];
    logic [95:0] tmp96[VecCount];
    logic [639:0] tmp640[VecCount];
    logic [1919:0] tmp1920[1];
    string base;
    string path;
    for (int s = 0; s < KeySets; s++) begin
      for (int r = 0; r < NumKeys; r++) begin
        base = $sformatf("%s/s%0d_%s", vec_dir, s, role_name[r]);
        path = {base, "_aes_key.hex"};
        require_file(path);
        $readmemh(path, tmp256);
        vec_key[s][r] = tmp256[0];
        path = {base, "_subkeys_h.hex"};
        require_file(path);
        $readmemh(path, tmp128);
        vec_zero[s][r] = tmp128[0];
        path = {base, "_aes_block.hex"};
        require_file(path);
        $readmemh(path, tmp128);
        vec_block[s][r] = tmp128;
        path = {base, "_aes_cipher.hex"};
        require_file(path);
        $readmemh(path, tmp128);
        vec_cipher[s][r] = tmp128;
        path = {base, "_gcm_iv.hex"};
        require_file(path);
        $readmemh(path, tmp96);
        vec_iv[s][r] = tmp96;
        for (int j = 0; j < 5; j++) begin
          path = (j == 0) ? {base, "_gcm_mask.hex"} : $sformatf("%s_gcm_pad%0d.hex", base, j);
          require_file(path);
          $readmemh(path, tmp128);
          for (int i = 0; i < VecCount; i++) vec_ctr[s][r][i][j] = tmp128[i];
        end
        path = {base, "_cmac_msg.hex"};
        require_file(path);
        $readmemh(path, tmp640);
        vec_msg[s][r] = tmp640;
        path = {base, "_cmac_mac.hex"};
        require_file(path);
        $readmemh(path, tmp128);
        vec_mac[s][r] = tmp128;
        // Round key 0 comes first in the file
        path = {base, "_schedule_rounds.hex"};
        require_file(path);
        $readmemh(path, tmp1920);
        for (int k = 0; k <= Rounds; k++) vec_rounds[s][r][k] = tmp1920[0][1919-128*k-:128];
        // The key must be the same in every file of a set
        path = {base, "_gcm_key.hex"};
        require_file(path);
        $readmemh(path, tmp256);
        if (tmp256[0] != vec_key[s][r]) $fatal(1, "GCM vectors of %s use another key", base);
        path = {base, "_cmac_key.hex"};
        require_file(path);
        $readmemh(path, tmp256);
        if (tmp256[0] != vec_key[s][r]) $fatal(1, "CMAC vectors of %s use another key", base);
      end
    end
  endtask

  // Requests
  function automatic aes_req_t build_req(spec_t spec, logic [AesTagWidth-1:0] tag);
    aes_req_t req;
    req = '0;
    req.kind = spec.kind;
    req.key = spec.role;
    req.tag = tag;
    unique case (spec.kind)
      AesSingle: req.msg[127:0] = vec_block[spec.set][spec.role][spec.vec];
      AesCtr5:   req.msg[95:0] = vec_iv[spec.set][spec.role][spec.vec];
      default:   req.msg = vec_msg[spec.set][spec.role][spec.vec];
    endcase
    return req;
  endfunction

  function automatic entry_t build_entry(spec_t spec);
    entry_t entry;
    entry = '0;
    entry.kind = spec.kind;
    unique case (spec.kind)
      AesSingle: begin
        entry.need = 5'b00001;
        entry.expect_block[0] = vec_cipher[spec.set][spec.role][spec.vec];
      end
      AesCtr5: begin
        entry.need = 5'b11111;
        for (int j = 0; j < 5; j++)
        entry.expect_block[j] = vec_ctr[spec.set][spec.role][spec.vec][j];
      end
      default: begin
        entry.need = 5'b00001;
        entry.expect_block[0] = vec_mac[spec.set][spec.role][spec.vec];
      end
    endcase
    return entry;
  endfunction

  function automatic int entry_key(int port, logic [AesTagWidth-1:0] tag);
    return port * TagSpace + int'(tag);
  endfunction

  function automatic void push(int port, aes_kind_e kind, key_sel_e role, int set, int vec);
    spec_t spec;
    if (port < 0 || port >= NumPorts || set < 0 || set >= KeySets) $fatal(1, "bench: bad push");
    spec.kind = kind;
    spec.role = role;
    spec.set  = (set != 0);
    spec.vec  = 6'(vec % VecCount);
    port_q[port].push_back(spec);
  endfunction

  function automatic logic [AesTagWidth-1:0] alloc_tag(int port);
    logic [AesTagWidth-1:0] tag;
    tag = next_tag[port];
    while (scoreboard.exists(entry_key(port, tag))) tag++;
    next_tag[port] = tag + 1'b1;
    return tag;
  endfunction

  function automatic void accept(int port);
    spec_t  spec;
    entry_t entry;
    longint wait_cycles;
    spec = port_q[port].pop_front();
    if (int'(spec.set) != int'(key_set_now[spec.role])) begin
      fail($sformatf(
           "bench: port %0d request accepted for key set %0d while set %0d is loaded",
           port,
           spec.set,
           key_set_now[spec.role]
           ));
    end
    entry = build_entry(spec);
    entry.seq = 64'(accept_seq);
    entry.accept_cycle = 64'(cycle);
    accept_seq++;
    scoreboard[entry_key(port, head_tag[port])] = entry;
    wait_cycles = cycle - head_since[port];
    head_live[port] = 1'b0;
    if (measuring) begin
      grants[port]++;
      blocks_accepted += (spec.kind == AesSingle) ? 1 : 5;
      if (wait_cycles > max_wait[port]) max_wait[port] = wait_cycles;
      if (first_accept < 0) first_accept = cycle;
      last_accept = cycle;
    end
  endfunction

  function automatic void take_result(int port, aes_rsp_t rsp);
    int id;
    entry_t entry;
    id = entry_key(port, rsp.tag);
    if (!scoreboard.exists(id)) begin
      fail($sformatf("port %0d result for tag %0h that is not outstanding", port, rsp.tag));
      return;
    end
    entry = scoreboard[id];
    if (rsp.kind != entry.kind) begin
      fail(
          $sformatf(
          "port %0d tag %0h kind %s, expected %s", port, rsp.tag, rsp.kind.name(), entry.kind.name()
          ));
      return;
    end
    if (rsp.index > 3'd4 || !entry.need[rsp.index]) begin
      fail($sformatf("port %0d tag %0h duplicate or stray index %0d", port, rsp.tag, rsp.index));
      return;
    end
    if (rsp.block != entry.expect_block[rsp.index]) begin
      fail($sformatf(
           "port %0d tag %0h %s index %0d got %h expected %h",
           port,
           rsp.tag,
           rsp.kind.name(),
           rsp.index,
           rsp.block,
           entry.expect_block[rsp.index]
           ));
    end
    entry.need[rsp.index] = 1'b0;
    if (entry.need == '0) begin
      longint latency;
      latency = cycle - longint'(entry.accept_cycle);
      if (latency < latency_min[entry.kind]) latency_min[entry.kind] = latency;
      if (latency > latency_max[entry.kind]) latency_max[entry.kind] = latency;
      passed++;
      last_done_port = port;
      if (port == PortReenc) reenc_done_cycle = cycle;
      if (longint'(entry.seq) < done_max_seq) inversions++;
      else done_max_seq = longint'(entry.seq);
      scoreboard.delete(id);
    end else begin
      scoreboard[id] = entry;
    end
  endfunction

  // Drive just after the falling edge, after any scenario step taken at that edge
  initial begin
    forever begin
      @(negedge clk);
      #0.2;
      for (int p = 0; p < NumPorts; p++) begin
        if (port_enable[p] && port_q[p].size() > 0) begin
          if (!head_live[p]) begin
            head_tag[p]   = alloc_tag(p);
            head_live[p]  = 1'b1;
            head_since[p] = cycle;
          end
          port_valid[p] = 1'b1;
          port_req[p]   = build_req(port_q[p][0], head_tag[p]);
        end else begin
          port_valid[p] = 1'b0;
          port_req[p]   = '0;
        end
      end
    end
  end

  // Sample on the rising edge
  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) begin
        $display("FAIL watchdog: no finish after %0d cycles", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
      if (!rst_ni) begin
        if (port_ready != '0 || lane_valid != '0 || hash_rsp_valid != '0) begin
          fail("ready or result valid while in reset");
        end
      end else begin
        // A ready may follow the port's own request but no other port's valid
        for (int p = 0; p < NumPorts; p++) begin
          if (port_req[p] == req_after_edge[p]) begin
            ready_checks++;
            if (port_ready[p] != ready_after_edge[p]) begin
              fail($sformatf("port %0d ready changed within a cycle while its request held", p));
            end
          end
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (port_valid[p] && port_ready[p]) begin
            if (port_valid[PortReenc]) grants_while_reenc[p]++;
            accept(p);
          end
        end
        for (int p = 0; p < PadPorts; p++) begin
          for (int l = 0; l < Pipes; l++) begin
            if (lane_valid[p][l]) take_result(p, lane_rsp[p][l]);
          end
        end
        for (int h = 0; h < NumHashPorts; h++) begin
          if (hash_rsp_valid[h]) take_result(HashPort0 + h, hash_rsp[h]);
        end
        check_loaded_round_keys();
        if (h_valid) begin
          h_pulses++;
          check(h_value == vec_zero[key_set_now[KeyData]][KeyData], "H differs from E_data(0)");
        end
        if (key_valid) key_set_now[key_sel] = key_set_driven;
        if (measuring) begin
          measure_cycles++;
          if (!queues_empty()) waiting_cycles++;
          for (int q = 0; q < Pipes; q++) begin
            if (dut.in_valid[q]) pipe_busy[q]++;
            if (dut.in_valid[q] && !queues_empty()) pipe_busy_waiting[q]++;
          end
        end
      end
    end
  end

  // Taken after the flops have settled and before the drive at the falling edge
  initial begin
    forever begin
      @(posedge clk);
      #0.1;
      ready_after_edge = port_ready;
      req_after_edge   = port_req;
    end
  end

  // Scenario helpers
  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic logic queues_empty();
    for (int p = 0; p < NumPorts; p++) begin
      if (port_q[p].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(string what, int limit);
    int waited;
    waited = 0;
    while ((!queues_empty() || scoreboard.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(queues_empty() && scoreboard.size() == 0, $sformatf(
          "%s: %0d requests queued or %0d unanswered after %0d cycles",
          what,
          port_q[0].size(),
          scoreboard.size(),
          limit
          ));
    @(negedge clk);
  endtask

  task automatic load_key(key_sel_e role, int set);
    @(negedge clk);
    key_valid = 1'b1;
    key_sel = role;
    key = vec_key[set][role];
    key_set_driven = set;
    @(negedge clk);
    key_valid = 1'b0;
    key = '0;
  endtask

  task automatic wait_keys(string what, int limit);
    int waited;
    waited = 0;
    while (!keys_ready && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(keys_ready, $sformatf("%s: keys not ready after %0d cycles", what, limit));
    check_round_keys(what);
    @(negedge clk);
  endtask

  // Every stored round key of both keys against the reference expansion
  task automatic check_round_keys(string what);
    int wrong;
    wrong = 0;
    for (int r = 0; r < NumKeys; r++) begin
      for (int k = 0; k <= Rounds; k++) begin
        if (dut.u_keyexp.round_keys_q[r][k] != vec_rounds[key_set_now[r]][r][k]) begin
          wrong++;
          fail($sformatf(
               "%s: %s round key %0d is %h, expected %h",
               what,
               r == 0 ? "data" : "tree",
               k,
               dut.u_keyexp.round_keys_q[r][k],
               vec_rounds[key_set_now[r]][r][k]
               ));
        end
      end
    end
    check(wrong == 0, $sformatf("%s: round keys of both keys", what));
  endtask

  // A loaded key's round keys must match the reference in every cycle, also while the other
  // key waits or expands with blocks under the loaded key in the pipelines
  function automatic void check_loaded_round_keys();
    logic [NumKeys-1:0] loaded;
    logic busy;
    loaded = {tree_key_loaded, data_key_loaded};
    for (int r = 0; r < NumKeys; r++) begin
      if (loaded[r]) begin
        for (int k = 0; k <= Rounds; k++) begin
          if (dut.u_keyexp.round_keys_q[r][k] != vec_rounds[key_set_now[r]][r][k]) begin
            fail($sformatf(
                 "loaded %s round key %0d is %h, expected %h",
                 r == 0 ? "data" : "tree",
                 k,
                 dut.u_keyexp.round_keys_q[r][k],
                 vec_rounds[key_set_now[r]][r][k]
                 ));
          end
        end
        busy = 1'b0;
        for (int p = 0; p < Pipes; p++) busy |= dut.pipe_key_busy[p][r];
        if (!loaded[1-r] && busy) key_window_cycles++;
      end
    end
  endfunction

  task automatic start_measure();
    @(negedge clk);
    measuring = 1'b1;
    measure_cycles = 0;
    blocks_accepted = 0;
    first_accept = -1;
    last_accept = -1;
    for (int p = 0; p < NumPorts; p++) begin
      grants[p]   = 0;
      max_wait[p] = 0;
    end
    waiting_cycles = 0;
    for (int q = 0; q < Pipes; q++) begin
      pipe_busy[q] = 0;
      pipe_busy_waiting[q] = 0;
    end
  endtask

  // Blocks entering the pipelines per cycle over a window, after a settling time
  task automatic window_rate(int settle, int window, output real rate);
    longint busy_start;
    longint cycles_start;
    longint busy_total;
    cycles(settle);
    busy_start = 0;
    for (int q = 0; q < Pipes; q++) busy_start += pipe_busy[q];
    cycles_start = measure_cycles;
    cycles(window);
    busy_total = -busy_start;
    for (int q = 0; q < Pipes; q++) busy_total += pipe_busy[q];
    rate = ratio(busy_total, measure_cycles - cycles_start);
  endtask

  function automatic real ratio(longint num, longint den);
    return (den > 0) ? real'(num) / real'(den) : 0.0;
  endfunction

  function automatic string config_name();
    return Small ? "small" : "large";
  endfunction

  // Multiply in GF(2^8) with the AES polynomial
  function automatic logic [7:0] gf256_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1b : 8'h00);
    end
    return product;
  endfunction

  // Multiplicative inverse by search, then the affine map
  function automatic logic [7:0] sbox_model(logic [7:0] value);
    logic [7:0] inverse;
    logic [7:0] result;
    inverse = '0;
    for (int y = 1; y < 256; y++) begin
      if (gf256_mul(value, 8'(y)) == 8'h01) inverse = 8'(y);
    end
    for (int i = 0; i < 8; i++) begin
      result[i] = inverse[i] ^ inverse[(i+4)%8] ^ inverse[(i+5)%8] ^ inverse[(i+6)%8]
          ^ inverse[(i+7)%8];
    end
    return result ^ 8'h63;
  endfunction

  // Tests
  task automatic test_sbox();
    int wrong;
    wrong = 0;
    for (int base = 0; base < 256; base += 16) begin
      for (int n = 0; n < 16; n++) sbox_in[n] = 8'(base + n);
      #0.1;
      for (int n = 0; n < 16; n++) begin
        if (sbox_out[n] != sbox_model(8'(base + n))) begin
          wrong++;
          fail($sformatf("S-box of %02h is %02h", base + n, sbox_out[n]));
        end
      end
    end
    check(wrong == 0, "S-box over all 256 inputs");
  endtask

  task automatic test_key_load();
    int pulses_before;
    // A request before any key is loaded must wait
    push(PortRead, AesCtr5, KeyData, 0, 0);
    push(HashPort0, AesCmac, KeyTree, 0, 0);
    cycles(40);
    check(port_q[PortRead].size() == 1 && port_q[HashPort0].size() == 1,
          "request granted before its key was loaded");
    check(!data_key_loaded && !tree_key_loaded && !keys_ready, "key reported loaded after reset");

    // Both keys back to back while idle
    pulses_before = h_pulses;
    load_key(KeyData, 0);
    load_key(KeyTree, 0);
    begin
      longint loaded_at;
      loaded_at = cycle;
      wait_keys("first key load", 200);
      $display("MEASURED aes %s keys ready %0d cycles after the tree key load", config_name(),
               cycle - loaded_at);
    end
    check(data_key_loaded && tree_key_loaded, "loaded flags after the first key load");
    check(h_pulses == pulses_before + 1, "one H pulse per data key load");
    drain("requests waiting for the first keys", 400);
  endtask

  task automatic test_kinds(int data_set, int tree_set, int per_port);
    int set_of[NumKeys];
    set_of[KeyData] = data_set;
    set_of[KeyTree] = tree_set;
    for (int r = 0; r < NumKeys; r++) begin
      for (int i = 0; i < per_port; i++) begin
        push(PortRead, AesCtr5, key_sel_e'(r), set_of[r], i);
        push(PortWrite, AesCtr5, key_sel_e'(r), set_of[r], i + 8);
        push(PortReenc, AesCtr5, key_sel_e'(r), set_of[r], i + 16);
        push(PortRecover, AesCtr5, key_sel_e'(r), set_of[r], i + 24);
        push(PortRecover, AesSingle, key_sel_e'(r), set_of[r], i);
        push(PortRecover, AesCmac, key_sel_e'(r), set_of[r], i + 32);
        for (int h = 0; h < NumHashPorts; h++) begin
          push(HashPort0 + h, AesCmac, key_sel_e'(r), set_of[r], i + 4 * h);
        end
      end
    end
    drain($sformatf("every kind under data set %0d and tree set %0d", data_set, tree_set), 6000);
  endtask

  task automatic test_saturation();
    int  jobs;
    real rate;
    real expected;

    // Five-block jobs on the read pad port alone
    jobs = Small ? 60 : 200;
    start_measure();
    for (int i = 0; i < jobs; i++) push(PortRead, AesCtr5, KeyData, 0, i);
    drain("read pad saturation", 4000);
    measuring = 1'b0;
    rate = ratio(5 * (grants[PortRead] - 1), last_accept - first_accept);
    $display("MEASURED aes %s read pads: %0.2f blocks a cycle accepted, %0d pipelines",
             config_name(), rate, Pipes);
    begin
      string busy;
      busy = "";
      for (int q = 0; q < Pipes; q++) begin
        busy = {busy, $sformatf(" %0.2f", ratio(pipe_busy_waiting[q], waiting_cycles))};
        check(ratio(pipe_busy_waiting[q], waiting_cycles) >= 0.95, $sformatf(
              "pipeline %0d idle while read pads wait", q));
      end
      $display("MEASURED aes %s read pads: pipelines busy%s of %0d cycles with requests waiting",
               config_name(), busy, waiting_cycles);
    end
    check(rate >= 0.95 * Pipes, $sformatf(
          "read pad rate %0.2f below %0d blocks a cycle", rate, Pipes));

    // CMAC jobs on every hash port, limited by the slots, enough to last past the window
    jobs = Small ? 100 : 400;
    start_measure();
    for (int i = 0; i < jobs; i++) push(HashPort0 + i % NumHashPorts, AesCmac, KeyTree, 0, i);
    window_rate(2 * CmacCycles, 2 * CmacCycles, rate);
    check(port_q[HashPort0].size() != 0, "hash saturation ran dry before the end of its window");
    drain("hash saturation", 6000);
    measuring = 1'b0;
    expected  = real'(Cfg.cmac_slots) * 5.0 / real'(CmacCycles);
    if (expected > real'(Pipes)) expected = real'(Pipes);
    $display("MEASURED aes %s hash ports: %0.2f blocks a cycle entering, slot limit %0.2f",
             config_name(), rate, expected);
    check(rate >= 0.9 * expected, $sformatf(
          "hash rate %0.2f below the slot limit %0.2f", rate, expected));

    // Read pads and hashes together fill every pipeline
    jobs = Small ? 120 : 240;
    start_measure();
    for (int i = 0; i < jobs; i++) begin
      push(PortRead, AesCtr5, KeyData, 0, i);
      push(HashPort0 + i % NumHashPorts, AesCmac, KeyTree, 0, i);
    end
    window_rate(2 * CmacCycles, 2 * CmacCycles, rate);
    check(port_q[PortRead].size() != 0 && port_q[HashPort0].size() != 0,
          "mixed saturation ran dry before the end of its window");
    drain("mixed saturation", 8000);
    measuring = 1'b0;
    $display("MEASURED aes %s read pads and hashes: %0.2f blocks a cycle entering the pipelines",
             config_name(), rate);
    check(rate >= 0.95 * Pipes, $sformatf("mixed rate %0.2f below %0d blocks a cycle", rate, Pipes
          ));

    // Single blocks come one grant a cycle
    jobs = 100;
    start_measure();
    for (int i = 0; i < jobs; i++) push(PortRecover, AesSingle, key_sel_e'(i % 2), 0, i);
    drain("single saturation", 2000);
    measuring = 1'b0;
    rate = ratio(grants[PortRecover] - 1, last_accept - first_accept);
    $display("MEASURED aes %s recover singles: %0.2f blocks a cycle accepted", config_name(), rate);
    check(rate >= 0.95, $sformatf("single rate %0.2f below one a cycle", rate));
  endtask

  task automatic test_fairness();
    int run;
    longint total;
    longint others;
    run = Small ? 12000 : 6000;
    start_measure();
    for (int c = 0; c < run; c++) begin
      // Keep every port asking, read pads never run dry
      if (port_q[PortRead].size() < 4) push(PortRead, AesCtr5, KeyData, 0, c);
      if (port_q[PortWrite].size() < 2) push(PortWrite, AesCtr5, KeyData, 0, c + 1);
      if (port_q[PortReenc].size() < 2) push(PortReenc, AesCtr5, KeyData, 0, c + 2);
      if (port_q[PortRecover].size() < 2) push(PortRecover, AesSingle, KeyTree, 0, c + 3);
      for (int h = 0; h < NumHashPorts; h++) begin
        if (port_q[HashPort0+h].size() < 2) push(HashPort0 + h, AesCmac, KeyTree, 0, c + h);
      end
      @(posedge clk);
    end
    measuring = 1'b0;
    drain("fairness", 8000);

    total = 0;
    for (int p = 0; p < NumPorts; p++) total += grants[p];
    others = 0;
    for (int p = PortWrite; p < NumPorts; p++) begin
      if (p < HashPort0 && grants[p] > others) others = grants[p];
    end
    begin
      longint hash_total;
      hash_total = 0;
      for (int h = 0; h < NumHashPorts; h++) hash_total += grants[HashPort0+h];
      if (hash_total > others) others = hash_total;
      $display(
          "MEASURED aes %s fairness over %0d cycles: read %0.2f write %0.2f reenc %0.2f recover %0.2f hash %0.2f of %0d grants",
          config_name(), run, ratio(grants[PortRead], total), ratio(grants[PortWrite], total),
          ratio(grants[PortReenc], total), ratio(grants[PortRecover], total), ratio(hash_total,
                                                                                    total), total);
    end
    begin
      string waits;
      waits = "";
      for (int p = 0; p < NumPorts; p++) begin
        waits = {waits, $sformatf(" %0d", max_wait[p])};
        check(grants[p] > 0, $sformatf("port %0d starved", p));
        check(max_wait[p] <= StarveBound, $sformatf("port %0d waited %0d cycles", p, max_wait[p]));
      end
      $display(
          "MEASURED aes %s longest wait per port (read write reenc recover hash...):%s cycles, bound %0d",
          config_name(), waits, StarveBound);
    end
    check(grants[PortRead] >= others, "read pads did not get the largest share");
    check(inversions > 0, "no result came back out of order under mixed traffic");
  endtask

  task automatic test_out_of_order();
    int first;
    first = inversions;
    // A hash job first, then short jobs on other classes that must overtake it
    push(HashPort0, AesCmac, KeyTree, 0, 5);
    while (port_q[HashPort0].size() != 0) @(posedge clk);
    @(negedge clk);
    push(PortRead, AesCtr5, KeyData, 0, 6);
    push(PortRecover, AesSingle, KeyData, 0, 7);
    push(PortWrite, AesCtr5, KeyTree, 0, 8);
    drain("out of order", 400);
    check(inversions > first && last_done_port == HashPort0,
          "later requests did not overtake the hash job");
  endtask

  task automatic test_key_reload();
    int pulses_before;
    // Second data key while idle
    pulses_before = h_pulses;
    load_key(KeyData, 1);
    @(posedge clk);
    #0.1;
    check(!data_key_loaded && tree_key_loaded, "data key still loaded during its reload");
    wait_keys("second data key", 200);
    check(h_pulses == pulses_before + 1, "H pulse for the second data key");
    test_kinds(1, 0, 2);

    // Tree key reload under data-key traffic
    for (int i = 0; i < 30; i++) push(PortRead, AesCtr5, KeyData, 1, i);
    cycles(5);
    load_key(KeyTree, 1);
    for (int h = 0; h < NumHashPorts; h++) push(HashPort0 + h, AesCmac, KeyTree, 1, h);
    push(PortRecover, AesSingle, KeyTree, 1, 3);
    drain("tree key reload under data traffic", 3000);

    // Data key reload while blocks under the old data key are still in the pipelines
    for (int i = 0; i < 12; i++) push(PortRead, AesCtr5, KeyData, 1, i + 30);
    while (port_q[PortRead].size() != 0) @(posedge clk);
    check(scoreboard.size() != 0, "old-key jobs already finished pulses_before the reload");
    load_key(KeyData, 0);
    for (int i = 0; i < 12; i++) push(PortRead, AesCtr5, KeyData, 0, i + 40);
    push(PortRecover, AesCmac, KeyData, 0, 9);
    drain("data key reload with old-key blocks in flight", 3000);
    wait_keys("data key reload", 200);
    test_kinds(0, 1, 2);
  endtask

  // Both keys replaced back to back while blocks under both old keys are queued and in the
  // pipelines, and requests under both new keys waiting for them
  task automatic test_back_to_back_load(int data_set, int tree_set);
    int pulses_before;
    for (int i = 0; i < 10; i++) begin
      push(PortRead, AesCtr5, KeyData, key_set_now[KeyData], i + 20);
      push(PortWrite, AesCtr5, KeyTree, key_set_now[KeyTree], i + 30);
      push(PortRecover, AesSingle, KeyData, key_set_now[KeyData], i + 40);
      for (int h = 0; h < NumHashPorts; h++) begin
        push(HashPort0 + h, AesCmac, KeyTree, key_set_now[KeyTree], i + h);
      end
    end
    while (!queues_empty()) @(posedge clk);
    check(scoreboard.size() != 0, "back-to-back load: no old-key job left in flight");
    pulses_before = h_pulses;
    load_key(KeyData, data_set);
    load_key(KeyTree, tree_set);
    for (int i = 0; i < 4; i++) begin
      push(PortRead, AesCtr5, KeyData, data_set, i + 50);
      push(PortRecover, AesCmac, KeyData, data_set, i + 54);
      push(PortWrite, AesCtr5, KeyTree, tree_set, i + 58);
      for (int h = 0; h < NumHashPorts; h++) push(HashPort0 + h, AesCmac, KeyTree, tree_set, i + h);
    end
    wait_keys("back-to-back data and tree key load", 400);
    check(h_pulses == pulses_before + 1, "one H pulse for the back-to-back data key");
    drain($sformatf("back-to-back load of data set %0d and tree set %0d", data_set, tree_set),
          4000);

    // The tree key first, then the data key, with the data key's old blocks in flight
    for (int i = 0; i < 8; i++) push(PortRead, AesCtr5, KeyData, data_set, i + 10);
    while (!queues_empty()) @(posedge clk);
    load_key(KeyTree, 1 - tree_set);
    load_key(KeyData, 1 - data_set);
    for (int h = 0; h < NumHashPorts; h++) push(HashPort0 + h, AesCmac, KeyTree, 1 - tree_set, h);
    push(PortRead, AesCtr5, KeyData, 1 - data_set, 3);
    wait_keys("back-to-back tree and data key load", 400);
    drain("back-to-back load, tree key first", 4000);

    // The same key twice in a row, the second replaces the first
    load_key(KeyData, data_set);
    load_key(KeyData, 1 - data_set);
    push(PortRead, AesCtr5, KeyData, 1 - data_set, 7);
    wait_keys("data key loaded twice in a row", 400);
    drain("data key loaded twice in a row", 400);
  endtask

  // During a drain every class asks, and one page of re-encryption must finish its AES work
  // in the page's allowance
  task automatic test_drain_share();
    longint start;
    longint others;
    longint took;
    int n;
    n = 0;
    for (int p = 0; p < NumPorts; p++) grants_while_reenc[p] = 0;
    draining = 1'b1;
    for (int i = 0; i < PageJobs; i++) push(PortReenc, AesCtr5, KeyData, key_set_now[KeyData], i);
    start = -1;
    reenc_done_cycle = -1;
    while (port_q[PortReenc].size() != 0) begin
      if (start < 0 && port_q[PortReenc].size() < PageJobs) start = cycle;
      n++;
      if (port_q[PortRead].size() < 4) push(PortRead, AesCtr5, KeyData, key_set_now[KeyData], n);
      if (port_q[PortWrite].size() < 2) begin
        push(PortWrite, AesCtr5, KeyData, key_set_now[KeyData], n + 1);
      end
      if (port_q[PortRecover].size() < 2) begin
        push(PortRecover, AesSingle, KeyTree, key_set_now[KeyTree], n + 2);
      end
      for (int h = 0; h < NumHashPorts; h++) begin
        if (port_q[HashPort0+h].size() < 2) begin
          push(HashPort0 + h, AesCmac, KeyTree, key_set_now[KeyTree], n + h);
        end
      end
      @(posedge clk);
    end
    drain("re-encryption page during a drain", 8000);
    draining = 1'b0;
    others   = 0;
    for (int p = 0; p < NumPorts; p++) if (p != PortReenc) others += grants_while_reenc[p];
    took = reenc_done_cycle - start;
    $display("MEASURED aes %s drain: a page of %0d jobs won %0d of %0d grants%s", config_name(),
             PageJobs, grants_while_reenc[PortReenc], grants_while_reenc[PortReenc] + others,
             $sformatf(
                 " and took %0d cycles from its first grant to its last block, budget %0d of %0d",
                 took, PageAesBudget, PageAllowance));
    check(grants_while_reenc[PortReenc] == longint'(PageJobs),
          "drain: re-encryption grants miscounted");
    check(others <= longint'(PageJobs) / 2 + 1, $sformatf(
          "drain: other classes won %0d grants beside %0d of re-encryption, more than one in three",
          others,
          PageJobs
          ));
    check(took <= longint'(PageAesBudget), $sformatf(
          "drain: page AES work took %0d cycles, over %0d", took, PageAesBudget));
  endtask

  task automatic test_reset();
    // Traffic everywhere, then reset in the middle of it
    for (int i = 0; i < 40; i++) begin
      push(PortRead, AesCtr5, KeyData, 0, i);
      push(PortWrite, AesCtr5, KeyTree, 1, i);
      push(PortRecover, AesCmac, KeyData, 0, i);
      for (int h = 0; h < NumHashPorts; h++) push(HashPort0 + h, AesCmac, KeyTree, 1, i);
    end
    cycles(57);
    #0.3;
    rst_ni = 1'b0;
    #0.1;
    check(port_ready == '0 && lane_valid == '0 && hash_rsp_valid == '0,
          "ready or result valid right after reset asserted");
    port_enable = '0;
    for (int p = 0; p < NumPorts; p++) begin
      port_q[p].delete();
      head_live[p] = 1'b0;
    end
    scoreboard.delete();
    cycles(3);

    // A request and both keys in the first cycle after reset
    @(negedge clk);
    port_enable = '1;
    push(PortRead, AesCtr5, KeyData, 0, 50);
    push(HashPort0, AesCmac, KeyTree, 0, 51);
    rst_ni = 1'b1;
    key_valid = 1'b1;
    key_sel = KeyData;
    key = vec_key[0][KeyData];
    key_set_driven = 0;
    @(posedge clk);
    #0.1;
    check(port_q[PortRead].size() == 1 && port_q[HashPort0].size() == 1,
          "granted in the first cycle after reset");
    @(negedge clk);
    key_valid = 1'b0;
    load_key(KeyTree, 0);
    wait_keys("keys after reset", 200);
    drain("requests from the first cycle after reset", 400);
    test_kinds(0, 0, 1);
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vec_dir)) vec_dir = "build/aes/vectors";
    load_vectors();

    // Give the reset a falling edge, whatever the start value
    rst_ni = 1'b1;
    #0.2;
    rst_ni = 1'b0;
    draining = 1'b0;
    key_valid = 1'b0;
    key_sel = KeyData;
    key = '0;
    port_valid = '0;
    for (int p = 0; p < NumPorts; p++) port_req[p] = '0;
    port_enable = '1;
    head_live = '0;
    sbox_in = '0;
    measuring = 1'b0;
    cycle = 0;
    ready_checks = 0;
    accept_seq = 0;
    done_max_seq = -1;
    inversions = 0;
    last_done_port = -1;
    passed = 0;
    failed = 0;
    messages = 0;
    h_pulses = 0;
    key_window_cycles = 0;
    key_set_now = '{0, 0};
    key_set_driven = 0;
    for (int p = 0; p < NumPorts; p++) begin
      next_tag[p] = AesTagWidth'(p * 37);
      head_tag[p] = '0;
      head_since[p] = 0;
      grants[p] = 0;
      max_wait[p] = 0;
    end
    for (int k = 0; k < 3; k++) begin
      latency_min[k] = WatchdogCycles;
      latency_max[k] = 0;
    end
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    $display("tb_ime_aes %s: %0d pipelines, %0d hash ports, %0d CMAC slots", config_name(), Pipes,
             NumHashPorts, Cfg.cmac_slots);
    test_sbox();
    test_key_load();
    test_kinds(0, 0, 4);
    test_out_of_order();
    test_saturation();
    test_fairness();
    test_key_reload();
    test_back_to_back_load(1, 0);
    test_drain_share();
    test_reset();

    $display(
        "MEASURED aes %s grant to last result: Single %0d..%0d, Ctr5 %0d..%0d, Cmac %0d..%0d cycles",
        config_name(), latency_min[AesSingle], latency_max[AesSingle], latency_min[AesCtr5],
        latency_max[AesCtr5], latency_min[AesCmac], latency_max[AesCmac]);
    $display(
        "MEASURED aes %s cycles with one key loading and blocks under the other in flight: %0d",
        config_name(), key_window_cycles);
    check(key_window_cycles != 0, "no cycle loaded one key with blocks under the other in flight");
    $display("MEASURED aes %s cycles in which a held request's ready was checked: %0d",
             config_name(), ready_checks);
    check(ready_checks != 0, "no ready was checked against other ports' requests");
    check(scoreboard.size() == 0, $sformatf("%0d requests never answered", scoreboard.size()));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ime_aes failed");
    $finish;
  end

endmodule
