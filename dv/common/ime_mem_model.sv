// Behavioral AXI4 memory for unit benches: latency, reordering and protocol checks

// Bench code: processes use blocking assignments and loose integer widths on purpose, and
// some unit outputs are left open or unread
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PINCONNECTEMPTY */

module ime_mem_model
  import ime_pkg::*;
#(
    parameter type mem_req_t = mem512_req_t,
    parameter type mem_rsp_t = mem512_rsp_t,
    parameter int unsigned DataWidth = 512
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  mem_req_t mem_req_i,
    output mem_rsp_t mem_rsp_o
);

  localparam int unsigned Beats = LineWidth / DataWidth;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [MemAddrWidth-1:0] addr_t;

  typedef struct {
    logic [MemIdWidth-1:0] id;
    addr_t                 addr;
    longint unsigned       due;
    longint unsigned       order;
  } txn_t;

  typedef struct {
    line_t               data;
    logic [TagWidth-1:0] user;
  } wline_t;

  // Knobs, set by the bench
  int unsigned     ready_pct = 70;
  int unsigned     rsp_pct = 80;
  int unsigned     min_latency = 4;
  int unsigned     max_latency = 30;
  bit              interleave = 1'b1;
  bit              check_data_lines = 1'b1;
  addr_t           error_addr[$];

  // Counters and findings
  int unsigned     errors;
  int unsigned     reads;
  int unsigned     writes;
  int unsigned     meta_read_after_write;
  int unsigned     meta_write_after_read;
  int unsigned     meta_write_pairs;
  longint unsigned cycle;
  longint unsigned order_count;

  // Contents, persistent across resets like the real memory
  line_t           store[addr_t];
  logic [TagWidth-1:0] user_store[addr_t];

  // Transactions
  txn_t            reads_q[$];
  txn_t            aw_q[$];
  wline_t          wl_q[$];
  txn_t            writes_q[$];
  wline_t          wdata_q[$];
  line_t           w_gather;
  logic [TagWidth-1:0] w_user;
  int unsigned     w_beat;

  // Read beats in progress, one record per started read
  typedef struct {
    txn_t                txn;
    line_t               data;
    logic [TagWidth-1:0] user;
    int unsigned         beat;
    bit                  error;
  } rd_active_t;
  rd_active_t      active_q[$];
  int              cur_read;
  int              pick[$];

  function automatic bit is_error_addr(addr_t addr);
    foreach (error_addr[i]) if (error_addr[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void report(string msg);
    errors++;
    $display("[%0t] mem_model: %s", $time, msg);
  endfunction

  function automatic longint unsigned latency();
    return longint'(min_latency + ($urandom % (max_latency - min_latency + 1)));
  endfunction

  // Older requests on the same ID must go first
  function automatic bit older_same_id_read(int idx);
    for (int i = 0; i < idx; i++) begin
      if (reads_q[i].id == reads_q[idx].id) return 1'b1;
    end
    foreach (active_q[i]) if (active_q[i].txn.id == reads_q[idx].id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit older_same_id_write(int idx);
    for (int i = 0; i < idx; i++) begin
      if (writes_q[i].id == writes_q[idx].id) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void check_ax(string kind, logic [MemIdWidth-1:0] id, addr_t addr,
                                   logic [7:0] len, logic [2:0] size, axi_burst_e burst,
                                   logic [3:0] cache, logic [3:0] qos);
    if (addr[5:0] != 0) report($sformatf("%s addr %h not line aligned", kind, addr));
    if (len != 8'(Beats - 1)) report($sformatf("%s len %0d", kind, len));
    if (size != 3'($clog2(DataWidth / 8))) report($sformatf("%s size %0d", kind, size));
    if (burst != AxiBurstIncr) report($sformatf("%s burst not INCR", kind));
    if (cache != 4'b0010) report($sformatf("%s cache %b", kind, cache));
    if (kind == "AR" && qos != (id[MemIdWidth-1] ? 4'd2 : 4'd1)) begin
      report($sformatf("AR qos %0d for id %h", qos, id));
    end
    if (kind == "AW" && qos != (id[MemIdWidth-1] ? 4'd0 : 4'd1)) begin
      report($sformatf("AW qos %0d for id %h", qos, id));
    end
  endfunction

  // A write is outstanding from its AW to its B
  function automatic bit write_pending(addr_t addr, output logic [MemIdWidth-1:0] id);
    foreach (writes_q[i]) begin
      if (writes_q[i].addr == addr) begin
        id = writes_q[i].id;
        return 1'b1;
      end
    end
    foreach (aw_q[i]) begin
      if (aw_q[i].addr == addr) begin
        id = aw_q[i].id;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit read_pending(addr_t addr);
    foreach (reads_q[i]) if (reads_q[i].addr == addr) return 1'b1;
    foreach (active_q[i]) if (active_q[i].txn.addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic line_t peek(addr_t addr);
    return store.exists(addr) ? store[addr] : '0;
  endfunction

  function automatic void poke(addr_t addr, line_t data, logic [TagWidth-1:0] user);
    store[addr]      = data;
    user_store[addr] = user;
  endfunction

  initial begin
    errors                = 0;
    reads                 = 0;
    writes                = 0;
    meta_read_after_write = 0;
    meta_write_after_read = 0;
    meta_write_pairs      = 0;
    cycle                 = 0;
    order_count           = 0;
    w_beat                = 0;
    w_gather              = '0;
    w_user                = '0;
    cur_read              = -1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // The interconnect is reset with the engine, transactions in flight are dropped
      reads_q.delete();
      aw_q.delete();
      wl_q.delete();
      writes_q.delete();
      wdata_q.delete();
      active_q.delete();
      w_beat    = 0;
      cur_read  = -1;
      mem_rsp_o <= '0;
    end else begin
      logic [MemIdWidth-1:0] other_id;
      cycle++;

      // Requests taken this edge
      if (mem_req_i.ar_valid && mem_rsp_o.ar_ready) begin
        txn_t txn;
        check_ax("AR", mem_req_i.ar.id, mem_req_i.ar.addr, mem_req_i.ar.len,
                 mem_req_i.ar.size, mem_req_i.ar.burst, mem_req_i.ar.cache, mem_req_i.ar.qos);
        if (write_pending(mem_req_i.ar.addr, other_id)) begin
          if (mem_req_i.ar.id[MemIdWidth-1]) begin
            meta_read_after_write++;
            report($sformatf("metadata read of %h while a write to it is outstanding",
                             mem_req_i.ar.addr));
          end else if (check_data_lines) begin
            report($sformatf("data read of %h while a write to it is outstanding",
                             mem_req_i.ar.addr));
          end
        end
        txn.id    = mem_req_i.ar.id;
        txn.addr  = mem_req_i.ar.addr;
        txn.due   = cycle + latency();
        txn.order = order_count++;
        reads_q.push_back(txn);
        reads++;
      end

      if (mem_req_i.aw_valid && mem_rsp_o.aw_ready) begin
        txn_t txn;
        check_ax("AW", mem_req_i.aw.id, mem_req_i.aw.addr, mem_req_i.aw.len,
                 mem_req_i.aw.size, mem_req_i.aw.burst, mem_req_i.aw.cache, mem_req_i.aw.qos);
        if (write_pending(mem_req_i.aw.addr, other_id)) begin
          if (mem_req_i.aw.id[MemIdWidth-1]) begin
            meta_write_pairs++;
            if (other_id != mem_req_i.aw.id) begin
              report($sformatf("two metadata writes to %h outstanding on IDs %h and %h",
                               mem_req_i.aw.addr, other_id, mem_req_i.aw.id));
            end
          end else if (check_data_lines) begin
            report($sformatf("two data writes to %h outstanding", mem_req_i.aw.addr));
          end
        end
        if (!mem_req_i.aw.id[MemIdWidth-1] && check_data_lines &&
            read_pending(mem_req_i.aw.addr)) begin
          report($sformatf("data write to %h while a read of it is outstanding",
                           mem_req_i.aw.addr));
        end
        if (mem_req_i.aw.id[MemIdWidth-1] && read_pending(mem_req_i.aw.addr)) begin
          meta_write_after_read++;
          report($sformatf("metadata write to %h while a read of it is outstanding",
                           mem_req_i.aw.addr));
        end
        txn.id    = mem_req_i.aw.id;
        txn.addr  = mem_req_i.aw.addr;
        txn.due   = 0;
        txn.order = order_count++;
        aw_q.push_back(txn);
      end

      if (mem_req_i.w_valid && mem_rsp_o.w_ready) begin
        if (mem_req_i.w.strb != '1) report("W strobes not all set");
        w_gather[w_beat*DataWidth+:DataWidth] = mem_req_i.w.data;
        if (w_beat == 0) w_user = mem_req_i.w.user;
        else if (mem_req_i.w.user != '0) report("W user bits on a later beat");
        if (mem_req_i.w.last != (w_beat == Beats - 1)) report("WLAST on the wrong beat");
        if (w_beat == Beats - 1) begin
          wline_t line;
          line.data = w_gather;
          line.user = w_user;
          wl_q.push_back(line);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Pair addresses with data, a write completes after its latency
      while (aw_q.size() > 0 && wl_q.size() > 0) begin
        txn_t txn;
        txn     = aw_q.pop_front();
        txn.due = cycle + latency();
        writes_q.push_back(txn);
        wdata_q.push_back(wl_q.pop_front());
        writes++;
      end

      // Responses taken this edge
      if (mem_rsp_o.b_valid && mem_req_i.b_ready) begin
        mem_rsp_o.b_valid <= 1'b0;
      end
      if (mem_rsp_o.r_valid && mem_req_i.r_ready) begin
        active_q[cur_read].beat++;
        if (active_q[cur_read].beat == Beats) active_q.delete(cur_read);
        cur_read = -1;
        mem_rsp_o.r_valid <= 1'b0;
      end

      // Next B, any due write whose ID has nothing older waiting, applied when answered
      if (!(mem_rsp_o.b_valid && !mem_req_i.b_ready) && ($urandom % 100) < rsp_pct) begin
        pick.delete();
        foreach (writes_q[i]) begin
          if (writes_q[i].due <= cycle && !older_same_id_write(i)) pick.push_back(i);
        end
        if (pick.size() > 0) begin
          int     i;
          txn_t   txn;
          wline_t line;
          i    = pick[$urandom % pick.size()];
          txn  = writes_q[i];
          line = wdata_q[i];
          writes_q.delete(i);
          wdata_q.delete(i);
          mem_rsp_o.b_valid <= 1'b1;
          mem_rsp_o.b.id    <= txn.id;
          if (is_error_addr(txn.addr)) begin
            mem_rsp_o.b.resp <= AxiSlverr;
          end else begin
            mem_rsp_o.b.resp <= AxiOkay;
            poke(txn.addr, line.data, line.user);
          end
        end
      end

      // Start due reads, the data is taken when the read starts
      foreach (reads_q[i]) begin
        if (reads_q[i].due <= cycle && !older_same_id_read(i)) begin
          rd_active_t act;
          act.txn   = reads_q[i];
          act.data  = peek(reads_q[i].addr);
          act.user  = user_store.exists(reads_q[i].addr) ? user_store[reads_q[i].addr] : '0;
          act.beat  = 0;
          act.error = is_error_addr(reads_q[i].addr);
          active_q.push_back(act);
          reads_q.delete(i);
          break;
        end
      end

      // Next R beat, interleaved across reads when allowed
      if (!(mem_rsp_o.r_valid && !mem_req_i.r_ready) && active_q.size() > 0 &&
          ($urandom % 100) < rsp_pct) begin
        int k;
        k = 0;
        if (interleave) begin
          k = $urandom % active_q.size();
        end else begin
          foreach (active_q[i]) if (active_q[i].beat > 0) k = i;
        end
        cur_read = k;
        mem_rsp_o.r_valid <= 1'b1;
        mem_rsp_o.r.id    <= active_q[k].txn.id;
        mem_rsp_o.r.data  <= active_q[k].data[active_q[k].beat*DataWidth+:DataWidth];
        mem_rsp_o.r.user  <= (active_q[k].beat == 0) ? active_q[k].user : '0;
        mem_rsp_o.r.last  <= (active_q[k].beat == Beats - 1);
        mem_rsp_o.r.resp  <= active_q[k].error ? AxiSlverr : AxiOkay;
      end

      // Random backpressure for the next cycle
      mem_rsp_o.ar_ready <= (($urandom % 100) < ready_pct);
      mem_rsp_o.aw_ready <= (($urandom % 100) < ready_pct);
      mem_rsp_o.w_ready  <= (($urandom % 100) < ready_pct);
    end
  end

endmodule

/* verilator lint_on PINCONNECTEMPTY */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on BLKSEQ */
