// Bench interface to the engine

interface ime_tb_if (
    input logic clk
);
  import ime_tb_base_pkg::*;

  logic rst_n;
  host_req_t host_req;
  host_rsp_t host_rsp;
  mem_req_t mem_req;
  mem_rsp_t mem_rsp;
  ime_pkg::apb_req_t apb_req;
  ime_pkg::apb_rsp_t apb_rsp;
  ime_pkg::key_req_t key_req;
  logic key_ready;
  ime_pkg::nv_req_t nv_req;
  ime_pkg::nv_rsp_t nv_rsp;
  logic pf_warn_n;
  logic drain_done;
  logic irq;

  // Power-on is checked from the first rising edge in reset. The reset synchronizer can
  // start low from a random initial value, and a two-state simulator then gives the engine's
  // flops no reset event before that edge, where silicon or a four-state simulator would
  // reset them at once. Every later reset is checked from its first edge. Edges since rst_n
  // rose are counted, because the synchronized reset ends only on the second of them.
  bit reset_reached;
  int unsigned edges_out_of_reset;
  initial begin
    reset_reached = 1'b0;
    edges_out_of_reset = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        reset_reached <= 1'b1;
        edges_out_of_reset <= 0;
      end else if (edges_out_of_reset < 8) begin
        edges_out_of_reset <= edges_out_of_reset + 1;
      end
    end
  end

  // Nothing is offered or taken while the engine is in reset, up to and including the edge
  // on which the synchronized reset ends
  property quiet_in_reset;
    @(posedge clk) reset_reached && (!rst_n || edges_out_of_reset < 2) |-> !host_rsp.aw_ready &&
        !host_rsp.w_ready && !host_rsp.ar_ready && !host_rsp.b_valid && !host_rsp.r_valid && !mem_req.aw_valid && !mem_req.w_valid &&
        !mem_req.ar_valid && !key_ready && !nv_req.valid && !apb_rsp.pready && !drain_done &&
        !irq;
  endproperty

  // The host port takes nothing on the first edge after the synchronized reset ends
  property host_ready_after_reset;
    @(posedge clk) reset_reached && rst_n && edges_out_of_reset == 2 |-> !host_rsp.aw_ready &&
        !host_rsp.w_ready && !host_rsp.ar_ready;
  endproperty

  // Host responses hold until taken
  property host_b_stable;
    @(posedge clk) disable iff (!rst_n) host_rsp.b_valid && !host_req.b_ready |=>
        host_rsp.b_valid && $stable(
        host_rsp.b
    );
  endproperty

  property host_r_stable;
    @(posedge clk) disable iff (!rst_n) host_rsp.r_valid && !host_req.r_ready |=>
        host_rsp.r_valid && $stable(
        host_rsp.r
    );
  endproperty

  // Memory requests hold until taken
  property mem_aw_stable;
    @(posedge clk) disable iff (!rst_n) mem_req.aw_valid && !mem_rsp.aw_ready |=>
        mem_req.aw_valid && $stable(
        mem_req.aw
    );
  endproperty

  property mem_w_stable;
    @(posedge clk) disable iff (!rst_n) mem_req.w_valid && !mem_rsp.w_ready |=>
        mem_req.w_valid && $stable(
        mem_req.w
    );
  endproperty

  property mem_ar_stable;
    @(posedge clk) disable iff (!rst_n) mem_req.ar_valid && !mem_rsp.ar_ready |=>
        mem_req.ar_valid && $stable(
        mem_req.ar
    );
  endproperty

  property nv_stable;
    @(posedge clk) disable iff (!rst_n) nv_req.valid && !nv_rsp.ready |=> nv_req.valid && $stable(
        nv_req.write
    ) && $stable(
        nv_req.slot
    ) && $stable(
        nv_req.data
    );
  endproperty

  property no_x_on_valids;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {
          host_rsp.aw_ready,
          host_rsp.w_ready,
          host_rsp.ar_ready,
          host_rsp.b_valid,
          host_rsp.r_valid,
          mem_req.aw_valid,
          mem_req.w_valid,
          mem_req.ar_valid,
          mem_req.b_ready,
          mem_req.r_ready,
          key_ready,
          nv_req.valid,
          apb_rsp.pready,
          drain_done,
          irq
        }
    );
  endproperty

  assert property (quiet_in_reset)
  else
    tb_error($sformatf(
             "a port offers or takes a transfer in reset: host %b%b%b%b%b mem %b%b%b key %b nv %b apb %b drain %b irq %b",
             host_rsp.aw_ready,
             host_rsp.w_ready,
             host_rsp.ar_ready,
             host_rsp.b_valid,
             host_rsp.r_valid,
             mem_req.aw_valid,
             mem_req.w_valid,
             mem_req.ar_valid,
             key_ready,
             nv_req.valid,
             apb_rsp.pready,
             drain_done,
             irq
             ));
  assert property (host_ready_after_reset)
  else tb_error("host port ready on the edge the synchronized reset ends");
  assert property (host_b_stable)
  else tb_error("host B changed or dropped before BREADY");
  assert property (host_r_stable)
  else tb_error("host R changed or dropped before RREADY");
  assert property (mem_aw_stable)
  else tb_error("memory AW changed or dropped before AWREADY");
  assert property (mem_w_stable)
  else tb_error("memory W changed or dropped before WREADY");
  assert property (mem_ar_stable)
  else tb_error("memory AR changed or dropped before ARREADY");
  assert property (nv_stable)
  else tb_error("record port request changed or dropped before ready");
  assert property (no_x_on_valids)
  else tb_error("X on a handshake or status output");
endinterface
