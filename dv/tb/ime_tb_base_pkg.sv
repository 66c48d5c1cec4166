// Build selection, shared types and bench-wide bookkeeping

package ime_tb_base_pkg;

`ifdef IME_TB_SMALL
  localparam ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgSmall;
  localparam string BuildName = "small";
  typedef ime_pkg::host128_req_t host_req_t;
  typedef ime_pkg::host128_rsp_t host_rsp_t;
  typedef ime_pkg::mem128_req_t mem_req_t;
  typedef ime_pkg::mem128_rsp_t mem_rsp_t;
  typedef ime_pkg::host128_ax_t host_ax_t;
  typedef ime_pkg::mem128_ax_t mem_ax_t;
  typedef ime_pkg::mem128_w_t mem_w_t;
  // Fewest cycles from a memory AR to its first R beat under which the read rule holds
  localparam int unsigned ReadRulePremise = 80;
`else
  localparam ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge;
  localparam string BuildName = "large";
  typedef ime_pkg::host512_req_t host_req_t;
  typedef ime_pkg::host512_rsp_t host_rsp_t;
  typedef ime_pkg::mem512_req_t mem_req_t;
  typedef ime_pkg::mem512_rsp_t mem_rsp_t;
  typedef ime_pkg::host512_ax_t host_ax_t;
  typedef ime_pkg::mem512_ax_t mem_ax_t;
  typedef ime_pkg::mem512_w_t mem_w_t;
  // Fewest cycles from a memory AR to its first R beat under which the read rule holds
  localparam int unsigned ReadRulePremise = 75;
