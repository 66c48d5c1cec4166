// Memory contents and record slots, which survive reset

typedef class ime_tb_image;

class ime_tb_mem_store;
  line_t data[mem_line_t];
  tag_t user[mem_line_t];
  ime_tb_image image;
  longint unsigned unmaterialized_reads;

  // Data lines of built pages appear on first use, encrypted under their first counter
  function void materialize(mem_line_t addr);
    line_t value;
    tag_t  tag;
    if (data.exists(addr)) return;
    if (image != null && image.initial_line(addr, value, tag)) begin
      data[addr] = value;
      user[addr] = tag;
    end
  endfunction

  function bit read(mem_line_t addr, output line_t value, output tag_t tag);
    materialize(addr);
    if (!data.exists(addr)) begin
      unmaterialized_reads++;
      tb_debug($sformatf("memory read of unwritten address %h", {addr, 6'h0}));
      value = '0;
      tag   = '0;
      return 1'b0;
    end
    value = data[addr];
    tag   = user[addr];
    return 1'b1;
  endfunction

  function void write(mem_line_t addr, line_t value, tag_t tag);
    data[addr] = value;
    user[addr] = tag;
  endfunction

  // Whole copy, restored later behind the engine's back
  function ime_tb_mem_store copy();
    ime_tb_mem_store other = new();
    other.data  = data;
    other.user  = user;
    other.image = image;
    return other;
  endfunction

  function void restore(ime_tb_mem_store other);
    data = other.data;
    user = other.user;
  endfunction

  // Tamper hooks
  function void flip_data_bit(mem_line_t addr, int unsigned bit_index);
    materialize(addr);
    data[addr][bit_index] = ~data[addr][bit_index];
  endfunction

  function void flip_tag_bit(mem_line_t addr, int unsigned bit_index);
    materialize(addr);
    user[addr][bit_index] = ~user[addr][bit_index];
  endfunction

  function void splice(mem_line_t first, mem_line_t second);
    line_t value;
    tag_t  tag;
    materialize(first);
    materialize(second);
    value = data[first];
    tag = user[first];
    data[first] = data[second];
    user[first] = user[second];
    data[second] = value;
    user[second] = tag;
  endfunction
endclass

// Copy of a few memory lines, restored later to replay them
class ime_tb_snapshot;
  line_t data[mem_line_t];
  tag_t  user[mem_line_t];

  function void take(ime_tb_mem_store store, mem_line_t addr);
    store.materialize(addr);
    data[addr] = store.data[addr];
    user[addr] = store.user[addr];
  endfunction

  function void restore(ime_tb_mem_store store);
    foreach (data[addr]) store.write(addr, data[addr], user[addr]);
  endfunction
endclass

class ime_tb_nv_store;
  logic [ime_pkg::RecordWidth-1:0] slot[2];
  ime_pkg::root_record_t history[$];
  int unsigned history_slot[$];
  longint unsigned history_cycle[$];

  function new();
    slot[0] = '0;
    slot[1] = '0;
  endfunction

  function void write(bit index, logic [ime_pkg::RecordWidth-1:0] value);
    slot[index] = value;
    history.push_back(ime_pkg::root_record_t'(value));
    history_slot.push_back(index);
    history_cycle.push_back(cycle);
  endfunction

  static function bit record_valid(ime_pkg::root_record_t record);
    return record.magic == ime_pkg::RecordMagic &&
        record.state inside {ime_pkg::RecClean, ime_pkg::RecClosed, ime_pkg::RecOpen,
                             ime_pkg::RecFormatting};
  endfunction

  // The valid slot whose seq is ahead in serial order, slot 0 on a tie, as boot selects it
  function bit newest(output ime_pkg::root_record_t record);
    ime_pkg::root_record_t first = ime_pkg::root_record_t'(slot[0]);
    ime_pkg::root_record_t second = ime_pkg::root_record_t'(slot[1]);
    bit first_valid = record_valid(first);
    bit second_valid = record_valid(second);
    logic [31:0] ahead = second.seq - first.seq;
    if (second_valid && (!first_valid || (ahead != 0 && !ahead[31]))) begin
      record = second;
      return 1'b1;
    end
    record = first;
    return first_valid;
  endfunction

  // Slot that boot would take, for the next commit to avoid
  function bit newest_slot();
    ime_pkg::root_record_t record;
    if (!newest(record)) return 1'b1;
    return ime_pkg::root_record_t'(slot[1]) == record && ime_pkg::root_record_t'(slot[0]) != record;
  endfunction

  function bit last_written(output ime_pkg::root_record_t record);
    if (history.size() == 0) begin
      record = '0;
      return 1'b0;
    end
    record = history[$];
    return 1'b1;
  endfunction
endclass
