module cln_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  // the synchronized output is the asynchronous reset of every flop below the top
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_out = sync_q[1];

endmodule
