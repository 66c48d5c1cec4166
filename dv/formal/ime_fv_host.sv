// Host side of the counter cache in a proof. A held line request stays as it is, the host
// slave keeps within its read slots and its write slots, and the stop-loss setting and the
// drain hold once set. A partial write's LineRmwRead takes a write slot, as in ime_axi_slv.

module ime_fv_host
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgFormal
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            req_valid_i,
    input  logic            req_ready_i,
    input  line_req_t       req_i,
    input  logic            ctr_valid_i,
    input  logic            ctr_ready_i,
    input  line_ctr_t       ctr_i,
    input  logic      [3:0] stop_loss_i,
    input  logic            drain_i,
    output logic            req_held_o,
    output logic            drain_held_o
);

  // Held request and settings
  logic            req_held_q;
  line_req_t       req_last_q;
  logic      [3:0] stop_loss_q;
  logic            drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q  <= 1'b0;
      req_last_q  <= '0;
      stop_loss_q <= '0;
      drain_q     <= 1'b0;
    end else begin
      req_held_q  <= req_valid_i && !req_ready_i;
      req_last_q  <= req_i;
      stop_loss_q <= stop_loss_i;
      drain_q     <= drain_i;
    end
  end

  assign req_held_o   = req_held_q;
  assign drain_held_o = drain_q;

  // Lines waiting for counters
  logic [2:0] reads_out;
  logic [2:0] writes_out;
  logic       req_take;
  logic       ctr_take;

  assign req_take = req_valid_i && req_ready_i;
  assign ctr_take = ctr_valid_i && ctr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_out  <= '0;
      writes_out <= '0;
    end else begin
      reads_out  <= reads_out + 3'(req_take && req_i.op == LineRead) -
                    3'(ctr_take && ctr_i.op == LineRead);
      writes_out <= writes_out + 3'(req_take && req_i.op != LineRead) -
                    3'(ctr_take && ctr_i.op != LineRead);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (req_i.op != line_op_e'(2'd3));
      assume (!req_held_q || (req_valid_i && req_i == req_last_q));
      assume (!req_valid_i || req_held_q ||
              (req_i.op != LineRead ? 32'(writes_out) < Cfg.wr_outstanding :
                                      32'(reads_out) < Cfg.rd_outstanding));
      assume (stop_loss_i >= 4'd1 && stop_loss_i <= 4'd8);
      assume (stop_loss_q == '0 || stop_loss_i == stop_loss_q);
      assume (!drain_q || drain_i);
    end
  end

endmodule
