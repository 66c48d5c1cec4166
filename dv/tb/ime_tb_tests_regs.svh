  // The software register header against the register map of the interface specification
  // and against the register block at the APB port, included in ime_tb_tests

  typedef enum int unsigned {
    AccessRo,
    AccessWo,
    AccessRw,
    AccessRwStopped,
    AccessRw1c
  } reg_access_e;

  typedef struct {
    string name;
    logic [11:0] addr;
    reg_access_e access;
    logic [31:0] reset;
  } reg_spec_t;

  typedef struct {
    string name;
    int unsigned shift;
    int unsigned width;
  } field_spec_t;

  typedef struct {
    string name;
    logic [31:0] value;
  } const_spec_t;

  logic [31:0] header[string];

  // Register map

  function void reg_map(ref reg_spec_t map[$]);
    logic [31:0] build = BuildName == "large" ? 32'h0011_2600 : 32'h0004_5c80;
    map = '{
        '{"ID", 12'h000, AccessRo, 32'h494d_4531},
        '{"BUILD", 12'h004, AccessRo, build},
        '{"CTRL", 12'h008, AccessWo, 32'h0},
        '{"STATUS", 12'h00c, AccessRo, 32'h0},
        '{"REGION", 12'h010, AccessRwStopped, 32'(RegionLog2Max)},
        '{"META_BASE_LO", 12'h014, AccessRwStopped, 32'h0},
        '{"META_BASE_HI", 12'h018, AccessRwStopped, 32'h0},
        '{"STOP_LOSS", 12'h01c, AccessRw, 32'd4},
        '{"IDLE_CYCLES", 12'h020, AccessRw, 32'd1024},
        '{"IRQ_STATUS", 12'h024, AccessRw1c, 32'h0},
        '{"IRQ_ENABLE", 12'h028, AccessRw, 32'h0},
        '{"FAULT_INFO", 12'h030, AccessRo, 32'h0},
        '{"FAULT_ADDR_LO", 12'h034, AccessRo, 32'h0},
        '{"FAULT_ADDR_HI", 12'h038, AccessRo, 32'h0},
        '{"ROOT_LO", 12'h03c, AccessRo, 32'h0},
        '{"ROOT_HI", 12'h040, AccessRo, 32'h0},
        '{"RECORD_SEQ", 12'h044, AccessRo, 32'h0},
        '{"GENERATION", 12'h048, AccessRo, 32'h0}
    };
  endfunction

  function void reg_fields(ref field_spec_t fields[$]);
    fields = '{
        '{"BUILD_DATA_WIDTH", 0, 10},
        '{"BUILD_TREE_LEVELS", 10, 4},
        '{"BUILD_AES_PIPES", 14, 4},
        '{"BUILD_MULTIPLIERS", 18, 4},
        '{"CTRL_START", 0, 1},
        '{"CTRL_FORMAT", 1, 1},
        '{"CTRL_SHUTDOWN", 2, 1},
        '{"STATUS_STATE", 0, 4},
        '{"STATUS_DATA_KEY_LOADED", 4, 1},
        '{"STATUS_TREE_KEY_LOADED", 5, 1},
        '{"STATUS_KEYS_READY", 6, 1},
        '{"STATUS_LOCKED", 7, 1},
        '{"STATUS_DRAIN_DONE", 8, 1},
        '{"STATUS_NEED_FORMAT", 9, 1},
        '{"STATUS_CONFIG_ERR", 10, 1},
        '{"STATUS_KEY_REFUSED", 11, 1},
        '{"STATUS_CMD_REFUSED", 12, 1},
        '{"REGION_LOG2", 0, 6},
        '{"META_BASE_LO_ADDR", 12, 20},
        '{"META_BASE_HI_ADDR", 0, 16},
        '{"STOP_LOSS_N", 0, 4},
        '{"IRQ_FAULT", 0, 1},
        '{"IRQ_KEY_REFUSED", 1, 1},
        '{"IRQ_DRAIN_DONE", 2, 1},
        '{"IRQ_CMD_REFUSED", 3, 1},
        '{"FAULT_INFO_KIND", 0, 4},
        '{"FAULT_INFO_LEVEL", 4, 4},
        '{"FAULT_INFO_COUNT", 16, 16},
        '{"FAULT_ADDR_HI", 0, 8},
        '{"GENERATION", 0, 16}
    };
  endfunction

  function void reg_constants(ref const_spec_t constants[$]);
    constants = '{
        '{"IME_ID_VALUE", 32'h494d_4531},
        '{"IME_BUILD_LARGE_VALUE", 32'h0011_2600},
        '{"IME_BUILD_SMALL_VALUE", 32'h0004_5c80},
        '{"IME_REGION_LOG2_MIN", 32'd16},
        '{"IME_REGION_LOG2_LARGE", 32'd39},
        '{"IME_REGION_LOG2_SMALL", 32'd33},
        '{"IME_STOP_LOSS_N_MIN", 32'd1},
        '{"IME_STOP_LOSS_N_MAX", 32'd8},
        '{"IME_STOP_LOSS_RESET", 32'd4},
        '{"IME_IDLE_CYCLES_RESET", 32'd1024},
        '{"IME_STATE_STOPPED", 32'd0},
        '{"IME_STATE_BOOTING", 32'd1},
        '{"IME_STATE_FORMATTING", 32'd2},
        '{"IME_STATE_RECOVERING", 32'd3},
        '{"IME_STATE_RUNNING", 32'd4},
        '{"IME_STATE_DRAINING", 32'd5},
        '{"IME_STATE_SHUTTING_DOWN", 32'd6},
        '{"IME_STATE_HALTED", 32'd7},
        '{"IME_FAULT_NONE", 32'd0},
        '{"IME_FAULT_DATA_TAG", 32'd1},
        '{"IME_FAULT_COUNTER", 32'd2},
        '{"IME_FAULT_NODE", 32'd3},
        '{"IME_FAULT_ROOT", 32'd4},
        '{"IME_FAULT_RECOVERY", 32'd5},
        '{"IME_FAULT_MEM_ERROR", 32'd6},
        '{"IME_FAULT_OPEN_RECORD", 32'd7}
    };
  endfunction

  // Header

  // A C integer literal, decimal or hex, with its suffix and a trailing comma dropped
  function bit is_digit(byte c, bit hex);
    return (c >= "0" && c <= "9") || (hex && ((c >= "a" && c <= "f") || (c >= "A" && c <= "F")));
  endfunction

  function logic [31:0] header_number(string text, output bit ok);
    string digits = text;
    bit hex = 1'b0;
    ok = 1'b1;
    while (digits.len() != 0) begin
      byte last = digits[digits.len()-1];
      if (last != "u" && last != "U" && last != "l" && last != "L" && last != ",") break;
      digits = digits.substr(0, digits.len() - 2);
    end
    if (digits.len() > 2 && digits[0] == "0" && (digits[1] == "x" || digits[1] == "X")) begin
      digits = digits.substr(2, digits.len() - 1);
      hex = 1'b1;
    end
    if (digits.len() == 0) ok = 1'b0;
    for (int i = 0; i < digits.len(); i++) if (!is_digit(digits[i], hex)) ok = 1'b0;
    return hex ? 32'(digits.atohex()) : 32'(digits.atoi());
  endfunction

  // Every #define with a value and every enumerator of the header. A line that looks like
  // one and does not parse fails the case.
  task read_header(string path, output bit ok);
    int fd;
    int unsigned count = 0;
    header.delete();
    ok = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("register header %s cannot be opened", path));
      return;
    end
    while (!$feof(fd)) begin
      string line;
      string name;
      string text;
      bit parsed;
      logic [31:0] value;
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "#define %s %s", name, text) == 2) begin
        value = header_number(text, parsed);
      end else if ($sscanf(line, " IME_%s = %s", name, text) == 2) begin
        name  = {"IME_", name};
        value = header_number(text, parsed);
      end else begin
        continue;
      end
      if (!parsed) begin
        tb_error($sformatf("register header line not understood: %s", line));
        continue;
      end
      if (header.exists(name)) tb_error($sformatf("register header defines %s twice", name));
      header[name] = value;
      count++;
    end
    $fclose(fd);
    tb_info($sformatf("%0d values read from %s", count, path));
    ok = count != 0;
    if (!ok) tb_error($sformatf("no value found in %s", path));
  endtask

  function logic [31:0] header_value(string name);
    if (!header.exists(name)) begin
      tb_error($sformatf("register header has no %s", name));
      return 'x;
    end
    return header[name];
  endfunction

  function logic [31:0] field_mask(int unsigned shift, int unsigned width);
    return 32'(((64'd1 << width) - 1) << shift);
  endfunction

  // Header against the specification's register map, both ways
  function void check_header(reg_spec_t map[$], field_spec_t fields[$], const_spec_t constants[$]);
    bit named[string];
    foreach (map[i]) begin
      string name = {"IME_", map[i].name, "_OFFSET"};
      named[name] = 1'b1;
      if (header_value(name) !== 32'(map[i].addr)) begin
        tb_error($sformatf("header %s is %h, the register map gives %h", name, header_value(name),
                           map[i].addr));
      end
    end
    foreach (fields[i]) begin
      string shift = {"IME_", fields[i].name, "_SHIFT"};
      string mask = {"IME_", fields[i].name, "_MASK"};
      named[shift] = 1'b1;
      named[mask]  = 1'b1;
      if (header_value(shift) !== 32'(fields[i].shift) ||
          header_value(mask) !== field_mask(fields[i].shift, fields[i].width)) begin
        tb_error($sformatf("header field %s is shift %0d mask %h, the register map gives bits [%0d:%0d]",
                           fields[i].name, header_value(shift), header_value(mask),
                           fields[i].shift + fields[i].width - 1, fields[i].shift));
      end
    end
    foreach (constants[i]) begin
      named[constants[i].name] = 1'b1;
      if (header_value(constants[i].name) !== constants[i].value) begin
        tb_error($sformatf("header %s is %h, the specification gives %h", constants[i].name,
                           header_value(constants[i].name), constants[i].value));
      end
    end
    foreach (header[name]) begin
      if (!named.exists(name)) tb_error($sformatf("header %s is not in the register map", name));
    end
  endfunction

  // Port

  task reg_access(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                  output bit slverr, input logic [3:0] strobe = 4'hf,
                  input logic [2:0] protection = 3'b000);
    bit ok;
    env.apb.access(write, addr, wdata, rdata, slverr, ok, strobe, protection);
  endtask

  function logic [31:0] header_field(logic [31:0] value, string name);
    return (value & header_value({"IME_", name, "_MASK"})) >> header_value({"IME_", name, "_SHIFT"});
  endfunction

  // Reset values, read-only and writable bits of every register while STOPPED, unlisted
  // addresses, and the ignored address bits, strobes and protection
  task check_port_stopped(reg_spec_t map[$]);
    bit listed[logic [11:0]];
    logic [11:0] unlisted_writes[$] = '{12'h02c, 12'h04c, 12'h100, 12'hffc};
    logic [31:0] value;
    logic [31:0] after;
    bit slverr;
    foreach (map[i]) begin
      listed[map[i].addr] = 1'b1;
      reg_access(1'b0, map[i].addr, '0, value, slverr);
      if (map[i].access == AccessWo) begin
        if (slverr || value !== 32'h0) begin
          tb_error($sformatf("%s reads %h (PSLVERR %0d), expected 0 without an error",
                             map[i].name, value, slverr));
        end
        continue;
      end
      if (slverr || value !== map[i].reset) begin
        tb_error($sformatf("%s at %h after reset reads %h (PSLVERR %0d), expected %h",
                           map[i].name, map[i].addr, value, slverr, map[i].reset));
      end
    end

    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (listed.exists(12'(addr))) continue;
      reg_access(1'b0, 12'(addr), '0, value, slverr);
      if (!slverr || value !== 32'h0) begin
        tb_error($sformatf("unlisted address %h reads %h with PSLVERR %0d", addr, value, slverr));
      end
    end
    foreach (unlisted_writes[i]) begin
      reg_access(1'b1, unlisted_writes[i], 32'hffff_ffff, value, slverr);
      if (!slverr) begin
        tb_error($sformatf("write to unlisted address %h answered without PSLVERR",
                           unlisted_writes[i]));
      end
    end

    foreach (map[i]) begin
      if (map[i].access != AccessRo) continue;
      reg_access(1'b1, map[i].addr, 32'hffff_ffff, value, slverr);
      if (slverr) tb_error($sformatf("write to read-only %s answered PSLVERR", map[i].name));
      reg_access(1'b1, map[i].addr, 32'h0, value, slverr);
      reg_access(1'b0, map[i].addr, '0, after, slverr);
      if (after !== map[i].reset) begin
        tb_error($sformatf("read-only %s reads %h after writes, expected %h", map[i].name, after,
                           map[i].reset));
      end
    end

    for (int unsigned low = 1; low < 4; low++) begin
      reg_access(1'b0, 12'(low), '0, value, slverr, 4'hf, 3'(low));
      if (slverr || value !== header_value("IME_ID_VALUE")) begin
        tb_error($sformatf("ID read at %h with PPROT %0d gives %h (PSLVERR %0d)", low, low, value,
                           slverr));
      end
    end

    // Writable fields through the header's masks
    writes_expect("IRQ_ENABLE", 12'h028, 32'hffff_ffff, header_value("IME_IRQ_FAULT_MASK") |
                  header_value("IME_IRQ_KEY_REFUSED_MASK") | header_value("IME_IRQ_DRAIN_DONE_MASK") |
                  header_value("IME_IRQ_CMD_REFUSED_MASK"));
    reg_access(1'b1, 12'(header_value("IME_IRQ_ENABLE_OFFSET")) + 12'h3, 32'h0000_0005, value,
               slverr, 4'h0);
    reg_access(1'b0, 12'(header_value("IME_IRQ_ENABLE_OFFSET")), '0, value, slverr);
    if (value !== 32'h5) begin
      tb_error($sformatf("IRQ_ENABLE reads %h after a write of 5 at address bits 1:0 = 3 with no strobe",
                         value));
    end
    writes_expect("IRQ_ENABLE", 12'h028, 32'h0, 32'h0);
    writes_expect("META_BASE_LO", 12'h014, 32'hffff_ffff,
                  header_value("IME_META_BASE_LO_ADDR_MASK"));
    writes_expect("META_BASE_LO", 12'h014, 32'h0, 32'h0);
    writes_expect("META_BASE_HI", 12'h018, 32'hffff_ffff,
                  header_value("IME_META_BASE_HI_ADDR_MASK"));
    writes_expect("META_BASE_HI", 12'h018, 32'h0, 32'h0);
    writes_expect("REGION", 12'h010, header_value("IME_REGION_LOG2_MIN"),
                  header_value("IME_REGION_LOG2_MIN"));
    writes_expect("REGION", 12'h010,
                  header_value(BuildName == "large" ? "IME_REGION_LOG2_LARGE" : "IME_REGION_LOG2_SMALL"),
                  32'(RegionLog2Max));
    writes_expect("REGION", 12'h010, header_value("IME_REGION_LOG2_MASK"), 32'(RegionLog2Max));
    for (int unsigned n = header_value("IME_STOP_LOSS_N_MIN"); n <= header_value("IME_STOP_LOSS_N_MAX");
         n++) begin
      writes_expect("STOP_LOSS", 12'h01c, 32'(n), 32'(n));
    end
    writes_expect("STOP_LOSS", 12'h01c, header_value("IME_STOP_LOSS_RESET"),
                  header_value("IME_STOP_LOSS_RESET"));
    writes_expect("IDLE_CYCLES", 12'h020, 32'h5a5, 32'h5a5);
    writes_expect("IDLE_CYCLES", 12'h020, 32'hffff_ffff, 32'hffff_ffff);
    writes_expect("IDLE_CYCLES", 12'h020, 32'h0, 32'h0);
    writes_expect("IDLE_CYCLES", 12'h020, header_value("IME_IDLE_CYCLES_RESET"),
                  header_value("IME_IDLE_CYCLES_RESET"));

    // Bits above a field are dropped before its range check, and a value out of range is
    // ignored without an error
    writes_expect("IRQ_STATUS", 12'h024, 32'hffff_ffff, 32'h0);
    writes_expect("REGION", 12'h010, 32'h0000_0110, 32'd16);
    writes_expect("REGION", 12'h010, 32'h8000_0000 | 32'(RegionLog2Max), 32'(RegionLog2Max));
    writes_expect("REGION", 12'h010, 32'h0000_0100 | 32'd15, 32'(RegionLog2Max));
    writes_expect("STOP_LOSS", 12'h01c, 32'h0000_0012, 32'd2);
    writes_expect("STOP_LOSS", 12'h01c, 32'h0001_0007, 32'd7);
    writes_expect("STOP_LOSS", 12'h01c, 32'h0, 32'd7);
    writes_expect("STOP_LOSS", 12'h01c, 32'h9, 32'd7);
    writes_expect("STOP_LOSS", 12'h01c, 32'h0000_0010, 32'd7);
    writes_expect("STOP_LOSS", 12'h01c, header_value("IME_STOP_LOSS_RESET"),
                  header_value("IME_STOP_LOSS_RESET"));
    reg_access(1'b0, 12'h024, '0, value, slverr);
    if (value !== 32'h0) tb_error($sformatf("IRQ_STATUS reads %h after out-of-range writes", value));

    // Write one to clear, and the sticky STATUS bit beside it
    writes_expect("IRQ_STATUS", 12'h024, 32'hffff_ffff, 32'h0);
    env.write_reg(12'(header_value("IME_CTRL_OFFSET")), header_value("IME_CTRL_SHUTDOWN_MASK"));
    reg_access(1'b0, 12'(header_value("IME_IRQ_STATUS_OFFSET")), '0, value, slverr);
    if (value !== header_value("IME_IRQ_CMD_REFUSED_MASK")) begin
      tb_error($sformatf("IRQ_STATUS reads %h after a refused SHUTDOWN", value));
    end
    writes_expect("IRQ_STATUS", 12'h024, ~header_value("IME_IRQ_CMD_REFUSED_MASK"),
                  header_value("IME_IRQ_CMD_REFUSED_MASK"));
    writes_expect("IRQ_STATUS", 12'h024, header_value("IME_IRQ_CMD_REFUSED_MASK"), 32'h0);
    env.read_reg(12'(header_value("IME_STATUS_OFFSET")), value);
    if (header_field(value, "STATUS_CMD_REFUSED") != 1 ||
        header_field(value, "STATUS_STATE") != header_value("IME_STATE_STOPPED")) begin
      tb_error($sformatf("STATUS reads %h after IRQ_STATUS was cleared, expected STOPPED with CMD_REFUSED",
                         value));
    end
  endtask

  // Write a value at the header's offset for a register, then read back what is expected
  task writes_expect(string name, logic [11:0] addr, logic [31:0] data, logic [31:0] expected);
    logic [31:0] value;
    bit slverr;
    logic [11:0] offset = 12'(header_value({"IME_", name, "_OFFSET"}));
    if (offset !== addr) return;
    reg_access(1'b1, offset, data, value, slverr);
    if (slverr) tb_error($sformatf("write of %h to %s answered PSLVERR", data, name));
    reg_access(1'b0, offset, '0, value, slverr);
    if (slverr || value !== expected) begin
      tb_error($sformatf("%s reads %h after a write of %h, expected %h (PSLVERR %0d)", name, value,
                         data, expected, slverr));
    end
  endtask

  task top_registers_header();
    bit ok;
    string path = "sw/ime_regs.h";
    reg_spec_t map[$];
    field_spec_t fields[$];
    const_spec_t constants[$];
    logic [31:0] value;
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] root;
    ime_pkg::root_record_t newest;
    void'($value$plusargs("regs_header=%s", path));
    reg_map(map);
    reg_fields(fields);
    reg_constants(constants);
    read_header(path, ok);
    if (!ok) return;
    check_header(map, fields, constants);
    if (test_errors != 0) return;

    env.reset_engine();
    check_port_stopped(map);

    // Keys and a clean boot, read through the header's fields
    boot_pages(0, 4, ok);
    if (!ok) return;
    env.read_reg(12'(header_value("IME_STATUS_OFFSET")), value);
    if (header_field(value, "STATUS_STATE") != header_value("IME_STATE_RUNNING") ||
        header_field(value, "STATUS_DATA_KEY_LOADED") != 1 ||
        header_field(value, "STATUS_TREE_KEY_LOADED") != 1 ||
        header_field(value, "STATUS_KEYS_READY") != 1 || header_field(value, "STATUS_LOCKED") != 0) begin
      tb_error($sformatf("STATUS reads %h after a clean boot", value));
    end
    env.read_reg(12'(header_value("IME_ROOT_LO_OFFSET")), low);
    env.read_reg(12'(header_value("IME_ROOT_HI_OFFSET")), high);
    root = {high, low};
    if (root !== env.model.fold()) begin
      tb_error($sformatf("ROOT_HI and ROOT_LO read %h, model root %h", root, env.model.fold()));
    end
    void'(env.nv_store.newest(newest));
    env.read_reg(12'(header_value("IME_RECORD_SEQ_OFFSET")), value);
    if (value !== newest.seq) tb_error($sformatf("RECORD_SEQ %0d, record seq %0d", value, newest.seq));
    env.read_reg(12'(header_value("IME_GENERATION_OFFSET")), value);
    if (header_field(value, "GENERATION") != 32'(newest.generation)) begin
      tb_error($sformatf("GENERATION reads %h, record generation %0d", value, newest.generation));
    end

    // Registers writable only while STOPPED refuse writes while RUNNING
    foreach (map[i]) begin
      bit slverr;
      if (map[i].access != AccessRwStopped) continue;
      reg_access(1'b0, map[i].addr, '0, low, slverr);
      reg_access(1'b1, map[i].addr, ~low, value, slverr);
      reg_access(1'b0, map[i].addr, '0, high, slverr);
      if (high !== low) begin
        tb_error($sformatf("%s changed from %h to %h by a write while RUNNING", map[i].name, low,
                           high));
      end
    end
    env.read_reg(12'(header_value("IME_STATUS_OFFSET")), value);
    if (header_field(value, "STATUS_CMD_REFUSED") != 1) begin
      tb_error($sformatf("STATUS reads %h after writes to REGION and META_BASE while RUNNING", value));
    end
    writes_expect("IDLE_CYCLES", 12'h020, 32'd777, 32'd777);
    writes_expect("IDLE_CYCLES", 12'h020, 32'(env.idle_cycles), 32'(env.idle_cycles));
    tb_info($sformatf("%0d registers, %0d fields and %0d constants of the header checked, the port in STOPPED and RUNNING",
                      map.size(), fields.size(), constants.size()));
    env.check_invariants();
  endtask
