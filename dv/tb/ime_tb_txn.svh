// Host AXI4 burst

typedef class ime_tb_line_write;

class ime_tb_txn;
  static int unsigned next_serial;
  int unsigned serial;
  bit write;
  logic [ime_pkg::HostIdWidth-1:0] id;
  addr_t addr;
  int unsigned len;
  int unsigned size;
  ime_pkg::axi_burst_e burst;
  // Attributes the engine ignores, and a burst AXI4 does not allow
  logic lock = 1'b0;
  logic [3:0] cache = 4'b0011;
  logic [2:0] prot = 3'b000;
  logic [3:0] qos = 4'h0;
  logic wuser = 1'b0;
  bit illegal;

  // Per beat
  addr_t beat_addr[$];
  int unsigned lane_low[$];
  int unsigned lane_high[$];
  beat_t wdata[$];
  strb_t wstrb[$];
  beat_t rdata[$];
  ime_pkg::axi_resp_e rresp[$];
  longint unsigned rcycle[$];

  // Per run of beats on one line
  line_idx_t run_line[$];
  int unsigned run_first[$];
  int unsigned run_last[$];
  ime_pkg::axi_resp_e run_expect[$];
  bit run_either[$];
  longint unsigned run_low_version[$];
  ime_tb_line_write run_write[$];

  // Progress
  bit addr_done;
  bit done;
  int unsigned w_sent;
  // The host offers no W beat from this one on until a case raises it
  int unsigned w_hold_at = 32'hffff_ffff;
  ime_pkg::axi_resp_e bresp;
  longint unsigned cycle_queued;
  longint unsigned cycle_addr;
  longint unsigned cycle_done;

  function new(bit write_in, logic [7:0] id_in, addr_t addr_in, int unsigned len_in,
               int unsigned size_in, ime_pkg::axi_burst_e burst_in);
    serial = next_serial++;
    write = write_in;
    id = id_in;
    addr = addr_in;
    len = len_in;
    size = size_in;
    burst = burst_in;
    compute_beats();
  endfunction

  function int unsigned beats();
    return len + 1;
  endfunction

  // Beat addresses and byte lanes as the AXI4 burst rules give them
  function void compute_beats();
    longint unsigned bytes = 64'd1 << size;
    longint unsigned aligned = (addr / bytes) * bytes;
    longint unsigned wrap_size = bytes * (len + 1);
    longint unsigned wrap_base = (addr / wrap_size) * wrap_size;
    beat_addr.delete();
    lane_low.delete();
    lane_high.delete();
    run_line.delete();
    run_first.delete();
    run_last.delete();
    for (int unsigned n = 0; n <= len; n++) begin
      longint unsigned beat;
      longint unsigned beat_aligned;
      case (burst)
        ime_pkg::AxiBurstFixed: beat = addr;
        ime_pkg::AxiBurstWrap: begin
          beat = aligned + n * bytes;
          if (beat >= wrap_base + wrap_size) beat -= wrap_size;
        end
        // An INCR burst that crosses 4 KiB wraps within the page of its start address
        default: beat = (n == 0) ? addr : (addr & ~64'hfff) | ((aligned + n * bytes) & 64'hfff);
      endcase
      beat_aligned = (beat / bytes) * bytes;
      beat_addr.push_back(addr_t'(beat));
      lane_low.push_back(int'(beat % DataBytes));
      lane_high.push_back(int'((beat_aligned + bytes - 1) % DataBytes));
      if (n == 0 || run_line[$] != line_idx_t'(beat >> 6)) begin
        if (n != 0) run_last.push_back(n - 1);
        run_line.push_back(line_idx_t'(beat >> 6));
        run_first.push_back(n);
      end
    end
    run_last.push_back(len);
  endfunction

  function int unsigned runs();
    return run_line.size();
  endfunction

  // Byte offset in its line of lane l of beat n
  function int unsigned line_offset(int unsigned n, int unsigned lane);
    longint unsigned base = (beat_addr[n] / DataBytes) * DataBytes;
    return int'((base + lane) % 64);
  endfunction

  function bit lane_active(int unsigned n, int unsigned lane);
    return lane >= lane_low[n] && lane <= lane_high[n];
  endfunction

  // Full strobes on the active lanes of every beat, or a random subset of them
  function void fill_write(ime_tb_rand rng, bit partial);
    wdata.delete();
    wstrb.delete();
    for (int unsigned n = 0; n <= len; n++) begin
      line_t random_line = rng.line();
      strb_t strobe = '0;
      for (int unsigned lane = 0; lane < DataBytes; lane++) begin
        if (lane_active(n, lane) && (!partial || rng.chance(60))) strobe[lane] = 1'b1;
      end
      if (strobe == '0) strobe[lane_low[n]] = 1'b1;
      wdata.push_back(beat_t'(random_line));
      wstrb.push_back(strobe);
    end
  endfunction

  // Bytes and mask that one run writes into its line, later beats winning
  function void run_merge(int unsigned run, output line_t data, output logic [63:0] mask);
    data = '0;
    mask = '0;
    for (int unsigned n = run_first[run]; n <= run_last[run]; n++) begin
      for (int unsigned lane = 0; lane < DataBytes; lane++) begin
        if (wstrb[n][lane]) begin
          int unsigned offset = line_offset(n, lane);
          data[8*offset+:8] = wdata[n][8*lane+:8];
          mask[offset] = 1'b1;
        end
      end
    end
  endfunction

  function string describe();
    return $sformatf(
        "%s #%0d id %0d addr %h len %0d size %0d burst %s",
        write ? "write" : "read",
        serial,
        id,
        addr,
        len,
        size,
        burst_name(
            burst
        )
    );
  endfunction
endclass
