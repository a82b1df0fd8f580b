module cln_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        irq,
    input logic        regs_wr_exec,
    input logic [10:0] regs_irq_status_q,
    input logic [10:0] regs_irq_enable_q,
    input logic [ 7:0] regs_q_abort,
    input logic [ 7:0] regs_q_reset,
    input logic [ 7:0] regs_q_enable,
    input logic        regs_prof_cmd_valid
);

  logic [1:0] writes_open;
  logic [1:0] reads_open;
  logic       quiet;

  // accepted requests without a response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= '0;
      reads_open  <= '0;
    end else begin
      writes_open <= writes_open + 2'(regs_wr_exec) - 2'(s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + 2'(s_axil_arvalid && s_axil_arready) -
          2'(s_axil_rvalid && s_axil_rready);
    end
  end

  // the first reset cycle only starts the asynchronous reset, flops settle by the second
  logic reset_held = 1'b0;

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
  end

  assign quiet = !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !irq;

  // quiet in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |-> quiet);

  // responses
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  responses_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bresp == 2'b00 && s_axil_rresp == 2'b00);

  one_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 1);

  one_read_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_open <= 1 && (s_axil_rvalid -> reads_open == 1));

  exec_without_b :
  assert property (@(posedge clk) disable iff (!rst_n) regs_wr_exec |-> !s_axil_bvalid);

  // interrupt line
  irq_follows_causes :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == |(regs_irq_status_q & $past(
      regs_irq_enable_q
  )));

  // control pulses
  abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_q_abort != 0 |=> regs_q_abort == 0);

  reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_q_reset != 0 |=> regs_q_reset == 0);

  reset_clears_enable :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_q_reset & regs_q_enable) == 0);

  commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_prof_cmd_valid |=> !regs_prof_cmd_valid);

endmodule