`endif

  localparam int unsigned DataWidth = Cfg.data_width;
  localparam int unsigned DataBytes = DataWidth / 8;
  localparam int unsigned BeatsPerLine = ime_pkg::LineBytes / DataBytes;
  localparam int unsigned SizeLog2 = $clog2(DataBytes);
  localparam int unsigned TreeLevels = Cfg.tree_levels;
  localparam int unsigned RegionLog2Max = Cfg.region_log2_max;
  localparam int unsigned MinorMax = (1 << Cfg.minor_width) - 1;

  typedef logic [DataWidth-1:0] beat_t;
  typedef logic [DataBytes-1:0] strb_t;
  typedef logic [ime_pkg::LineWidth-1:0] line_t;
  typedef logic [ime_pkg::LineIdxWidth-1:0] line_idx_t;
  typedef logic [ime_pkg::BlockIdxWidth-1:0] block_idx_t;
  typedef logic [ime_pkg::BlockWidth-1:0] block_t;
  typedef logic [ime_pkg::TagWidth-1:0] tag_t;
  typedef logic [ime_pkg::HostAddrWidth-1:0] addr_t;
  typedef logic [ime_pkg::MemAddrWidth-6-1:0] mem_line_t;

  longint unsigned cycle;
  int unsigned error_count;
  int unsigned test_errors;
  bit test_abort;
  int unsigned error_print_limit = 40;
  string current_test = "";
  bit verbose;

  // Window and name of the performance counters in ime_tb_perf
  bit perf_on;
  string perf_label = "";

  function automatic void tb_error(string msg);
    error_count++;
    test_errors++;
    if (test_errors <= error_print_limit) begin
      $display("ERROR [%s] cycle %0d: %s", current_test, cycle, msg);
    end else if (test_errors == error_print_limit + 1) begin
      $display("ERROR [%s] further errors not printed", current_test);
    end
  endfunction

  // A wait that timed out leaves nothing worth checking, so the test ends at once
  function automatic void tb_abort(string msg);
    tb_error(msg);
    test_abort = 1'b1;
  endfunction

  // Known misses of the run as case:check (+misses=), and those the running case reported
  bit listed_misses[string];
  bit reported_misses[string];

  // A named check that failed. Only a check listed for the running case is a known miss,
  // printed as a MISS line without counting an error. Any other is an error.
  function automatic void tb_miss(string check, string figure);
    string entry = {current_test, ":", check};
    if (!listed_misses.exists(entry)) begin
      tb_error($sformatf("%s: %s", check, figure));
      return;
    end
    reported_misses[entry] = 1'b1;
    $display("MISS %s %s: %s", current_test, check, figure);
  endfunction

  // Every listed miss of the case must have been reported, so an entry cannot outlive its
  // reason. Returns how many were.
  function automatic int unsigned tb_check_misses();
    string prefix = {current_test, ":"};
    int unsigned count = reported_misses.size();
    foreach (listed_misses[entry]) begin
      if (entry.len() <= prefix.len() || entry.substr(0, prefix.len() - 1) != prefix) continue;
      if (!reported_misses.exists(entry)) begin
        tb_error($sformatf("listed miss %s was not reported",
                           entry.substr(prefix.len(), entry.len() - 1)));
      end
    end
    reported_misses.delete();
    return count;
  endfunction

  // Spelled out here because enum name() is not reliable for every package enum
  function automatic string burst_name(ime_pkg::axi_burst_e burst);
    case (burst)
      ime_pkg::AxiBurstFixed: return "FIXED";
      ime_pkg::AxiBurstIncr: return "INCR";
      ime_pkg::AxiBurstWrap: return "WRAP";
      default: return "reserved";
    endcase
  endfunction

  function automatic string resp_name(ime_pkg::axi_resp_e resp);
    case (resp)
      ime_pkg::AxiOkay: return "OKAY";
      ime_pkg::AxiExokay: return "EXOKAY";
      ime_pkg::AxiSlverr: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic string rec_state_name(ime_pkg::rec_state_e state);
    case (state)
      ime_pkg::RecClean: return "CLEAN";
      ime_pkg::RecClosed: return "CLOSED";
      ime_pkg::RecOpen: return "OPEN";
      ime_pkg::RecFormatting: return "FORMATTING";
      default: return $sformatf("invalid %h", state);
    endcase
  endfunction

  function automatic string fault_name(ime_pkg::fault_kind_e kind);
    case (kind)
      ime_pkg::FaultNone: return "none";
      ime_pkg::FaultDataTag: return "FaultDataTag";
      ime_pkg::FaultCounter: return "FaultCounter";
      ime_pkg::FaultNode: return "FaultNode";
      ime_pkg::FaultRoot: return "FaultRoot";
      ime_pkg::FaultRecovery: return "FaultRecovery";
      ime_pkg::FaultMemError: return "FaultMemError";
      ime_pkg::FaultOpenRecord: return "FaultOpenRecord";
      default: return $sformatf("kind %0d", kind);
    endcase
  endfunction

  function automatic void tb_info(string msg);
    $display("[%s] cycle %0d: %s", current_test, cycle, msg);
  endfunction

  function automatic void tb_debug(string msg);
    if (verbose) $display("[%s] cycle %0d: %s", current_test, cycle, msg);
  endfunction

  // Splitmix64, so that every stream is reproducible from its seed
  class ime_tb_rand;
    logic [63:0] state;

    function new(logic [63:0] seed);
      state = seed;
    endfunction

    static function logic [63:0] mix(logic [63:0] value);
      logic [63:0] z = value;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function logic [63:0] next64();
      state = state + 64'h9e37_79b9_7f4a_7c15;
      return mix(state);
    endfunction

    // Uniform in [0, bound), bound > 0
    function longint unsigned below(longint unsigned bound);
      return next64() % bound;
    endfunction

    function longint unsigned range(longint unsigned low, longint unsigned high);
      return low + below(high - low + 1);
    endfunction

    // True with the given percentage
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function line_t line();
      line_t value;
      for (int i = 0; i < 8; i++) value[64*i+:64] = next64();
      return value;
    endfunction

    function logic [255:0] key();
      logic [255:0] value;
      for (int i = 0; i < 4; i++) value[64*i+:64] = next64();
      return value;
    endfunction
  endclass

  // Named cover points counted over the whole run
  class ime_tb_cover;
    static longint unsigned hits[string];

    static function void hit(string name, longint unsigned count = 1);
      if (!hits.exists(name)) hits[name] = 0;
      hits[name] += count;
    endfunction

    static function void declare(string name);
      if (!hits.exists(name)) hits[name] = 0;
    endfunction

    static function void report();
      int unsigned missed = 0;
      foreach (hits[name]) begin
        $display("cover %-40s %0d", name, hits[name]);
        if (hits[name] == 0) missed++;
      end
      $display("cover points: %0d, not hit: %0d", hits.num(), missed);
    endfunction
  endclass
endpackage
